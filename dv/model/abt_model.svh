// Transaction-level model of the whole block

class abt_l1_entry;
  abt_lookup lookup;
  abt_rsp_t rsp;
endclass

class abt_model;
  abt_mem_image mem;
  abt_xlate xlate;
  bit gstage_en;
  bit xlink_en;
  longint now;

  // Context shadows, as the block must hold them
  bit [63:0] satp[NCORE];
  bit [63:0] vsatp[NCORE];
  bit [63:0] hgatp[NCORE];
  bit ctxw_bad;
  bit [NCORE-1:0] ctxw_bad_core;

  // Outstanding requests
  abt_lookup pending[NCORE][NID];
  abt_sd_rec fences[NCORE][NID];
  longint serial;

  // Invalidations waiting for their completion
  abt_sd_rec global_wait[$];
  abt_sd_rec remote_wait[$];
  abt_sd_rec remote_ack_wait[$];
  abt_sd_rec remote_held[$];
  abt_cmd_t global_link[$];
  int global_pushed;
  int global_local_done;
  int global_dequeued;
  int remote_acks_seen;

  // Fault records
  bit [1:0] fault_kind[NCORE];
  bit fault_implicit[NCORE];
  bit fault_valid[NCORE];
  longint unsigned fault_count[NCORE];
  bit [63:0] fault_va[NCORE];
  bit [55:0] fault_gpa[NCORE];
  bit irq_fault;
  bit irq_axi_error;
  bit [55:0] axi_err_addr;
  bit [1:0] axi_err_resp;
  bit axi_err_valid;

  // Per-core L1 contents
  abt_l1_entry l1[NCORE][$];
  localparam int L1_ENTRIES = 64;

  // Translations returned since reset, to judge whether a hit is plausible
  longint returned[string];

  // Results
  int errors;
  string first_error;
  int walk_bound;
  int responses;
  int hits;
  int misses;
  int fault_responses;
  int hit_latency_bad;
  int max_fence_latency;
  int max_flush_latency;
  int max_remote_latency;
  int max_global_latency;
  longint max_miss_latency;
  int broadcasts;
  int outcome_sets;
  int multi_outcome_sets;
  bit fresh;
  bit link_synced;

  function new(abt_mem_image mem, bit gstage_en, bit xlink_en);
    this.mem = mem;
    this.gstage_en = gstage_en;
    this.xlink_en = xlink_en;
    xlate = new(mem, gstage_en);
    walk_bound = 200000;
    reset();
  endfunction

  function void error(string msg);
    errors++;
    if (errors == 1) first_error = msg;
    if (errors <= 20) $display("[%0d] MODEL ERROR: %s", now, msg);
  endfunction

  // Block reset: cores, L1s, the queue and every cached translation go
  function void reset();
    for (int c = 0; c < NCORE; c++) begin
      satp[c] = 0;
      vsatp[c] = 0;
      hgatp[c] = 0;
      for (int i = 0; i < NID; i++) begin
        pending[c][i] = null;
        fences[c][i] = null;
      end
      l1[c].delete();
      fault_kind[c] = 0;
      fault_implicit[c] = 0;
      fault_valid[c] = 0;
      fault_count[c] = 0;
      fault_va[c] = 0;
      fault_gpa[c] = 0;
    end
    foreach (global_wait[i]) global_wait[i].acked = 0;
    global_wait.delete();
    remote_wait.delete();
    remote_ack_wait.delete();
    remote_held.delete();
    global_link.delete();
    global_pushed = 0;
    global_local_done = 0;
    global_dequeued = 0;
    remote_acks_seen = 0;
    ctxw_bad = 0;
    ctxw_bad_core = 0;
    irq_fault = 0;
    irq_axi_error = 0;
    axi_err_valid = 0;
    axi_err_addr = 0;
    axi_err_resp = 0;
    returned.delete();
    fresh = 1;
  endfunction

  function abt_ctx_t context_of(int core, bit virt);
    abt_ctx_t x;
    x.virt = virt;
    x.satp = satp[core];
    x.vsatp = vsatp[core];
    x.hgatp = hgatp[core];
    return x;
  endfunction

  static function string ctx_key(abt_ctx_t x);
    if (!x.virt) return $sformatf("h%h", x.satp);
    return $sformatf("v%h.%h", x.vsatp, x.hgatp);
  endfunction

  function abt_cmd_t fence_cmd(int core, abt_req_t r);
    abt_cmd_t c;
    c = '0;
    c.addr_en = r.rs1_en;
    c.pages = 0;
    case (r.kind)
      `ABT_FENCE_SFENCE_VMA: begin
        c.stage = `ABT_STAGE_HOST;
        c.vpn = r.addr[49:12];
        c.asid_en = r.rs2_en;
        c.asid = r.rs2;
      end
      `ABT_FENCE_HFENCE_VVMA: begin
        c.stage = `ABT_STAGE_VS;
        c.vpn = r.addr[49:12];
        c.asid_en = r.rs2_en;
        c.asid = r.rs2;
        c.vmid_en = 1;
        c.vmid = atp_vmid(hgatp[core]);
      end
      `ABT_FENCE_HFENCE_GVMA: begin
        c.stage = `ABT_STAGE_G;
        c.vpn = r.addr[47:10];
        c.vmid_en = r.rs2_en;
        c.vmid = r.rs2[13:0];
      end
      default: begin
        c = '0;
        c.stage = `ABT_STAGE_ALL;
      end
    endcase
    return c;
  endfunction

  static function bit atp_ok(bit [1:0] csr, bit [63:0] value);
    return csr != 2'd3 && (atp_mode(value) == `ABT_MODE_BARE || atp_mode(value) == `ABT_MODE_SV48);
  endfunction

  // Request handshake on a core port
  function void accept(int core, abt_req_t r);
    abt_outcome_t local_probe;
    if (r.op == 2'd3) return;
    if (r.op == `ABT_OP_CTXW) begin
      if (!atp_ok(r.kind, r.addr)) begin
        ctxw_bad = 1;
        ctxw_bad_core[core] = 1;
        return;
      end
      case (r.kind)
        `ABT_CSR_SATP: satp[core] = r.addr;
        `ABT_CSR_VSATP: vsatp[core] = r.addr;
        `ABT_CSR_HGATP: hgatp[core] = r.addr;
        default: error($sformatf("core %0d: context write of unknown register %0d", core, r.kind));
      endcase
      return;
    end
    if (pending[core][r.id] != null || fences[core][r.id] != null)
      error($sformatf("core %0d: id %0d reused while outstanding", core, r.id));
    foreach (fences[core][i])
      if (fences[core][i] != null) error($sformatf("core %0d: request accepted while a fence is outstanding", core));
    if (r.op == `ABT_OP_FENCE) begin
      abt_sd_rec s = new();
      fresh = 0;
      s.cmd = fence_cmd(core, r);
      s.source = SRC_FENCE;
      s.core = core;
      s.id = r.id;
      s.t_acc = now;
      fences[core][r.id] = s;
      xlate.log.push_back(s);
    end else begin
      abt_lookup l = new();
      l.core = core;
      l.id = r.id;
      l.va = r.addr;
      l.ctx = context_of(core, r.virt);
      l.t_acc = now;
      l.serial = serial++;
      if (!xlate.local_answer(l, local_probe)) fresh = 0;
      pending[core][r.id] = l;
    end
  endfunction

  function void note_fault(int core, abt_lookup l, abt_rsp_t r);
    fault_kind[core] = r.fault;
    fault_implicit[core] = r.implicit;
    fault_valid[core] = 1;
    if (fault_count[core] != 32'hffff_ffff) fault_count[core]++;
    fault_va[core] = {14'd0, l.va[49:12], 12'd0};
    fault_gpa[core] = r.gpa;
    irq_fault = 1;
  endfunction

  // A walk can fill its entry and then lose its answer to a restart, so a
  // hit is also plausible while a miss on the same page and context waits
  // for its walk.
  function bit hit_plausible(abt_lookup l, abt_rsp_t r);
    string key = ctx_key(l.ctx);
    bit [37:0] hit_base = l.va[49:12] & ~(size_pages(r.size) - 1);
    for (int s = `ABT_SIZE_4K; s <= `ABT_SIZE_512G; s++) begin
      bit [37:0] base = l.va[49:12] & ~(size_pages(s[2:0]) - 1);
      if (returned.exists($sformatf("%s/%h/%0d", key, base, s))) return 1;
    end
    for (int c = 0; c < NCORE; c++)
      for (int i = 0; i < NID; i++) begin
        abt_lookup p = pending[c][i];
        if (p != null && now - p.t_acc > HIT_LATENCY && ctx_key(p.ctx) == key &&
            (p.va[49:12] & ~(size_pages(r.size) - 1)) == hit_base)
          return 1;
      end
    return 0;
  endfunction

  function void note_returned(abt_lookup l, abt_rsp_t r);
    bit [37:0] base = l.va[49:12] & ~(size_pages(r.size) - 1);
    returned[$sformatf("%s/%h/%0d", ctx_key(l.ctx), base, r.size)] = now;
  endfunction

  // Response on a core port
  function void response(int core, abt_rsp_t r);
    abt_lookup l = pending[core][r.id];
    abt_sd_rec f = fences[core][r.id];
    responses++;
    if (f != null) begin
      int latency = int'(now - f.t_acc);
      if (r.kind != `ABT_RSP_FENCE)
        error($sformatf("core %0d id %0d: fence answered with %s", core, r.id, rsp_str(r)));
      else if (r.hit || r.ppn || r.size || r.vsperm || r.gperm || r.gppn || r.fault || r.implicit || r.gpa)
        error($sformatf("core %0d id %0d: fence response with nonzero fields", core, r.id));
      f.acked = 1;
      f.t_ack = now;
      fences[core][r.id] = null;
      if (latency > max_fence_latency) max_fence_latency = latency;
      if (f.cmd.stage == `ABT_STAGE_ALL && latency > max_flush_latency) max_flush_latency = latency;
      if (latency > (f.cmd.stage == `ABT_STAGE_ALL ? BOUND_FLUSH : BOUND_NARROW))
        error($sformatf("core %0d: fence %s acknowledged after %0d cycles", core, cmd_str(f.cmd), latency));
      l1_fence(core, f.cmd);
      return;
    end
    if (l == null) begin
      error($sformatf("core %0d: response for id %0d that is not outstanding: %s", core, r.id, rsp_str(r)));
      return;
    end
    pending[core][r.id] = null;
    check_lookup(core, l, r);
  endfunction

  function void check_lookup(int core, abt_lookup l, abt_rsp_t r);
    abt_outcome_t local_outcome;
    abt_outcome_t outs[$];
    longint latency = now - l.t_acc;
    bit ok = 0;
    string what = $sformatf("core %0d id %0d va %h %s", core, l.id, l.va, ctx_key(l.ctx));
    if (r.kind == `ABT_RSP_FAULT) begin
      fault_responses++;
      note_fault(core, l, r);
    end
    if (r.kind == `ABT_RSP_FENCE) begin
      error($sformatf("%s: lookup answered as a fence", what));
      return;
    end
    if ((r.kind == `ABT_RSP_FAULT) != (r.fault != `ABT_FAULT_NONE))
      error($sformatf("%s: kind and fault field disagree: %s", what, rsp_str(r)));
    if (r.hit) begin
      hits++;
      if (latency != HIT_LATENCY) begin
        hit_latency_bad++;
        error($sformatf("%s: hit answered after %0d cycles", what, latency));
      end
    end else begin
      misses++;
      if (latency > max_miss_latency) max_miss_latency = latency;
    end
    if (xlate.local_answer(l, local_outcome)) begin
      if (!r.hit || latency != HIT_LATENCY)
        error($sformatf("%s: port-local answer with hit=%0d after %0d cycles", what, r.hit, latency));
      if (!abt_xlate::fits(local_outcome, r))
        error($sformatf("%s: got %s, expected %s", what, rsp_str(r), outcome_str(local_outcome)));
      return;
    end
    if (r.hit && r.kind == `ABT_RSP_FAULT) error($sformatf("%s: fault answered as a hit (faults are never cached)", what));
    l.t_rsp = now;
    xlate.outcomes(l, outs);
    outcome_sets++;
    if (outs.size() > 1) multi_outcome_sets++;
    foreach (outs[i]) if (abt_xlate::fits(outs[i], r)) ok = 1;
    if (!ok) begin
      string legal = "";
      foreach (outs[i]) legal = {legal, "\n      ", outcome_str(outs[i])};
      error($sformatf("%s accepted at %0d: got %s; legal:%s", what, l.t_acc, rsp_str(r), legal));
      return;
    end
    if (r.hit && !hit_plausible(l, r))
      error($sformatf("%s: hit on a page no walk has returned since reset or flush", what));
    if (r.kind == `ABT_RSP_XLATE) begin
      abt_l1_entry e = new();
      if (!r.hit) note_returned(l, r);
      e.lookup = l;
      e.rsp = r;
      l1[core].push_back(e);
      if (l1[core].size() > L1_ENTRIES) void'(l1[core].pop_front());
    end
  endfunction

  // Requests that never got their response
  function void check_bounds();
    for (int c = 0; c < NCORE; c++)
      for (int i = 0; i < NID; i++) begin
        if (pending[c][i] != null && now - pending[c][i].t_acc > walk_bound) begin
          error($sformatf("core %0d id %0d va %h: no response after %0d cycles", c, i, pending[c][i].va, walk_bound));
          pending[c][i] = null;
        end
        if (fences[c][i] != null && now - fences[c][i].t_acc > 4 * BOUND_FLUSH) begin
          error($sformatf("core %0d id %0d: fence never acknowledged", c, i));
          fences[c][i] = null;
        end
      end
  endfunction

  function int outstanding();
    int n = 0;
    for (int c = 0; c < NCORE; c++)
      for (int i = 0; i < NID; i++) if (pending[c][i] != null || fences[c][i] != null) n++;
    return n;
  endfunction

  // Global commands

  function void global_push(abt_cmd_t c);
    abt_sd_rec s = new();
    s.cmd = c;
    s.source = SRC_GLOBAL;
    s.t_acc = now;
    global_wait.push_back(s);
    xlate.log.push_back(s);
    if (xlink_en) global_link.push_back(c);
    global_pushed++;
  endfunction

  function void global_unpush();
    abt_sd_rec s = global_wait.pop_back();
    foreach (xlate.log[i])
      if (xlate.log[i] == s) begin
        xlate.log.delete(i);
        break;
      end
    if (xlink_en) void'(global_link.pop_back());
    global_pushed--;
  endfunction

  // Dequeue of the oldest queued global command, its accept
  function void global_dequeue();
    foreach (global_wait[i])
      if (!global_wait[i].dequeued) begin
        global_wait[i].dequeued = 1;
        global_wait[i].t_acc = now;
        global_dequeued++;
        return;
      end
    error("global queue dequeue with no command pushed");
  endfunction

  // Remote commands. The address flit puts one in the block's inbound
  // register, and the engine's start there is its accept.
  function abt_sd_rec remote_command(abt_cmd_t c, int tag);
    abt_sd_rec s = new();
    s.cmd = c;
    s.source = SRC_REMOTE;
    s.link_tag = tag;
    remote_ack_wait.push_back(s);
    remote_held.push_back(s);
    return s;
  endfunction

  function void remote_start(longint t);
    abt_sd_rec s;
    if (remote_held.size() == 0) begin
      error("link inbound register freed with no remote command held");
      return;
    end
    s = remote_held.pop_front();
    s.t_acc = t;
    remote_wait.push_back(s);
    xlate.log.push_back(s);
  endfunction

  function void remote_ack(int tag);
    abt_sd_rec s;
    int latency;
    if (remote_ack_wait.size() == 0) begin
      error($sformatf("link acknowledge with tag %0d and no command outstanding", tag));
      return;
    end
    s = remote_ack_wait.pop_front();
    if (s.link_tag != tag) error($sformatf("link acknowledge tag %0d, expected %0d", tag, s.link_tag));
    foreach (remote_held[i])
      if (remote_held[i] == s) error($sformatf("remote command %s acknowledged before its start", cmd_str(s.cmd)));
    latency = int'(now - s.t_acc);
    s.acked = 1;
    s.t_ack = now;
    if (latency > max_remote_latency) max_remote_latency = latency;
    if (s.cmd.stage == `ABT_STAGE_ALL && latency > max_flush_latency) max_flush_latency = latency;
    if (latency > (s.cmd.stage == `ABT_STAGE_ALL ? BOUND_FLUSH : BOUND_NARROW))
      error($sformatf("remote command %s acknowledged after %0d cycles", cmd_str(s.cmd), latency));
    if (s.cmd.stage == `ABT_STAGE_ALL) forget_returned(s.t_acc);
  endfunction

  // L1 broadcast

  static function abt_cmd_t widen(abt_cmd_t c);
    if (c.stage == `ABT_STAGE_VS && c.addr_en) c.addr_en = 0;
    return c;
  endfunction

  static function bit same_broadcast(abt_cmd_t want, abt_cmd_t got);
    if (want.stage != got.stage || want.addr_en != got.addr_en || want.asid_en != got.asid_en ||
        want.vmid_en != got.vmid_en)
      return 0;
    if (want.asid_en && want.asid != got.asid) return 0;
    if (want.vmid_en && want.vmid != got.vmid) return 0;
    if (want.addr_en && (want.vpn != got.vpn || want.pages != got.pages)) return 0;
    return 1;
  endfunction

  function void broadcast(abt_cmd_t got, bit [7:0] mask);
    abt_sd_rec s;
    broadcasts++;
    if (mask != 8'hff) error($sformatf("L1 broadcast with core mask %h", mask));
    if (remote_wait.size() != 0 && same_broadcast(widen(remote_wait[0].cmd), got)) begin
      s = remote_wait.pop_front();
    end else if (global_wait.size() != 0 && same_broadcast(widen(global_wait[0].cmd), got)) begin
      int latency;
      s = global_wait.pop_front();
      s.acked = 1;
      s.t_ack = now;
      global_local_done++;
      latency = int'(now - s.t_acc);
      if (!s.dequeued) error($sformatf("global command %s completed before its dequeue", cmd_str(s.cmd)));
      if (latency > max_global_latency) max_global_latency = latency;
      if (s.cmd.stage == `ABT_STAGE_ALL && latency > max_flush_latency) max_flush_latency = latency;
      if (latency > (s.cmd.stage == `ABT_STAGE_ALL ? BOUND_FLUSH : BOUND_NARROW))
        error($sformatf("global command %s completed %0d cycles after its dequeue", cmd_str(s.cmd), latency));
      if (s.cmd.stage == `ABT_STAGE_ALL) forget_returned(s.t_acc);
    end else begin
      string want = "";
      if (remote_wait.size() != 0) want = {want, " remote ", cmd_str(widen(remote_wait[0].cmd))};
      if (global_wait.size() != 0) want = {want, " global ", cmd_str(widen(global_wait[0].cmd))};
      error($sformatf("unexpected L1 broadcast %s; waiting:%s", cmd_str(got), want));
      return;
    end
    s.t_bcast = now;
    l1_broadcast(got, s);
  endfunction

  function void forget_returned(longint cutoff);
    string keys[$];
    foreach (returned[k]) if (returned[k] < cutoff) keys.push_back(k);
    foreach (keys[i]) returned.delete(keys[i]);
  endfunction

  // L1 models

  static function bit l1_covers(abt_cmd_t c, abt_l1_entry e);
    abt_ctx_t x = e.lookup.ctx;
    bit [37:0] base = e.lookup.va[49:12] & ~(size_pages(e.rsp.size) - 1);
    bit [38:0] last = {1'b0, base} + size_pages(e.rsp.size) - 1;
    bit in_range = !c.addr_en || ({1'b0, c.vpn} <= last && {1'b0, c.vpn} + c.pages >= {1'b0, base});
    case (c.stage)
      `ABT_STAGE_ALL: return 1;
      `ABT_STAGE_HOST: return !x.virt && (!c.asid_en || c.asid == atp_asid(x.satp)) && in_range;
      `ABT_STAGE_VS:
      return x.virt && (!c.vmid_en || c.vmid == atp_vmid(x.hgatp)) && (!c.asid_en || c.asid == atp_asid(x.vsatp)) &&
          in_range;
      default: return x.virt && (!c.vmid_en || c.vmid == atp_vmid(x.hgatp));
    endcase
  endfunction

  function void l1_fence(int core, abt_cmd_t c);
    abt_l1_entry keep[$];
    abt_cmd_t own = widen(c);
    foreach (l1[core][i]) if (!l1_covers(own, l1[core][i])) keep.push_back(l1[core][i]);
    l1[core] = keep;
  endfunction

  // Entries an L1 keeps after a broadcast must not depend on anything the command removed
  function void l1_broadcast(abt_cmd_t got, abt_sd_rec s);
    abt_sd_rec saved_log[$] = xlate.log;
    abt_sd_rec single = new();
    single.cmd = s.cmd;
    single.t_acc = s.t_acc;
    single.t_ack = now;
    single.acked = 1;
    xlate.log = {single};
    for (int c = 0; c < NCORE; c++) begin
      abt_l1_entry keep[$];
      foreach (l1[c][i]) begin
        abt_l1_entry e = l1[c][i];
        if (!l1_covers(got, e)) begin
          abt_lookup probe = new();
          abt_outcome_t outs[$];
          bit ok = 0;
          probe.core = c;
          probe.va = e.lookup.va;
          probe.ctx = e.lookup.ctx;
          probe.t_acc = now + 1;
          probe.t_rsp = now + 1;
          xlate.outcomes(probe, outs);
          foreach (outs[k]) if (abt_xlate::fits(outs[k], e.rsp)) ok = 1;
          if (!ok)
            error($sformatf("L1 of core %0d keeps va %h (%s) after broadcast %s", c, e.lookup.va, rsp_str(e.rsp),
                            cmd_str(got)));
          keep.push_back(e);
        end
      end
      l1[c] = keep;
    end
    xlate.log = saved_log;
  endfunction

  // AXI read errors seen on the memory port
  function void axi_error(bit [55:0] addr, bit [1:0] resp);
    irq_axi_error = 1;
    axi_err_addr = addr;
    axi_err_resp = resp;
    axi_err_valid = 1;
  endfunction
endclass
