`include "abt_defs.vh"

// Life of a local tag across the block, bound to abt_top. These are the
// invariants of the tag-life proof at full size: no valid way, superpage
// entry, queued fill, lookup, miss or walk keeps a FREE tag, with the sweep
// and flush steps that keep it so. The unit state is read through
// hierarchical names, as in the proof harness. The checker also holds the
// twins of what the shootdown proof takes from the tag map, and of its
// check of tags handed out in the cycle before a start.
/* verilator lint_off UNUSEDSIGNAL */
module abt_tag_life_sva (
    input logic clk,
    input logic rst_n,

    // tag map
    input logic [`ABT_NLTAG-1:0] ltag_free,
    input logic [`ABT_NLTAG-1:0] ltag_active,
    input logic [`ABT_NLTAG-1:0] ent_virt,
    input logic [`ABT_NLTAG*`ABT_VMID_W-1:0] ent_vmid,
    input logic [`ABT_NLTAG*`ABT_ASID_W-1:0] ent_asid,
    input logic [`ABT_NLTAG-1:0] ent_split,
    input logic split_valid,
    input logic [`ABT_LTAG_W-1:0] split_ltag,
    input logic [`ABT_NLTAG-1:0] active_reg,
    input logic [`ABT_NLTAG-1:0] retired_reg,
    input logic [`ABT_NLTAG-1:0] swept_reg,
    input logic [`ABT_NLTAG-1:0] hold_reg,

    // scrubber
    input logic sweep_busy,
    input logic [`ABT_NLTAG-1:0] sweep_tags,

    // engine
    input logic [`ABT_NCORE-1:0] fn_valid,
    input logic [`ABT_NCORE-1:0] fn_ready,
    input logic [`ABT_NCORE*`ABT_CMD_W-1:0] fn_cmd,
    input logic gq_valid,
    input logic gq_ready,
    input logic [`ABT_CMD_W-1:0] gq_cmd,
    input logic lr_valid,
    input logic lr_ready,
    input logic [`ABT_CMD_W-1:0] lr_cmd,
    input logic [`ABT_NLTAG-1:0] rt_mask,
    input logic rs_valid,
    input logic [`ABT_NLTAG-1:0] rs_mask,
    input logic [`ABT_NLTAG-1:0] vsc_clr_mask,
    input logic [1:0] engine_state,
    input logic [1:0] drain_count,
    input logic [`ABT_CMD_W-1:0] cand_cmd,
    input logic cand_retire,
    input logic [`ABT_CMD_W-1:0] cur_cmd,
    input logic cur_retire,

    // holders outside the slices
    input logic [`ABT_NLTAG-1:0] miss_hold,
    input logic [`ABT_NSLICE-1:0] miss_valid_reg,
    input logic [`ABT_NSLICE*`ABT_LTAG_W-1:0] miss_ltag_reg
);

  localparam int NTAG = `ABT_NLTAG;
  localparam int NCORE = `ABT_NCORE;
  localparam int NSLICE = `ABT_NSLICE;
  localparam int NSET = `ABT_NSET;
  localparam int NWAY = `ABT_NWAY;
  localparam int NSP = `ABT_NSP;
  localparam int SET_W = `ABT_SET_W;
  localparam int LTAG_W = `ABT_LTAG_W;
  localparam int CTX_W = `ABT_CTX_W;
  localparam int QUEUE_DEPTH = 4;
  localparam int CMD_W = `ABT_CMD_W;
  localparam int VMID_W = `ABT_VMID_W;
  localparam int ASID_W = `ABT_ASID_W;

  // Engine states and the flush age, as in abt_shootdown and abt_ltag_map
  localparam logic [1:0] ENGINE_PROBE = 2'd2;
  localparam logic [1:0] ENGINE_DRAIN = 2'd3;
  localparam logic [2:0] AGE_FLUSHED = 3'd3;

  // A holder's tag stays out of FREE: it is not FREE now, and it is ACTIVE
  // or was held in the cycle before, so the map will not free it next.
  logic [NTAG-1:0] kept;
  assign kept = (active_reg | hold_reg) & ~ltag_free;

  // Tags that a flush in its drain steps has cleared: those retired at or
  // before its clear, whose age has kept pace with the drain count
  logic flush_drain;
  logic [NTAG-1:0] tag_old;
  logic [NTAG-1:0] flushed;

  assign flush_drain = cur_cmd[`ABT_CMD_STAGE_R] == `ABT_STAGE_ALL && engine_state == ENGINE_DRAIN;

  for (genvar t = 0; t < NTAG; t++) begin : g_tag
    wire [1:0] age = u_ltag_map.g_entry[t].age_reg;
    assign tag_old[t] = age != 2'd0;
    assign flushed[t] = flush_drain && retired_reg[t] && {1'b0, age} + {1'b0, drain_count} >= AGE_FLUSHED;
  end

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // Engine: a flush always retires, so it goes from its scope cycle to the
  // drain
  a_flush_cand_retires :
  assert property (cand_cmd[`ABT_CMD_STAGE_R] == `ABT_STAGE_ALL |-> cand_retire)
  else $error("tag life: flush-all candidate does not retire");
  a_flush_cur_retires :
  assert property (cur_cmd[`ABT_CMD_STAGE_R] == `ABT_STAGE_ALL |-> cur_retire)
  else $error("tag life: flush-all in the engine does not retire");
  a_flush_no_probe :
  assert property (cur_cmd[`ABT_CMD_STAGE_R] == `ABT_STAGE_ALL |-> engine_state != ENGINE_PROBE)
  else $error("tag life: flush-all probes");
  a_drain_count :
  assert property (engine_state == ENGINE_DRAIN |-> drain_count != 2'd3)
  else $error("tag life: drain count out of range");

  // Tag states
  a_tag_state :
  assert property ((active_reg & retired_reg) == '0)
  else $error("tag life: tag ACTIVE and RETIRED at once (%h)", active_reg & retired_reg);
  a_retired_age :
  assert property ((retired_reg & ~tag_old) == '0)
  else $error("tag life: RETIRED tag with age 0 (%h)", retired_reg & ~tag_old);
  a_swept_retired :
  assert property ((swept_reg & ~retired_reg) == '0)
  else $error("tag life: swept tag not RETIRED (%h)", swept_reg & ~retired_reg);
  a_sweep_tags_due :
  assert property (sweep_busy |-> (sweep_tags & ~(retired_reg & ~swept_reg)) == '0)
  else $error("tag life: sweep of a tag that is not RETIRED or already swept (%h)", sweep_tags);

  // Holders outside the slices: the miss register and the miss table, whose
  // mask covers its waiting misses, walks and unfinished fills
  logic [NTAG-1:0] miss_reg_tags;

  always_comb begin
    miss_reg_tags = '0;
    for (int s = 0; s < NSLICE; s++) begin
      if (miss_valid_reg[s]) miss_reg_tags[miss_ltag_reg[s*LTAG_W+:LTAG_W]] = 1'b1;
    end
  end

  a_miss_reg_kept :
  assert property ((miss_reg_tags & ~kept) == '0)
  else $error("tag life: registered miss with a tag that can be freed (%h)", miss_reg_tags & ~kept);
  a_miss_hold_kept :
  assert property ((miss_hold & ~kept) == '0)
  else $error("tag life: miss table holds a tag that can be freed (%h)", miss_hold & ~kept);

  // Core port tags
  for (genvar c = 0; c < NCORE; c++) begin : g_core_life
    wire tag0_valid = g_core[c].u_core_port.tag0_valid_reg;
    wire [LTAG_W-1:0] tag0 = g_core[c].u_core_port.tag0_reg;
    wire tag1_valid = g_core[c].u_core_port.tag1_valid_reg;
    wire [LTAG_W-1:0] tag1 = g_core[c].u_core_port.tag1_reg;

    a_port_tag_active :
    assert property ((!tag0_valid || active_reg[tag0]) && (!tag1_valid || active_reg[tag1]))
    else $error("tag life: core %0d keeps a tag that is not ACTIVE", c);
  end

  // Tag map, as the shootdown proof assumes it: an entry changes only while
  // its tag is FREE or leaves FREE, a tag that leaves FREE is ACTIVE unless
  // it is retired in that cycle, and a split flag rises only in the cycle
  // after a split report for its tag. Registered copies stand in for $past.
  logic [NTAG-1:0] free_last;
  logic [NTAG-1:0] virt_last;
  logic [NTAG*VMID_W-1:0] vmid_last;
  logic [NTAG*ASID_W-1:0] asid_last;
  logic [NTAG-1:0] split_last;
  logic [NTAG-1:0] report_last;
  logic [NTAG-1:0] entry_changed;

  always_ff @(posedge clk) begin
    free_last <= ltag_free;
    virt_last <= ent_virt;
    vmid_last <= ent_vmid;
    asid_last <= ent_asid;
    split_last <= ent_split;
    report_last <= split_valid ? NTAG'(1) << split_ltag : '0;
  end

  always_comb begin
    for (int t = 0; t < NTAG; t++) begin
      entry_changed[t] = ent_virt[t] != virt_last[t] ||
          ent_vmid[t*VMID_W+:VMID_W] != vmid_last[t*VMID_W+:VMID_W] ||
          ent_asid[t*ASID_W+:ASID_W] != asid_last[t*ASID_W+:ASID_W];
    end
  end

  a_entry_kept :
  assert property ((entry_changed & ~free_last & ~ltag_free) == '0)
  else $error("tag life: entry of a tag out of FREE changed (%h)", entry_changed & ~free_last & ~ltag_free);
  a_leave_free_active :
  assert property ((free_last & ~ltag_free & ~ltag_active & ~rt_mask) == '0)
  else $error("tag life: tag left FREE without being ACTIVE (%h)", free_last & ~ltag_free & ~ltag_active);
  a_split_reported :
  assert property ((ent_split & ~split_last & ~report_last) == '0)
  else $error("tag life: split flag rose with no report (%h)", ent_split & ~split_last & ~report_last);

  // Tags handed out in the cycle before a start, as in the shootdown proof:
  // in the scope cycle the restart marks, the retirement and the VS-cache
  // clear hold every one of them that the command covers under its entry.
  logic take;
  logic [CMD_W-1:0] take_cmd;
  logic [NTAG-1:0] fresh_reg;
  logic [CMD_W-1:0] scope_cmd_reg;
  logic [NTAG-1:0] scope_cover;

  always_comb begin
    take = 1'b0;
    take_cmd = '0;
    for (int c = 0; c < NCORE; c++) begin
      if (fn_valid[c] && fn_ready[c]) begin
        take = 1'b1;
        take_cmd = fn_cmd[c*CMD_W+:CMD_W];
      end
    end
    if (gq_valid && gq_ready) begin
      take = 1'b1;
      take_cmd = gq_cmd;
    end
    if (lr_valid && lr_ready) begin
      take = 1'b1;
      take_cmd = lr_cmd;
    end
  end

  always_ff @(posedge clk) begin
    fresh_reg <= rst_n && take ? free_last & ~ltag_free : '0;
    if (take) scope_cmd_reg <= take_cmd;
  end

  always_comb begin
    for (int t = 0; t < NTAG; t++) begin
      logic asid_ok;
      logic vmid_ok;
      asid_ok = !scope_cmd_reg[`ABT_CMD_ASID_EN] ||
          ent_asid[t*ASID_W+:ASID_W] == scope_cmd_reg[`ABT_CMD_ASID_R];
      vmid_ok = !scope_cmd_reg[`ABT_CMD_VMID_EN] ||
          ent_vmid[t*VMID_W+:VMID_W] == scope_cmd_reg[`ABT_CMD_VMID_R];
      case (scope_cmd_reg[`ABT_CMD_STAGE_R])
        `ABT_STAGE_HOST: scope_cover[t] = !ent_virt[t] && asid_ok;
        `ABT_STAGE_VS: scope_cover[t] = ent_virt[t] && vmid_ok && asid_ok;
        `ABT_STAGE_G: scope_cover[t] = ent_virt[t] && vmid_ok;
        default: scope_cover[t] = 1'b1;
      endcase
    end
  end

  a_scope_fresh :
  assert property (rs_valid |-> (fresh_reg & ~ltag_free & scope_cover &
      ~(rs_mask & rt_mask & vsc_clr_mask)) == '0)
  else $error("tag life: tag handed out before the start left out of the scope (%h)",
              fresh_reg & ~ltag_free & scope_cover & ~rs_mask);

  // Slices
  for (genvar s = 0; s < NSLICE; s++) begin : g_slice_life
    logic [NSET*NWAY-1:0] way_valid;
    logic [NWAY-1:0][NSET*LTAG_W-1:0] way_ltags;
    logic [NWAY-1:0][LTAG_W-1:0] read_ltags;

    assign way_valid = g_slice[s].u_slice.u_array.valid_reg;

    // local tag of every entry, and of the last read, from the RAM model
    for (genvar w = 0; w < NWAY; w++) begin : g_way
      always_comb begin
        for (int set = 0; set < NSET; set++) begin
          way_ltags[w][set*LTAG_W+:LTAG_W] =
              g_slice[s].u_slice.u_array.g_way[w].g_half[0].u_sram.g_model.mem_reg[set][`ABT_ENT_LTAG_R];
        end
      end
      assign read_ltags[w] = g_slice[s].u_slice.u_array.g_way[w].g_half[0].u_sram.g_model.rdata_reg[`ABT_ENT_LTAG_R];
    end

    // scrubs in the slice: read in cycle 1, cleared in cycle 2
    wire [SET_W:0] scrub_count = u_scrubber.g_slice[s].count_reg;
    wire [1:0] scrub_flight = u_scrubber.g_slice[s].flight_reg;
    wire scrub_read = g_slice[s].u_slice.s1_scrub_reg;
    wire [SET_W-1:0] scrub_read_set = g_slice[s].u_slice.s1_set_reg;
    wire [NTAG-1:0] scrub_read_mask = g_slice[s].u_slice.s1_mask_reg;
    wire scrub_clear = g_slice[s].u_slice.s2_scrub_reg;
    wire [SET_W-1:0] scrub_set = g_slice[s].u_slice.s2_set_reg;
    wire [NTAG-1:0] scrub_mask = g_slice[s].u_slice.s2_mask_reg;
    wire scrub_done = g_slice[s].u_slice.scr_done_reg;

    // Tags held by valid ways, in every set and in the sets that the
    // running sweep has passed
    logic [NTAG-1:0] held;
    logic [NTAG-1:0] held_passed;
    logic [NWAY-1:0] read_wrong;

    always_comb begin
      held = '0;
      held_passed = '0;
      for (int set = 0; set < NSET; set++) begin
        logic [NTAG-1:0] set_held;
        logic passed;
        set_held = '0;
        for (int w = 0; w < NWAY; w++) begin
          if (way_valid[set*NWAY+w]) set_held[way_ltags[w][set*LTAG_W+:LTAG_W]] = 1'b1;
        end
        passed = sweep_busy && (SET_W + 1)'(set) < scrub_count &&
            !(scrub_read && scrub_read_set == SET_W'(set)) && !(scrub_clear && scrub_set == SET_W'(set));
        held = held | set_held;
        if (passed) held_passed = held_passed | (set_held & sweep_tags);
      end
      for (int w = 0; w < NWAY; w++) begin
        read_wrong[w] = read_ltags[w] != way_ltags[w][scrub_set*LTAG_W+:LTAG_W];
      end
    end

    a_way_not_free :
    assert property ((held & ltag_free) == '0)
    else $error("tag life: slice %0d has a valid way with a FREE tag (%h)", s, held & ltag_free);
    a_sweep_passed_clear :
    assert property (held_passed == '0)
    else $error("tag life: slice %0d keeps a way of a swept tag in a set the sweep passed (%h)", s,
                held_passed);
    a_swept_unheld :
    assert property ((held & swept_reg) == '0)
    else $error("tag life: slice %0d keeps a way of a swept tag (%h)", s, held & swept_reg);
    a_flushed_unheld :
    assert property ((held & flushed) == '0)
    else $error("tag life: slice %0d keeps a way of a tag that the flush cleared (%h)", s,
                held & flushed);

    // Sweep progress
    a_scrub_flight :
    assert property (scrub_flight == {1'b0, scrub_read} + {1'b0, scrub_clear})
    else $error("tag life: slice %0d scrubs in flight differ from the scrubber's count", s);
    a_scrub_done :
    assert property (scrub_done == scrub_clear)
    else $error("tag life: slice %0d scrub done out of step with its clear", s);
    a_scrub_busy :
    assert property (scrub_read || scrub_clear |-> sweep_busy)
    else $error("tag life: slice %0d scrubs with no sweep running", s);
    a_scrub_read_step :
    assert property (scrub_read |-> scrub_read_mask == sweep_tags &&
        {1'b0, scrub_read_set} + 1'b1 == scrub_count)
    else $error("tag life: slice %0d scrub read off the sweep's mask or set", s);
    a_scrub_clear_step :
    assert property (scrub_clear |-> scrub_mask == sweep_tags &&
        {1'b0, scrub_set} + 1'b1 + {{SET_W{1'b0}}, scrub_read} == scrub_count)
    else $error("tag life: slice %0d scrub clear off the sweep's mask or set", s);
    a_scrub_read_data :
    assert property (scrub_clear |-> read_wrong == '0)
    else $error("tag life: slice %0d scrub compare read other tags than its set holds", s);

    // Superpage entries are ACTIVE
    logic [NSP-1:0] superpage_dead;

    always_comb begin
      for (int i = 0; i < NSP; i++) begin
        superpage_dead[i] = g_slice[s].u_slice.u_superpage.valid_reg[i] &&
            !active_reg[g_slice[s].u_slice.u_superpage.ltag_reg[i]];
      end
    end

    a_superpage_active :
    assert property (superpage_dead == '0)
    else $error("tag life: slice %0d superpage entry with a tag that is not ACTIVE (%h)", s,
                superpage_dead);

    // Queued fills and lookups in cycles 1 and 2
    wire [2:0] queue_count = g_slice[s].u_slice.queue_count_reg;
    wire [QUEUE_DEPTH-1:0] queue_probe = g_slice[s].u_slice.queue_probe_reg;
    logic [QUEUE_DEPTH-1:0] fill_loose;

    always_comb begin
      for (int place = 0; place < QUEUE_DEPTH; place++) begin
        logic [LTAG_W-1:0] ltag;
        ltag = g_slice[s].u_slice.queue_data_reg[place][CTX_W+:LTAG_W];
        fill_loose[place] = 3'(place) < queue_count && !queue_probe[place] && !kept[ltag];
      end
    end

    a_fill_kept :
    assert property (fill_loose == '0)
    else $error("tag life: slice %0d queued fill with a tag that can be freed (%b)", s, fill_loose);
    a_queue_count :
    assert property (queue_count <= 3'(QUEUE_DEPTH))
    else $error("tag life: slice %0d queue count %0d", s, queue_count);
    a_phase_queued :
    assert property (g_slice[s].u_slice.phase_reg != 2'd0 |-> queue_count != 3'd0)
    else $error("tag life: slice %0d queue head step with an empty queue", s);
    a_lookup_kept :
    assert property ((!g_slice[s].u_slice.s1_lookup_reg || kept[g_slice[s].u_slice.s1_ltag_reg]) &&
        (!g_slice[s].u_slice.s2_valid_reg || kept[g_slice[s].u_slice.s2_ltag_reg]))
    else $error("tag life: slice %0d lookup in flight with a tag that can be freed", s);
  end

endmodule
/* verilator lint_on UNUSEDSIGNAL */

bind abt_top abt_tag_life_sva u_tag_life_sva (
    .clk(clk),
    .rst_n(rst_n),
    .ltag_free(ltag_free),
    .ltag_active(ltag_active),
    .ent_virt(ent_virt),
    .ent_vmid(ent_vmid),
    .ent_asid(ent_asid),
    .ent_split(ent_split),
    .split_valid(split_valid),
    .split_ltag(split_ltag),
    .active_reg(u_ltag_map.active_reg),
    .retired_reg(u_ltag_map.retired_reg),
    .swept_reg(u_ltag_map.swept_reg),
    .hold_reg(u_ltag_map.hold_reg),
    .sweep_busy(u_scrubber.busy_reg),
    .sweep_tags(u_scrubber.mask_reg),
    .fn_valid(fn_valid),
    .fn_ready(fn_ready),
    .fn_cmd(fn_cmd),
    .gq_valid(gq_valid),
    .gq_ready(gq_ready),
    .gq_cmd(gq_cmd),
    .lr_valid(lr_valid),
    .lr_ready(lr_ready),
    .lr_cmd(lr_cmd),
    .rt_mask(rt_mask),
    .rs_valid(rs_valid),
    .rs_mask(rs_mask),
    .vsc_clr_mask(vsc_clr_mask),
    .engine_state(u_shootdown.state_reg),
    .drain_count(u_shootdown.drain_reg),
    .cand_cmd(u_shootdown.cand_cmd_reg),
    .cand_retire(u_shootdown.cand_retire_reg),
    .cur_cmd(u_shootdown.cur_cmd_reg),
    .cur_retire(u_shootdown.cur_retire_reg),
    .miss_hold(miss_hold),
    .miss_valid_reg(miss_valid_reg),
    .miss_ltag_reg(miss_ltag_reg)
);
