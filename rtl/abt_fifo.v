module abt_fifo #(
    parameter WIDTH = 8,
    parameter DEPTH = 4,
    parameter PTR_W = 2
) (
    input wire clk,
    input wire rst_n,
    input wire s_valid,
    output wire s_ready,
    input wire [WIDTH-1:0] s_data,
    output wire m_valid,
    input wire m_ready,
    output wire [WIDTH-1:0] m_data,
    output wire [PTR_W:0] count
);

endmodule
