// Walker handshake and invariant checks, bound into abt_walker
`include "abt_defs.vh"

module abt_walker_sva #(
    parameter GSTAGE_EN = 1
) (
    input logic clk,
    input logic rst_n,
    input logic ws_valid,
    input logic ws_ready,
    input logic [`ABT_CTX_W-1:0] ws_ctx,
    input logic wd_valid,
    input logic [`ABT_CTX_W-1:0] wd_ctx,
    input logic [`ABT_FAULT_W-1:0] wd_fault,
    input logic wd_fill,
    input logic [`ABT_NSLICE-1:0] fill_valid,
    input logic [`ABT_NSLICE-1:0] fill_ready,
    input logic [`ABT_CTX_W-1:0] fill_ctx,
    input logic [`ABT_LTAG_W-1:0] fill_ltag,
    input logic [`ABT_VPN_W-1:0] fill_vpn,
    input logic split_valid,
    input logic rs_valid,
    input logic [`ABT_NLTAG-1:0] rs_mask,
    input logic [`ABT_NLTAG-1:0] ltag_active,
    input logic vsc_ins_valid,
    input logic [`ABT_LTAG_W-1:0] vsc_ins_ltag,
    input logic gc_ins_valid,
    input logic [`ABT_LTAG_W-1:0] gc_ins_ltag_reg,
    input logic rd_valid,
    input logic rd_ready,
    input logic [`ABT_CTX_W-1:0] rd_ctx,
    input logic [`ABT_PA_W-1:0] rd_addr,
    input logic pr_valid,
    input logic pr_ready,
    input logic [`ABT_CTX_W-1:0] pr_ctx,
    input logic step_valid_reg,
    input logic step_kill,
    input logic step_read,
    input logic step_done,
    input logic read_push,
    input logic read_push_ready,
    input logic [`ABT_NCTX-1:0] pend_vec,
    input logic [`ABT_NCTX-1:0] ctx_drop_reg,
    input logic select_take,
    input logic [`ABT_NCTX-1:0] select_onehot,
    input logic back_valid_reg,
    input logic [`ABT_NCTX-1:0] back_select
);

  localparam int NCTX = `ABT_NCTX;
  localparam int PEND_LIMIT = 3 * NCTX;

  // walks and reads in flight
  logic [NCTX-1:0] walking;
  logic [NCTX-1:0] reading;
  int pend_age[NCTX];
  int pr_wait;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      walking <= '0;
      reading <= '0;
      pr_wait <= 0;
      for (int c = 0; c < NCTX; c++) pend_age[c] <= 0;
    end else begin
      logic [NCTX-1:0] walking_next;
      logic [NCTX-1:0] reading_next;
      walking_next = walking;
      reading_next = reading;
      if (wd_valid) walking_next[wd_ctx] = 1'b0;
      if (ws_valid && ws_ready) walking_next[ws_ctx] = 1'b1;
      if (pr_valid && pr_ready) reading_next[pr_ctx] = 1'b0;
      if (rd_valid && rd_ready) reading_next[rd_ctx] = 1'b1;
      walking <= walking_next;
      reading <= reading_next;
      pr_wait <= (pr_valid && !pr_ready) ? pr_wait + 1 : 0;
      for (int c = 0; c < NCTX; c++) pend_age[c] <= pend_vec[c] ? pend_age[c] + 1 : 0;
    end
  end

  // starts and reports
  a_start_idle :
  assert property (@(posedge clk) disable iff (!rst_n) ws_valid && ws_ready |-> !walking[ws_ctx]);
  a_done_walking :
  assert property (@(posedge clk) disable iff (!rst_n) wd_valid |-> walking[wd_ctx] && !reading[wd_ctx]);
  a_done_unmarked :
  assert property (@(posedge clk) disable iff (!rst_n) wd_valid |-> !(rs_valid && rs_mask[fill_ltag]));

  // fill atomic with the report
  a_fill_onehot :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(fill_valid));
  a_fill_with_done :
  assert property (@(posedge clk) disable iff (!rst_n) fill_valid != 0 |-> wd_valid && wd_fill);
  a_fill_slice :
  assert property (@(posedge clk) disable iff (!rst_n)
      wd_fill |-> fill_valid[fill_vpn[2:0]] && fill_ready[fill_vpn[2:0]] && fill_ctx == wd_ctx);
  a_fill_clean :
  assert property (@(posedge clk) disable iff (!rst_n)
      wd_fill |-> wd_fault == `ABT_FAULT_NONE && ltag_active[fill_ltag]);
  a_split_with_done :
  assert property (@(posedge clk) disable iff (!rst_n)
      split_valid |-> wd_valid && wd_fault == `ABT_FAULT_NONE);

  // walk-cache insertions
  a_vsc_insert_tag :
  assert property (@(posedge clk) disable iff (!rst_n)
      vsc_ins_valid |-> ltag_active[vsc_ins_ltag] && !(rs_valid && rs_mask[vsc_ins_ltag]));
  a_gc_insert_tag :
  assert property (@(posedge clk) disable iff (!rst_n)
      gc_ins_valid |-> GSTAGE_EN != 0 && ltag_active[gc_ins_ltag_reg] &&
          !(rs_valid && rs_mask[gc_ins_ltag_reg]));

  // PTE reads: one per context, held until taken
  a_read_one :
  assert property (@(posedge clk) disable iff (!rst_n) rd_valid && rd_ready |-> !reading[rd_ctx]);
  a_read_walking :
  assert property (@(posedge clk) disable iff (!rst_n) rd_valid |-> walking[rd_ctx]);
  a_read_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      rd_valid && !rd_ready |=> rd_valid && $stable(
      rd_ctx
  ) && $stable(
      rd_addr
  ));
  a_read_aligned :
  assert property (@(posedge clk) disable iff (!rst_n) rd_valid |-> rd_addr[2:0] == 3'b000);
  a_return_expected :
  assert property (@(posedge clk) disable iff (!rst_n) pr_valid && pr_ready |-> reading[pr_ctx]);
  a_read_queue_room :
  assert property (@(posedge clk) disable iff (!rst_n) read_push |-> read_push_ready);

  // every step either reads or finishes
  a_step_outcome :
  assert property (@(posedge clk) disable iff (!rst_n)
      step_valid_reg && !step_kill |-> step_read != step_done);

  // the select stage never reads a context whose write-back is pending
  a_select_written :
  assert property (@(posedge clk) disable iff (!rst_n)
      select_take && back_valid_reg |-> (select_onehot & back_select) == '0);

  // a drop flag stands only on a context with a read in flight
  a_drop_reading :
  assert property (@(posedge clk) disable iff (!rst_n) (ctx_drop_reg & ~walking) == '0);

  // no starvation in the select stage
  a_return_wait :
  assert property (@(posedge clk) disable iff (!rst_n) pr_wait < 2);
  for (genvar c = 0; c < NCTX; c++) begin : g_pend
    a_pend_age :
    assert property (@(posedge clk) disable iff (!rst_n) pend_age[c] < PEND_LIMIT);
  end

  // quiet in reset
  a_reset_quiet :
  assert property (@(posedge clk)
      !rst_n |-> !ws_ready && !pr_ready && !rd_valid && !wd_valid && fill_valid == '0 &&
          !split_valid && !vsc_ins_valid && !gc_ins_valid);

endmodule

bind abt_walker abt_walker_sva #(
    .GSTAGE_EN(GSTAGE_EN)
) u_walker_sva (
    .clk(clk),
    .rst_n(rst_n),
    .ws_valid(ws_valid),
    .ws_ready(ws_ready),
    .ws_ctx(ws_ctx),
    .wd_valid(wd_valid),
    .wd_ctx(wd_ctx),
    .wd_fault(wd_fault),
    .wd_fill(wd_fill),
    .fill_valid(fill_valid),
    .fill_ready(fill_ready),
    .fill_ctx(fill_ctx),
    .fill_ltag(fill_ltag),
    .fill_vpn(fill_vpn),
    .split_valid(split_valid),
    .rs_valid(rs_valid),
    .rs_mask(rs_mask),
    .ltag_active(ltag_active),
    .vsc_ins_valid(vsc_ins_valid),
    .vsc_ins_ltag(vsc_ins_ltag),
    .gc_ins_valid(gc_ins_valid),
    .gc_ins_ltag_reg(gc_ins_ltag_reg),
    .rd_valid(rd_valid),
    .rd_ready(rd_ready),
    .rd_ctx(rd_ctx),
    .rd_addr(rd_addr),
    .pr_valid(pr_valid),
    .pr_ready(pr_ready),
    .pr_ctx(pr_ctx),
    .step_valid_reg(step_valid_reg),
    .step_kill(step_kill),
    .step_read(step_read),
    .step_done(step_done),
    .read_push(read_push),
    .read_push_ready(read_push_ready),
    .pend_vec(pend_vec),
    .ctx_drop_reg(ctx_drop_reg),
    .select_take(select_take),
    .select_onehot(select_onehot),
    .back_valid_reg(back_valid_reg),
    .back_select(back_select)
);
