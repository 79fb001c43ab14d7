`include "abt_defs.vh"

module abt_xlink #(
    parameter XLINK_EN = 1
) (
    input wire clk,
    input wire rst_n,

    // outbound flits
    output wire m_xlink_valid,
    input wire m_xlink_ready,
    output wire [63:0] m_xlink_data,

    // inbound flits
    input wire s_xlink_valid,
    output wire s_xlink_ready,
    input wire [63:0] s_xlink_data,

    // acknowledge of remote commands we applied
    output wire m_xlink_ack_valid,
    output wire [`ABT_LINK_TAG_W-1:0] m_xlink_ack_tag,

    // acknowledge of our commands from the remote side
    input wire s_xlink_ack_valid,
    input wire [`ABT_LINK_TAG_W-1:0] s_xlink_ack_tag,

    // remote commands to the engine
    output wire lr_valid,
    input wire lr_ready,
    output wire [`ABT_CMD_W-1:0] lr_cmd,
    input wire lr_done,

    // global commands to send
    input wire ls_valid,
    output wire ls_ready,
    input wire [`ABT_CMD_W-1:0] ls_cmd,
    output wire ls_acked,

    // status
    output wire synced,
    output wire [2:0] tx_outstanding
);

endmodule
