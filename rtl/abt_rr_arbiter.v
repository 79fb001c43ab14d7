module abt_rr_arbiter #(
    parameter N = 8
) (
    input wire clk,
    input wire rst_n,
    input wire [N-1:0] req,
    input wire advance,
    output wire [N-1:0] grant
);

endmodule
