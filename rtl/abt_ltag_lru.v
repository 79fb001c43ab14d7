// Recency order of the local tags and the oldest of a candidate set
module abt_ltag_lru #(
    parameter N = 32
) (
    input wire clk,
    input wire rst_n,
    input wire [N-1:0] touch,
    input wire [N-1:0] cand,
    output wire [N-1:0] oldest
);

  // newer[i*N+j] is set when tag i was touched after tag j. One flop per
  // pair keeps a total order, and after reset lower tags count as older.
  wire [N*N-1:0] newer;

  genvar i;
  genvar j;

  generate
    for (i = 0; i < N; i = i + 1) begin : g_row
      for (j = 0; j < N; j = j + 1) begin : g_col
        if (i < j) begin : g_pair
          reg order_reg;

          always @(posedge clk) begin
            if (!rst_n) begin
              order_reg <= 1'b0;
            end else if (touch[i]) begin
              order_reg <= 1'b1;
            end else if (touch[j]) begin
              order_reg <= 1'b0;
            end
          end

          assign newer[i*N+j] = order_reg;
          assign newer[j*N+i] = ~order_reg;
        end else if (i == j) begin : g_self
          assign newer[i*N+j] = 1'b0;
        end
      end
    end
  endgenerate

  // oldest candidate: newer than no other candidate
  generate
    for (i = 0; i < N; i = i + 1) begin : g_oldest
      assign oldest[i] = cand[i] & ~|(newer[i*N+:N] & cand);
    end
  endgenerate

endmodule
