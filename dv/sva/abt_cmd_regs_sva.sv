`include "abt_defs.vh"

// Checker for abt_cmd_regs
module abt_cmd_regs_sva #(
    parameter XLINK_EN = 1
) (
    input logic clk,
    input logic rst_n,
    input logic s_axil_awvalid,
    input logic s_axil_awready,
    input logic [`ABT_REG_ADDR_W-1:0] s_axil_awaddr,
    input logic s_axil_wvalid,
    input logic s_axil_wready,
    input logic [`ABT_REG_DATA_W-1:0] s_axil_wdata,
    input logic s_axil_bvalid,
    input logic s_axil_bready,
    input logic [1:0] s_axil_bresp,
    input logic s_axil_arvalid,
    input logic s_axil_arready,
    input logic [`ABT_REG_ADDR_W-1:0] s_axil_araddr,
    input logic s_axil_rvalid,
    input logic s_axil_rready,
    input logic [`ABT_REG_DATA_W-1:0] s_axil_rdata,
    input logic [1:0] s_axil_rresp,
    input logic gq_valid,
    input logic gq_ready,
    input logic [`ABT_CMD_W-1:0] gq_cmd,
    input logic gq_done,
    input logic irq,
    input logic [4:0] irq_status_reg,
    input logic [4:0] irq_enable_reg,
    input logic [3:0] queue_count,
    input logic [31:0] push_count_reg,
    input logic [31:0] deq_count_reg,
    input logic [31:0] done_count_reg,
    input logic [3:0] local_ahead_reg,
    input logic [3:0] remote_ahead_reg
);

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // nothing accepted or offered in reset
  a_reset_quiet :
  assert property (@(posedge clk) disable iff (1'b0) !rst_n |->
      !s_axil_awready && !s_axil_wready && !s_axil_arready &&
      !s_axil_bvalid && !s_axil_rvalid && !gq_valid);

  // master side holds its requests
  a_aw_stable :
  assert property (s_axil_awvalid && !s_axil_awready |=> s_axil_awvalid && $stable(s_axil_awaddr));
  a_w_stable :
  assert property (s_axil_wvalid && !s_axil_wready |=> s_axil_wvalid && $stable(s_axil_wdata));
  a_ar_stable :
  assert property (s_axil_arvalid && !s_axil_arready |=> s_axil_arvalid && $stable(s_axil_araddr));

  // slave side holds its responses
  a_b_stable :
  assert property (s_axil_bvalid && !s_axil_bready |=> s_axil_bvalid && $stable(s_axil_bresp));
  a_r_stable :
  assert property (s_axil_rvalid && !s_axil_rready |=> s_axil_rvalid && $stable(
      s_axil_rdata
  ) && $stable(
      s_axil_rresp
  ));
  a_bresp_legal :
  assert property (s_axil_bvalid |-> s_axil_bresp == 2'b00 || s_axil_bresp == 2'b10);
  a_rresp_legal :
  assert property (s_axil_rvalid |-> s_axil_rresp == 2'b00 || s_axil_rresp == 2'b10);

  // queue toward the engine
  a_gq_stable :
  assert property (gq_valid && !gq_ready |=> gq_valid && $stable(gq_cmd));
  a_queue_depth :
  assert property (queue_count <= 4'd8);
  a_queue_balance :
  assert property (push_count_reg - deq_count_reg == {28'd0, queue_count});

  // completion counting
  a_done_after_deq :
  assert property (done_count_reg <= deq_count_reg);
  a_done_needs_cmd :
  assert property (gq_done |-> deq_count_reg != done_count_reg + {28'd0, local_ahead_reg});
  a_ahead_one_side :
  assert property (local_ahead_reg == 4'd0 || remote_ahead_reg == 4'd0);
  a_ahead_bound :
  assert property (local_ahead_reg < 4'd15 && remote_ahead_reg < 4'd15);

  // Without the link a command is done with its local done.
  generate
    if (XLINK_EN == 0) begin : g_no_link
      a_local_only :
      assert property (local_ahead_reg == 4'd0 && remote_ahead_reg == 4'd0);
    end
  endgenerate

  // interrupt
  a_irq :
  assert property (irq == |(irq_status_reg & irq_enable_reg));

endmodule

bind abt_cmd_regs abt_cmd_regs_sva #(.XLINK_EN(XLINK_EN)) u_cmd_regs_sva (.*);
