`include "abt_defs.vh"

// Nested page-table walker: sixteen walk contexts share one two-stage step
// pipeline. Each cycle the select stage picks one action (a returned PTE, a
// pending start or restart, or a new walk) and the step stage runs it against
// the walk caches, then either queues the context's next PTE read (the context
// index is the AXI ID) or hands a result to the output register, which issues
// the walk-done report together with the slice fill. The step's outcome
// reaches the context, and the output register's result fields, through a
// write-back register in the next cycle.
module abt_walker #(
    parameter GSTAGE_EN = 1
) (
    input wire clk,
    input wire rst_n,

    // walk start
    input wire ws_valid,
    output wire ws_ready,
    input wire [`ABT_CTX_W-1:0] ws_ctx,
    input wire [`ABT_VPN_W-1:0] ws_vpn,
    input wire [`ABT_LTAG_W-1:0] ws_ltag,

    // map read of the walk's context key
    output wire [`ABT_LTAG_W-1:0] mr_ltag,
    // ASID takes no part in the walk
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [ `ABT_KEY_W-1:0] mr_key,
    /* verilator lint_on UNUSEDSIGNAL */

    // walk done
    output wire wd_valid,
    output wire [`ABT_CTX_W-1:0] wd_ctx,
    output wire [`ABT_FAULT_W-1:0] wd_fault,
    output wire wd_implicit,
    output wire [`ABT_GPA_W-1:0] wd_gpa,
    output wire [`ABT_XL_W-1:0] wd_xlate,
    output wire wd_fill,

    // fill to the owning slice
    output wire [`ABT_NSLICE-1:0] fill_valid,
    input  wire [`ABT_NSLICE-1:0] fill_ready,
    output wire [ `ABT_CTX_W-1:0] fill_ctx,
    output wire [`ABT_LTAG_W-1:0] fill_ltag,
    output wire [ `ABT_VPN_W-1:0] fill_vpn,
    output wire [  `ABT_XL_W-1:0] fill_xlate,

    // split flag to the map
    output wire split_valid,
    output wire [`ABT_LTAG_W-1:0] split_ltag,

    // restart marks and tag state
    input wire rs_valid,
    input wire [`ABT_NLTAG-1:0] rs_mask,
    input wire [`ABT_NLTAG-1:0] ltag_active,

    // VS-stage walk cache
    output wire [`ABT_LTAG_W-1:0] vsc_lk_ltag,
    output wire [35:0] vsc_lk_vpn,
    input wire vsc_lk_hit,
    input wire [1:0] vsc_lk_level,
    input wire [`ABT_PPN_W-1:0] vsc_lk_ppn,
    output wire vsc_ins_valid,
    output wire [`ABT_LTAG_W-1:0] vsc_ins_ltag,
    output wire [1:0] vsc_ins_level,
    output wire [35:0] vsc_ins_vpn,
    output wire [`ABT_PPN_W-1:0] vsc_ins_ppn,

    // G-stage walk cache
    output wire [`ABT_VMID_W-1:0] gc_lk_vmid,
    output wire [`ABT_GPPN_W-1:0] gc_lk_gpn,
    input wire gc_lk_hit,
    input wire [`ABT_PPN_W-1:0] gc_lk_ppn,
    input wire [`ABT_SIZE_W-1:0] gc_lk_size,
    input wire [`ABT_GPERM_W-1:0] gc_lk_perm,
    output wire gc_ins_valid,
    output wire [`ABT_VMID_W-1:0] gc_ins_vmid,
    output wire [`ABT_GPPN_W-1:0] gc_ins_gpn,
    output wire [`ABT_SIZE_W-1:0] gc_ins_size,
    output wire [`ABT_PPN_W-1:0] gc_ins_ppn,
    output wire [`ABT_GPERM_W-1:0] gc_ins_perm,

    // PTE reads
    output wire rd_valid,
    input wire rd_ready,
    output wire [`ABT_CTX_W-1:0] rd_ctx,
    output wire [`ABT_PA_W-1:0] rd_addr,
    input wire pr_valid,
    output wire pr_ready,
    input wire [`ABT_CTX_W-1:0] pr_ctx,
    input wire [63:0] pr_data,
    input wire pr_err
);

  localparam GSTAGE_ON = (GSTAGE_EN != 0);
  localparam integer NCTX = `ABT_NCTX;
  localparam integer READ_W = `ABT_CTX_W + `ABT_PA_W;
  localparam integer READ_PTR_W = 4;

  // context states
  localparam [2:0] CTX_IDLE = 3'd0;
  localparam [2:0] CTX_PEND = 3'd1;
  localparam [2:0] CTX_STEP = 3'd2;
  localparam [2:0] CTX_MEM = 3'd3;
  localparam [2:0] CTX_DONE = 3'd4;
  localparam [2:0] CTX_OUT = 3'd5;
  localparam [2:0] CTX_BACK = 3'd6;

  function automatic [`ABT_CTX_W-1:0] encode;
    input [NCTX-1:0] onehot;
    integer k;
    begin
      encode = {`ABT_CTX_W{1'b0}};
      for (k = 0; k < NCTX; k = k + 1) begin
        if (onehot[k]) begin
          encode = encode | k[`ABT_CTX_W-1:0];
        end
      end
    end
  endfunction

  // context control
  reg [2:0] ctx_state_reg[0:NCTX-1];
  reg [2:0] ctx_state[0:NCTX-1];
  reg [NCTX-1:0] ctx_drop_reg;

  // context key and walk position
  reg [`ABT_LTAG_W-1:0] ctx_ltag_reg[0:NCTX-1];
  reg [`ABT_VPN_W-1:0] ctx_vpn_reg[0:NCTX-1];
  reg ctx_virt_reg[0:NCTX-1];
  reg [`ABT_VMID_W-1:0] ctx_vmid_reg[0:NCTX-1];
  reg ctx_smode_reg[0:NCTX-1];
  reg [`ABT_PPN_W-1:0] ctx_sppn_reg[0:NCTX-1];
  reg ctx_gmode_reg[0:NCTX-1];
  reg [`ABT_PPN_W-1:2] ctx_groot_reg[0:NCTX-1];
  reg ctx_gstage_reg[0:NCTX-1];
  reg [1:0] ctx_vs_level_reg[0:NCTX-1];
  reg [1:0] ctx_g_level_reg[0:NCTX-1];
  reg [`ABT_GPPN_W-1:0] ctx_g_gpn_reg[0:NCTX-1];
  reg ctx_g_final_reg[0:NCTX-1];
  reg [`ABT_VSPERM_W-1:0] ctx_vs_perm_reg[0:NCTX-1];
  reg [`ABT_SIZE_W-1:0] ctx_vs_size_reg[0:NCTX-1];

  // held results
  reg [`ABT_FAULT_W-1:0] ctx_fault_reg[0:NCTX-1];
  reg ctx_implicit_reg[0:NCTX-1];
  reg [`ABT_GPA_W-1:0] ctx_gpa_reg[0:NCTX-1];
  reg [`ABT_XL_W-1:0] ctx_xlate_reg[0:NCTX-1];
  reg ctx_split_reg[0:NCTX-1];

  // select stage
  reg prefer_pr_reg;
  wire [NCTX-1:0] pend_vec;
  wire [NCTX-1:0] pend_grant;
  wire [`ABT_CTX_W-1:0] pend_ctx;
  wire pend_any;
  wire take_pr;
  wire take_pend;
  wire take_ws;
  wire ws_fire;

  // step stage
  reg step_valid_reg;
  reg [`ABT_CTX_W-1:0] step_ctx_reg;
  reg step_start_reg;
  reg step_drop_reg;
  reg [63:0] step_pte_reg;
  reg step_err_reg;
  reg [`ABT_LTAG_W-1:0] step_ltag_reg;
  reg [`ABT_VPN_W-1:0] step_vpn_reg;
  reg step_virt_reg;
  reg [`ABT_VMID_W-1:0] step_vmid_reg;
  reg step_smode_reg;
  reg [`ABT_PPN_W-1:0] step_sppn_reg;
  reg step_gmode_reg;
  reg [`ABT_PPN_W-1:2] step_groot_reg;
  reg step_gstage_reg;
  reg [1:0] step_vs_level_reg;
  reg [1:0] step_g_level_reg;
  reg [`ABT_GPPN_W-1:0] step_g_gpn_reg;
  reg step_g_final_reg;
  reg [`ABT_VSPERM_W-1:0] step_vs_perm_reg;
  reg [`ABT_SIZE_W-1:0] step_vs_size_reg;
  wire select_take;
  wire [NCTX-1:0] select_onehot;
  reg select_gstage;
  reg [1:0] select_vs_level;
  reg [1:0] select_g_level;
  reg [`ABT_GPPN_W-1:0] select_g_gpn;
  reg select_g_final;
  reg [`ABT_VSPERM_W-1:0] select_vs_perm;
  reg [`ABT_SIZE_W-1:0] select_vs_size;
  reg [`ABT_LTAG_W-1:0] select_ltag;
  reg [`ABT_VPN_W-1:0] select_vpn;
  reg select_virt;
  reg [`ABT_VMID_W-1:0] select_vmid;
  reg select_smode;
  reg [`ABT_PPN_W-1:0] select_sppn;
  reg select_gmode;
  reg [`ABT_PPN_W-1:2] select_groot;
  wire step_kill;
  wire step_live;
  wire step_read;
  wire [`ABT_PA_W-1:0] step_read_addr;
  wire step_next_gstage;
  wire [1:0] step_next_vs_level;
  wire [1:0] step_next_g_level;
  wire [`ABT_GPPN_W-1:0] step_next_g_gpn;
  wire step_next_g_final;
  wire [`ABT_VSPERM_W-1:0] step_next_vs_perm;
  wire [`ABT_SIZE_W-1:0] step_next_vs_size;
  wire step_vsc_ins;
  wire [1:0] step_vsc_ins_level;
  wire [`ABT_PPN_W-1:0] step_vsc_ins_ppn;
  wire step_gc_ins;
  wire [`ABT_GPPN_W-1:0] step_gc_ins_gpn;
  wire [`ABT_SIZE_W-1:0] step_gc_ins_size;
  wire [`ABT_PPN_W-1:0] step_gc_ins_ppn;
  wire [`ABT_GPERM_W-1:0] step_gc_ins_perm;
  wire step_done;
  wire [`ABT_FAULT_W-1:0] step_fault;
  wire step_implicit;
  wire [`ABT_GPA_W-1:0] step_gpa;
  wire [`ABT_XL_W-1:0] step_xlate;
  wire step_split;

  // restart marks per context
  reg [NCTX-1:0] mark_vec;
  reg [NCTX-1:0] drop_next;

  // write-back register
  reg back_valid_reg;
  reg [`ABT_CTX_W-1:0] back_ctx_reg;
  reg back_read_reg;
  reg back_out_reg;
  wire [2:0] back_state;
  reg back_gstage_reg;
  reg [1:0] back_vs_level_reg;
  reg [1:0] back_g_level_reg;
  reg [`ABT_GPPN_W-1:0] back_g_gpn_reg;
  reg back_g_final_reg;
  reg [`ABT_VSPERM_W-1:0] back_vs_perm_reg;
  reg [`ABT_SIZE_W-1:0] back_vs_size_reg;
  reg [`ABT_FAULT_W-1:0] back_fault_reg;
  reg back_implicit_reg;
  reg [`ABT_GPA_W-1:0] back_gpa_reg;
  reg [`ABT_XL_W-1:0] back_xlate_reg;
  reg back_split_reg;
  wire [NCTX-1:0] back_select;

  // output register
  reg out_valid_reg;
  reg [`ABT_CTX_W-1:0] out_ctx_reg;
  reg [`ABT_LTAG_W-1:0] out_ltag_reg;
  reg [`ABT_NLTAG-1:0] out_ltag_select_reg;
  reg [`ABT_VPN_W-1:0] out_vpn_reg;
  reg [`ABT_FAULT_W-1:0] out_fault_reg;
  reg out_implicit_reg;
  reg [`ABT_GPA_W-1:0] out_gpa_reg;
  reg [`ABT_XL_W-1:0] out_xlate_reg;
  reg out_from_back_reg;
  wire [`ABT_FAULT_W-1:0] out_fault;
  wire out_split;
  wire out_implicit;
  wire [`ABT_GPA_W-1:0] out_gpa;
  wire [`ABT_XL_W-1:0] out_xlate;
  reg out_split_reg;
  wire out_mark;
  wire out_fill_need;
  wire out_fire;
  wire out_free;
  wire [NCTX-1:0] done_vec;
  wire [NCTX-1:0] done_ready;
  wire [NCTX-1:0] done_grant;
  wire [`ABT_CTX_W-1:0] done_ctx;
  wire done_from_back;
  wire load_done;
  wire load_step;

  // walk-cache insertions
  reg vsc_ins_valid_reg;
  reg [`ABT_LTAG_W-1:0] vsc_ins_ltag_reg;
  reg [1:0] vsc_ins_level_reg;
  reg [35:0] vsc_ins_vpn_reg;
  reg [`ABT_PPN_W-1:0] vsc_ins_ppn_reg;
  reg gc_ins_valid_reg;
  reg [`ABT_LTAG_W-1:0] gc_ins_ltag_reg;
  reg [`ABT_VMID_W-1:0] gc_ins_vmid_reg;
  reg [`ABT_GPPN_W-1:0] gc_ins_gpn_reg;
  reg [`ABT_SIZE_W-1:0] gc_ins_size_reg;
  reg [`ABT_PPN_W-1:0] gc_ins_ppn_reg;
  reg [`ABT_GPERM_W-1:0] gc_ins_perm_reg;

  // read queue and its stage
  wire read_request;
  reg read_stage_valid_reg;
  reg [READ_W-1:0] read_stage_reg;
  wire read_push;
  wire read_queue_valid;
  wire [READ_W-1:0] read_queue_data;
  // Queue ready and occupancy are only watched by the assertions, and
  // hgatp.PPN[1:0] reads as zero in Sv48x4.
  /* verilator lint_off UNUSEDSIGNAL */
  wire read_push_ready;
  wire [READ_PTR_W:0] read_count;
  wire [`ABT_PPN_W-1:0] key_groot;
  /* verilator lint_on UNUSEDSIGNAL */

  // one-hot context selects
  wire [NCTX-1:0] ws_select;
  wire [NCTX-1:0] pr_select;
  wire [NCTX-1:0] step_select;

  integer i;
  genvar g;

  // restart marks
  always @(*) begin
    for (i = 0; i < NCTX; i = i + 1) begin
      mark_vec[i] = rs_valid & rs_mask[ctx_ltag_reg[i]];
    end
  end

  // A context leaves the step stage through CTX_BACK, for one cycle, and the
  // write-back register tells where it went. The step outcome then loads two
  // flops instead of every context's state.
  assign back_state = back_read_reg ? CTX_MEM : (back_out_reg ? CTX_OUT : CTX_DONE);

  always @(*) begin
    for (i = 0; i < NCTX; i = i + 1) begin
      ctx_state[i] = (ctx_state_reg[i] == CTX_BACK) ? back_state : ctx_state_reg[i];
    end
  end

  // next drop flags
  always @(*) begin
    for (i = 0; i < NCTX; i = i + 1) begin
      drop_next[i] = ctx_drop_reg[i];
      if (ctx_state[i] == CTX_STEP) begin
        drop_next[i] = 1'b0;
      end else if (ctx_state[i] == CTX_MEM && mark_vec[i]) begin
        drop_next[i] = 1'b1;
      end
    end
  end

  // CTX_BACK never stands for CTX_PEND, so the pending vector reads the flops.
  generate
    for (g = 0; g < NCTX; g = g + 1) begin : g_state_vec
      assign pend_vec[g] = ctx_state_reg[g] == CTX_PEND;
      assign done_vec[g] = ctx_state[g] == CTX_DONE;
    end
  endgenerate

  // Select stage. A returned PTE and the pending starts take turns when both
  // wait, so neither side can be held off. A new walk goes straight into the
  // step stage only when nothing else is waiting.
  assign pend_any = |pend_vec;
  assign pr_ready = rst_n & (~pend_any | prefer_pr_reg);
  assign take_pr = pr_valid & pr_ready;
  assign take_pend = rst_n & pend_any & ~take_pr;
  assign ws_ready = rst_n;
  assign ws_fire = ws_valid & ws_ready;
  assign take_ws = ws_fire & ~take_pr & ~pend_any;
  assign mr_ltag = ws_ltag;
  assign key_groot = mr_key[`ABT_KEY_GPPN_R];
  assign ws_select = {{(NCTX - 1) {1'b0}}, 1'b1} << ws_ctx;
  assign pr_select = {{(NCTX - 1) {1'b0}}, 1'b1} << pr_ctx;
  assign step_select = {{(NCTX - 1) {1'b0}}, 1'b1} << step_ctx_reg;
  assign back_select = {{(NCTX - 1) {1'b0}}, 1'b1} << back_ctx_reg;

  abt_rr_arbiter #(
      .N(NCTX)
  ) u_pend_arbiter (
      .clk(clk),
      .rst_n(rst_n),
      .req(pend_vec),
      .advance(take_pend),
      .grant(pend_grant)
  );

  assign pend_ctx = encode(pend_grant);

  always @(posedge clk) begin
    if (!rst_n) begin
      prefer_pr_reg  <= 1'b0;
      step_valid_reg <= 1'b0;
    end else begin
      if (pr_valid && pend_any) begin
        prefer_pr_reg <= ~take_pr;
      end
      step_valid_reg <= take_pr | take_pend | take_ws;
    end
  end

  always @(posedge clk) begin
    if (take_pr) begin
      step_ctx_reg   <= pr_ctx;
      step_start_reg <= 1'b0;
      step_pte_reg   <= pr_data;
      step_err_reg   <= pr_err;
    end else if (take_pend) begin
      step_ctx_reg   <= pend_ctx;
      step_start_reg <= 1'b1;
    end else if (take_ws) begin
      step_ctx_reg   <= ws_ctx;
      step_start_reg <= 1'b1;
    end
  end

  // The select stage also copies the chosen context, so that the step stage
  // and the walk-cache keys start from flops instead of a 16-way select
  // behind step_ctx_reg. A context is never written in the cycle it is
  // selected, except by the walk start itself, whose key comes from the
  // ports. Nor is it selected in the cycle after its step, while its
  // write-back is still pending, because it then waits on memory, on the
  // output register or on a restart.
  assign select_take   = take_pr | take_pend | take_ws;
  assign select_onehot = take_pr ? pr_select : (take_pend ? pend_grant : ws_select);

  // The chosen context is read through an AND-OR over the one-hot select,
  // because the returned PTE's context arrives late in the cycle.
  always @(*) begin
    select_gstage = 1'b0;
    select_vs_level = 2'd0;
    select_g_level = 2'd0;
    select_g_gpn = {`ABT_GPPN_W{1'b0}};
    select_g_final = 1'b0;
    select_vs_perm = {`ABT_VSPERM_W{1'b0}};
    select_vs_size = {`ABT_SIZE_W{1'b0}};
    select_ltag = {`ABT_LTAG_W{1'b0}};
    select_vpn = {`ABT_VPN_W{1'b0}};
    select_virt = 1'b0;
    select_vmid = {`ABT_VMID_W{1'b0}};
    select_smode = 1'b0;
    select_sppn = {`ABT_PPN_W{1'b0}};
    select_gmode = 1'b0;
    select_groot = {(`ABT_PPN_W - 2) {1'b0}};
    for (i = 0; i < NCTX; i = i + 1) begin
      select_gstage = select_gstage | (select_onehot[i] & ctx_gstage_reg[i]);
      select_vs_level = select_vs_level | ({2{select_onehot[i]}} & ctx_vs_level_reg[i]);
      select_g_level = select_g_level | ({2{select_onehot[i]}} & ctx_g_level_reg[i]);
      select_g_gpn = select_g_gpn | ({`ABT_GPPN_W{select_onehot[i]}} & ctx_g_gpn_reg[i]);
      select_g_final = select_g_final | (select_onehot[i] & ctx_g_final_reg[i]);
      select_vs_perm = select_vs_perm | ({`ABT_VSPERM_W{select_onehot[i]}} & ctx_vs_perm_reg[i]);
      select_vs_size = select_vs_size | ({`ABT_SIZE_W{select_onehot[i]}} & ctx_vs_size_reg[i]);
      select_ltag = select_ltag | ({`ABT_LTAG_W{select_onehot[i]}} & ctx_ltag_reg[i]);
      select_vpn = select_vpn | ({`ABT_VPN_W{select_onehot[i]}} & ctx_vpn_reg[i]);
      select_virt = select_virt | (select_onehot[i] & ctx_virt_reg[i]);
      select_vmid = select_vmid | ({`ABT_VMID_W{select_onehot[i]}} & ctx_vmid_reg[i]);
      select_smode = select_smode | (select_onehot[i] & ctx_smode_reg[i]);
      select_sppn = select_sppn | ({`ABT_PPN_W{select_onehot[i]}} & ctx_sppn_reg[i]);
      select_gmode = select_gmode | (select_onehot[i] & ctx_gmode_reg[i]);
      select_groot = select_groot | ({(`ABT_PPN_W - 2) {select_onehot[i]}} & ctx_groot_reg[i]);
    end
  end

  // The drop flag of the stepping context is kept beside it, so that the
  // start decision and the G-cache key do not wait for a 16-way select.
  always @(posedge clk) begin
    if (!rst_n) begin
      step_drop_reg <= 1'b0;
    end else begin
      step_drop_reg <= |(drop_next & (select_take ? select_onehot : step_select));
    end
  end

  always @(posedge clk) begin
    if (select_take) begin
      step_gstage_reg   <= select_gstage;
      step_vs_level_reg <= select_vs_level;
      step_g_level_reg  <= select_g_level;
      step_g_gpn_reg    <= select_g_gpn;
      step_g_final_reg  <= select_g_final;
      step_vs_perm_reg  <= select_vs_perm;
      step_vs_size_reg  <= select_vs_size;
    end
    if (take_ws) begin
      step_ltag_reg  <= ws_ltag;
      step_vpn_reg   <= ws_vpn;
      step_virt_reg  <= mr_key[`ABT_KEY_VIRT];
      step_vmid_reg  <= mr_key[`ABT_KEY_VMID_R];
      step_smode_reg <= mr_key[`ABT_KEY_SMODE];
      step_sppn_reg  <= mr_key[`ABT_KEY_SPPN_R];
      step_gmode_reg <= mr_key[`ABT_KEY_GMODE];
      step_groot_reg <= key_groot[`ABT_PPN_W-1:2];
    end else if (take_pr || take_pend) begin
      step_ltag_reg  <= select_ltag;
      step_vpn_reg   <= select_vpn;
      step_virt_reg  <= select_virt;
      step_vmid_reg  <= select_vmid;
      step_smode_reg <= select_smode;
      step_sppn_reg  <= select_sppn;
      step_gmode_reg <= select_gmode;
      step_groot_reg <= select_groot;
    end
  end

  // Step stage. A mark on the context in this cycle kills the step with all
  // its side effects, and the context goes back to start from its roots.
  assign step_kill = mark_vec[step_ctx_reg];
  assign step_live = step_valid_reg & ~step_kill;

  abt_walker_step #(
      .GSTAGE_EN(GSTAGE_EN)
  ) u_step (
      .op_start(step_start_reg | step_drop_reg),
      .pte(step_pte_reg),
      .pte_err(step_err_reg),
      .vpn(step_vpn_reg),
      .virt(step_virt_reg),
      .smode(step_smode_reg),
      .sppn(step_sppn_reg),
      .gmode(step_gmode_reg),
      .groot(step_groot_reg),
      .gstage(step_gstage_reg),
      .vs_level(step_vs_level_reg),
      .g_level(step_g_level_reg),
      .g_gpn(step_g_gpn_reg),
      .g_final(step_g_final_reg),
      .vs_perm(step_vs_perm_reg),
      .vs_size(step_vs_size_reg),
      .vsc_hit(vsc_lk_hit),
      .vsc_level(vsc_lk_level),
      .vsc_ppn(vsc_lk_ppn),
      .gc_gpn(gc_lk_gpn),
      .gc_hit(gc_lk_hit),
      .gc_ppn(gc_lk_ppn),
      .gc_size(gc_lk_size),
      .gc_perm(gc_lk_perm),
      .read(step_read),
      .read_addr(step_read_addr),
      .next_gstage(step_next_gstage),
      .next_vs_level(step_next_vs_level),
      .next_g_level(step_next_g_level),
      .next_g_gpn(step_next_g_gpn),
      .next_g_final(step_next_g_final),
      .next_vs_perm(step_next_vs_perm),
      .next_vs_size(step_next_vs_size),
      .vsc_ins(step_vsc_ins),
      .vsc_ins_level(step_vsc_ins_level),
      .vsc_ins_ppn(step_vsc_ins_ppn),
      .gc_ins(step_gc_ins),
      .gc_ins_gpn(step_gc_ins_gpn),
      .gc_ins_size(step_gc_ins_size),
      .gc_ins_ppn(step_gc_ins_ppn),
      .gc_ins_perm(step_gc_ins_perm),
      .done(step_done),
      .fault(step_fault),
      .implicit(step_implicit),
      .gpa(step_gpa),
      .xlate(step_xlate),
      .split(step_split)
  );

  assign vsc_lk_ltag = step_ltag_reg;
  assign vsc_lk_vpn = step_vpn_reg[35:0];
  assign gc_lk_vmid = step_vmid_reg;

  // PTE read queue, one entry per context at most. A read enters through a
  // stage register, so that the late step outcome loads one flop instead of
  // the queue's pointers and count. The stage goes to the port directly while
  // the queue is empty, so a read still leaves in the cycle after its step.
  assign read_request = step_live & step_read;
  assign read_push = read_stage_valid_reg & (read_queue_valid | ~rd_ready);

  always @(posedge clk) begin
    if (!rst_n) begin
      read_stage_valid_reg <= 1'b0;
    end else begin
      read_stage_valid_reg <= read_request;
    end
  end

  always @(posedge clk) begin
    read_stage_reg <= {step_ctx_reg, step_read_addr};
  end

  abt_fifo #(
      .WIDTH(READ_W),
      .DEPTH(NCTX),
      .PTR_W(READ_PTR_W)
  ) u_read_queue (
      .clk(clk),
      .rst_n(rst_n),
      .s_valid(read_push),
      .s_ready(read_push_ready),
      .s_data(read_stage_reg),
      .m_valid(read_queue_valid),
      .m_ready(rd_ready),
      .m_data(read_queue_data),
      .count(read_count)
  );

  assign rd_valid = read_queue_valid | (rst_n & read_stage_valid_reg);
  assign {rd_ctx, rd_addr} = read_queue_valid ? read_queue_data : read_stage_reg;

  // Write-back register. A step's next position and result reach the
  // context one cycle later, so that the late G-cache answer loads this
  // register instead of all sixteen contexts. A context read in that cycle
  // is taken from here.
  always @(posedge clk) begin
    if (!rst_n) begin
      back_valid_reg <= 1'b0;
    end else begin
      back_valid_reg <= step_live;
    end
  end

  always @(posedge clk) begin
    back_ctx_reg <= step_ctx_reg;
    back_read_reg <= step_read;
    back_out_reg <= load_step;
    back_gstage_reg <= GSTAGE_ON & step_next_gstage;
    back_vs_level_reg <= step_next_vs_level;
    back_g_level_reg <= step_next_g_level;
    back_g_gpn_reg <= step_next_g_gpn;
    back_g_final_reg <= step_next_g_final;
    back_vs_perm_reg <= step_next_vs_perm;
    back_vs_size_reg <= step_next_vs_size;
    back_fault_reg <= step_fault;
    back_implicit_reg <= step_implicit;
    back_gpa_reg <= step_gpa;
    back_xlate_reg <= step_xlate;
    back_split_reg <= step_split;
  end

  // Output register. Held results go first, then a result straight from the
  // step stage. The report leaves only in a cycle where its fill can go too.
  // The output tag is also kept one-hot, so that the mark and active masks
  // reach out_fire through an AND-OR tree rather than a 32-way select.
  assign out_mark = rs_valid & |(rs_mask & out_ltag_select_reg);
  assign out_fill_need = out_fault == `ABT_FAULT_NONE && |(ltag_active & out_ltag_select_reg);
  assign out_fire = rst_n & out_valid_reg & ~out_mark & (~out_fill_need | fill_ready[out_vpn_reg[`ABT_SLICE_W-1:0]]);
  assign out_free = ~out_valid_reg | out_fire | out_mark;
  assign done_ready = done_vec & ~mark_vec;
  assign done_from_back = back_valid_reg & (done_ctx == back_ctx_reg);
  assign load_done = out_free & (|done_ready);
  assign load_step = out_free & ~(|done_ready) & step_live & step_done;

  abt_rr_arbiter #(
      .N(NCTX)
  ) u_done_arbiter (
      .clk(clk),
      .rst_n(rst_n),
      .req(done_ready),
      .advance(load_done),
      .grant(done_grant)
  );

  assign done_ctx = encode(done_grant);

  always @(posedge clk) begin
    if (!rst_n) begin
      out_valid_reg <= 1'b0;
    end else begin
      out_valid_reg <= (out_valid_reg & ~out_free) | load_done | load_step;
    end
  end

  always @(posedge clk) begin
    if (load_done) begin
      out_ctx_reg <= done_ctx;
      out_ltag_reg <= ctx_ltag_reg[done_ctx];
      out_ltag_select_reg <= {{(`ABT_NLTAG - 1) {1'b0}}, 1'b1} << ctx_ltag_reg[done_ctx];
      out_vpn_reg <= ctx_vpn_reg[done_ctx];
    end else if (out_free) begin
      // Loaded whenever the register is free rather than on load_step,
      // which keeps the G-cache result off these enables. The fields are
      // only read with out_valid_reg set.
      out_ctx_reg <= step_ctx_reg;
      out_ltag_reg <= step_ltag_reg;
      out_ltag_select_reg <= {{(`ABT_NLTAG - 1) {1'b0}}, 1'b1} << step_ltag_reg;
      out_vpn_reg <= step_vpn_reg;
    end
  end

  // The result of a step is not loaded from the step stage. In the next
  // cycle it is read from the write-back register, and it is copied from
  // there if the output register still holds it after that cycle. The late
  // G-cache answer then reaches only the write-back register, and the
  // select sits beside the input paths of out_fire, not behind them.
  always @(posedge clk) begin
    out_from_back_reg <= out_free & ~load_done;
  end

  always @(posedge clk) begin
    if (load_done) begin
      out_fault_reg <= done_from_back ? back_fault_reg : ctx_fault_reg[done_ctx];
      out_implicit_reg <= done_from_back ? back_implicit_reg : ctx_implicit_reg[done_ctx];
      out_gpa_reg <= done_from_back ? back_gpa_reg : ctx_gpa_reg[done_ctx];
      out_xlate_reg <= done_from_back ? back_xlate_reg : ctx_xlate_reg[done_ctx];
      out_split_reg <= done_from_back ? back_split_reg : ctx_split_reg[done_ctx];
    end else if (out_from_back_reg) begin
      out_fault_reg <= back_fault_reg;
      out_implicit_reg <= back_implicit_reg;
      out_gpa_reg <= back_gpa_reg;
      out_xlate_reg <= back_xlate_reg;
      out_split_reg <= back_split_reg;
    end
  end

  assign out_fault = out_from_back_reg ? back_fault_reg : out_fault_reg;
  assign out_split = out_from_back_reg ? back_split_reg : out_split_reg;
  assign out_implicit = out_from_back_reg ? back_implicit_reg : out_implicit_reg;
  assign out_gpa = out_from_back_reg ? back_gpa_reg : out_gpa_reg;
  assign out_xlate = out_from_back_reg ? back_xlate_reg : out_xlate_reg;

  assign wd_valid = out_fire;
  assign wd_ctx = out_ctx_reg;
  assign wd_fault = out_fault;
  assign wd_implicit = out_implicit;
  assign wd_gpa = out_gpa;
  assign wd_xlate = out_xlate;
  assign wd_fill = out_fire & out_fill_need;

  generate
    for (g = 0; g < `ABT_NSLICE; g = g + 1) begin : g_fill
      localparam [`ABT_SLICE_W-1:0] SLICE = g;
      assign fill_valid[g] = wd_fill & (out_vpn_reg[`ABT_SLICE_W-1:0] == SLICE);
    end
  endgenerate

  assign fill_ctx = out_ctx_reg;
  assign fill_ltag = out_ltag_reg;
  assign fill_vpn = out_vpn_reg;
  assign fill_xlate = out_xlate;
  assign split_valid = out_fire & out_split;
  assign split_ltag = out_ltag_reg;

  // Walk-cache insertions leave one cycle after the step. They are dropped
  // when the tag is no longer active or is marked in that cycle.
  always @(posedge clk) begin
    if (!rst_n) begin
      vsc_ins_valid_reg <= 1'b0;
      gc_ins_valid_reg  <= 1'b0;
    end else begin
      vsc_ins_valid_reg <= step_live & step_vsc_ins;
      gc_ins_valid_reg  <= GSTAGE_ON & step_live & step_gc_ins;
    end
  end

  always @(posedge clk) begin
    if (step_live & step_vsc_ins) begin
      vsc_ins_ltag_reg  <= step_ltag_reg;
      vsc_ins_level_reg <= step_vsc_ins_level;
      vsc_ins_vpn_reg   <= step_vpn_reg[35:0];
      vsc_ins_ppn_reg   <= step_vsc_ins_ppn;
    end
    if (step_live & step_gc_ins) begin
      gc_ins_ltag_reg <= step_ltag_reg;
      gc_ins_vmid_reg <= step_vmid_reg;
      gc_ins_gpn_reg  <= step_gc_ins_gpn;
      gc_ins_size_reg <= step_gc_ins_size;
      gc_ins_ppn_reg  <= step_gc_ins_ppn;
      gc_ins_perm_reg <= step_gc_ins_perm;
    end
  end

  assign vsc_ins_valid = rst_n & vsc_ins_valid_reg & ltag_active[vsc_ins_ltag_reg] &
      ~(rs_valid & rs_mask[vsc_ins_ltag_reg]);
  assign vsc_ins_ltag = vsc_ins_ltag_reg;
  assign vsc_ins_level = vsc_ins_level_reg;
  assign vsc_ins_vpn = vsc_ins_vpn_reg;
  assign vsc_ins_ppn = vsc_ins_ppn_reg;
  assign gc_ins_valid = rst_n & gc_ins_valid_reg & ltag_active[gc_ins_ltag_reg] &
      ~(rs_valid & rs_mask[gc_ins_ltag_reg]);
  assign gc_ins_vmid = gc_ins_vmid_reg;
  assign gc_ins_gpn = gc_ins_gpn_reg;
  assign gc_ins_size = gc_ins_size_reg;
  assign gc_ins_ppn = gc_ins_ppn_reg;
  assign gc_ins_perm = gc_ins_perm_reg;

  // Context states. A mark restarts a context at once wherever it waits in
  // the pipeline. With a read outstanding it only sets the drop flag, and the
  // returned PTE is then taken as a restart.
  always @(posedge clk) begin
    if (!rst_n) begin
      for (i = 0; i < NCTX; i = i + 1) begin
        ctx_state_reg[i] <= CTX_IDLE;
      end
      ctx_drop_reg <= {NCTX{1'b0}};
    end else begin
      ctx_drop_reg <= drop_next;
      for (i = 0; i < NCTX; i = i + 1) begin
        ctx_state_reg[i] <= ctx_state[i];
        case (ctx_state[i])
          CTX_IDLE: begin
            if (ws_fire && ws_select[i]) begin
              ctx_state_reg[i] <= take_ws ? CTX_STEP : CTX_PEND;
            end
          end
          CTX_PEND: begin
            if (take_pend && pend_grant[i]) begin
              ctx_state_reg[i] <= CTX_STEP;
            end
          end
          CTX_STEP: begin
            if (mark_vec[i]) begin
              ctx_state_reg[i] <= CTX_PEND;
            end else begin
              ctx_state_reg[i] <= CTX_BACK;
            end
          end
          CTX_MEM: begin
            if (take_pr && pr_select[i]) begin
              ctx_state_reg[i] <= CTX_STEP;
            end
          end
          CTX_DONE: begin
            if (mark_vec[i]) begin
              ctx_state_reg[i] <= CTX_PEND;
            end else if (load_done && done_grant[i]) begin
              ctx_state_reg[i] <= CTX_OUT;
            end
          end
          CTX_OUT: begin
            if (out_mark) begin
              ctx_state_reg[i] <= CTX_PEND;
            end else if (out_fire) begin
              ctx_state_reg[i] <= CTX_IDLE;
            end
          end
          default: begin
            ctx_state_reg[i] <= CTX_IDLE;
          end
        endcase
      end
    end
  end

  // context key, walk position and held result
  always @(posedge clk) begin
    for (i = 0; i < NCTX; i = i + 1) begin
      if (ws_fire && ws_select[i]) begin
        ctx_ltag_reg[i]  <= ws_ltag;
        ctx_vpn_reg[i]   <= ws_vpn;
        ctx_virt_reg[i]  <= mr_key[`ABT_KEY_VIRT];
        ctx_vmid_reg[i]  <= mr_key[`ABT_KEY_VMID_R];
        ctx_smode_reg[i] <= mr_key[`ABT_KEY_SMODE];
        ctx_sppn_reg[i]  <= mr_key[`ABT_KEY_SPPN_R];
        ctx_gmode_reg[i] <= mr_key[`ABT_KEY_GMODE];
        ctx_groot_reg[i] <= key_groot[`ABT_PPN_W-1:2];
      end
      if (back_valid_reg && back_select[i]) begin
        ctx_gstage_reg[i]   <= back_gstage_reg;
        ctx_vs_level_reg[i] <= back_vs_level_reg;
        ctx_g_level_reg[i]  <= back_g_level_reg;
        ctx_g_gpn_reg[i]    <= back_g_gpn_reg;
        ctx_g_final_reg[i]  <= back_g_final_reg;
        ctx_vs_perm_reg[i]  <= back_vs_perm_reg;
        ctx_vs_size_reg[i]  <= back_vs_size_reg;
        ctx_fault_reg[i]    <= back_fault_reg;
        ctx_implicit_reg[i] <= back_implicit_reg;
        ctx_gpa_reg[i]      <= back_gpa_reg;
        ctx_xlate_reg[i]    <= back_xlate_reg;
        ctx_split_reg[i]    <= back_split_reg;
      end
    end
  end

endmodule
