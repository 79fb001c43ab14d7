`include "abt_defs.vh"

// One abt_xlink of each build with every input free: quiet ports in reset,
// and the drain length after it
module xlink_reset_formal (
    input wire clk,
    input wire [1:0] rst_n,
    input wire [1:0] m_xlink_ready,
    input wire [127:0] s_xlink_data,
    input wire [1:0] s_xlink_valid,
    input wire [1:0] s_xlink_ack_valid,
    input wire [2*`ABT_LINK_TAG_W-1:0] s_xlink_ack_tag,
    input wire [1:0] lr_ready,
    input wire [1:0] lr_done,
    input wire [1:0] ls_valid,
    input wire [2*`ABT_CMD_W-1:0] ls_cmd
);

  localparam integer TAG_W = `ABT_LINK_TAG_W;
  localparam integer CMD_W = `ABT_CMD_W;

  wire [1:0] m_xlink_valid;
  wire [127:0] m_xlink_data;
  wire [1:0] s_xlink_ready;
  wire [1:0] m_xlink_ack_valid;
  wire [2*TAG_W-1:0] m_xlink_ack_tag;
  wire [1:0] lr_valid;
  wire [2*CMD_W-1:0] lr_cmd;
  wire [1:0] ls_ready;
  wire [1:0] ls_acked;
  wire [1:0] synced;
  wire [5:0] tx_outstanding;

  // instance 0 has the link, instance 1 is the build without it
  genvar g;
  generate
    for (g = 0; g < 2; g = g + 1) begin : g_build
      abt_xlink #(
          .XLINK_EN(1 - g)
      ) link (
          .clk(clk),
          .rst_n(rst_n[g]),
          .m_xlink_valid(m_xlink_valid[g]),
          .m_xlink_ready(m_xlink_ready[g]),
          .m_xlink_data(m_xlink_data[g*64+:64]),
          .s_xlink_valid(s_xlink_valid[g]),
          .s_xlink_ready(s_xlink_ready[g]),
          .s_xlink_data(s_xlink_data[g*64+:64]),
          .m_xlink_ack_valid(m_xlink_ack_valid[g]),
          .m_xlink_ack_tag(m_xlink_ack_tag[g*TAG_W+:TAG_W]),
          .s_xlink_ack_valid(s_xlink_ack_valid[g]),
          .s_xlink_ack_tag(s_xlink_ack_tag[g*TAG_W+:TAG_W]),
          .lr_valid(lr_valid[g]),
          .lr_ready(lr_ready[g]),
          .lr_cmd(lr_cmd[g*CMD_W+:CMD_W]),
          .lr_done(lr_done[g]),
          .ls_valid(ls_valid[g]),
          .ls_ready(ls_ready[g]),
          .ls_cmd(ls_cmd[g*CMD_W+:CMD_W]),
          .ls_acked(ls_acked[g]),
          .synced(synced[g]),
          .tx_outstanding(tx_outstanding[g*3+:3])
      );
    end
  endgenerate

  reg past_valid = 1'b0;
  always @(posedge clk) past_valid <= 1'b1;

  always @(*) begin
    if (!past_valid) assume (rst_n == 2'b00);
  end

  // Cycles since reset, up to the end of the drain
  reg [9:0] life_reg;
  reg drained_reg;

  always @(posedge clk) begin
    if (!rst_n[0]) begin
      life_reg <= 10'd0;
      drained_reg <= 1'b0;
    end else if (!drained_reg) begin
      life_reg <= life_reg + 10'd1;
      drained_reg <= life_reg == 10'h3ff;
    end
  end

  wire draining = g_build[0].link.g_link.phase_reg == 2'd0;
  wire [9:0] drain_count = g_build[0].link.g_link.drain_count_reg;

  always @(*) begin
    // nothing is accepted or offered in a reset cycle, the first included
    if (past_valid && !rst_n[0]) begin
      assert (!s_xlink_ready[0] && !ls_ready[0]);
      assert (!m_xlink_valid[0] && !m_xlink_ack_valid[0] && !lr_valid[0] && !ls_acked[0]);
    end
    if (past_valid && !rst_n[1]) begin
      assert (!s_xlink_ready[1] && !ls_ready[1]);
      assert (!m_xlink_valid[1] && !m_xlink_ack_valid[1] && !lr_valid[1] && !ls_acked[1]);
    end

    // The drain lasts exactly 1,024 cycles. In it every inbound flit is
    // taken and dropped, and nothing is sent or started.
    if (past_valid && rst_n[0]) begin
      assert (draining == !drained_reg);
      assert (drained_reg || drain_count == ~life_reg);
      if (draining) begin
        assert (s_xlink_ready[0] && !m_xlink_valid[0] && !lr_valid[0] && !ls_ready[0]);
        assert (!synced[0] && !ls_acked[0]);
      end
    end
  end

endmodule
