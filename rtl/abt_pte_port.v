`include "abt_defs.vh"

module abt_pte_port (
    input wire clk,
    input wire rst_n,

    // PTE reads from the walker
    input wire rd_valid,
    output wire rd_ready,
    input wire [`ABT_CTX_W-1:0] rd_ctx,
    input wire [`ABT_PA_W-1:0] rd_addr,
    output wire pr_valid,
    input wire pr_ready,
    output wire [`ABT_CTX_W-1:0] pr_ctx,
    output wire [63:0] pr_data,
    output wire pr_err,

    // AXI4 read master
    output wire m_axi_arvalid,
    input wire m_axi_arready,
    output wire [`ABT_AXI_ID_W-1:0] m_axi_arid,
    output wire [`ABT_PA_W-1:0] m_axi_araddr,
    output wire [7:0] m_axi_arlen,
    output wire [2:0] m_axi_arsize,
    output wire [1:0] m_axi_arburst,
    output wire [2:0] m_axi_arprot,
    output wire [3:0] m_axi_arcache,
    input wire m_axi_rvalid,
    output wire m_axi_rready,
    input wire [`ABT_AXI_ID_W-1:0] m_axi_rid,
    input wire [`ABT_AXI_DATA_W-1:0] m_axi_rdata,
    input wire [1:0] m_axi_rresp,
    input wire m_axi_rlast,

    // last read error
    output wire err_valid,
    output wire [`ABT_PA_W-1:0] err_addr,
    output wire [1:0] err_resp
);

endmodule
