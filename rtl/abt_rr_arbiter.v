// Round-robin arbiter with a registered priority pointer
module abt_rr_arbiter #(
    parameter N = 8
) (
    input wire clk,
    input wire rst_n,
    input wire [N-1:0] req,
    input wire advance,
    output wire [N-1:0] grant
);

  // Requests at or above the pointer win first. The pointer is kept as a
  // thermometer mask so the pick needs no adder.
  reg [N-1:0] mask_reg;
  reg [N-1:0] mask_next;
  reg [N-1:0] pick_high;
  reg [N-1:0] pick_any;
  reg seen_high;
  reg seen_any;
  wire [N-1:0] req_high;
  wire use_high;
  integer i;
  integer j;

  assign req_high = req & mask_reg;
  assign use_high = |req_high;

  // lowest request, first among the masked ones
  always @(*) begin
    seen_high = 1'b0;
    seen_any  = 1'b0;
    for (i = 0; i < N; i = i + 1) begin
      pick_high[i] = req_high[i] & ~seen_high;
      pick_any[i]  = req[i] & ~seen_any;
      seen_high    = seen_high | req_high[i];
      seen_any     = seen_any | req[i];
    end
  end

  assign grant = use_high ? pick_high : pick_any;

  // next pointer sits just above the winner
  always @(*) begin
    mask_next[0] = 1'b0;
    for (j = 1; j < N; j = j + 1) begin
      mask_next[j] = mask_next[j-1] | grant[j-1];
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      mask_reg <= {N{1'b1}};
    end else if (advance && |req) begin
      mask_reg <= mask_next;
    end
  end

endmodule
