`include "abt_defs.vh"

// No-stale proof across the invalidation path: the core ports, the crossbar,
// one slice with its way and superpage arrays, the miss table, the tag map,
// the scrubber and the shootdown engine, with a walker stand-in that answers
// walks at any time. The solver picks one command (track_cmd) and the start
// at which we follow it. A walk result carries a mark bit when its data may
// have been read before that command's scope cycle and the command covers it.
// From the scope cycle on no marked result may leave a walk or the miss
// table, and from the cycle after completion no core may receive one.
module nostale_formal #(
    // request address bits that the reduced build uses: satp mode, the
    // ASID and VMID bit, the page bits of a lookup or fence and the root PPN
    parameter integer ADDR_BITS = 12,
    // 1: the real miss table starts the walks and answers the misses. 0: a
    // one-entry buffer starts a walk for a slice miss, and nothing answers.
    parameter integer MISS_TABLE = 1,
    // properties checked: walk results, miss-table answers, core responses
    parameter integer CHECK_WALKS = 1,
    parameter integer CHECK_ANSWERS = 1,
    parameter integer CHECK_RESPONSES = 1,
    // 1: reset may come at any time, 0: only in the first cycle
    parameter integer ANY_RESET = 1,
    // helper invariants: 1 the life of a tag, 2 also the marks
    parameter integer CHECK_LEMMAS = 0
) (
    input wire clk,
    input wire rst_n,

    // core requests
    input wire [`ABT_NCORE-1:0] req_valid,
    input wire [`ABT_NCORE*`ABT_OP_W-1:0] req_op,
    input wire [`ABT_NCORE*`ABT_ID_W-1:0] req_id,
    input wire [`ABT_NCORE*ADDR_BITS-1:0] req_addr_bits,
    input wire [`ABT_NCORE-1:0] req_virt,
    input wire [`ABT_NCORE*`ABT_KIND_W-1:0] req_kind,
    input wire [`ABT_NCORE-1:0] req_rs1_en,
    input wire [`ABT_NCORE-1:0] req_rs2_en,
    input wire [`ABT_NCORE*`ABT_ASID_W-1:0] req_rs2,

    // global and remote commands, and the link
    input wire gq_valid,
    input wire [`ABT_CMD_W-1:0] gq_cmd,
    input wire lr_valid,
    input wire [`ABT_CMD_W-1:0] lr_cmd,
    input wire ls_ready,

    // walker stand-in
    input wire done_go,
    input wire [`ABT_CTX_W-1:0] done_ctx,
    input wire [`ABT_FAULT_W-1:0] done_fault,
    input wire [`ABT_XL_W-1:0] done_xlate,
    input wire done_split,
    input wire start_go,
    input wire [`ABT_CTX_W-1:0] start_ctx,

    // tracked command
    input wire [`ABT_CMD_W-1:0] track_cmd,
    input wire track_pick
);

  localparam integer NCORE = `ABT_NCORE;
  localparam integer NSLICE = `ABT_NSLICE;
  localparam integer NTAG = `ABT_NLTAG;
  localparam integer NCTX = `ABT_NCTX;
  localparam integer NID = `ABT_NID;
  localparam integer CMD_W = `ABT_CMD_W;
  localparam integer XL_W = `ABT_XL_W;
  localparam integer VPN_W = `ABT_VPN_W;
  localparam integer LTAG_W = `ABT_LTAG_W;
  localparam integer CTX_W = `ABT_CTX_W;
  localparam integer ID_W = `ABT_ID_W;
  localparam integer CORE_W = `ABT_CORE_W;
  localparam integer KEY_W = `ABT_KEY_W;
  localparam integer NSRC = NCORE + 2;

  // Mark bit of a walk result: the G bit of the VS-stage permissions, which
  // a core port's own answers (Bare, faults) never set.
  localparam integer MARK_BIT = 4;

  integer i;
  integer k;
  genvar c;

  // Request addresses. The other bits are zero: they are above the reduced
  // fields, or take part only in the canonical and range checks, which the
  // mode bits reach as well.
  wire [NCORE*`ABT_VA_W-1:0] req_addr;

  generate
    for (c = 0; c < NCORE; c = c + 1) begin : g_addr
      wire [ADDR_BITS-1:0] bits = req_addr_bits[c*ADDR_BITS+:ADDR_BITS];
      assign req_addr[c*`ABT_VA_W+:`ABT_VA_W] = {
        bits[11:8], 15'd0, bits[7], 28'd0, bits[6:1], 9'd0, bits[0]
      };
    end
  endgenerate

  function marked;
    input [`ABT_XL_W-1:0] xlate;
    reg [`ABT_VSPERM_W-1:0] perm;
    begin
      perm   = xlate[`ABT_XL_VSPERM_R];
      marked = perm[MARK_BIT];
    end
  endfunction

  // Core ports
  wire [NCORE-1:0] req_ready;
  wire [NCORE-1:0] rsp_valid;
  wire [NCORE*ID_W-1:0] rsp_id;
  wire [NCORE*2-1:0] rsp_kind;
  wire [NCORE-1:0] rsp_hit;
  wire [NCORE*XL_W-1:0] rsp_xlate;

  wire [NCORE-1:0] lk_valid;
  wire [NCORE*VPN_W-1:0] lk_vpn;
  wire [NCORE*LTAG_W-1:0] lk_ltag;
  wire [NCORE*ID_W-1:0] lk_id;
  wire [NCORE-1:0] lk_grant;

  reg [NCORE-1:0] core_res_valid;
  reg [NCORE-1:0] core_res_hit;
  reg [NCORE*XL_W-1:0] core_res_xlate;

  wire [NCORE-1:0] wr_valid;
  wire [NCORE-1:0] wr_pending;
  wire [NCORE-1:0] wr_ack;
  wire [NCORE*ID_W-1:0] wr_id;
  wire [NCORE*`ABT_FAULT_W-1:0] wr_fault;
  wire [NCORE-1:0] wr_implicit;
  wire [NCORE*`ABT_GPA_W-1:0] wr_gpa;
  wire [NCORE*XL_W-1:0] wr_xlate;
  wire [NCORE*VPN_W-1:0] wr_vpn;

  wire [NCORE-1:0] fn_valid;
  wire [NCORE-1:0] fn_ready;
  wire [NCORE*CMD_W-1:0] fn_cmd;
  wire [NCORE-1:0] fn_done;

  wire [NCORE-1:0] rv_req;
  wire [NCORE*KEY_W-1:0] rv_key;
  wire [NCORE-1:0] rv_ack;
  wire [LTAG_W-1:0] rv_ltag;
  wire [NCORE*NTAG-1:0] port_hold;
  wire [NTAG-1:0] ret_mask;

  generate
    for (c = 0; c < NCORE; c = c + 1) begin : g_core
      // verilator lint_off PINCONNECTEMPTY
      abt_core_port u_core_port (
          .clk(clk),
          .rst_n(rst_n),
          .s_req_valid(req_valid[c]),
          .s_req_ready(req_ready[c]),
          .s_req_op(req_op[c*`ABT_OP_W+:`ABT_OP_W]),
          .s_req_id(req_id[c*ID_W+:ID_W]),
          .s_req_addr(req_addr[c*`ABT_VA_W+:`ABT_VA_W]),
          .s_req_virt(req_virt[c]),
          .s_req_kind(req_kind[c*`ABT_KIND_W+:`ABT_KIND_W]),
          .s_req_rs1_en(req_rs1_en[c]),
          .s_req_rs2_en(req_rs2_en[c]),
          .s_req_rs2(req_rs2[c*`ABT_ASID_W+:`ABT_ASID_W]),
          .m_rsp_valid(rsp_valid[c]),
          .m_rsp_id(rsp_id[c*ID_W+:ID_W]),
          .m_rsp_kind(rsp_kind[c*2+:2]),
          .m_rsp_hit(rsp_hit[c]),
          .m_rsp_xlate(rsp_xlate[c*XL_W+:XL_W]),
          .m_rsp_fault(),
          .m_rsp_implicit(),
          .m_rsp_gpa(),
          .m_rsp_vpn(),
          .lk_valid(lk_valid[c]),
          .lk_vpn(lk_vpn[c*VPN_W+:VPN_W]),
          .lk_ltag(lk_ltag[c*LTAG_W+:LTAG_W]),
          .lk_id(lk_id[c*ID_W+:ID_W]),
          .lk_grant(lk_grant[c]),
          .res_valid(core_res_valid[c]),
          .res_hit(core_res_hit[c]),
          .res_xlate(core_res_xlate[c*XL_W+:XL_W]),
          .wr_valid(wr_valid[c]),
          .wr_pending(wr_pending[c]),
          .wr_ack(wr_ack[c]),
          .wr_id(wr_id[c*ID_W+:ID_W]),
          .wr_fault(wr_fault[c*`ABT_FAULT_W+:`ABT_FAULT_W]),
          .wr_implicit(wr_implicit[c]),
          .wr_gpa(wr_gpa[c*`ABT_GPA_W+:`ABT_GPA_W]),
          .wr_xlate(wr_xlate[c*XL_W+:XL_W]),
          .wr_vpn(wr_vpn[c*VPN_W+:VPN_W]),
          .fn_valid(fn_valid[c]),
          .fn_ready(fn_ready[c]),
          .fn_cmd(fn_cmd[c*CMD_W+:CMD_W]),
          .fn_done(fn_done[c]),
          .rv_req(rv_req[c]),
          .rv_key(rv_key[c*KEY_W+:KEY_W]),
          .rv_ack(rv_ack[c]),
          .rv_ltag(rv_ltag),
          .ret_mask(ret_mask),
          .hold_mask(port_hold[c*NTAG+:NTAG]),
          .satp(),
          .vsatp(),
          .hgatp(),
          .ctxw_bad()
      );
      // verilator lint_on PINCONNECTEMPTY
    end
  endgenerate

  // Crossbar and slices
  wire [NSLICE-1:0] sl_lk_valid;
  wire [NSLICE*CORE_W-1:0] sl_lk_core;
  wire [NSLICE*VPN_W-1:0] sl_lk_vpn;
  wire [NSLICE*LTAG_W-1:0] sl_lk_ltag;
  wire [NSLICE*ID_W-1:0] sl_lk_id;
  wire [NSLICE-1:0] sl_mnt_grant;
  wire [NSLICE-1:0] sl_scr_grant;
  wire [NSLICE-1:0] mnt_req;

  wire [NSLICE-1:0] res_valid;
  wire [NSLICE*CORE_W-1:0] res_core;
  wire [NSLICE*ID_W-1:0] res_id;
  wire [NSLICE-1:0] res_hit;
  wire [NSLICE*VPN_W-1:0] res_vpn;
  wire [NSLICE*LTAG_W-1:0] res_ltag;
  wire [NSLICE*XL_W-1:0] res_xlate;

  wire [NSLICE-1:0] scr_req;
  wire [NSLICE*`ABT_SET_W-1:0] scr_set;
  wire [NTAG-1:0] scr_mask;
  wire scr_urgent;
  wire [NSLICE-1:0] scr_done;
  wire sweep_done;
  wire [NTAG-1:0] sweep_mask;
  wire [NTAG-1:0] sweep_need;
  wire tag_wait;

  wire [NSLICE-1:0] fill_valid;
  wire [NSLICE-1:0] fill_ready;
  wire [CTX_W-1:0] fill_ctx;
  wire [LTAG_W-1:0] fill_ltag;
  wire [VPN_W-1:0] fill_vpn;
  wire [XL_W-1:0] fill_xlate;
  wire [NSLICE-1:0] fill_done;
  wire [NSLICE*CTX_W-1:0] fill_done_ctx;

  wire [NSLICE-1:0] prb_valid;
  wire [NSLICE-1:0] prb_ready;
  wire [NTAG-1:0] prb_mask;
  wire [VPN_W-1:0] prb_vpn;
  wire [2:0] prb_pages;
  wire [NSLICE-1:0] prb_done;

  wire [NSLICE*NTAG-1:0] slice_hold;
  reg [NSLICE*NTAG-1:0] lookup_hold;
  wire [NTAG-1:0] miss_hold;
  wire [NTAG-1:0] ltag_active;
  wire [NTAG-1:0] ltag_free;
  wire [NTAG-1:0] ent_virt;
  wire [NTAG*`ABT_VMID_W-1:0] ent_vmid;
  wire [NTAG*`ABT_ASID_W-1:0] ent_asid;
  wire [NTAG-1:0] ent_split;
  wire rt_valid;
  wire [NTAG-1:0] rt_mask;
  wire [LTAG_W-1:0] mr_ltag;
  wire [KEY_W-1:0] mr_key;
  wire split_valid;
  wire [LTAG_W-1:0] split_ltag;
  wire flush_swept;
  wire flush_all;

  always @(*) begin
    core_res_valid = {NCORE{1'b0}};
    core_res_hit   = {NCORE{1'b0}};
    core_res_xlate = {NCORE * XL_W{1'b0}};
    for (i = 0; i < NCORE; i = i + 1) begin
      for (k = 0; k < NSLICE; k = k + 1) begin
        if (res_valid[k] && res_core[k*CORE_W+:CORE_W] == i[CORE_W-1:0]) begin
          core_res_valid[i] = 1'b1;
          core_res_hit[i] = core_res_hit[i] | res_hit[k];
          core_res_xlate[i*XL_W+:XL_W] = core_res_xlate[i*XL_W+:XL_W] | res_xlate[k*XL_W+:XL_W];
        end
      end
    end
  end

  abt_xbar u_xbar (
      .clk(clk),
      .rst_n(rst_n),
      .lk_valid(lk_valid),
      .lk_vpn(lk_vpn),
      .lk_ltag(lk_ltag),
      .lk_id(lk_id),
      .lk_grant(lk_grant),
      .mnt_req(mnt_req),
      .scr_req(scr_req),
      .scr_urgent(scr_urgent),
      .sl_lk_valid(sl_lk_valid),
      .sl_lk_core(sl_lk_core),
      .sl_lk_vpn(sl_lk_vpn),
      .sl_lk_ltag(sl_lk_ltag),
      .sl_lk_id(sl_lk_id),
      .sl_mnt_grant(sl_mnt_grant),
      .sl_scr_grant(sl_scr_grant)
  );

  generate
    for (c = 0; c < NSLICE; c = c + 1) begin : g_slice
      abt_slice #(
          .SLICE_ID(c)
      ) u_slice (
          .clk(clk),
          .rst_n(rst_n),
          .lk_valid(sl_lk_valid[c]),
          .lk_core(sl_lk_core[c*CORE_W+:CORE_W]),
          .lk_id(sl_lk_id[c*ID_W+:ID_W]),
          .lk_vpn(sl_lk_vpn[c*VPN_W+:VPN_W]),
          .lk_ltag(sl_lk_ltag[c*LTAG_W+:LTAG_W]),
          .mnt_req(mnt_req[c]),
          .mnt_grant(sl_mnt_grant[c]),
          .scr_grant(sl_scr_grant[c]),
          .scr_set(scr_set[c*`ABT_SET_W+:`ABT_SET_W]),
          .scr_mask(scr_mask),
          .scr_done(scr_done[c]),
          .res_valid(res_valid[c]),
          .res_core(res_core[c*CORE_W+:CORE_W]),
          .res_id(res_id[c*ID_W+:ID_W]),
          .res_hit(res_hit[c]),
          .res_vpn(res_vpn[c*VPN_W+:VPN_W]),
          .res_ltag(res_ltag[c*LTAG_W+:LTAG_W]),
          .res_xlate(res_xlate[c*XL_W+:XL_W]),
          .fill_valid(fill_valid[c]),
          .fill_ready(fill_ready[c]),
          .fill_ctx(fill_ctx),
          .fill_ltag(fill_ltag),
          .fill_vpn(fill_vpn),
          .fill_xlate(fill_xlate),
          .fill_done(fill_done[c]),
          .fill_done_ctx(fill_done_ctx[c*CTX_W+:CTX_W]),
          .prb_valid(prb_valid[c]),
          .prb_ready(prb_ready[c]),
          .prb_mask(prb_mask),
          .prb_vpn(prb_vpn),
          .prb_pages(prb_pages),
          .prb_done(prb_done[c]),
          .ret_mask(ret_mask),
          .flush_all(flush_all),
          .ltag_active(ltag_active),
          .hold_mask(slice_hold[c*NTAG+:NTAG])
      );
    end
  endgenerate

  // Slice misses registered for the miss table (cycle 3), as at the top.
  // The register holds the miss's tag for the map.
  reg [NSLICE-1:0] miss_valid_reg;
  reg [NSLICE*CORE_W-1:0] miss_core_reg;
  reg [NSLICE*ID_W-1:0] miss_id_reg;
  reg [NSLICE*VPN_W-1:0] miss_vpn_reg;
  reg [NSLICE*LTAG_W-1:0] miss_ltag_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      miss_valid_reg <= {NSLICE{1'b0}};
    end else begin
      miss_valid_reg <= res_valid & ~res_hit;
    end
  end

  always @(posedge clk) begin
    for (k = 0; k < NSLICE; k = k + 1) begin
      if (res_valid[k]) begin
        miss_core_reg[k*CORE_W+:CORE_W] <= res_core[k*CORE_W+:CORE_W];
        miss_id_reg[k*ID_W+:ID_W] <= res_id[k*ID_W+:ID_W];
        miss_vpn_reg[k*VPN_W+:VPN_W] <= res_vpn[k*VPN_W+:VPN_W];
        miss_ltag_reg[k*LTAG_W+:LTAG_W] <= res_ltag[k*LTAG_W+:LTAG_W];
      end
    end
  end

  always @(*) begin
    lookup_hold = slice_hold;
    for (k = 0; k < NSLICE; k = k + 1) begin
      for (i = 0; i < NTAG; i = i + 1) begin
        if (miss_valid_reg[k] && miss_ltag_reg[k*LTAG_W+:LTAG_W] == i[LTAG_W-1:0]) begin
          lookup_hold[k*NTAG+i] = 1'b1;
        end
      end
    end
  end

  // Walk starts and results
  wire ws_valid;
  wire ws_ready;
  wire [CTX_W-1:0] ws_ctx;
  wire [VPN_W-1:0] ws_vpn;
  wire [LTAG_W-1:0] ws_ltag;
  wire wd_valid;
  wire [CTX_W-1:0] wd_ctx;
  wire [`ABT_FAULT_W-1:0] wd_fault;
  wire [XL_W-1:0] wd_xlate;
  wire wd_fill;
  wire rs_valid;
  wire [NTAG-1:0] rs_mask;
  wire [NTAG-1:0] prot_mask;

  // Tag map and scrubber
  abt_ltag_map u_ltag_map (
      .clk(clk),
      .rst_n(rst_n),
      .rv_req(rv_req),
      .rv_key(rv_key),
      .rv_ack(rv_ack),
      .rv_ltag(rv_ltag),
      .port_hold(port_hold),
      .slice_hold(lookup_hold),
      .miss_hold(miss_hold),
      .ltag_active(ltag_active),
      .ent_virt(ent_virt),
      .ent_vmid(ent_vmid),
      .ent_asid(ent_asid),
      .ent_split(ent_split),
      .rt_valid(rt_valid),
      .rt_mask(rt_mask),
      .ret_mask(ret_mask),
      .mr_ltag(mr_ltag),
      .mr_key(mr_key),
      .split_valid(split_valid),
      .split_ltag(split_ltag),
      .sweep_need(sweep_need),
      .tag_wait(tag_wait),
      .sweep_done(sweep_done),
      .sweep_mask(sweep_mask),
      .flush_swept(flush_swept),
      .ltag_free(ltag_free)
  );

  abt_scrubber u_scrubber (
      .clk(clk),
      .rst_n(rst_n),
      .sweep_need(sweep_need),
      .tag_wait(tag_wait),
      .sweep_done(sweep_done),
      .sweep_mask(sweep_mask),
      .scr_req(scr_req),
      .scr_grant(sl_scr_grant),
      .scr_set(scr_set),
      .scr_mask(scr_mask),
      .scr_urgent(scr_urgent),
      .scr_done(scr_done)
  );

  // Shootdown engine
  wire gq_ready;
  wire gq_done;
  wire lr_ready;
  wire lr_done;

  // verilator lint_off PINCONNECTEMPTY
  abt_shootdown u_shootdown (
      .clk(clk),
      .rst_n(rst_n),
      .fn_valid(fn_valid),
      .fn_ready(fn_ready),
      .fn_cmd(fn_cmd),
      .fn_done(fn_done),
      .gq_valid(gq_valid),
      .gq_ready(gq_ready),
      .gq_cmd(gq_cmd),
      .gq_done(gq_done),
      .lr_valid(lr_valid),
      .lr_ready(lr_ready),
      .lr_cmd(lr_cmd),
      .lr_done(lr_done),
      .ls_valid(),
      .ls_ready(ls_ready),
      .ls_cmd(),
      .ltag_active(ltag_active),
      .ent_virt(ent_virt),
      .ent_vmid(ent_vmid),
      .ent_asid(ent_asid),
      .ent_split(ent_split),
      .split_valid(split_valid),
      .split_ltag(split_ltag),
      .rt_valid(rt_valid),
      .rt_mask(rt_mask),
      .flush_swept(flush_swept),
      .rs_valid(rs_valid),
      .rs_mask(rs_mask),
      .prot_mask(prot_mask),
      .vsc_clr_mask(),
      .gc_clr_valid(),
      .gc_clr_vmid_en(),
      .gc_clr_vmid(),
      .gc_clr_gpa_en(),
      .gc_clr_gpn(),
      .flush_all(flush_all),
      .prb_valid(prb_valid),
      .prb_ready(prb_ready),
      .prb_mask(prb_mask),
      .prb_vpn(prb_vpn),
      .prb_pages(prb_pages),
      .prb_done(prb_done),
      .l1_inv_valid(),
      .l1_inv_mask(),
      .l1_inv_cmd(),
      .busy()
  );
  // verilator lint_on PINCONNECTEMPTY

  // Tracked command: its start, scope cycle and completion
  wire [NCORE-1:0] fn_take = fn_valid & fn_ready;
  wire gq_take = gq_valid && gq_ready;
  wire lr_take = lr_valid && lr_ready;
  wire [NSRC-1:0] take_vec = {lr_take, gq_take, fn_take};
  wire [NSRC-1:0] done_vec = {lr_done, gq_done, fn_done};

  reg [CMD_W-1:0] take_cmd;
  always @(*) begin
    take_cmd = {CMD_W{1'b0}};
    for (i = 0; i < NCORE; i = i + 1) if (fn_take[i]) take_cmd = fn_cmd[i*CMD_W+:CMD_W];
    if (gq_take) take_cmd = gq_cmd;
    if (lr_take) take_cmd = lr_cmd;
  end

  reg tracked_reg;
  reg scoped_reg;
  reg complete_reg;
  reg scope_next_reg;
  reg [NSRC-1:0] track_src_reg;

  wire track_start = rst_n && track_pick && |take_vec && !tracked_reg && take_cmd == track_cmd;
  wire scope_now = scope_next_reg;
  wire scoped = scoped_reg || scope_now;
  wire complete_now = tracked_reg && |(done_vec & track_src_reg);

  always @(posedge clk) begin
    if (!rst_n) begin
      tracked_reg <= 1'b0;
      scoped_reg <= 1'b0;
      complete_reg <= 1'b0;
      scope_next_reg <= 1'b0;
      track_src_reg <= {NSRC{1'b0}};
    end else begin
      scope_next_reg <= track_start;
      if (track_start) begin
        tracked_reg   <= 1'b1;
        track_src_reg <= take_vec;
      end
      if (scope_now) scoped_reg <= 1'b1;
      if (complete_now) complete_reg <= 1'b1;
    end
  end

  // Scope of the tracked command. A G-stage command is taken to cover every
  // V=1 page of its VMID, because the stand-in's results have no GPA, and a
  // superpage here spans the whole page space, so it overlaps every range.
  wire [1:0] track_stage = track_cmd[`ABT_CMD_STAGE_R];

  function context_covered;
    input [KEY_W-1:0] key;
    reg asid_ok;
    reg vmid_ok;
    begin
      asid_ok = !track_cmd[`ABT_CMD_ASID_EN] || key[`ABT_KEY_ASID_R] == track_cmd[`ABT_CMD_ASID_R];
      vmid_ok = !track_cmd[`ABT_CMD_VMID_EN] || key[`ABT_KEY_VMID_R] == track_cmd[`ABT_CMD_VMID_R];
      case (track_stage)
        `ABT_STAGE_HOST: context_covered = !key[`ABT_KEY_VIRT] && asid_ok;
        `ABT_STAGE_VS: context_covered = key[`ABT_KEY_VIRT] && vmid_ok && asid_ok;
        `ABT_STAGE_G: context_covered = key[`ABT_KEY_VIRT] && vmid_ok;
        default: context_covered = 1'b1;
      endcase
    end
  endfunction

  function page_covered;
    input [VPN_W-1:0] vpn;
    reg [VPN_W-1:0] offset;
    begin
      offset = vpn - track_cmd[`ABT_CMD_VPN_R];
      page_covered = !track_cmd[`ABT_CMD_ADDR_EN] || track_stage == `ABT_STAGE_G ||
          track_stage == `ABT_STAGE_ALL ||
          {{(VPN_W - `ABT_PAGES_W) {1'b0}}, track_cmd[`ABT_CMD_PAGES_R]} >= offset;
    end
  endfunction

  // Walker stand-in. Each context holds one walk from its start until its
  // result leaves. A restart mark starts the walk over, so its data is read
  // again after the mark. Results leave at any time, never in a cycle that
  // marks the walk, and with a fill only when the slice can take it.
  reg [NCTX-1:0] walk_busy_reg;
  reg [NCTX-1:0] walk_old_reg;
  reg [NCTX-1:0] walk_context_reg;
  reg [NCTX-1:0] walk_page_reg;
  reg [LTAG_W-1:0] walk_ltag_reg[0:NCTX-1];
  reg [VPN_W-1:0] walk_vpn_reg[0:NCTX-1];

  wire [NCTX-1:0] walk_mark;
  wire done_mark = rs_valid && rs_mask[walk_ltag_reg[done_ctx]];
  wire [LTAG_W-1:0] done_ltag = walk_ltag_reg[done_ctx];
  wire [VPN_W-1:0] done_vpn = walk_vpn_reg[done_ctx];
  wire done_fill_need = done_fault == `ABT_FAULT_NONE && ltag_active[done_ltag];
  wire [`ABT_SLICE_W-1:0] done_slice = done_vpn[`ABT_SLICE_W-1:0];
  wire done_superpage = done_xlate[`ABT_XL_SIZE_R] != `ABT_SIZE_4K;
  wire done_marked = walk_old_reg[done_ctx] && walk_context_reg[done_ctx] &&
      (done_superpage || walk_page_reg[done_ctx]);

  generate
    for (c = 0; c < NCTX; c = c + 1) begin : g_walk
      assign walk_mark[c] = rs_valid && rs_mask[walk_ltag_reg[c]];
    end
  endgenerate

  // the page's own slice takes the fill, and a page with no slice never fills
  reg done_slice_ready;
  always @(*) begin
    done_slice_ready = 1'b0;
    for (k = 0; k < NSLICE; k = k + 1) begin
      if (done_slice == k[`ABT_SLICE_W-1:0]) done_slice_ready = fill_ready[k];
    end
  end

  assign ws_ready = rst_n;
  assign mr_ltag = ws_ltag;

  assign wd_valid = rst_n && done_go && walk_busy_reg[done_ctx] && !done_mark &&
      (!done_fill_need || done_slice_ready);
  assign wd_ctx = done_ctx;
  assign wd_fault = done_fault;
  assign wd_fill = wd_valid && done_fill_need;

  reg [XL_W-1:0] result;
  reg [`ABT_VSPERM_W-1:0] result_perm;
  always @(*) begin
    result = done_xlate;
    result_perm = done_xlate[`ABT_XL_VSPERM_R];
    result_perm[MARK_BIT] = done_marked;
    result[`ABT_XL_VSPERM_R] = result_perm;
  end

  assign wd_xlate = result;
  generate
    for (c = 0; c < NSLICE; c = c + 1) begin : g_fill
      assign fill_valid[c] = wd_fill && done_slice == c;
    end
  endgenerate

  assign fill_ctx = done_ctx;
  assign fill_ltag = done_ltag;
  assign fill_vpn = done_vpn;
  assign fill_xlate = result;
  assign split_valid = wd_valid && done_split;
  assign split_ltag = done_ltag;

  always @(posedge clk) begin
    if (!rst_n) begin
      walk_busy_reg <= {NCTX{1'b0}};
      walk_old_reg  <= {NCTX{1'b0}};
    end else begin
      for (k = 0; k < NCTX; k = k + 1) begin
        if (ws_valid && ws_ctx == k) begin
          walk_busy_reg[k] <= 1'b1;
          walk_old_reg[k]  <= !scoped;
        end else if (wd_valid && done_ctx == k) begin
          walk_busy_reg[k] <= 1'b0;
        end else if (walk_mark[k]) begin
          walk_old_reg[k] <= !scoped;
        end
      end
    end
  end

  always @(posedge clk) begin
    for (k = 0; k < NCTX; k = k + 1) begin
      if (ws_valid && ws_ctx == k) begin
        walk_ltag_reg[k] <= ws_ltag;
        walk_vpn_reg[k] <= ws_vpn;
        walk_context_reg[k] <= context_covered(mr_key);
        walk_page_reg[k] <= page_covered(ws_vpn);
      end
    end
  end

  // Miss table, or walks on any active tag
  reg [NCTX-1:0] fill_pending_reg;

  generate
    if (MISS_TABLE != 0) begin : g_miss_table
      // verilator lint_off PINCONNECTEMPTY
      abt_miss_table u_miss_table (
          .clk(clk),
          .rst_n(rst_n),
          .res_valid(miss_valid_reg),
          .res_hit({NSLICE{1'b0}}),
          .res_core(miss_core_reg),
          .res_id(miss_id_reg),
          .res_vpn(miss_vpn_reg),
          .res_ltag(miss_ltag_reg),
          .ws_valid(ws_valid),
          .ws_ready(ws_ready),
          .ws_ctx(ws_ctx),
          .ws_vpn(ws_vpn),
          .ws_ltag(ws_ltag),
          .wd_valid(wd_valid),
          .wd_ctx(wd_ctx),
          .wd_fault(wd_fault),
          .wd_implicit(1'b0),
          .wd_gpa({`ABT_GPA_W{1'b0}}),
          .wd_xlate(wd_xlate),
          .wd_fill(wd_fill),
          .fd_valid(fill_done),
          .fd_ctx(fill_done_ctx),
          .rs_valid(rs_valid),
          .rs_mask(rs_mask),
          .prot_mask(prot_mask),
          .wr_valid(wr_valid),
          .wr_pending(wr_pending),
          .wr_ack(wr_ack),
          .wr_id(wr_id),
          .wr_fault(wr_fault),
          .wr_implicit(wr_implicit),
          .wr_gpa(wr_gpa),
          .wr_xlate(wr_xlate),
          .wr_vpn(wr_vpn),
          .hold_mask(miss_hold),
          .ctx_busy()
      );
      // verilator lint_on PINCONNECTEMPTY
    end else begin : g_walk_source
      reg [NTAG-1:0] hold;
      reg buffer_valid_reg;
      reg [LTAG_W-1:0] buffer_ltag_reg;
      reg [VPN_W-1:0] buffer_vpn_reg;
      reg miss_now;
      reg [LTAG_W-1:0] miss_ltag;
      reg [VPN_W-1:0] miss_vpn;

      // lowest slice with a miss this cycle
      always @(*) begin
        miss_now  = 1'b0;
        miss_ltag = {LTAG_W{1'b0}};
        miss_vpn  = {VPN_W{1'b0}};
        for (k = NSLICE - 1; k >= 0; k = k - 1) begin
          if (miss_valid_reg[k]) begin
            miss_now  = 1'b1;
            miss_ltag = miss_ltag_reg[k*LTAG_W+:LTAG_W];
            miss_vpn  = miss_vpn_reg[k*VPN_W+:VPN_W];
          end
        end
      end

      // one slice miss waits for its walk and holds its tag
      always @(posedge clk) begin
        if (!rst_n) begin
          buffer_valid_reg <= 1'b0;
        end else if (ws_valid) begin
          buffer_valid_reg <= 1'b0;
        end else if (miss_now && !buffer_valid_reg) begin
          buffer_valid_reg <= 1'b1;
          buffer_ltag_reg  <= miss_ltag;
          buffer_vpn_reg   <= miss_vpn;
        end
      end

      assign ws_valid = rst_n && start_go && buffer_valid_reg;
      assign ws_ctx = start_ctx;
      assign ws_vpn = buffer_vpn_reg;
      assign ws_ltag = buffer_ltag_reg;
      assign prot_mask = {NTAG{1'b0}};
      assign wr_valid = {NCORE{1'b0}};
      assign wr_pending = {NCORE{1'b0}};
      assign wr_id = {NCORE * ID_W{1'b0}};
      assign wr_fault = {NCORE * `ABT_FAULT_W{1'b0}};
      assign wr_implicit = {NCORE{1'b0}};
      assign wr_gpa = {NCORE * `ABT_GPA_W{1'b0}};
      assign wr_xlate = {NCORE * XL_W{1'b0}};
      assign wr_vpn = {NCORE * VPN_W{1'b0}};

      // tags of walks and of their fills in flight
      always @(*) begin
        hold = {NTAG{1'b0}};
        if (buffer_valid_reg) hold[buffer_ltag_reg] = 1'b1;
        for (k = 0; k < NCTX; k = k + 1) begin
          if (walk_busy_reg[k] || fill_pending_reg[k]) hold[walk_ltag_reg[k]] = 1'b1;
        end
      end

      assign miss_hold = hold;
    end
  endgenerate

  // slices whose finished fill is of each context
  reg [NCTX*NSLICE-1:0] fill_done_hit;
  always @(*) begin
    for (k = 0; k < NCTX; k = k + 1) begin
      for (i = 0; i < NSLICE; i = i + 1) begin
        fill_done_hit[k*NSLICE+i] = fill_done_ctx[i*CTX_W+:CTX_W] == k[CTX_W-1:0];
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      fill_pending_reg <= {NCTX{1'b0}};
    end else begin
      for (k = 0; k < NCTX; k = k + 1) begin
        if (wd_fill && done_ctx == k) begin
          fill_pending_reg[k] <= 1'b1;
        end else if (|(fill_done & fill_done_hit[k*NSLICE+:NSLICE])) begin
          fill_pending_reg[k] <= 1'b0;
        end
      end
    end
  end

  // Environment
  reg past_valid = 1'b0;
  reg past_gq_wait;
  reg [CMD_W-1:0] past_gq_cmd;
  reg past_lr_wait;
  reg [CMD_W-1:0] past_lr_cmd;
  reg [CMD_W-1:0] past_track_cmd;
  reg [NCORE*NID-1:0] outstanding_reg;
  reg [NCORE-1:0] past_req_wait;

  // request fields of each core, as one vector
  localparam integer REQ_W = `ABT_OP_W + ID_W + ADDR_BITS + 1 + `ABT_KIND_W + 2 + `ABT_ASID_W;
  wire [REQ_W-1:0] req_fields[0:NCORE-1];
  reg  [REQ_W-1:0] past_req  [0:NCORE-1];

  generate
    for (c = 0; c < NCORE; c = c + 1) begin : g_fields
      assign req_fields[c] = {
        req_op[c*`ABT_OP_W+:`ABT_OP_W],
        req_id[c*ID_W+:ID_W],
        req_addr_bits[c*ADDR_BITS+:ADDR_BITS],
        req_virt[c],
        req_kind[c*`ABT_KIND_W+:`ABT_KIND_W],
        req_rs1_en[c],
        req_rs2_en[c],
        req_rs2[c*`ABT_ASID_W+:`ABT_ASID_W]
      };
    end
  endgenerate

  always @(posedge clk) begin
    past_valid <= 1'b1;
    past_gq_wait <= rst_n && gq_valid && !gq_ready;
    past_gq_cmd <= gq_cmd;
    past_lr_wait <= rst_n && lr_valid && !lr_ready;
    past_lr_cmd <= lr_cmd;
    past_track_cmd <= track_cmd;
    past_req_wait <= rst_n ? req_valid & ~req_ready : {NCORE{1'b0}};
    for (i = 0; i < NCORE; i = i + 1) past_req[i] <= req_fields[i];
  end

  // lookups outstanding per {core, id}
  always @(posedge clk) begin
    if (!rst_n) begin
      outstanding_reg <= {NCORE * NID{1'b0}};
    end else begin
      for (i = 0; i < NCORE; i = i + 1) begin
        if (req_valid[i] && req_ready[i] && req_op[i*`ABT_OP_W+:`ABT_OP_W] == `ABT_OP_LOOKUP) begin
          outstanding_reg[i*NID+req_id[i*ID_W+:ID_W]] <= 1'b1;
        end
        if (rsp_valid[i] && rsp_kind[i*2+:2] != `ABT_RSP_FENCE) begin
          outstanding_reg[i*NID+rsp_id[i*ID_W+:ID_W]] <= 1'b0;
        end
      end
    end
  end

  always @(*) begin
    if (!past_valid) assume (!rst_n);
    if (past_valid && ANY_RESET == 0) assume (rst_n);
    if (past_valid) assume (track_cmd == past_track_cmd);
    assume (done_ctx < NCTX);

    // without the miss table, a walk starts in a free context
    if (MISS_TABLE == 0 && start_go) begin
      assume (start_ctx < NCTX);
      assume (!walk_busy_reg[start_ctx] && !fill_pending_reg[start_ctx]);
    end

    // commands are held until the engine takes them
    if (past_valid && past_gq_wait) assume (gq_valid && gq_cmd == past_gq_cmd);
    if (past_valid && past_lr_wait) assume (lr_valid && lr_cmd == past_lr_cmd);

    // requests are held with stable fields until the handshake, and a core
    // reuses an ID only once its lookup has been answered
    for (i = 0; i < NCORE; i = i + 1) begin
      if (past_valid && past_req_wait[i]) assume (req_valid[i] && req_fields[i] == past_req[i]);
      if (MISS_TABLE != 0 && req_valid[i] && req_op[i*`ABT_OP_W+:`ABT_OP_W] == `ABT_OP_LOOKUP) begin
        assume (!outstanding_reg[i*NID+req_id[i*ID_W+:ID_W]]);
      end
    end
  end

  // Properties
  always @(*) begin
    if (past_valid && rst_n) begin
      // from the scope cycle on, no walk and no miss-table answer carries
      // data read before it
      if (scoped) begin
        if (CHECK_WALKS != 0) assert (!(wd_valid && marked(wd_xlate)));
        for (i = 0; i < NCORE; i = i + 1) begin
          if (CHECK_ANSWERS != 0) begin
            assert (!(wr_valid[i] && wr_ack[i] && marked(wr_xlate[i*XL_W+:XL_W])));
          end
        end
      end

      // after completion, no core receives such data
      if (complete_reg && CHECK_RESPONSES != 0) begin
        for (i = 0; i < NCORE; i = i + 1) begin
          assert (!(rsp_valid[i] && rsp_kind[i*2+:2] != `ABT_RSP_FENCE &&
                    marked(rsp_xlate[i*XL_W+:XL_W])));
        end
      end
    end
  end

  // Helper invariants. At level 1 every holder of a tag holds a tag that is
  // not FREE, and so is every valid entry, with the sweep and flush steps
  // that keep it so. Level 2 adds the marks: a marked entry or queued fill
  // is covered by the tracked command under its tag's present key, and once
  // the command has completed no marked entry has an active tag.
  localparam integer NSET = `ABT_NSET;
  localparam integer NWAY = `ABT_NWAY;
  localparam integer NSP = `ABT_NSP;
  localparam integer SET_W = `ABT_SET_W;
  localparam integer Q_LTAG = CTX_W;
  localparam integer Q_VPN = Q_LTAG + LTAG_W;
  localparam integer Q_XLATE = Q_VPN + VPN_W;
  localparam [1:0] ENGINE_PROBE = 2'd2;
  localparam [1:0] ENGINE_DRAIN = 2'd3;
  localparam [1:0] AGE_FLUSHED = 2'd3;

  wire [KEY_W-1:0] tag_key[0:NTAG-1];
  wire [NTAG-1:0] tag_active = u_ltag_map.active_reg;
  wire [NTAG-1:0] tag_retired = u_ltag_map.retired_reg;
  wire [NTAG-1:0] tag_swept = u_ltag_map.swept_reg;

  // A holder's tag stays out of FREE: it is not FREE now, and it is ACTIVE
  // or was held in the cycle before, so the map will not free it next.
  wire [NTAG-1:0] tag_kept = (tag_active | u_ltag_map.hold_reg) & ~ltag_free;

  generate
    for (c = 0; c < NTAG; c = c + 1) begin : g_tag_key
      assign tag_key[c] = u_ltag_map.g_entry[c].key_reg;
    end
  endgenerate

  function entry_marked;
    input [`ABT_ENT_W-1:0] entry;
    reg [`ABT_VSPERM_W-1:0] perm;
    begin
      perm = entry[`ABT_ENT_VSPERM_R];
      entry_marked = perm[MARK_BIT];
    end
  endfunction

  generate
    if (CHECK_LEMMAS != 0) begin : g_lemmas
      genvar slice;
      genvar set;
      genvar way;
      genvar place;
      genvar core;
      genvar tag;

      // Tags of the running sweep, and tags that the flush in its drain
      // steps has cleared: those retired at or before its clear, whose age
      // has kept pace with the drain count.
      wire sweep_busy = u_scrubber.busy_reg;
      wire [NTAG-1:0] sweep_tags = u_scrubber.mask_reg;
      wire cand_flush = u_shootdown.cand_cmd_reg[`ABT_CMD_STAGE_R] == `ABT_STAGE_ALL;
      wire cur_flush = u_shootdown.cur_cmd_reg[`ABT_CMD_STAGE_R] == `ABT_STAGE_ALL;
      wire flush_drain = cur_flush && u_shootdown.state_reg == ENGINE_DRAIN;
      wire [1:0] drain_count = u_shootdown.drain_reg;
      wire [NTAG-1:0] flushed;

      // a flush always retires, so it goes from its scope cycle to the drain
      always @(*) begin
        if (past_valid && rst_n) begin
          assert (!cand_flush || u_shootdown.cand_retire_reg);
          assert (!cur_flush || u_shootdown.cur_retire_reg);
          assert (!cur_flush || u_shootdown.state_reg != ENGINE_PROBE);
          assert (u_shootdown.state_reg != ENGINE_DRAIN || drain_count != 2'd3);
        end
      end

      for (tag = 0; tag < NTAG; tag = tag + 1) begin : g_tag
        wire [1:0] age = u_ltag_map.g_entry[tag].age_reg;

        assign flushed[tag] = flush_drain && tag_retired[tag] &&
            {1'b0, age} + {1'b0, drain_count} >= {1'b0, AGE_FLUSHED};

        always @(*) begin
          if (past_valid && rst_n) begin
            assert (!(tag_active[tag] && tag_retired[tag]));
            assert (!tag_retired[tag] || age != 2'd0);
            assert (!tag_swept[tag] || tag_retired[tag]);
            assert (!(sweep_busy && sweep_tags[tag]) || (tag_retired[tag] && !tag_swept[tag]));
          end
        end
      end

      for (slice = 0; slice < NSLICE; slice = slice + 1) begin : g_lemma_slice
        wire [NSET*NWAY-1:0] way_valid;
        wire [NSET*NWAY*LTAG_W-1:0] way_ltag;

        for (set = 0; set < NSET; set = set + 1) begin : g_set
          for (way = 0; way < NWAY; way = way + 1) begin : g_way
            wire [`ABT_ENT_W-1:0] entry =
                g_slice[slice].u_slice.u_array.g_way[way].g_half[0].u_sram.g_model.mem_reg[set];
            wire valid = g_slice[slice].u_slice.u_array.valid_reg[set*NWAY+way];
            wire [LTAG_W-1:0] ltag = entry[`ABT_ENT_LTAG_R];
            wire [VPN_W-1:0] vpn = {
              entry[`ABT_ENT_TAG_R], set[`ABT_SET_W-1:0], slice[`ABT_SLICE_W-1:0]
            };
            wire stale = valid && entry_marked(entry);
            wire covered = context_covered(tag_key[ltag]) && page_covered(vpn);

            assign way_valid[set*NWAY+way] = valid;
            assign way_ltag[(set*NWAY+way)*LTAG_W+:LTAG_W] = ltag;

            always @(*) begin
              if (past_valid && rst_n) begin
                assert (!valid || !ltag_free[ltag]);
                if (CHECK_LEMMAS > 1) begin
                  assert (!stale || covered);
                  assert (!(complete_reg && stale && tag_active[ltag]));
                end
              end
            end
          end
        end

        // Sweep progress. A set below the slice's scrub count holds no way
        // of a tag in the sweep, except the sets whose scrubs are still in
        // the slice (read in cycle 1, cleared in cycle 2).
        wire [SET_W:0] scrub_count = u_scrubber.g_slice[slice].count_reg;
        wire [1:0] scrub_flight = u_scrubber.g_slice[slice].flight_reg;
        wire scrub_read = g_slice[slice].u_slice.s1_scrub_reg;
        wire [SET_W-1:0] scrub_read_set = g_slice[slice].u_slice.s1_set_reg;
        wire [NTAG-1:0] scrub_read_mask = g_slice[slice].u_slice.s1_mask_reg;
        wire scrub_clear = g_slice[slice].u_slice.s2_scrub_reg;
        wire [SET_W-1:0] scrub_set = g_slice[slice].u_slice.s2_set_reg;
        wire [NTAG-1:0] scrub_mask = g_slice[slice].u_slice.s2_mask_reg;
        wire scrub_done = g_slice[slice].u_slice.scr_done_reg;

        always @(*) begin
          if (past_valid && rst_n) begin
            assert (scrub_flight == {1'b0, scrub_read} + {1'b0, scrub_clear});
            assert (scrub_done == scrub_clear);
            assert (sweep_busy || !(scrub_read || scrub_clear));
            assert (!scrub_read || (scrub_read_mask == sweep_tags &&
                                    {1'b0, scrub_read_set} + 1'b1 == scrub_count));
            assert (!scrub_clear || (scrub_mask == sweep_tags && {1'b0, scrub_set} + 1'b1 +
                                     {{SET_W{1'b0}}, scrub_read} == scrub_count));
          end
        end

        for (way = 0; way < NWAY; way = way + 1) begin : g_scrub_read
          wire [`ABT_ENT_W-1:0] read =
              g_slice[slice].u_slice.u_array.g_way[way].g_half[0].u_sram.g_model.rdata_reg;
          wire [LTAG_W-1:0] read_ltag = read[`ABT_ENT_LTAG_R];
          wire [LTAG_W-1:0] set_ltag = way_ltag[(scrub_set*NWAY+way)*LTAG_W+:LTAG_W];

          always @(*) begin
            if (past_valid && rst_n) begin
              assert (!scrub_clear || read_ltag == set_ltag);
            end
          end
        end

        for (set = 0; set < NSET; set = set + 1) begin : g_set_tag
          for (tag = 0; tag < NTAG; tag = tag + 1) begin : g_tag
            reg held;
            integer w;

            always @(*) begin
              held = 1'b0;
              for (w = 0; w < NWAY; w = w + 1) begin
                if (way_valid[set*NWAY+w] && way_ltag[(set*NWAY+w)*LTAG_W+:LTAG_W] == tag) begin
                  held = 1'b1;
                end
              end
            end

            wire scrubbed = sweep_busy && sweep_tags[tag] && set < scrub_count &&
                !(scrub_read && scrub_read_set == set) && !(scrub_clear && scrub_set == set);

            always @(*) begin
              if (past_valid && rst_n) begin
                assert (!(held && scrubbed));
                assert (!(held && tag_swept[tag]));
                assert (!(held && flushed[tag]));
              end
            end
          end
        end

        for (way = 0; way < NSP; way = way + 1) begin : g_superpage
          wire valid = g_slice[slice].u_slice.u_superpage.valid_reg[way];
          wire [LTAG_W-1:0] ltag = g_slice[slice].u_slice.u_superpage.ltag_reg[way];
          wire [XL_W-1:0] xlate = g_slice[slice].u_slice.u_superpage.xlate_reg[way];

          always @(*) begin
            if (past_valid && rst_n) begin
              assert (!valid || tag_active[ltag]);
              if (CHECK_LEMMAS > 1) begin
                assert (!(valid && marked(xlate)) || context_covered(tag_key[ltag]));
                assert (!(complete_reg && valid && marked(xlate) && tag_active[ltag]));
              end
            end
          end
        end

        for (place = 0; place < 4; place = place + 1) begin : g_queue
          wire [`ABT_XL_W+Q_XLATE-1:0] data = g_slice[slice].u_slice.queue_data_reg[place];
          wire fill = place < g_slice[slice].u_slice.queue_count_reg &&
              !g_slice[slice].u_slice.queue_probe_reg[place];
          wire [LTAG_W-1:0] ltag = data[Q_LTAG+:LTAG_W];
          wire [VPN_W-1:0] vpn = data[Q_VPN+:VPN_W];
          wire [XL_W-1:0] xlate = data[Q_XLATE+:XL_W];
          wire superpage = xlate[`ABT_XL_SIZE_R] != `ABT_SIZE_4K;
          wire stale = fill && marked(xlate);
          wire covered = context_covered(tag_key[ltag]) && (superpage || page_covered(vpn));

          always @(*) begin
            if (past_valid && rst_n) begin
              assert (!fill || tag_kept[ltag]);
              if (CHECK_LEMMAS > 1) begin
                assert (!stale || covered);
              end
            end
          end
        end

        // the head steps run only on a queued operation
        always @(*) begin
          if (past_valid && rst_n) begin
            assert (g_slice[slice].u_slice.queue_count_reg <= 3'd4);
            assert (g_slice[slice].u_slice.phase_reg == 2'd0 ||
                    g_slice[slice].u_slice.queue_count_reg != 3'd0);
          end
        end

        always @(*) begin
          if (past_valid && rst_n) begin
            assert (!g_slice[slice].u_slice.s1_lookup_reg ||
                    tag_kept[g_slice[slice].u_slice.s1_ltag_reg]);
            assert (!g_slice[slice].u_slice.s2_valid_reg ||
                    tag_kept[g_slice[slice].u_slice.s2_ltag_reg]);
          end
        end
      end

      for (core = 0; core < NCORE; core = core + 1) begin : g_core_tag
        always @(*) begin
          if (past_valid && rst_n) begin
            assert (!g_core[core].u_core_port.tag0_valid_reg ||
                    tag_active[g_core[core].u_core_port.tag0_reg]);
            assert (!g_core[core].u_core_port.tag1_valid_reg ||
                    tag_active[g_core[core].u_core_port.tag1_reg]);
          end
        end
      end

      always @(*) begin
        if (past_valid && rst_n) begin
          for (k = 0; k < NCTX; k = k + 1) begin
            assert (!(walk_busy_reg[k] || fill_pending_reg[k]) || tag_kept[walk_ltag_reg[k]]);
          end
        end
      end

      for (slice = 0; slice < NSLICE; slice = slice + 1) begin : g_miss_tag
        always @(*) begin
          if (past_valid && rst_n) begin
            assert (!miss_valid_reg[slice] || tag_kept[miss_ltag_reg[slice*LTAG_W+:LTAG_W]]);
          end
        end
      end

      if (MISS_TABLE == 0) begin : g_buffer_tag
        always @(*) begin
          if (past_valid && rst_n) begin
            assert (!g_walk_source.buffer_valid_reg || tag_kept[g_walk_source.buffer_ltag_reg]);
          end
        end
      end
    end
  endgenerate

  // Reachability: each source completes, a marked translation reaches a
  // core through a hit and through a walk answer, a scope restarts a walk
  // whose data was old, and a lookup hits in the slice after completion.
  always @(*) begin
    if (past_valid && rst_n) begin
      cover (complete_now && track_src_reg[0]);
      cover (complete_now && track_src_reg[NCORE]);
      cover (complete_now && track_src_reg[NCORE+1]);
      cover (!scoped && rsp_valid[0] && rsp_hit[0] && marked(rsp_xlate[0+:XL_W]));
      cover (!scoped && rsp_valid[0] && !rsp_hit[0] && marked(rsp_xlate[0+:XL_W]));
      cover (scope_now && |(walk_busy_reg & walk_old_reg & walk_context_reg & walk_mark));
      cover (complete_reg && core_res_valid[0] && core_res_hit[0]);
    end
  end

  // With two cores and two slices: a fence of core 1 completes and restarts
  // a walk with old data, a marked hit reaches core 1 from slice 1, both
  // slices answer different cores in one cycle, a fill lands in slice 1
  // inside the scope of a fence of core 0, and core 0 hits in slice 1 after
  // a fence of core 1 completed.
  generate
    if (NCORE > 1 && NSLICE > 1) begin : g_cover_pair
      wire [CORE_W-1:0] res_core0 = res_core[0+:CORE_W];
      wire [CORE_W-1:0] res_core1 = res_core[CORE_W+:CORE_W];
      wire walk_restart = |(walk_busy_reg & walk_old_reg & walk_context_reg & walk_mark);
      wire res_marked1 = marked(res_xlate[XL_W+:XL_W]);

      always @(*) begin
        if (past_valid && rst_n) begin
          cover (complete_now && track_src_reg[1]);
          cover (scope_now && track_src_reg[1] && walk_restart);
          cover (!scoped && res_valid[1] && res_hit[1] && res_core1 == 1 && res_marked1);
          cover (res_valid[0] && res_valid[1] && res_core0 != res_core1);
          cover (scoped && !complete_reg && track_src_reg[0] && fill_valid[1] && fill_ready[1]);
          cover (complete_reg && track_src_reg[1] && res_valid[1] && res_hit[1] && res_core1 == 0);
        end
      end
    end
  endgenerate

endmodule
