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
  // oldest command within ACK_BOUND cycles once both sides run, and both
  // sides running within SYNC_WAIT cycles once neither side drains. With the
  // 1,024-cycle drain, both sides run within 1,056 cycles of the last reset.
  localparam integer TAKE_WAIT = 3;
  localparam integer DONE_WAIT = 6;
  localparam integer ACK_BOUND = 40;
  localparam integer SYNC_WAIT = 32;

  // With ABSTRACT_DRAIN the script cuts the drain counter, so a drain may
  // end any time from DRAIN_MIN cycles after reset on. The RTL's 1,024
  // cycles are one of those choices, and the reset task proves that length.
  localparam integer DRAIN_MIN = 32;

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

  // Drain state of each side, read from the RTL
  wire [1:0] draining;
  wire [1:0] drain_zero;

  assign draining[0] = g_side[0].link.g_link.phase_reg == 2'd0;
  assign draining[1] = g_side[1].link.g_link.phase_reg == 2'd0;
  assign drain_zero[0] = g_side[0].link.g_link.drain_count_reg == 10'd0;
  assign drain_zero[1] = g_side[1].link.g_link.drain_count_reg == 10'd0;

  // Cycles with both sides out of reset and out of DRAIN, not both running
  reg [5:0] sync_age_reg;
  wire both_run = synced[0] && synced[1];

  always @(posedge clk) begin
    if (!rst_n[0] || !rst_n[1] || |draining || both_run) begin
      sync_age_reg <= 6'd0;
    end else if (sync_age_reg != 6'h3f) begin
      sync_age_reg <= sync_age_reg + 6'd1;
    end
  end

`ifdef PROGRESS
  always @(*) begin
    if (past_valid && rst_n[0] && rst_n[1]) assert (sync_age_reg < SYNC_WAIT);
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

      // Receiver side g: the engine and the last command handed to it. A
      // command held across a reset of its sender is stale. It is still
      // applied and acknowledged, and the sender, which drains, drops that
      // acknowledge.
      reg engine_busy_reg;
      reg engine_current_reg;
      reg [SEQ_W-1:0] engine_seq_reg;
      reg seen_reg;
      reg [SEQ_W-1:0] last_reg;
      reg stale_reg;
      wire lr_fire = lr_valid[g] && lr_ready[g];
      wire fresh_fire = lr_fire && !stale_reg;
      wire [SEQ_W-1:0] lr_seq = lr_cmd[g*CMD_W+SEQ_LSB+:SEQ_W];
      wire hold_load = g_side[g].link.g_link.hold_load;

      always @(posedge clk) begin
        if (!rst_n[g]) begin
          stale_reg <= 1'b0;
        end else if (!rst_n[P]) begin
          stale_reg <= 1'b1;
        end else if (hold_load) begin
          stale_reg <= 1'b0;
        end
      end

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
          engine_current_reg <= !stale_reg;
        end
        if (!rst_n[g] || !rst_n[P]) begin
          seen_reg <= 1'b0;
        end else if (fresh_fire) begin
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

`ifdef PROGRESS
      // Steps of the oldest command once both sides run: a SYNC_ACK we
      // still owe, sending the command, the peer taking its address flit,
      // the peer engine taking it from the inbound register, applying it,
      // the acknowledge pulse and its count here. Each step has a short
      // bound, and the age is at most the bounds of the steps before plus
      // the time in this one, so the steps add up to 23 cycles. pdr did not
      // converge on the acknowledge bound without these helpers.
      localparam [2:0] STEP_SACK = 3'd0;
      localparam [2:0] STEP_SEND = 3'd1;
      localparam [2:0] STEP_TAKE = 3'd2;
      localparam [2:0] STEP_HOLD = 3'd3;
      localparam [2:0] STEP_APPLY = 3'd4;
      localparam [2:0] STEP_ACK = 3'd5;
      localparam [2:0] STEP_COUNT = 3'd6;

      wire counting = rst_n[0] && rst_n[1] && both_run && waiting != 0;
      reg [2:0] step;
      reg [4:0] step_start;
      reg [3:0] step_length;
      reg [2:0] step_last_reg;
      reg [3:0] step_age_reg;
      reg counted_reg;
      wire [3:0] step_age = (counted_reg && step == step_last_reg && step_age_reg != 4'hf) ?
          step_age_reg + 4'd1 : 4'd0;

      always @(*) begin
        if (ls_acked[g]) begin
          step = STEP_COUNT;
        end else if (ack_valid[P]) begin
          step = STEP_ACK;
        end else if (g_check[P].engine_busy_reg) begin
          step = STEP_APPLY;
        end else if (g_side[P].link.g_link.hold_valid_reg) begin
          step = STEP_HOLD;
        end else if (g_side[g].link.g_link.sent_count_reg != 3'd0) begin
          step = STEP_TAKE;
        end else if (!g_side[g].link.g_link.need_sack_reg) begin
          step = STEP_SEND;
        end else begin
          step = STEP_SACK;
        end
        case (step)
          STEP_SACK: {step_start, step_length} = {5'd0, 4'd4};
          STEP_SEND: {step_start, step_length} = {5'd4, 4'd4};
          STEP_TAKE: {step_start, step_length} = {5'd8, 4'd2};
          STEP_HOLD: {step_start, step_length} = {5'd10, 4'd4};
          STEP_APPLY: {step_start, step_length} = {5'd14, 4'd7};
          STEP_ACK: {step_start, step_length} = {5'd21, 4'd1};
          default: {step_start, step_length} = {5'd22, 4'd1};
        endcase
      end

      always @(posedge clk) begin
        counted_reg <= counting && !ls_acked[g];
        step_last_reg <= step;
        step_age_reg <= step_age;
      end
`endif

`ifdef ABSTRACT_DRAIN
      // drain no shorter than DRAIN_MIN
      reg [4:0] life_reg;
      always @(posedge clk) begin
        if (!rst_n[g]) begin
          life_reg <= 5'd0;
        end else if (life_reg != 5'h1f) begin
          life_reg <= life_reg + 5'd1;
        end
      end

      always @(*) begin
        if (rst_n[g] && draining[g] && life_reg < DRAIN_MIN - 1) assume (!drain_zero[g]);
      end
`endif

      always @(*) begin
        if (!past_valid) assume (!rst_n[g]);
`ifdef ONE_RESET
        if (past_valid && g == 0) assume (rst_n[g]);
`endif
        if (past_valid && past_ls_wait) assume (ls_valid[g]);
        if (!rst_n[g]) assume (!lr_ready[g] && !lr_done[g]);
        if (lr_ready[g]) assume (lr_valid[g]);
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
          assert (!fresh_fire || lr_seq == expect_seq);
          assert (!fresh_fire || (lr_seq - g_check[P].acked_reg) < peer_waiting);
          // the held command never changes, and no flit passes it
          assert (!lr_valid[g] || !s_ready[g]);
          // Helpers on the inbound register: a held command belongs to RUN,
          // and it is the peer's next command unless the peer was reset
          // since, which keeps the peer out of RUN until it is acknowledged
          assert (!lr_valid[g] || (synced[g] && !g_side[g].link.g_link.rx_half_reg));
          assert (!lr_valid[g] || stale_reg || lr_seq == expect_seq);
          assert (!lr_valid[g] || stale_reg || (lr_seq - g_check[P].acked_reg) < peer_waiting);
          assert (!lr_valid[g] || !stale_reg || !synced[P]);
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
          if (counting) begin
            assert ({1'b0, ack_age_reg} <= {1'b0, step_start} + step_age);
            assert (step_age < step_length);
          end
`endif
        end
      end
    end
  endgenerate

`ifdef COVER
  // Reachability: four commands outstanding, an acknowledge after a full
  // pass through the peer engine on each side, a command of side 0
  // acknowledged after side 1 restarted, and a command held across a reset
  // of its sender and then applied
  reg restarted_reg;
  always @(posedge clk) begin
    if (!past_valid) begin
      restarted_reg <= 1'b0;
    end else if (both_run && !rst_n[1]) begin
      restarted_reg <= 1'b1;
    end
  end

  always @(*) begin
    if (past_valid && rst_n == 2'b11) begin
      cover (g_check[0].waiting == 3'd4 && g_check[1].waiting == 3'd4);
      cover (ls_acked[0] && g_check[0].ack_age_reg >= 6'd10);
      cover (ls_acked[1] && g_check[1].ack_age_reg >= 6'd10);
      cover (restarted_reg && both_run && ls_acked[0]);
      cover (g_check[0].lr_fire && g_check[0].stale_reg);
    end
  end
`endif

endmodule
