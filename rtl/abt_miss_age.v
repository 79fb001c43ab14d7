// Arrival-order matrix of the miss table and its oldest-first pick
module abt_miss_age #(
    parameter N = 64
) (
    input wire clk,
    input wire rst_n,

    // entries written this cycle, all younger than every older entry
    input wire [N-1:0] insert,

    // oldest eligible entry, one-hot
    input  wire [N-1:0] eligible,
    output wire [N-1:0] pick
);

  // ahead[j*N+i] is set when entry i arrived before entry j
  wire [N*N-1:0] ahead;

  genvar i;
  genvar j;
  generate
    for (i = 0; i < N; i = i + 1) begin : g_row
      assign ahead[i*N+i] = 1'b0;

      // One flop per pair. Entries inserted together are ordered by index,
      // which is arbitrary because at most one per core arrives in a cycle.
      for (j = i + 1; j < N; j = j + 1) begin : g_pair
        reg first_reg;

        always @(posedge clk) begin
          if (!rst_n) begin
            first_reg <= 1'b0;
          end else if (insert[j]) begin
            first_reg <= 1'b1;
          end else if (insert[i]) begin
            first_reg <= 1'b0;
          end
        end

        assign ahead[j*N+i] = first_reg;
        assign ahead[i*N+j] = !first_reg;
      end
    end

    // oldest eligible entry
    for (j = 0; j < N; j = j + 1) begin : g_pick
      assign pick[j] = eligible[j] && !(|(eligible & ahead[j*N+:N]));
    end
  endgenerate

endmodule
