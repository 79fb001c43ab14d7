`include "abt_defs.vh"

// Two abt_xlink instances back to back, each with its own reset, a source
// of global commands and an engine that applies one remote command at a
// time. Commands carry their number since their sender's reset in the low
// VPN bits, which is all the checks below look at.
module xlink_formal (
    input wire clk,
    input wire [1:0] rst_n,
    input wire [1:0] ls_valid,
    input wire [1:0] lr_ready,
    input wire [1:0] lr_done
);

  localparam integer TAG_W = `ABT_LINK_TAG_W;
  localparam integer CMD_W = `ABT_CMD_W;
  localparam integer SEQ_W = 3;
  localparam integer SEQ_LSB = 35;

  // The link relies on its peer answering a SYNC and acknowledging what it
  // received within the 1,024-cycle window after a reset, so the engines
  // here take a remote command within TAKE_WAIT cycles of being free and
  // finish it within DONE_WAIT. Under that we prove the acknowledge of the
  // oldest command once both sides run, and both sides running again after
  // a reset, within these bounds.
  localparam integer TAKE_WAIT = 3;
  localparam integer DONE_WAIT = 6;
  localparam integer ACK_BOUND = 40;
  localparam integer SYNC_BOUND = 1100;

  wire [1:0] m_valid;
  wire [1:0] m_ready;
  wire [127:0] m_data;
  wire [1:0] s_ready;
  wire [1:0] ack_valid;
  wire [2*TAG_W-1:0] ack_tag;
  wire [1:0] lr_valid;
  wire [2*CMD_W-1:0] lr_cmd;
  wire [1:0] ls_ready;
  wire [2*CMD_W-1:0] ls_cmd;
  wire [1:0] ls_acked;
  wire [1:0] synced;
  wire [5:0] tx_outstanding;

  genvar g;
  generate
    for (g = 0; g < 2; g = g + 1) begin : g_side
      abt_xlink #(
          .XLINK_EN(1)
      ) link (
          .clk(clk),
          .rst_n(rst_n[g]),
          .m_xlink_valid(m_valid[g]),
          .m_xlink_ready(s_ready[1-g]),
          .m_xlink_data(m_data[g*64+:64]),
          .s_xlink_valid(m_valid[1-g]),
          .s_xlink_ready(s_ready[g]),
          .s_xlink_data(m_data[(1-g)*64+:64]),
          .m_xlink_ack_valid(ack_valid[g]),
          .m_xlink_ack_tag(ack_tag[g*TAG_W+:TAG_W]),
          .s_xlink_ack_valid(ack_valid[1-g]),
          .s_xlink_ack_tag(ack_tag[(1-g)*TAG_W+:TAG_W]),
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

  assign m_ready = s_ready;

  reg past_valid = 1'b0;
  always @(posedge clk) past_valid <= 1'b1;

  // Cycles since the last reset while either side is not yet running
  reg [10:0] sync_age_reg;
  wire both_run = synced[0] && synced[1];

  always @(posedge clk) begin
    if (!rst_n[0] || !rst_n[1] || both_run) begin
      sync_age_reg <= 11'd0;
    end else if (sync_age_reg != 11'h7ff) begin
      sync_age_reg <= sync_age_reg + 11'd1;
    end
  end

`ifdef PROGRESS
  always @(*) begin
    if (past_valid && rst_n[0] && rst_n[1]) assert (sync_age_reg < SYNC_BOUND);
  end
`endif

  generate
    for (g = 0; g < 2; g = g + 1) begin : g_check
      localparam integer P = 1 - g;

      // Sender side g: commands taken and acknowledged since its reset
      reg [SEQ_W-1:0] taken_reg;
      reg [SEQ_W-1:0] acked_reg;
      reg [7:0] done_reg;
      wire ls_fire = ls_valid[g] && ls_ready[g];
      wire [SEQ_W-1:0] waiting = taken_reg - acked_reg;

      assign ls_cmd[g*CMD_W+:CMD_W] = {
        {(CMD_W - SEQ_LSB - SEQ_W) {1'b0}}, taken_reg, {SEQ_LSB{1'b0}}
      };

      // Receiver side g: the engine and the last command handed to it
      reg engine_busy_reg;
      reg engine_current_reg;
      reg [SEQ_W-1:0] engine_seq_reg;
      reg seen_reg;
      reg [SEQ_W-1:0] last_reg;
      wire lr_fire = lr_valid[g] && lr_ready[g];
      wire [SEQ_W-1:0] lr_seq = lr_cmd[g*CMD_W+SEQ_LSB+:SEQ_W];

      always @(posedge clk) begin
        if (!rst_n[g]) begin
          taken_reg <= {SEQ_W{1'b0}};
          acked_reg <= {SEQ_W{1'b0}};
        end else begin
          taken_reg <= taken_reg + ls_fire;
          acked_reg <= acked_reg + ls_acked[g];
        end
      end

      always @(posedge clk) begin
        if (!rst_n[g]) begin
          engine_busy_reg <= 1'b0;
        end else if (lr_fire) begin
          engine_busy_reg <= 1'b1;
        end else if (lr_done[g]) begin
          engine_busy_reg <= 1'b0;
        end
        if (lr_fire) begin
          engine_seq_reg <= lr_seq;
        end
        if (!rst_n[P]) begin
          engine_current_reg <= 1'b0;
        end else if (lr_fire) begin
          engine_current_reg <= 1'b1;
        end
        if (!rst_n[g] || !rst_n[P]) begin
          seen_reg <= 1'b0;
        end else if (lr_fire) begin
          seen_reg <= 1'b1;
          last_reg <= lr_seq;
        end
      end

      // Commands of the sender's current life that the peer engine applied
      wire peer_done = g_check[P].engine_busy_reg && lr_done[P] && g_check[P].engine_current_reg;
      wire [SEQ_W-1:0] peer_done_seq = g_check[P].engine_seq_reg;

      always @(posedge clk) begin
        if (!rst_n[g]) begin
          done_reg <= 8'd0;
        end else begin
          done_reg <= (done_reg & ~(ls_fire ? (8'd1 << taken_reg) : 8'd0)) |
              (peer_done ? (8'd1 << peer_done_seq) : 8'd0);
        end
      end

      // Environment: the source holds a command until it is taken, and the
      // engine takes a remote command only when it is free, and in time.
      reg past_ls_wait;
      reg [2:0] take_wait_reg;
      reg [2:0] done_wait_reg;
      always @(posedge clk) past_ls_wait <= rst_n[g] && ls_valid[g] && !ls_ready[g];

      always @(posedge clk) begin
        if (!rst_n[g] || !(lr_valid[g] && !engine_busy_reg) || lr_ready[g]) begin
          take_wait_reg <= 3'd0;
        end else begin
          take_wait_reg <= take_wait_reg + 3'd1;
        end
        if (!rst_n[g] || !engine_busy_reg || lr_done[g]) begin
          done_wait_reg <= 3'd0;
        end else begin
          done_wait_reg <= done_wait_reg + 3'd1;
        end
      end

      // Age of the oldest command once both sides run
      reg [5:0] ack_age_reg;
      always @(posedge clk) begin
        if (!rst_n[0] || !rst_n[1] || !both_run || waiting == 0 || ls_acked[g]) begin
          ack_age_reg <= 6'd0;
        end else if (ack_age_reg != 6'h3f) begin
          ack_age_reg <= ack_age_reg + 6'd1;
        end
      end

      always @(*) begin
        if (!past_valid) assume (!rst_n[g]);
`ifdef ONE_RESET
        if (past_valid && g == 0) assume (rst_n[g]);
`endif
        if (past_valid && past_ls_wait) assume (ls_valid[g]);
        if (!rst_n[g]) assume (!lr_ready[g] && !lr_done[g]);
        if (lr_ready[g]) assume (!engine_busy_reg || lr_done[g]);
        if (lr_done[g]) assume (engine_busy_reg);
        if (rst_n[g] && lr_valid[g] && !engine_busy_reg && take_wait_reg == TAKE_WAIT - 1) begin
          assume (lr_ready[g]);
        end
        if (rst_n[g] && engine_busy_reg && done_wait_reg == DONE_WAIT - 1) assume (lr_done[g]);
      end

      // Commands from the peer reach the engine once each and in order,
      // starting after a restart from the peer's oldest unacknowledged one.
      wire [SEQ_W-1:0] expect_seq = seen_reg ? last_reg + 1'b1 : g_check[P].acked_reg;
      wire [SEQ_W-1:0] peer_waiting = g_check[P].waiting;

      always @(*) begin
        if (past_valid && rst_n[g]) begin
          assert (!lr_fire || lr_seq == expect_seq);
          assert (!lr_fire || (lr_seq - g_check[P].acked_reg) < peer_waiting);
        end
        if (past_valid && rst_n[g]) begin
          // at most four outstanding, and each acknowledge is of the oldest
          // command, after the peer engine applied it
          assert (waiting <= `ABT_LINK_MAX_OUT);
          assert (tx_outstanding[g*3+:3] == waiting - ls_acked[g]);
          assert (!ls_acked[g] || (waiting != 0 && done_reg[acked_reg]));
          assert (!ls_ready[g] || synced[g]);
`ifdef PROGRESS
          assert (ack_age_reg < ACK_BOUND);
`endif
        end
`ifdef RESET_QUIET
        // no valid output in any reset cycle, the first one included
        if (past_valid && !rst_n[g]) begin
          assert (!m_valid[g] && !ack_valid[g] && !lr_valid[g] && !ls_acked[g]);
        end
`endif
      end
    end
  endgenerate

endmodule
