`include "abt_defs.vh"

module abt_cmd_regs #(
    parameter GSTAGE_EN = 1,
    parameter XLINK_EN = 1
) (
    input wire clk,
    input wire rst_n,

    // AXI4-Lite slave
    input wire s_axil_awvalid,
    output wire s_axil_awready,
    input wire [`ABT_REG_ADDR_W-1:0] s_axil_awaddr,
    input wire [2:0] s_axil_awprot,
    input wire s_axil_wvalid,
    output wire s_axil_wready,
    input wire [`ABT_REG_DATA_W-1:0] s_axil_wdata,
    input wire [3:0] s_axil_wstrb,
    output wire s_axil_bvalid,
    input wire s_axil_bready,
    output wire [1:0] s_axil_bresp,
    input wire s_axil_arvalid,
    output wire s_axil_arready,
    input wire [`ABT_REG_ADDR_W-1:0] s_axil_araddr,
    input wire [2:0] s_axil_arprot,
    output wire s_axil_rvalid,
    input wire s_axil_rready,
    output wire [`ABT_REG_DATA_W-1:0] s_axil_rdata,
    output wire [1:0] s_axil_rresp,

    // global command queue
    output wire gq_valid,
    input wire gq_ready,
    output wire [`ABT_CMD_W-1:0] gq_cmd,
    input wire gq_done,
    input wire ls_acked,

    // context shadows from the core ports
    input wire [`ABT_NCORE*64-1:0] sh_satp,
    input wire [`ABT_NCORE*64-1:0] sh_vsatp,
    input wire [`ABT_NCORE*64-1:0] sh_hgatp,
    input wire [`ABT_NCORE-1:0] ctxw_bad,

    // fault responses seen on the core ports
    input wire [`ABT_NCORE-1:0] fe_valid,
    input wire [`ABT_NCORE*`ABT_FAULT_W-1:0] fe_fault,
    input wire [`ABT_NCORE-1:0] fe_implicit,
    input wire [`ABT_NCORE*`ABT_VPN_W-1:0] fe_vpn,
    input wire [`ABT_NCORE*`ABT_GPA_W-1:0] fe_gpa,

    // last AXI read error
    input wire ae_valid,
    input wire [`ABT_PA_W-1:0] ae_addr,
    input wire [1:0] ae_resp,

    // link and tag status
    input wire link_synced,
    input wire [2:0] link_tx_outstanding,
    input wire [`ABT_NLTAG-1:0] ltag_free,
    input wire [`ABT_NCTX-1:0] ctx_busy,

    output wire irq
);

endmodule
