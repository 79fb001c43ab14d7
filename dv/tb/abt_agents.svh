// Core, memory, register and link agents

class abt_item;
  abt_req_t req;
  bit pick_id = 1;
  bit accepted;
  longint t_present;
  longint t_acc;
  bit done;
  bit dropped;
  longint t_rsp;
  abt_rsp_t rsp;

  static function abt_item lookup(bit [63:0] va, bit virt);
    abt_item it = new();
    it.req = '0;
    it.req.op = `ABT_OP_LOOKUP;
    it.req.addr = va;
    it.req.virt = virt;
    return it;
  endfunction

  static function abt_item fence(bit [1:0] kind, bit rs1_en, bit [63:0] rs1, bit rs2_en, bit [15:0] rs2);
    abt_item it = new();
    it.req = '0;
    it.req.op = `ABT_OP_FENCE;
    it.req.kind = kind;
    it.req.rs1_en = rs1_en;
    it.req.addr = rs1_en ? rs1 : {$urandom, $urandom};
    it.req.rs2_en = rs2_en;
    it.req.rs2 = rs2_en ? rs2 : 16'($urandom);
    return it;
  endfunction

  static function abt_item ctxw(bit [1:0] csr, bit [63:0] value);
    abt_item it = new();
    it.req = '0;
    it.req.op = `ABT_OP_CTXW;
    it.req.kind = csr;
    it.req.addr = value;
    return it;
  endfunction
endclass

class abt_core_agent;
  int core;
  virtual abt_tb_if vif;
  abt_model model;
  mailbox #(abt_item) box;
  abt_item current;
  abt_item by_id[NID];
  int gap_pct = 20;
  bit fence_wait;
  int accepted;

  // Lookups accepted one and two cycles ago, for the ready rule
  bit [1:0] lookup_history;

  function new(int core, virtual abt_tb_if vif, abt_model model);
    this.core = core;
    this.vif = vif;
    this.model = model;
    box = new(4);
  endfunction

  function int outstanding();
    int n = 0;
    foreach (by_id[i]) if (by_id[i] != null) n++;
    return n;
  endfunction

  function int free_id();
    int ids[$];
    foreach (by_id[i]) if (by_id[i] == null) ids.push_back(i);
    if (ids.size() == 0) return -1;
    return ids[$urandom_range(ids.size() - 1)];
  endfunction

  // Cores are reset with the block, so their requests are lost
  function void reset();
    abt_item it;
    if (current != null) begin
      current.dropped = 1;
      current.done = 1;
    end
    current = null;
    foreach (by_id[i])
      if (by_id[i] != null) begin
        by_id[i].dropped = 1;
        by_id[i].done = 1;
        by_id[i] = null;
      end
    while (box.try_get(it)) begin
      it.dropped = 1;
      it.done = 1;
    end
    fence_wait = 0;
    lookup_history = 0;
  endfunction

  // A lookup needs a slice unless the port answers it itself (modes table)
  function bit needs_slice(bit [63:0] va, bit virt);
    abt_lookup l = new();
    abt_outcome_t o;
    l.va = va;
    l.ctx = model.context_of(core, virt);
    return !model.xlate.local_answer(l, o);
  endfunction

  // The block may hold s_core_req_ready low only in the cases that the interface
  // specification lists. A fence answered in this cycle still counts as
  // outstanding. Slot and tag waits of a slice lookup are not visible here, so
  // such a lookup is never flagged.
  function void check_ready(longint now);
    bit fence_open = 0;
    bit answer_due = 0;
    bit [1:0] op = vif.req_op[core];
    string what;
    if (!vif.req_valid[core] || vif.req_ready[core]) return;

    foreach (by_id[i]) begin
      if (by_id[i] == null) continue;
      if (by_id[i].req.op == `ABT_OP_FENCE) fence_open = 1;
      else if (now > by_id[i].t_acc + 3) answer_due = 1;
    end
    if (fence_open || op == `ABT_OP_FENCE) return;

    if (op == `ABT_OP_LOOKUP) begin
      if (answer_due && lookup_history == 2'b11) return;
      if (needs_slice(vif.req_addr[core], vif.req_virt[core])) return;
      what = "port-answered lookup";
    end else begin
      what = op == `ABT_OP_CTXW ? "context write" : "request with op 3";
    end
    model.error($sformatf("core %0d: ready low in cycle %0d for a %s", core, now, what));
  endfunction

  function void drive(bit in_reset);
    if (in_reset) begin
      vif.req_valid[core] = ($urandom_range(3) == 0);
      vif.req_op[core] = 2'($urandom_range(2));
      vif.req_id[core] = 3'($urandom);
      vif.req_addr[core] = {$urandom, $urandom};
      return;
    end
    if (current == null && !fence_wait && $urandom_range(99) >= gap_pct) begin
      abt_item it;
      if (box.try_peek(it)) begin
        int id = it.req.op[1] ? 0 : it.pick_id ? free_id() : (by_id[it.req.id] == null ? it.req.id : -1);
        if (id >= 0) begin
          void'(box.try_get(it));
          it.req.id = id[2:0];
          it.t_present = model.now;
          current = it;
        end
      end
    end
    vif.req_valid[core] = current != null;
    if (current != null) begin
      vif.req_op[core] = current.req.op;
      vif.req_id[core] = current.req.id;
      vif.req_addr[core] = current.req.addr;
      vif.req_virt[core] = current.req.virt;
      vif.req_kind[core] = current.req.kind;
      vif.req_rs1_en[core] = current.req.rs1_en;
      vif.req_rs2_en[core] = current.req.rs2_en;
      vif.req_rs2[core] = current.req.rs2;
    end
  endfunction

  function void sample(bit in_reset, longint now);
    if (in_reset) begin
      if (vif.req_valid[core] && vif.req_ready[core]) model.error($sformatf("core %0d: request accepted in reset", core));
      return;
    end
    check_ready(now);
    lookup_history[1] = lookup_history[0];
    lookup_history[0] = vif.req_valid[core] && vif.req_ready[core] && vif.req_op[core] == `ABT_OP_LOOKUP;

    if (vif.rsp_valid[core]) begin
      abt_rsp_t r;
      abt_item it;
      r.id = vif.rsp_id[core];
      r.kind = vif.rsp_kind[core];
      r.hit = vif.rsp_hit[core];
      r.ppn = vif.rsp_ppn[core];
      r.size = vif.rsp_size[core];
      r.vsperm = vif.rsp_vsperm[core];
      r.gperm = vif.rsp_gperm[core];
      r.gppn = vif.rsp_gppn[core];
      r.fault = vif.rsp_fault[core];
      r.implicit = vif.rsp_implicit[core];
      r.gpa = vif.rsp_gpa[core];
      model.response(core, r);
      it = by_id[r.id];
      if (it != null) begin
        it.rsp = r;
        it.t_rsp = now;
        it.done = 1;
        by_id[r.id] = null;
        if (it.req.op == `ABT_OP_FENCE) fence_wait = 0;
      end
    end
    if (current != null && vif.req_ready[core]) begin
      current.accepted = 1;
      current.t_acc = now;
      accepted++;
      model.accept(core, current.req);
      if (current.req.op == `ABT_OP_CTXW || current.req.op == 2'd3) begin
        current.done = 1;
        current.t_rsp = now;
      end else begin
        by_id[current.req.id] = current;
        if (current.req.op == `ABT_OP_FENCE) fence_wait = 1;
      end
      current = null;
    end
  endfunction
endclass

// AXI4 read slave holding the page tables
class abt_mem_model;
  virtual abt_tb_if vif;
  abt_mem_image image;
  abt_model model;

  typedef struct {
    bit [3:0] id;
    bit [55:0] addr;
    bit [127:0] data;
    bit [1:0] resp;
    bit transient;
    longint t_ar;
    longint t_due;
  } beat_t;

  beat_t inflight[$];
  beat_t current;
  bit presenting;
  int arready_pct = 100;
  int latency = MEM_LATENCY;
  int extra_max = 0;
  bit reorder = 0;
  int error_permille = 0;
  bit hold = 0;
  int reads;
  int max_inflight;
  int error_next;
  longint ar_time[bit [55:0]];
  int ar_count[bit [55:0]];
  bit trace;

  function new(virtual abt_tb_if vif, abt_mem_image image, abt_model model);
    this.vif = vif;
    this.image = image;
    this.model = model;
  endfunction

  function void reset();
    inflight.delete();
    presenting = 0;
  endfunction

  function void drive(bit in_reset, longint now);
    vif.arready = in_reset ? $urandom_range(1) : $urandom_range(99) < arready_pct;
    if (in_reset) begin
      vif.rvalid = 0;
      return;
    end
    if (!presenting && !hold) begin
      int pick = -1;
      int eligible[$];
      foreach (inflight[i]) begin
        bit older_same_id = 0;
        for (int j = 0; j < i; j++) if (inflight[j].id == inflight[i].id) older_same_id = 1;
        if (inflight[i].t_due <= now && !older_same_id) eligible.push_back(i);
      end
      if (eligible.size() != 0) begin
        pick = eligible[0];
        if (reorder) pick = eligible[$urandom_range(eligible.size() - 1)];
        current = inflight[pick];
        inflight.delete(pick);
        presenting = 1;
      end
    end
    vif.rvalid = presenting;
    vif.rid = presenting ? current.id : 4'($urandom);
    vif.rdata = presenting ? current.data : {4{$urandom}};
    vif.rresp = presenting ? current.resp : 2'($urandom);
    vif.rlast = presenting ? 1'b1 : 1'($urandom);
  endfunction

  function void sample(bit in_reset, bit check_outputs, longint now);
    if (in_reset) begin
      if (check_outputs && vif.arvalid) model.error("AXI AR valid during reset");
      return;
    end
    if (vif.arvalid && vif.arready) begin
      beat_t b;
      bit [55:0] base = {vif.araddr[55:4], 4'h0};
      bit [64:0] low = image.peek(base);
      bit [64:0] high = image.peek(base + 8);
      bit [64:0] word = vif.araddr[3] ? high : low;
      if (vif.arlen != 0 || vif.arsize != 3 || vif.araddr[2:0] != 0 || vif.arburst != 1 || vif.arprot != 3'b001 ||
          vif.arcache != 4'b0011)
        model.error($sformatf("AXI read addr %h len %0d size %0d burst %0d prot %0d cache %0d", vif.araddr, vif.arlen,
                              vif.arsize, vif.arburst, vif.arprot, vif.arcache));
      b.id = vif.arid;
      b.addr = vif.araddr;
      b.data = {high[63:0], low[63:0]};
      b.transient = !word[64] && (error_next > 0 || error_permille != 0 && $urandom_range(999) < error_permille);
      if (b.transient && error_next > 0) error_next--;
      b.resp = (word[64] || b.transient) ? 2'($urandom_range(3, 1)) : `ABT_AXI_RESP_OKAY;
      ar_time[vif.araddr] = now;
      ar_count[vif.araddr]++;
      b.t_ar = now;
      if (trace) $display("[%0d] AR %h id %0d", now, vif.araddr, vif.arid);
      b.t_due = now + latency + (extra_max == 0 ? 0 : $urandom_range(extra_max));
      inflight.push_back(b);
      reads++;
      if (inflight.size() > max_inflight) max_inflight = inflight.size();
    end
    if (presenting && vif.rready) begin
      if (current.resp != `ABT_AXI_RESP_OKAY) begin
        model.axi_error(current.addr, current.resp);
        if (trace) $display("[%0d] R error %0d for %h id %0d", now, current.resp, current.addr, current.id);
      end
      if (current.transient) image.note_error(current.addr, current.t_ar, now);
      presenting = 0;
    end
  endfunction
endclass

class abt_axil_txn;
  bit write;
  bit [11:0] addr;
  bit [31:0] data;
  bit [1:0] resp;
  bit done;
  bit aborted;
  longint t_start;
  longint t_addr;
  longint t_done;
  int deq_at_start;
  int expect_resp;
  bit check = 1;
endclass

// AXI4-Lite master with random valid and ready timing
class abt_axil_driver;
  virtual abt_tb_if vif;
  abt_model model;
  abt_axil_txn writes[$];
  abt_axil_txn reads[$];
  abt_axil_txn wr;
  abt_axil_txn rd;
  bit aw_done;
  bit w_done;
  bit ar_done;
  int aw_delay;
  int w_delay;
  int ar_delay;
  int delay_max = 3;
  int ready_pct = 70;

  function new(virtual abt_tb_if vif, abt_model model);
    this.vif = vif;
    this.model = model;
  endfunction

  function void abort(abt_axil_txn t);
    if (t == null) return;
    t.aborted = 1;
    t.done = 1;
  endfunction

  function void reset();
    abort(wr);
    abort(rd);
    wr = null;
    rd = null;
    foreach (writes[i]) abort(writes[i]);
    foreach (reads[i]) abort(reads[i]);
    writes.delete();
    reads.delete();
  endfunction

  function void drive(bit in_reset);
    if (in_reset) begin
      vif.awvalid = $urandom_range(1);
      vif.wvalid = $urandom_range(1);
      vif.lar_valid = $urandom_range(1);
      vif.bready = $urandom_range(1);
      vif.lr_ready = $urandom_range(1);
      return;
    end
    if (wr == null && writes.size() != 0) begin
      wr = writes.pop_front();
      aw_done = 0;
      w_done = 0;
      aw_delay = $urandom_range(delay_max);
      w_delay = $urandom_range(delay_max);
    end
    if (rd == null && reads.size() != 0) begin
      rd = reads.pop_front();
      ar_done = 0;
      ar_delay = $urandom_range(delay_max);
    end
    if (aw_delay > 0) aw_delay--;
    if (w_delay > 0) w_delay--;
    if (ar_delay > 0) ar_delay--;
    vif.awvalid = wr != null && !aw_done && aw_delay == 0;
    vif.awaddr = wr != null ? wr.addr : 12'($urandom);
    vif.awprot = 0;
    vif.wvalid = wr != null && !w_done && w_delay == 0;
    vif.wdata = wr != null ? wr.data : $urandom;
    vif.wstrb = 4'hf;
    vif.bready = $urandom_range(99) < ready_pct;
    vif.lar_valid = rd != null && !ar_done && ar_delay == 0;
    vif.lar_addr = rd != null ? rd.addr : 12'($urandom);
    vif.lar_prot = 0;
    vif.lr_ready = $urandom_range(99) < ready_pct;
  endfunction

  function void sample(bit in_reset, bit check_outputs, longint now, output abt_axil_txn wdone,
                       output abt_axil_txn rdone, output abt_axil_txn wtaken);
    wdone = null;
    rdone = null;
    wtaken = null;
    if (in_reset) begin
      if (vif.awvalid && vif.awready || vif.wvalid && vif.wready || vif.lar_valid && vif.lar_ready)
        model.error("AXI4-Lite transfer accepted in reset");
      if (check_outputs && (vif.bvalid || vif.lr_valid)) model.error("AXI4-Lite response valid during reset");
      return;
    end
    if (vif.bvalid && vif.bready) begin
      if (wr == null || !aw_done || !w_done) begin
        model.error("AXI4-Lite write response without a complete request");
      end else begin
        wr.resp = vif.bresp;
        wr.done = 1;
        wr.t_done = now;
        wdone = wr;
        wr = null;
      end
    end
    if (wr != null && !(aw_done && w_done)) begin
      if (vif.awvalid && vif.awready) begin
        aw_done = 1;
        wr.t_addr = now;
      end
      if (vif.wvalid && vif.wready) w_done = 1;
      if (aw_done && w_done) wtaken = wr;
    end
    if (vif.lr_valid && vif.lr_ready) begin
      if (rd == null || !ar_done) begin
        model.error("AXI4-Lite read data without a request");
      end else begin
        rd.data = vif.lr_data;
        rd.resp = vif.lr_resp;
        rd.done = 1;
        rd.t_done = now;
        rdone = rd;
        rd = null;
      end
    end
    if (rd != null && vif.lar_valid && vif.lar_ready) begin
      ar_done = 1;
      rd.t_addr = now;
    end
  endfunction
endclass
