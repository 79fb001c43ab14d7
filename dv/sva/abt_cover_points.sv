`include "abt_defs.vh"

// Cover points of the verification plan, bound to abt_top
/* verilator lint_off UNUSEDSIGNAL */
module abt_cover_points #(
    parameter GSTAGE_EN = 1,
    parameter XLINK_EN  = 1
) (
    input wire clk,
    input wire rst_n,

    // slices
    input wire [`ABT_NSLICE-1:0] slice_lookup,
    input wire [`ABT_NSLICE*`ABT_NWAY-1:0] slice_key_match,
    input wire [`ABT_NSLICE-1:0] slice_sp_hit,
    input wire [`ABT_NSLICE*`ABT_SIZE_W-1:0] slice_sp_size,
    input wire [`ABT_NSLICE-1:0] slice_scrub,
    input wire [`ABT_NSLICE-1:0] slice_fill_write,
    input wire [`ABT_NSLICE-1:0] slice_write_keep,
    input wire [`ABT_NSLICE*`ABT_SET_W-1:0] slice_scrub_set,
    input wire [`ABT_NSLICE*`ABT_SET_W-1:0] slice_fill_set,
    input wire [`ABT_NSLICE-1:0] slice_fill_read,
    input wire [`ABT_NSLICE-1:0] slice_probe_read,
    input wire [`ABT_NSLICE-1:0] slice_superpage_fill,
    input wire [`ABT_NSLICE*3-1:0] slice_queue_count,

    // core ports
    input wire [`ABT_NCORE-1:0] core_lookup_take,
    input wire [`ABT_NCORE-1:0] core_local_take,
    input wire [`ABT_NCORE-1:0] core_satp_sv48,
    input wire [`ABT_NCORE-1:0] core_vsatp_sv48,
    input wire [`ABT_NCORE-1:0] core_hgatp_sv48,
    input wire [`ABT_NCORE-1:0] core_canonical,
    input wire [`ABT_NCORE-1:0] core_fits_pa,
    input wire [`ABT_NCORE-1:0] core_fits_gpa,
    input wire [`ABT_NCORE-1:0] s_core_req_virt,

    // top-level nets
    input wire scr_urgent,
    input wire [`ABT_NSLICE-1:0] sl_scr_grant,
    input wire m_axi_rvalid,
    input wire m_axi_rready,
    input wire [1:0] m_axi_rresp
);

  localparam integer NCORE = `ABT_NCORE;
  localparam integer NSLICE = `ABT_NSLICE;
  localparam integer NWAY = `ABT_NWAY;
  localparam integer NID = `ABT_NID;
  localparam integer NCTX = `ABT_NCTX;
  localparam integer SIZE_W = `ABT_SIZE_W;
  localparam integer SET_W = `ABT_SET_W;

  // Miss table state encodings, as in abt_miss_table
  localparam [2:0] ENTRY_WAIT = 3'd2;
  localparam [1:0] CTX_WALK = 2'd2;
  localparam [1:0] CTX_ANSWER = 2'd3;
  localparam [2:0] MAX_OWNED = `ABT_MAX_WALKS_PER_CORE;

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  genvar s;
  genvar c;
  genvar e;
  genvar k;

  // Hits in every slice and way. The points are written out, because points
  // inside a generate loop share one counter unless coverage is kept per
  // instance, which makes the build several times slower.
  `define ABT_COVER_WAY_HITS(s) \
  c_way_hit_``s``_0 : cover property (slice_lookup[s] && slice_key_match[s*NWAY+0]); \
  c_way_hit_``s``_1 : cover property (slice_lookup[s] && slice_key_match[s*NWAY+1]); \
  c_way_hit_``s``_2 : cover property (slice_lookup[s] && slice_key_match[s*NWAY+2]); \
  c_way_hit_``s``_3 : cover property (slice_lookup[s] && slice_key_match[s*NWAY+3]); \
  c_way_hit_``s``_4 : cover property (slice_lookup[s] && slice_key_match[s*NWAY+4]); \
  c_way_hit_``s``_5 : cover property (slice_lookup[s] && slice_key_match[s*NWAY+5]); \
  c_way_hit_``s``_6 : cover property (slice_lookup[s] && slice_key_match[s*NWAY+6]); \
  c_way_hit_``s``_7 : cover property (slice_lookup[s] && slice_key_match[s*NWAY+7]);

  `ABT_COVER_WAY_HITS(0)
  `ABT_COVER_WAY_HITS(1)
  `ABT_COVER_WAY_HITS(2)
  `ABT_COVER_WAY_HITS(3)
  `ABT_COVER_WAY_HITS(4)
  `ABT_COVER_WAY_HITS(5)
  `ABT_COVER_WAY_HITS(6)
  `ABT_COVER_WAY_HITS(7)
  `undef ABT_COVER_WAY_HITS

  // Superpage hits by size
  reg [4:0] superpage_size_hit;
  integer i;

  always @(*) begin
    superpage_size_hit = 5'd0;
    for (i = 0; i < NSLICE; i = i + 1) begin
      if (slice_lookup[i] && slice_sp_hit[i] && !(|slice_key_match[i*NWAY+:NWAY])) begin
        superpage_size_hit[slice_sp_size[i*SIZE_W+:SIZE_W]] = 1'b1;
      end
    end
  end

  c_superpage_hit_64k :
  cover property (superpage_size_hit[`ABT_SIZE_64K]);
  c_superpage_hit_2m :
  cover property (superpage_size_hit[`ABT_SIZE_2M]);
  c_superpage_hit_1g :
  cover property (superpage_size_hit[`ABT_SIZE_1G]);
  c_superpage_hit_512g :
  cover property (superpage_size_hit[`ABT_SIZE_512G]);

  // Scrub clear in the cycle a fill writes the set it read
  wire [NSLICE-1:0] scrub_keeps_fill;

  generate
    for (s = 0; s < NSLICE; s = s + 1) begin : g_scrub
      assign scrub_keeps_fill[s] = slice_scrub[s] && slice_fill_write[s] && slice_write_keep[s] &&
          slice_scrub_set[s*SET_W+:SET_W] == slice_fill_set[s*SET_W+:SET_W];
    end
  endgenerate

  c_scrub_skips_fill :
  cover property (|scrub_keeps_fill);

  // Probe of a set read right after a 4 KiB fill of that set, when the probe
  // was already queued in the slot between the fill's read and write and a
  // lookup or a scrub took that slot. The slot's operation reaches cycle 2 in
  // the fill's write cycle, and the queue count is taken two cycles earlier.
  reg [NSLICE*3-1:0] queue_count_q1;
  reg [NSLICE*3-1:0] queue_count_q2;
  reg [NSLICE-1:0] after_fill_lookup_reg;
  reg [NSLICE-1:0] after_fill_scrub_reg;
  reg [NSLICE*SET_W-1:0] after_fill_set_reg;
  wire [NSLICE-1:0] probe_after_lookup;
  wire [NSLICE-1:0] probe_after_scrub;
  integer q;

  always @(posedge clk) begin
    if (!rst_n) begin
      queue_count_q1 <= {NSLICE * 3{1'b0}};
      queue_count_q2 <= {NSLICE * 3{1'b0}};
      after_fill_lookup_reg <= {NSLICE{1'b0}};
      after_fill_scrub_reg <= {NSLICE{1'b0}};
      after_fill_set_reg <= {NSLICE * SET_W{1'b0}};
    end else begin
      queue_count_q1 <= slice_queue_count;
      queue_count_q2 <= queue_count_q1;
      for (q = 0; q < NSLICE; q = q + 1) begin
        if (slice_fill_write[q]) begin
          after_fill_lookup_reg[q] <= slice_lookup[q] && queue_count_q2[q*3+:3] > 3'd1;
          after_fill_scrub_reg[q] <= slice_scrub[q] && queue_count_q2[q*3+:3] > 3'd1;
          after_fill_set_reg[q*SET_W+:SET_W] <= slice_fill_set[q*SET_W+:SET_W];
        end else if (slice_fill_read[q] || slice_probe_read[q] || slice_superpage_fill[q]) begin
          after_fill_lookup_reg[q] <= 1'b0;
          after_fill_scrub_reg[q]  <= 1'b0;
        end
      end
    end
  end

  generate
    for (s = 0; s < NSLICE; s = s + 1) begin : g_probe_after
      wire same_set = slice_fill_set[s*SET_W+:SET_W] == after_fill_set_reg[s*SET_W+:SET_W];
      assign probe_after_lookup[s] = slice_probe_read[s] && after_fill_lookup_reg[s] && same_set;
      assign probe_after_scrub[s]  = slice_probe_read[s] && after_fill_scrub_reg[s] && same_set;
    end
  endgenerate

  c_probe_behind_fill_lookup :
  cover property (|probe_after_lookup);
  c_probe_behind_fill_scrub :
  cover property (|probe_after_scrub);

  // Urgent sweep and tag eviction
  c_urgent_sweep :
  cover property (scr_urgent && |sl_scr_grant);
  c_tag_eviction :
  cover property (|u_ltag_map.evicting);

  // Miss merges
  wire compare_hit = u_miss_table.candidate_valid_reg && |u_miss_table.ctx_hit;
  wire [1:0] hit_state = u_miss_table.ctx_state_reg[u_miss_table.hit_ctx];
  wire same_owner = u_miss_table.ctx_owner_reg[u_miss_table.hit_ctx] == u_miss_table.candidate_core;

  c_merge_same_core :
  cover property (compare_hit && hit_state == CTX_WALK && same_owner);
  c_merge_other_core :
  cover property (compare_hit && hit_state == CTX_WALK && !same_owner);
  c_merge_answering :
  cover property (compare_hit && hit_state == CTX_ANSWER);

  // Walk cap. A core counts as capped while it has a waiting miss and has
  // been at six walks since that miss started waiting.
  wire [NCORE-1:0] at_cap;
  wire [NCORE-1:0] has_wait;
  wire [NCORE*NID-1:0] entry_wait;
  reg [NCORE-1:0] capped_reg;

  generate
    for (e = 0; e < NCORE * NID; e = e + 1) begin : g_entry
      assign entry_wait[e] = u_miss_table.entry_state_reg[e] == ENTRY_WAIT;
    end
    for (c = 0; c < NCORE; c = c + 1) begin : g_cap
      assign at_cap[c]   = u_miss_table.owned_reg[c] == MAX_OWNED;
      assign has_wait[c] = |entry_wait[c*NID+:NID];
    end
  endgenerate

  always @(posedge clk) begin
    if (!rst_n) begin
      capped_reg <= {NCORE{1'b0}};
    end else begin
      capped_reg <= has_wait & (capped_reg | at_cap);
    end
  end

  c_core_at_cap :
  cover property (|at_cap);
  c_capped_core_granted :
  cover property (u_miss_table.alloc_wait && capped_reg[u_miss_table.oldest_core]);

  // Restarts
  wire [NCTX-1:0] restart_walking;
  wire [NCTX-1:0] restart_answering;

  generate
    for (k = 0; k < NCTX; k = k + 1) begin : g_context
      assign restart_walking[k] = u_miss_table.marked[k] &&
          u_miss_table.ctx_state_reg[k] == CTX_WALK;
      assign restart_answering[k] = u_miss_table.marked[k] &&
          u_miss_table.ctx_state_reg[k] == CTX_ANSWER &&
          (u_miss_table.ctx_attached[k] || u_miss_table.ctx_hit[k]);
    end
  endgenerate

  c_restart_walking :
  cover property (|restart_walking);
  c_restart_answering :
  cover property (|restart_answering);
  c_restart_leaf_return :
  cover property (u_walker.step_valid_reg && u_walker.step_kill && !u_walker.u_step.op_start &&
                  u_walker.u_step.done);
  c_protected_holdoff :
  cover property (u_shootdown.can_start && u_shootdown.cand_valid_reg &&
                  |(u_shootdown.cand_src_reg & u_shootdown.src_valid) &&
                  |(u_shootdown.cand_cover_reg & u_shootdown.prot_mask));

  // Shootdown actions, seen in the scope cycle
  wire scope = u_shootdown.scope;
  wire [`ABT_STAGE_W-1:0] stage = u_shootdown.cur_stage;
  wire by_addr = u_shootdown.cur_cmd_reg[`ABT_CMD_ADDR_EN];
  wire [`ABT_PAGES_W-1:0] pages = u_shootdown.cur_pages;
  wire stage1 = stage == `ABT_STAGE_HOST || stage == `ABT_STAGE_VS;
  wire short_range = by_addr && pages < `ABT_PROBE_PAGES;
  wire split_held = |(u_shootdown.cur_cover_reg & u_shootdown.ent_split);
  wire split_arriving = u_shootdown.split_valid &&
      u_shootdown.cur_cover_reg[u_shootdown.split_ltag];

  c_retire_all :
  cover property (scope && stage == `ABT_STAGE_ALL);
  c_retire_context :
  cover property (scope && stage1 && !by_addr);
  c_retire_gstage :
  cover property (scope && stage == `ABT_STAGE_G);
  c_retire_long_range :
  cover property (scope && stage1 && by_addr && !short_range);
  c_retire_split :
  cover property (scope && stage == `ABT_STAGE_VS && short_range && split_held);
  c_retire_split_in_scope :
  cover property (scope && stage == `ABT_STAGE_VS && short_range && !split_held && split_arriving);
  c_probe_one_page :
  cover property (scope && !u_shootdown.cur_retire_reg && pages == 16'd0);
  c_probe_eight_pages :
  cover property (scope && !u_shootdown.cur_retire_reg && pages == `ABT_PROBE_PAGES - 1);

  // Walk faults
  wire step_result = u_walker.step_live && u_walker.u_step.done;
  wire [`ABT_FAULT_W-1:0] step_fault = u_walker.u_step.fault;
  wire step_virt = u_walker.u_step.virt;
  wire step_gstage = u_walker.u_step.gstage;

  c_fault_page_single :
  cover property (step_result && step_fault == `ABT_FAULT_PAGE && !step_virt);
  c_fault_page_vs :
  cover property (step_result && step_fault == `ABT_FAULT_PAGE && step_virt);
  c_fault_guest_final :
  cover property (step_result && step_fault == `ABT_FAULT_GUEST && !u_walker.u_step.implicit);
  c_fault_guest_implicit :
  cover property (step_result && step_fault == `ABT_FAULT_GUEST && u_walker.u_step.implicit);
  c_fault_access_single :
  cover property (step_result && step_fault == `ABT_FAULT_ACCESS && !step_virt);
  c_fault_access_vs :
  cover property (step_result && step_fault == `ABT_FAULT_ACCESS && step_virt && !step_gstage);
  c_fault_access_gstage :
  cover property (step_result && step_fault == `ABT_FAULT_ACCESS && step_gstage);

  // PTE checks, decoded here from the returned PTE
  wire [63:0] pte = u_walker.u_step.pte;
  wire [1:0] level = u_walker.u_step.pte_level;
  wire pte_step = u_walker.step_live && !u_walker.u_step.op_start && !u_walker.u_step.pte_err;
  wire vs_step = pte_step && !step_gstage;
  wire g_step = pte_step && step_gstage;
  wire leaf = pte[`ABT_PTE_R] || pte[`ABT_PTE_X];
  wire [26:0] ppn_low = pte[36:10];
  wire check_invalid = !pte[`ABT_PTE_V];
  wire check_write_only = pte[`ABT_PTE_V] && pte[`ABT_PTE_W] && !pte[`ABT_PTE_R];
  wire check_reserved = |pte[`ABT_PTE_RSVD_R];
  wire check_pbmt = |pte[`ABT_PTE_PBMT_R];
  wire check_pointer_a = pte[`ABT_PTE_V] && !leaf && pte[`ABT_PTE_A];
  wire check_pointer_d = pte[`ABT_PTE_V] && !leaf && pte[`ABT_PTE_D];
  wire check_pointer_u = pte[`ABT_PTE_V] && !leaf && pte[`ABT_PTE_U];
  wire check_pointer_n = pte[`ABT_PTE_V] && !leaf && pte[`ABT_PTE_N];
  wire check_pointer_level0 = pte[`ABT_PTE_V] && !leaf && level == 2'd0;
  wire check_napot_level = pte[`ABT_PTE_V] && leaf && pte[`ABT_PTE_N] && level != 2'd0;
  wire check_napot_ppn = pte[`ABT_PTE_V] && leaf && pte[`ABT_PTE_N] && level == 2'd0 &&
      ppn_low[3:0] != 4'b1000;
  wire check_align_2m = pte[`ABT_PTE_V] && leaf && level == 2'd1 && ppn_low[8:0] != 9'd0;
  wire check_align_1g = pte[`ABT_PTE_V] && leaf && level == 2'd2 && ppn_low[17:0] != 18'd0;
  wire check_align_512g = pte[`ABT_PTE_V] && leaf && level == 2'd3 && ppn_low[26:0] != 27'd0;
  wire g_implicit = !u_walker.u_step.g_final;

  c_check_vs_invalid :
  cover property (vs_step && check_invalid);
  c_check_vs_write_only :
  cover property (vs_step && check_write_only);
  c_check_vs_reserved :
  cover property (vs_step && check_reserved);
  c_check_vs_pbmt :
  cover property (vs_step && check_pbmt);
  c_check_vs_pointer_a :
  cover property (vs_step && check_pointer_a);
  c_check_vs_pointer_d :
  cover property (vs_step && check_pointer_d);
  c_check_vs_pointer_u :
  cover property (vs_step && check_pointer_u);
  c_check_vs_pointer_n :
  cover property (vs_step && check_pointer_n);
  c_check_vs_pointer_level0 :
  cover property (vs_step && check_pointer_level0);
  c_check_vs_napot_level :
  cover property (vs_step && check_napot_level);
  c_check_vs_napot_ppn :
  cover property (vs_step && check_napot_ppn);
  c_check_vs_align_2m :
  cover property (vs_step && check_align_2m);
  c_check_vs_align_1g :
  cover property (vs_step && check_align_1g);
  c_check_vs_align_512g :
  cover property (vs_step && check_align_512g);

  c_check_g_invalid :
  cover property (g_step && check_invalid);
  c_check_g_write_only :
  cover property (g_step && check_write_only);
  c_check_g_reserved :
  cover property (g_step && check_reserved);
  c_check_g_pbmt :
  cover property (g_step && check_pbmt);
  c_check_g_pointer_a :
  cover property (g_step && check_pointer_a);
  c_check_g_pointer_d :
  cover property (g_step && check_pointer_d);
  c_check_g_pointer_u :
  cover property (g_step && check_pointer_u);
  c_check_g_pointer_n :
  cover property (g_step && check_pointer_n);
  c_check_g_pointer_level0 :
  cover property (g_step && check_pointer_level0);
  c_check_g_napot_level :
  cover property (g_step && check_napot_level);
  c_check_g_napot_ppn :
  cover property (g_step && check_napot_ppn);
  c_check_g_align_2m :
  cover property (g_step && check_align_2m);
  c_check_g_align_1g :
  cover property (g_step && check_align_1g);
  c_check_g_align_512g :
  cover property (g_step && check_align_512g);
  c_check_g_no_user :
  cover property (g_step && pte[`ABT_PTE_V] && leaf && !pte[`ABT_PTE_U]);
  c_check_g_implicit_no_read :
  cover property (g_step && pte[`ABT_PTE_V] && leaf && g_implicit && !pte[`ABT_PTE_R]);
  c_check_g_implicit_no_accessed :
  cover property (g_step && pte[`ABT_PTE_V] && leaf && g_implicit && !pte[`ABT_PTE_A]);

  // GPA bits above 49, for a VS-stage table address and for the final GPA
  wire gpa_wide = u_walker.step_live && u_walker.u_step.gpa_too_wide;

  c_check_gpa_wide_table :
  cover property (gpa_wide && u_walker.u_step.table_walk);
  c_check_gpa_wide_final :
  cover property (gpa_wide && u_walker.u_step.final_walk);

  // Rows of the modes table, at the accept of a lookup
  wire [NCORE-1:0] accept = core_lookup_take | core_local_take;
  wire [NCORE-1:0] v0 = accept & ~s_core_req_virt;
  wire [NCORE-1:0] v1 = accept & s_core_req_virt;
  wire [NCORE-1:0] vs_bare = v1 & ~core_vsatp_sv48;
  wire [NCORE-1:0] vs_sv48 = v1 & core_vsatp_sv48;

  c_mode_v0_bare :
  cover property (|(v0 & ~core_satp_sv48 & core_fits_pa));
  c_mode_v0_bare_access :
  cover property (|(v0 & ~core_satp_sv48 & ~core_fits_pa));
  c_mode_v0_sv48 :
  cover property (|(v0 & core_satp_sv48 & core_canonical));
  c_mode_v0_sv48_page :
  cover property (|(v0 & core_satp_sv48 & ~core_canonical));

  generate
    if (GSTAGE_EN != 0) begin : g_gstage
      c_mode_v1_bare_bare :
      cover property (|(vs_bare & ~core_hgatp_sv48 & core_fits_pa));
      c_mode_v1_bare_bare_access :
      cover property (|(vs_bare & ~core_hgatp_sv48 & ~core_fits_pa));
      c_mode_v1_bare_sv48x4 :
      cover property (|(vs_bare & core_hgatp_sv48 & core_fits_gpa));
      c_mode_v1_bare_sv48x4_guest :
      cover property (|(vs_bare & core_hgatp_sv48 & ~core_fits_gpa));
      c_mode_v1_sv48_bare :
      cover property (|(vs_sv48 & ~core_hgatp_sv48 & core_canonical));
      c_mode_v1_sv48_bare_page :
      cover property (|(vs_sv48 & ~core_hgatp_sv48 & ~core_canonical));
      c_mode_v1_sv48_sv48x4 :
      cover property (|(vs_sv48 & core_hgatp_sv48 & core_canonical));
      c_mode_v1_sv48_sv48x4_page :
      cover property (|(vs_sv48 & core_hgatp_sv48 & ~core_canonical));
    end else begin : g_no_gstage
      c_mode_v1_access :
      cover property (|v1);
    end
  endgenerate

  // Read responses
  wire r_beat = m_axi_rvalid && m_axi_rready;

  c_rresp_okay :
  cover property (r_beat && m_axi_rresp == `ABT_AXI_RESP_OKAY);
  c_rresp_exokay :
  cover property (r_beat && m_axi_rresp == `ABT_AXI_RESP_EXOKAY);
  c_rresp_slverr :
  cover property (r_beat && m_axi_rresp == `ABT_AXI_RESP_SLVERR);
  c_rresp_decerr :
  cover property (r_beat && m_axi_rresp == `ABT_AXI_RESP_DECERR);

  // Global queue and register accesses
  wire read_go = u_cmd_regs.read_go;
  wire write_go = u_cmd_regs.write_go;
  wire write_clear = u_cmd_regs.write_irq_status || u_cmd_regs.write_ctxw_status;

  c_global_queue_full :
  cover property (u_cmd_regs.overflow);
  c_reg_read :
  cover property (read_go && u_cmd_regs.read_ok);
  c_reg_read_slverr :
  cover property (read_go && !u_cmd_regs.read_ok);
  c_reg_write :
  cover property (write_go && u_cmd_regs.write_ok && !write_clear);
  c_reg_write_w1c :
  cover property (write_go && write_clear);
  c_reg_write_slverr :
  cover property (write_go && !u_cmd_regs.write_ok);

  // Link. Inbound, the engine takes one remote command at a time and
  // acknowledges it before it takes the next address flit, so four
  // outstanding commands are only seen from the remote side.
  generate
    if (XLINK_EN != 0) begin : g_link
      localparam [1:0] PHASE_RUN = 2'd2;

      c_link_four_outbound :
      cover property (u_xlink.g_link.out_count_reg == `ABT_LINK_MAX_OUT);
      c_link_sync_half_command :
      cover property (u_xlink.g_link.rx_sync && u_xlink.g_link.rx_half_reg);
      c_link_resend :
      cover property (u_xlink.g_link.send_sack && u_xlink.g_link.sent_count_reg != 3'd0);
      c_link_ack_dropped :
      cover property (u_xlink.s_xlink_ack_valid && u_xlink.g_link.phase_reg != PHASE_RUN);
    end
  endgenerate

endmodule
/* verilator lint_on UNUSEDSIGNAL */

// Per-slice and per-core signals come through the port list, because dotted
// names into the generate loops of abt_top do not resolve from inside the
// bound module in Verilator.
`define ABT_COVER_SLICES(name) {g_slice[7].u_slice.name, g_slice[6].u_slice.name, \
    g_slice[5].u_slice.name, g_slice[4].u_slice.name, g_slice[3].u_slice.name, \
    g_slice[2].u_slice.name, g_slice[1].u_slice.name, g_slice[0].u_slice.name}
`define ABT_COVER_CORES(name) {g_core[7].u_core_port.name, g_core[6].u_core_port.name, \
    g_core[5].u_core_port.name, g_core[4].u_core_port.name, g_core[3].u_core_port.name, \
    g_core[2].u_core_port.name, g_core[1].u_core_port.name, g_core[0].u_core_port.name}

bind abt_top abt_cover_points #(
    .GSTAGE_EN(GSTAGE_EN),
    .XLINK_EN (XLINK_EN)
) u_cover_points (
    .clk(clk),
    .rst_n(rst_n),
    .slice_lookup(`ABT_COVER_SLICES(s2_valid_reg)),
    .slice_key_match(`ABT_COVER_SLICES(key_match)),
    .slice_sp_hit(`ABT_COVER_SLICES(s2_sp_hit_reg)),
    .slice_sp_size(`ABT_COVER_SLICES(s2_sp_xlate_reg[46:44])),
    .slice_scrub(`ABT_COVER_SLICES(s2_scrub_reg)),
    .slice_fill_write(`ABT_COVER_SLICES(fill_write)),
    .slice_write_keep(`ABT_COVER_SLICES(ram_write_keep)),
    .slice_scrub_set(`ABT_COVER_SLICES(s2_set_reg)),
    .slice_fill_set(`ABT_COVER_SLICES(maint_set)),
    .slice_fill_read(`ABT_COVER_SLICES(fill_read)),
    .slice_probe_read(`ABT_COVER_SLICES(probe_read)),
    .slice_superpage_fill(`ABT_COVER_SLICES(superpage_fill)),
    .slice_queue_count(`ABT_COVER_SLICES(queue_count_reg)),
    .core_lookup_take(`ABT_COVER_CORES(lookup_take)),
    .core_local_take(`ABT_COVER_CORES(local_take)),
    .core_satp_sv48(`ABT_COVER_CORES(satp_sv48)),
    .core_vsatp_sv48(`ABT_COVER_CORES(vsatp_sv48)),
    .core_hgatp_sv48(`ABT_COVER_CORES(hgatp_sv48)),
    .core_canonical(`ABT_COVER_CORES(va_canonical)),
    .core_fits_pa(`ABT_COVER_CORES(va_fits_pa)),
    .core_fits_gpa(`ABT_COVER_CORES(va_fits_gpa)),
    .s_core_req_virt(s_core_req_virt),
    .scr_urgent(scr_urgent),
    .sl_scr_grant(sl_scr_grant),
    .m_axi_rvalid(m_axi_rvalid),
    .m_axi_rready(m_axi_rready),
    .m_axi_rresp(m_axi_rresp)
);

`undef ABT_COVER_SLICES
`undef ABT_COVER_CORES
