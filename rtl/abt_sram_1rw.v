module abt_sram_1rw #(
    parameter DEPTH = 128,
    parameter ADDR_W = 7,
    parameter DATA_W = 64
) (
    input wire clk,
    input wire ce,
    input wire we,
    input wire [ADDR_W-1:0] addr,
    input wire [DATA_W-1:0] wdata,
    output wire [DATA_W-1:0] rdata
);

endmodule
