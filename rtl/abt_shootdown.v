`include "abt_defs.vh"

// Invalidation engine shared by local fences, global commands and remote
// link commands, one command at a time. A command either retires the local
// tags it covers or probes the slices by address, and it marks the walks
// under those tags for restart. It completes once every lookup accepted
// before it has drained.
module abt_shootdown #(
    parameter GSTAGE_EN = 1,
    parameter XLINK_EN  = 1
) (
    input wire clk,
    input wire rst_n,

    // local fences from the core ports
    input wire [`ABT_NCORE-1:0] fn_valid,
    output wire [`ABT_NCORE-1:0] fn_ready,
    input wire [`ABT_NCORE*`ABT_CMD_W-1:0] fn_cmd,
    output wire [`ABT_NCORE-1:0] fn_done,

    // global commands from the queue
    input wire gq_valid,
    output wire gq_ready,
    input wire [`ABT_CMD_W-1:0] gq_cmd,
    output wire gq_done,

    // remote commands from the link
    input wire lr_valid,
    output wire lr_ready,
    input wire [`ABT_CMD_W-1:0] lr_cmd,
    output wire lr_done,

    // global commands out on the link
    output wire ls_valid,
    input wire ls_ready,
    output wire [`ABT_CMD_W-1:0] ls_cmd,

    // local tag map
    input wire [`ABT_NLTAG-1:0] ltag_active,
    input wire [`ABT_NLTAG-1:0] ent_virt,
    input wire [`ABT_NLTAG*`ABT_VMID_W-1:0] ent_vmid,
    input wire [`ABT_NLTAG*`ABT_ASID_W-1:0] ent_asid,
    input wire [`ABT_NLTAG-1:0] ent_split,
    input wire split_valid,
    input wire [`ABT_LTAG_W-1:0] split_ltag,
    output wire rt_valid,
    output wire [`ABT_NLTAG-1:0] rt_mask,
    output wire flush_swept,

    // walks
    output wire rs_valid,
    output wire [`ABT_NLTAG-1:0] rs_mask,
    input wire [`ABT_NLTAG-1:0] prot_mask,

    // walk caches and arrays
    output wire [`ABT_NLTAG-1:0] vsc_clr_mask,
    output wire gc_clr_valid,
    output wire gc_clr_vmid_en,
    output wire [`ABT_VMID_W-1:0] gc_clr_vmid,
    output wire gc_clr_gpa_en,
    output wire [`ABT_GPPN_W-1:0] gc_clr_gpn,
    output wire flush_all,

    // probes
    output wire [`ABT_NSLICE-1:0] prb_valid,
    input wire [`ABT_NSLICE-1:0] prb_ready,
    output wire [`ABT_NLTAG-1:0] prb_mask,
    output wire [`ABT_VPN_W-1:0] prb_vpn,
    output wire [2:0] prb_pages,
    input wire [`ABT_NSLICE-1:0] prb_done,

    // L1 invalidation broadcast
    output wire l1_inv_valid,
    output wire [`ABT_NCORE-1:0] l1_inv_mask,
    output wire [`ABT_CMD_W-1:0] l1_inv_cmd,

    // status
    output wire busy
);

  localparam integer NCORE = `ABT_NCORE;
  localparam integer NTAG = `ABT_NLTAG;
  localparam integer NSLICE = `ABT_NSLICE;
  localparam integer CMD_W = `ABT_CMD_W;

  // Sources: one fence per core, then the global queue, then the link. The
  // fences and the queue share a round-robin pointer.
  localparam integer NRR = NCORE + 1;
  localparam integer NSRC = NCORE + 2;
  localparam integer SRC_GQ = NCORE;
  localparam integer SRC_LINK = NCORE + 1;

  // Engine states
  localparam [1:0] ST_IDLE = 2'd0;
  localparam [1:0] ST_SCOPE = 2'd1;
  localparam [1:0] ST_PROBE = 2'd2;
  localparam [1:0] ST_DRAIN = 2'd3;

  // Lookups accepted up to the last probe answer within three cycles.
  localparam [1:0] DRAIN_LAST = 2'd2;

  // Pages in one probe, as a count minus one
  localparam [`ABT_PAGES_W-1:0] PROBE_PAGES_MAX = `ABT_PROBE_PAGES - 1;

  // Pick stage
  reg pick_valid_reg;
  reg [NSRC-1:0] pick_src_reg;
  reg [CMD_W-1:0] pick_cmd_reg;

  // Candidate stage, with the covered tags
  reg cand_valid_reg;
  reg [NSRC-1:0] cand_src_reg;
  reg [CMD_W-1:0] cand_cmd_reg;
  reg [NTAG-1:0] cand_cover_reg;
  reg cand_retire_reg;
  reg cand_split_check_reg;

  // Command in progress
  reg [1:0] state_reg;
  reg [NSRC-1:0] cur_src_reg;
  reg [CMD_W-1:0] cur_cmd_reg;
  reg [NTAG-1:0] cur_cover_reg;
  reg cur_retire_reg;
  reg [NTAG-1:0] scope_mask_reg;
  reg [NSLICE-1:0] prb_pend_reg;
  reg [NSLICE-1:0] prb_seen_reg;
  reg [1:0] drain_reg;
  reg [NRR-1:0] rr_mask_reg;

  wire link_req;
  wire ls_ok;
  wire [NRR-1:0] rr_req;
  wire [NRR-1:0] rr_req_high;
  wire [NRR-1:0] rr_grant;
  wire [NSRC-1:0] pick_src;
  reg [CMD_W-1:0] pick_cmd;

  wire [`ABT_STAGE_W-1:0] pick_stage;
  wire pick_addr_en;
  wire pick_all;
  wire pick_vs;
  wire pick_g;
  wire pick_long;
  wire [NTAG-1:0] pick_cover;
  wire [NTAG-1:0] start_cover;
  wire [NTAG-1:0] start_scope;
  wire [NTAG-1:0] split_seen;
  wire start_split;

  wire [NSRC-1:0] src_valid;
  wire can_start;
  wire blocked;
  wire start;
  wire discard;
  wire [NRR-1:0] rr_mask_next;

  wire scope;
  wire all_probed;
  wire done;
  wire [`ABT_STAGE_W-1:0] cur_stage;
  wire [`ABT_PAGES_W-1:0] cur_pages;
  wire cur_flush;

  integer i;
  genvar t;

  // Source requests
  assign link_req = (XLINK_EN != 0) & lr_valid;
  assign ls_ok = (XLINK_EN == 0) | ls_ready;
  assign rr_req = {gq_valid, fn_valid};
  assign src_valid = {link_req, gq_valid, fn_valid};

  // Round-robin pick, the link first
  assign rr_req_high = rr_req & rr_mask_reg;
  assign rr_grant = |rr_req_high ? (rr_req_high & ~(rr_req_high - 1'b1)) :
      (rr_req & ~(rr_req - 1'b1));
  assign pick_src = link_req ? {1'b1, {NRR{1'b0}}} : {1'b0, rr_grant};

  always @(*) begin
    pick_cmd = {CMD_W{1'b0}};
    for (i = 0; i < NCORE; i = i + 1) begin
      if (pick_src[i]) begin
        pick_cmd = pick_cmd | fn_cmd[i*CMD_W+:CMD_W];
      end
    end
    if (pick_src[SRC_GQ]) begin
      pick_cmd = pick_cmd | gq_cmd;
    end
    if (pick_src[SRC_LINK]) begin
      pick_cmd = pick_cmd | lr_cmd;
    end
  end

  // Covered tags of the picked command
  assign pick_stage = pick_cmd_reg[`ABT_CMD_STAGE_R];
  assign pick_addr_en = pick_cmd_reg[`ABT_CMD_ADDR_EN];
  assign pick_all = pick_stage == `ABT_STAGE_ALL;
  assign pick_vs = pick_stage == `ABT_STAGE_VS;
  assign pick_g = pick_stage == `ABT_STAGE_G;
  assign pick_long = pick_cmd_reg[`ABT_CMD_PAGES_R] > PROBE_PAGES_MAX;

  // Covered tags: the candidate's from the entries of the cycle before the
  // start, and a second compare in the start cycle that adds every matching
  // ACTIVE tag, so a tag handed out in that cycle is not missed. The second
  // compare feeds only the registered scope, never the start decision.
  function tag_covered;
    // only the stage and context fields of the command are compared
    /* verilator lint_off UNUSEDSIGNAL */
    input [`ABT_CMD_W-1:0] cmd;
    /* verilator lint_on UNUSEDSIGNAL */
    input virt;
    input [`ABT_ASID_W-1:0] asid;
    input [`ABT_VMID_W-1:0] vmid;
    reg [`ABT_STAGE_W-1:0] stage;
    reg virt_match;
    reg asid_match;
    reg vmid_match;
    begin
      stage = cmd[`ABT_CMD_STAGE_R];
      virt_match = (stage == `ABT_STAGE_HOST) ? ~virt : virt;
      asid_match = ~cmd[`ABT_CMD_ASID_EN] | (stage == `ABT_STAGE_G) | (asid == cmd[`ABT_CMD_ASID_R]);
      vmid_match = ~cmd[`ABT_CMD_VMID_EN] | (stage == `ABT_STAGE_HOST)
          | (vmid == cmd[`ABT_CMD_VMID_R]);
      tag_covered = (stage == `ABT_STAGE_ALL) | (virt_match & asid_match & vmid_match);
    end
  endfunction

  generate
    for (t = 0; t < NTAG; t = t + 1) begin : g_cover
      assign pick_cover[t] = tag_covered(
          pick_cmd_reg,
          ent_virt[t],
          ent_asid[t*`ABT_ASID_W+:`ABT_ASID_W],
          ent_vmid[t*`ABT_VMID_W+:`ABT_VMID_W]
      );
      assign start_cover[t] = tag_covered(
          cand_cmd_reg,
          ent_virt[t],
          ent_asid[t*`ABT_ASID_W+:`ABT_ASID_W],
          ent_vmid[t*`ABT_VMID_W+:`ABT_VMID_W]
      );
    end
  endgenerate

  // Start and handshake. Every valid and ready output is gated with rst_n,
  // because a synchronous reset leaves the registers as they were during the
  // first reset cycle.
  assign can_start = (state_reg == ST_IDLE) | done;
  assign blocked = |(cand_cover_reg & prot_mask) | (cand_src_reg[SRC_GQ] & ~ls_ok);
  assign start = rst_n & can_start & cand_valid_reg & |(cand_src_reg & src_valid) & ~blocked;
  assign discard = rst_n & can_start & cand_valid_reg & ~start;

  assign fn_ready = start ? cand_src_reg[NCORE-1:0] : {NCORE{1'b0}};
  assign gq_ready = start & cand_src_reg[SRC_GQ];
  assign lr_ready = start & cand_src_reg[SRC_LINK];
  assign ls_valid = start & cand_src_reg[SRC_GQ];
  assign ls_cmd = cand_cmd_reg;

  // pointer just above the source that started or gave way
  generate
    for (t = 0; t < NRR; t = t + 1) begin : g_rr
      if (t == 0) begin : g_first
        assign rr_mask_next[t] = 1'b0;
      end else begin : g_rest
        assign rr_mask_next[t] = rr_mask_next[t-1] | cand_src_reg[t-1];
      end
    end
  endgenerate

  // Pick and candidate stages. Both restart after a start or a discard, so
  // a handshaken source is never picked from its old command.
  always @(posedge clk) begin
    if (!rst_n) begin
      pick_valid_reg <= 1'b0;
      cand_valid_reg <= 1'b0;
      rr_mask_reg <= {NRR{1'b1}};
    end else begin
      if (start || discard) begin
        pick_valid_reg <= 1'b0;
        cand_valid_reg <= 1'b0;
      end else begin
        pick_valid_reg <= |src_valid;
        cand_valid_reg <= pick_valid_reg;
      end
      if ((start || discard) && !cand_src_reg[SRC_LINK]) begin
        rr_mask_reg <= rr_mask_next;
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      pick_src_reg <= {NSRC{1'b0}};
      pick_cmd_reg <= {CMD_W{1'b0}};
      cand_src_reg <= {NSRC{1'b0}};
      cand_cmd_reg <= {CMD_W{1'b0}};
      cand_cover_reg <= {NTAG{1'b0}};
      cand_retire_reg <= 1'b0;
      cand_split_check_reg <= 1'b0;
    end else begin
      pick_src_reg <= pick_src;
      pick_cmd_reg <= pick_cmd;
      cand_src_reg <= pick_src_reg;
      cand_cmd_reg <= pick_cmd_reg;
      cand_cover_reg <= pick_cover;
      cand_retire_reg <= pick_all | pick_g | ~pick_addr_en | pick_long;
      cand_split_check_reg <= pick_vs;
    end
  end

  // Scope step
  assign scope = rst_n & (state_reg == ST_SCOPE);
  assign cur_stage = cur_cmd_reg[`ABT_CMD_STAGE_R];
  assign cur_pages = cur_cmd_reg[`ABT_CMD_PAGES_R];
  assign cur_flush = cur_stage == `ABT_STAGE_ALL;

  // rt_mask shows the covered tags for the whole scope cycle, even when
  // nothing retires, so the map holds back acks of every covered tag. The
  // masks leave from scope_mask_reg rather than a decode of state_reg,
  // because the map, the walker and the miss table use them early in the
  // same cycle. They are gated with rst_n like the valid outputs.
  assign rt_valid = scope & cur_retire_reg;
  assign rt_mask = rst_n ? scope_mask_reg : {NTAG{1'b0}};
  assign rs_valid = scope;
  assign rs_mask = rst_n ? scope_mask_reg : {NTAG{1'b0}};
  assign vsc_clr_mask = rst_n ? scope_mask_reg : {NTAG{1'b0}};
  assign flush_all = scope & cur_flush;

  // G cache, by GPA only for a single page
  assign gc_clr_valid = (GSTAGE_EN != 0) & scope & (cur_stage == `ABT_STAGE_G);
  assign gc_clr_vmid_en = gc_clr_valid & cur_cmd_reg[`ABT_CMD_VMID_EN];
  assign gc_clr_vmid = cur_cmd_reg[`ABT_CMD_VMID_R];
  assign gc_clr_gpa_en = gc_clr_valid & cur_cmd_reg[`ABT_CMD_ADDR_EN]
      & (cur_pages == {`ABT_PAGES_W{1'b0}});
  assign gc_clr_gpn = cur_cmd_reg[`ABT_CMD_VPN_R];

  // Probes
  assign prb_valid = rst_n ? prb_pend_reg : {NSLICE{1'b0}};
  assign prb_mask = cur_cover_reg;
  assign prb_vpn = cur_cmd_reg[`ABT_CMD_VPN_R];
  assign prb_pages = cur_pages[2:0];
  assign all_probed = &(prb_seen_reg | prb_done);

  // Completion
  assign done = rst_n & (state_reg == ST_DRAIN) & (drain_reg == 2'd0);

  always @(posedge clk) begin
    if (!rst_n) begin
      state_reg <= ST_IDLE;
      prb_pend_reg <= {NSLICE{1'b0}};
      prb_seen_reg <= {NSLICE{1'b0}};
      drain_reg <= 2'd0;
    end else begin
      case (state_reg)
        ST_SCOPE: begin
          if (cur_retire_reg) begin
            state_reg <= ST_DRAIN;
            drain_reg <= DRAIN_LAST;
          end else begin
            state_reg <= ST_PROBE;
            prb_pend_reg <= {NSLICE{1'b1}};
            prb_seen_reg <= {NSLICE{1'b0}};
          end
        end
        ST_PROBE: begin
          prb_pend_reg <= prb_pend_reg & ~prb_ready;
          prb_seen_reg <= prb_seen_reg | prb_done;
          if (all_probed) begin
            state_reg <= ST_DRAIN;
            drain_reg <= DRAIN_LAST;
          end
        end
        ST_DRAIN: begin
          drain_reg <= drain_reg - 2'd1;
          if (done) begin
            state_reg <= start ? ST_SCOPE : ST_IDLE;
          end
        end
        default: begin
          if (start) begin
            state_reg <= ST_SCOPE;
          end
        end
      endcase
    end
  end

  // The retire decision is taken in the start cycle and registered, which
  // keeps the walker's split report off the path to the retire mask. A split
  // reported in the start cycle counts. One reported in the scope cycle
  // cannot be for a covered tag, because the restart mark of that cycle
  // holds the walk's result back.
  assign start_scope = cand_cover_reg | (start_cover & ltag_active);

  generate
    for (t = 0; t < NTAG; t = t + 1) begin : g_split
      assign split_seen[t] = ent_split[t] | (split_valid && split_ltag == t);
    end
  endgenerate

  assign start_split = |(start_scope & split_seen);

  always @(posedge clk) begin
    if (!rst_n) begin
      cur_src_reg <= {NSRC{1'b0}};
      cur_cmd_reg <= {CMD_W{1'b0}};
      cur_cover_reg <= {NTAG{1'b0}};
      cur_retire_reg <= 1'b0;
    end else if (start) begin
      cur_src_reg <= cand_src_reg;
      cur_cmd_reg <= cand_cmd_reg;
      cur_cover_reg <= start_scope;
      cur_retire_reg <= cand_retire_reg | (cand_split_check_reg & start_split);
    end
  end

  // Scope masks. Loaded with start_scope in the start cycle, so the register
  // equals cur_cover_reg while state_reg is ST_SCOPE and is zero otherwise.
  always @(posedge clk) begin
    if (!rst_n) begin
      scope_mask_reg <= {NTAG{1'b0}};
    end else begin
      scope_mask_reg <= start ? start_scope : {NTAG{1'b0}};
    end
  end

  // Acknowledges and the L1 broadcast. A VS-stage command by address goes
  // to the L1s for its whole ASID and VMID, because the pieces of a split
  // guest superpage cannot be found there by address.
  assign fn_done = done ? cur_src_reg[NCORE-1:0] : {NCORE{1'b0}};
  assign gq_done = done & cur_src_reg[SRC_GQ];
  assign lr_done = done & cur_src_reg[SRC_LINK];
  assign flush_swept = done & cur_flush;

  assign l1_inv_valid = done & (cur_src_reg[SRC_GQ] | cur_src_reg[SRC_LINK]);
  assign l1_inv_mask = l1_inv_valid ? {NCORE{1'b1}} : {NCORE{1'b0}};

  reg [CMD_W-1:0] l1_cmd;
  always @(*) begin
    l1_cmd = cur_cmd_reg;
    if (cur_stage == `ABT_STAGE_VS && cur_cmd_reg[`ABT_CMD_ADDR_EN]) begin
      l1_cmd[`ABT_CMD_ADDR_EN] = 1'b0;
      l1_cmd[`ABT_CMD_VPN_R]   = {`ABT_VPN_W{1'b0}};
      l1_cmd[`ABT_CMD_PAGES_R] = {`ABT_PAGES_W{1'b0}};
    end
  end
  assign l1_inv_cmd = l1_cmd;

  assign busy = rst_n & (state_reg != ST_IDLE);

endmodule
