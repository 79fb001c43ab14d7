// Translation of one lookup into its set of legal outcomes

class abt_lookup;
  int core;
  bit [2:0] id;
  bit [63:0] va;
  abt_ctx_t ctx;
  longint t_acc;
  longint t_rsp;
  longint serial;
endclass

class abt_sd_rec;
  abt_cmd_t cmd;
  int source;
  int core;
  int id;
  longint t_acc;
  longint t_ack;
  longint t_bcast;
  bit acked;
  bit dequeued;
  int link_tag;
endclass

class abt_xlate;
  abt_mem_image mem;
  bit gstage_en;
  abt_sd_rec log[$];

  // Transient AXI errors stay legal for lookups accepted this long after the error beat
  int err_window = 200;

  abt_lookup lookup;
  int choice[$];
  int ncand[$];
  int pos;
  int reads;

  function new(abt_mem_image mem, bit gstage_en);
    this.mem = mem;
    this.gstage_en = gstage_en;
  endfunction

  static function bit is_pointer(bit [63:0] pte);
    return pte[0] && !pte[1] && !pte[2] && !pte[3];
  endfunction

  static function bit range_hits(abt_cmd_t c, bit [37:0] vpn, int level);
    bit [37:0] low = vpn & ~((38'd1 << (9 * level)) - 1);
    bit [38:0] high = {1'b0, low} + (39'd1 << (9 * level)) - 1;
    bit [38:0] last = {1'b0, c.vpn} + c.pages;
    return {1'b0, c.vpn} <= high && last >= {1'b0, low};
  endfunction

  // Does a command remove an old value of a PTE from this lookup's view. A non-leaf value is covered when
  // the lookup address is in the range; a leaf or invalid value also when its page overlaps the range.
  function bit covers(abt_cmd_t c, int stage, int level, bit [49:0] addr, bit [63:0] old_value);
    abt_ctx_t x = lookup.ctx;
    if (c.stage == `ABT_STAGE_ALL) return 1;
    if (c.stage != stage[1:0]) return 0;
    if (c.addr_en && !range_hits(c, addr[49:12], is_pointer(old_value) ? 0 : level)) return 0;
    case (stage)
      `ABT_STAGE_HOST: begin
        if (x.virt) return 0;
        if (c.asid_en && c.asid != atp_asid(x.satp)) return 0;
      end
      `ABT_STAGE_VS: begin
        if (!x.virt) return 0;
        if (c.vmid_en && c.vmid != atp_vmid(x.hgatp)) return 0;
        if (c.asid_en && c.asid != atp_asid(x.vsatp)) return 0;
      end
      default: begin
        if (!x.virt) return 0;
        if (c.vmid_en && c.vmid != atp_vmid(x.hgatp)) return 0;
      end
    endcase
    return 1;
  endfunction

  // A response delivered after an acknowledge follows the rule for lookups accepted after it
  function bit killed(abt_word_hist_t h, int stage, int level, bit [49:0] addr);
    foreach (log[i]) begin
      abt_sd_rec s = log[i];
      if (s.acked && s.t_ack < lookup.t_rsp && s.t_acc >= h.te && covers(s.cmd, stage, level, addr, h.value[63:0]))
        return 1;
    end
    return 0;
  endfunction

  // An error beat whose walk was restarted before it arrived is dropped, and the walk reads again
  function bit error_dropped(abt_err_event_t e, int stage, int level, bit [49:0] addr, bit [63:0] value);
    foreach (log[i]) begin
      abt_sd_rec s = log[i];
      if (s.acked && s.t_ack < lookup.t_rsp && s.t_acc >= e.t_ar && s.t_acc <= e.t_r &&
          covers(s.cmd, stage, level, addr, value))
        return 1;
    end
    return 0;
  endfunction

  // Every value this lookup may legally see at a PTE address
  function bit [64:0] read_pte(bit [55:0] pa, int stage, int level, bit [49:0] addr);
    bit [64:0] values[$];
    bit [52:0] index = pa[55:3];
    bit [64:0] pick;
    values.push_back(mem.peek(pa));
    if (mem.hist.exists(index))
      foreach (mem.hist[index][i]) begin
        abt_word_hist_t h = mem.hist[index][i];
        bit seen = 0;
        foreach (values[j]) if (values[j] == h.value) seen = 1;
        if (!seen && !killed(h, stage, level, addr)) values.push_back(h.value);
      end
    if (mem.errs.exists(index))
      foreach (mem.errs[index][i])
        if (mem.errs[index][i].t_r + err_window >= lookup.t_acc &&
            !error_dropped(mem.errs[index][i], stage, level, addr, mem.peek(pa) [63:0])) begin
          values.push_back({1'b1, mem.peek(pa) [63:0]});
          break;
        end
    if (pos >= choice.size()) choice.push_back(0);
    ncand.push_back(values.size());
    pick = values[choice[pos]];
    pos++;
    reads++;
    return pick;
  endfunction

  static function bit [2:0] level_size(int level, bit napot);
    return abt_ptgen::level_size(level, napot);
  endfunction

  static function abt_outcome_t fault(bit [1:0] kind, bit implicit = 0, bit [55:0] gpa = 0);
    abt_outcome_t o;
    o = '{default: 0};
    o.kind = `ABT_RSP_FAULT;
    o.fault = kind;
    o.implicit = implicit;
    o.gpa = gpa;
    return o;
  endfunction

  // PTE checks shared by both stages, 1 when the PTE faults
  static function bit bad_common(bit [63:0] pte, int level);
    if (!pte[0]) return 1;
    if (pte[2] && !pte[1]) return 1;
    if (pte[60:54] != 0) return 1;
    if (pte[62:61] != 0) return 1;
    if (is_pointer(pte)) return level == 0 || pte[7] || pte[6] || pte[4] || pte[63];
    if (pte[63] && (level != 0 || pte[13:10] != 4'b1000)) return 1;
    if (level > 0 && (pte[53:10] & ((44'd1 << (9 * level)) - 1)) != 0) return 1;
    return 0;
  endfunction

  static function bit [43:0] merge_ppn(bit [63:0] pte, int level, bit [43:0] page);
    bit [43:0] mask;
    if (pte[63]) mask = 44'hf;
    else mask = (44'd1 << (9 * level)) - 1;
    return (pte[53:10] & ~mask) | (page & mask);
  endfunction

  // G-stage walk of one guest physical address below 2^50
  function bit g_walk(bit [55:0] gpa, bit implicit, output bit [43:0] hppn, output bit [2:0] size,
                      output bit [5:0] gperm, output abt_outcome_t o);
    bit [43:0] table_ppn = atp_ppn(lookup.ctx.hgatp);
    for (int level = 3; level >= 0; level--) begin
      int index = abt_ptgen::g_index(gpa[49:0], level);
      bit [55:0] pa = {table_ppn, 12'h000} + 8 * index;
      bit [64:0] word = read_pte(pa, `ABT_STAGE_G, level, gpa[49:0]);
      bit [63:0] pte = word[63:0];
      if (word[64]) begin
        o = fault(`ABT_FAULT_ACCESS);
        return 0;
      end
      if (bad_common(pte, level) || (!is_pointer(pte) && (!pte[4] || (implicit && (!pte[1] || !pte[6]))))) begin
        o = fault(`ABT_FAULT_GUEST, implicit, gpa);
        return 0;
      end
      if (is_pointer(pte)) begin
        table_ppn = pte[53:10];
      end else begin
        hppn = merge_ppn(pte, level, {6'd0, gpa[49:12]});
        size = level_size(level, pte[63]);
        gperm = {pte[7], pte[6], pte[4], pte[3], pte[2], pte[1]};
        return 1;
      end
    end
    return 0;
  endfunction

  // A guest-page fault on the final GPA reports the guest page address and the VS-stage leaf permissions.
  // The walk serves every miss merged onto it, so the page offset is left to the L1.
  static function abt_outcome_t final_fault(abt_outcome_t o, bit [6:0] vsperm);
    if (o.fault != `ABT_FAULT_GUEST) return o;
    o.gpa[11:0] = 0;
    o.vsperm = vsperm;
    return o;
  endfunction

  // One pass over the tables with the current choice of old values
  function abt_outcome_t walk_once();
    abt_outcome_t o;
    abt_ctx_t x = lookup.ctx;
    bit [63:0] va = lookup.va;
    bit two_stage = x.virt && atp_mode(x.hgatp) == `ABT_MODE_SV48;
    bit [43:0] table_ppn;
    int stage = x.virt ? `ABT_STAGE_VS : `ABT_STAGE_HOST;
    o = '{default: 0};

    // G stage only
    if (x.virt && atp_mode(x.vsatp) == `ABT_MODE_BARE) begin
      bit [43:0] hppn;
      bit [2:0] size;
      bit [5:0] gperm;
      if (!g_walk({6'd0, va[49:0]}, 1'b0, hppn, size, gperm, o)) return final_fault(o, BARE_VSPERM);
      o.kind = `ABT_RSP_XLATE;
      o.ppn = hppn;
      o.size = size;
      o.vsperm = BARE_VSPERM;
      o.gperm = gperm;
      o.gppn = va[49:12];
      return o;
    end

    table_ppn = x.virt ? atp_ppn(x.vsatp) : atp_ppn(x.satp);
    for (int level = 3; level >= 0; level--) begin
      int index = abt_ptgen::v_index(va, level);
      bit [55:0] pte_addr = {table_ppn, 12'h000} + 8 * index;
      bit [55:0] pa = pte_addr;
      bit [64:0] word;
      bit [63:0] pte;
      if (two_stage) begin
        bit [43:0] hppn;
        bit [2:0] size;
        bit [5:0] gperm;
        if (pte_addr[55:50] != 0) return fault(`ABT_FAULT_GUEST, 1'b1, pte_addr);
        if (!g_walk(pte_addr, 1'b1, hppn, size, gperm, o)) return o;
        pa = {hppn, pte_addr[11:0]};
      end
      word = read_pte(pa, stage, level, va[49:0]);
      pte = word[63:0];
      if (word[64]) return fault(`ABT_FAULT_ACCESS);
      if (bad_common(pte, level)) return fault(`ABT_FAULT_PAGE);
      if (is_pointer(pte)) begin
        table_ppn = pte[53:10];
      end else begin
        bit [43:0] page = merge_ppn(pte, level, va[55:12]);
        bit [2:0] vs_size = level_size(level, pte[63]);
        o.kind = `ABT_RSP_XLATE;
        o.vsperm = pte[7:1];
        if (!x.virt) begin
          o.ppn = page;
          o.size = vs_size;
          return o;
        end
        if (!two_stage) begin
          o.ppn = page;
          o.size = vs_size;
          o.gperm = BARE_GPERM;
          o.gppn = page[37:0];
          return o;
        end
        begin
          bit [55:0] gpa = {page, va[11:0]};
          bit [43:0] hppn;
          bit [2:0] size;
          bit [5:0] gperm;
          abt_outcome_t g_fault;
          if (gpa[55:50] != 0) return final_fault(fault(`ABT_FAULT_GUEST, 1'b0, gpa), pte[7:1]);
          if (!g_walk(gpa, 1'b0, hppn, size, gperm, g_fault)) return final_fault(g_fault, pte[7:1]);
          o.ppn = hppn;
          o.size = size < vs_size ? size : vs_size;
          o.gperm = gperm;
          o.gppn = gpa[49:12];
          return o;
        end
      end
    end
    return fault(`ABT_FAULT_PAGE);
  endfunction

  // Lookups the core port answers itself; 1 with the outcome when it does
  function bit local_answer(abt_lookup l, output abt_outcome_t o);
    abt_ctx_t x = l.ctx;
    bit [63:0] va = l.va;
    o = '{default: 0};
    o.kind = `ABT_RSP_XLATE;
    o.size = `ABT_SIZE_4K;
    o.vsperm = BARE_VSPERM;
    if (!x.virt) begin
      if (atp_mode(x.satp) == `ABT_MODE_BARE) begin
        if (va[63:56] != 0) o = fault(`ABT_FAULT_ACCESS);
        else o.ppn = va[55:12];
        return 1;
      end
      if (va[63:47] != 0 && va[63:47] != '1) begin
        o = fault(`ABT_FAULT_PAGE);
        return 1;
      end
      return 0;
    end
    if (!gstage_en) begin
      o = fault(`ABT_FAULT_ACCESS);
      return 1;
    end
    if (atp_mode(x.vsatp) == `ABT_MODE_SV48) begin
      if (va[63:47] != 0 && va[63:47] != '1) begin
        o = fault(`ABT_FAULT_PAGE);
        return 1;
      end
      return 0;
    end
    if (atp_mode(x.hgatp) == `ABT_MODE_BARE) begin
      if (va[63:56] != 0) begin
        o = fault(`ABT_FAULT_ACCESS);
      end else begin
        o.ppn = va[55:12];
        o.gperm = BARE_GPERM;
        o.gppn = va[49:12];
      end
      return 1;
    end
    // GPA = VA here, and the L1 supplies VA[63:56] of the reported address itself
    if (va[63:50] != 0) begin
      o = fault(`ABT_FAULT_GUEST, 1'b0, {va[55:12], 12'h000});
      o.vsperm = BARE_VSPERM;
      return 1;
    end
    return 0;
  endfunction

  // All legal outcomes of a walked lookup
  function void outcomes(abt_lookup l, ref abt_outcome_t outs[$]);
    outs.delete();
    lookup = l;
    choice.delete();
    for (int run = 0; run < 1024; run++) begin
      abt_outcome_t o;
      bit seen = 0;
      int k;
      pos = 0;
      reads = 0;
      ncand.delete();
      o = walk_once();
      o.reads = reads;
      foreach (outs[i]) if (outs[i] == o) seen = 1;
      if (!seen) outs.push_back(o);
      k = ncand.size() - 1;
      while (k >= 0 && choice[k] + 1 >= ncand[k]) k--;
      if (k < 0) break;
      while (choice.size() > k + 1) void'(choice.pop_back());
      choice[k]++;
    end
  endfunction

  static function bit fits(abt_outcome_t o, abt_rsp_t r);
    if (r.kind != o.kind) return 0;
    if (o.kind == `ABT_RSP_FAULT) begin
      if (r.fault != o.fault) return 0;
      if (o.fault == `ABT_FAULT_GUEST) begin
        if (r.implicit != o.implicit) return 0;
        if (r.gpa != o.gpa) return 0;
        if (!o.implicit && r.vsperm != o.vsperm) return 0;
      end
      return 1;
    end
    return r.ppn == o.ppn && r.size == o.size && r.vsperm == o.vsperm && r.gperm == o.gperm && r.gppn == o.gppn;
  endfunction
endclass
