`include "abt_defs.vh"

module abt_core_port #(
    parameter GSTAGE_EN = 1
) (
    input wire clk,
    input wire rst_n,

    // core request
    input wire s_req_valid,
    output wire s_req_ready,
    input wire [`ABT_OP_W-1:0] s_req_op,
    input wire [`ABT_ID_W-1:0] s_req_id,
    input wire [`ABT_VA_W-1:0] s_req_addr,
    input wire s_req_virt,
    input wire [`ABT_KIND_W-1:0] s_req_kind,
    input wire s_req_rs1_en,
    input wire s_req_rs2_en,
    input wire [`ABT_ASID_W-1:0] s_req_rs2,

    // core response
    output wire m_rsp_valid,
    output wire [`ABT_ID_W-1:0] m_rsp_id,
    output wire [1:0] m_rsp_kind,
    output wire m_rsp_hit,
    output wire [`ABT_XL_W-1:0] m_rsp_xlate,
    output wire [`ABT_FAULT_W-1:0] m_rsp_fault,
    output wire m_rsp_implicit,
    output wire [`ABT_GPA_W-1:0] m_rsp_gpa,
    output wire [`ABT_VPN_W-1:0] m_rsp_vpn,

    // lookup to the crossbar (cycle 0)
    output wire lk_valid,
    output wire [`ABT_VPN_W-1:0] lk_vpn,
    output wire [`ABT_LTAG_W-1:0] lk_ltag,
    output wire [`ABT_ID_W-1:0] lk_id,
    input wire lk_grant,

    // slice result for this core (cycle 2)
    input wire res_valid,
    input wire res_hit,
    input wire [`ABT_XL_W-1:0] res_xlate,

    // walk response from the miss table
    input wire wr_valid,
    output wire wr_ack,
    input wire [`ABT_ID_W-1:0] wr_id,
    input wire [`ABT_FAULT_W-1:0] wr_fault,
    input wire wr_implicit,
    input wire [`ABT_GPA_W-1:0] wr_gpa,
    input wire [`ABT_XL_W-1:0] wr_xlate,
    input wire [`ABT_VPN_W-1:0] wr_vpn,

    // local fence to the shootdown engine
    output wire fn_valid,
    input wire fn_ready,
    output wire [`ABT_CMD_W-1:0] fn_cmd,
    input wire fn_done,

    // local tag resolve with the map
    output wire rv_req,
    output wire [`ABT_KEY_W-1:0] rv_key,
    input wire rv_ack,
    input wire [`ABT_LTAG_W-1:0] rv_ltag,
    input wire [`ABT_NLTAG-1:0] ret_mask,
    output wire [`ABT_NLTAG-1:0] hold_mask,

    // context register shadows
    output wire [63:0] satp,
    output wire [63:0] vsatp,
    output wire [63:0] hgatp,
    output wire ctxw_bad
);

endmodule
