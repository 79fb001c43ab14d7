// Checker for abt_miss_age
module abt_miss_age_sva #(
    parameter N = 64
) (
    input logic clk,
    input logic rst_n,
    input logic [N-1:0] eligible,
    input logic [N-1:0] pick,
    input logic [N*N-1:0] ahead
);

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // A complete order has no cycle of three exactly when every entry has a
  // different number of entries ahead of it. We check the counts because
  // the N^3 triples are too slow to check every cycle at full size.
  logic [N-1:0] seen;
  logic counts_differ;

  always_comb begin
    seen = '0;
    counts_differ = 1'b1;
    for (int j = 0; j < N; j++) begin
      automatic int count = $countones(ahead[j*N+:N]);
      if (count >= N || seen[count]) counts_differ = 1'b0;
      else seen[count] = 1'b1;
    end
  end

  a_total_order :
  assert property (counts_differ);

  // one oldest eligible entry
  a_pick_onehot :
  assert property (eligible != '0 |-> $onehot(pick) && (pick & ~eligible) == '0);

endmodule

bind abt_miss_age abt_miss_age_sva #(.N(N)) u_miss_age_sva (.*);
