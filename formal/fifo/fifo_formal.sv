// Tracked-item proof of abt_fifo at depths 3, 4 and 8
module fifo_formal #(
    parameter WIDTH = 4
) (
    input wire clk,
    input wire rst_n,
    input wire [2:0] s_valid,
    input wire [3*WIDTH-1:0] s_data,
    input wire [2:0] m_ready,
    input wire [2:0] track
);

  reg past_valid = 1'b0;
  always @(posedge clk) past_valid <= 1'b1;

  always @(*) begin
    if (!past_valid) assume (!rst_n);
  end

  genvar g;
  generate
    for (g = 0; g < 3; g = g + 1) begin : g_fifo
      localparam integer DEPTH = (g == 0) ? 3 : (g == 1) ? 4 : 8;
      localparam integer PTR_W = (g == 2) ? 3 : 2;

      wire s_ready;
      wire m_valid;
      wire [WIDTH-1:0] m_data;
      wire [PTR_W:0] count;
      wire [WIDTH-1:0] data_in = s_data[g*WIDTH+:WIDTH];

      abt_fifo #(
          .WIDTH(WIDTH),
          .DEPTH(DEPTH),
          .PTR_W(PTR_W)
      ) dut (
          .clk(clk),
          .rst_n(rst_n),
          .s_valid(s_valid[g]),
          .s_ready(s_ready),
          .s_data(data_in),
          .m_valid(m_valid),
          .m_ready(m_ready[g]),
          .m_data(m_data),
          .count(count)
      );

      wire push = s_valid[g] && s_ready;
      wire pop = m_valid && m_ready[g];

      // occupancy counted from the handshakes alone
      reg [PTR_W+1:0] held_reg;

      always @(posedge clk) begin
        if (!rst_n) begin
          held_reg <= 0;
        end else begin
          held_reg <= held_reg + push - pop;
        end
      end

      // One item, picked by the solver as it is pushed, and the number of
      // items ahead of it
      reg tracked_reg;
      reg [PTR_W:0] ahead_reg;
      reg [WIDTH-1:0] tracked_data_reg;
      wire track_push = push && track[g] && !tracked_reg;
      wire tracked_pop = tracked_reg && pop && ahead_reg == 0;

      always @(posedge clk) begin
        if (!rst_n) begin
          tracked_reg <= 1'b0;
          ahead_reg   <= 0;
        end else if (track_push) begin
          tracked_reg <= 1'b1;
          ahead_reg   <= held_reg - pop;
        end else if (tracked_reg && pop) begin
          tracked_reg <= ahead_reg != 0;
          ahead_reg   <= ahead_reg - 1'b1;
        end
      end

      always @(posedge clk) begin
        if (track_push) tracked_data_reg <= data_in;
      end

      always @(*) begin
        if (past_valid && rst_n) begin
          // no overflow or underflow, and the count agrees
          assert (held_reg <= DEPTH);
          assert (count == held_reg);
          assert (s_ready == (held_reg != DEPTH));
          assert (m_valid == (held_reg != 0));

          // The tracked item stays inside until its turn, then leaves once
          // with its own data, so nothing is lost, duplicated or reordered.
          assert (!tracked_reg || ahead_reg < held_reg);
          assert (!tracked_pop || m_data == tracked_data_reg);
        end
        if (past_valid && !rst_n) begin
          assert (!s_ready && !m_valid);
        end
        if (past_valid && rst_n) begin
          cover (tracked_pop && held_reg == DEPTH);
        end
      end
    end
  endgenerate

endmodule
