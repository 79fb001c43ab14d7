`include "abt_defs.vh"

module abt_slice #(
    parameter SLICE_ID = 0
) (
    input wire clk,
    input wire rst_n,

    // lookup granted by the crossbar (cycle 0)
    input wire lk_valid,
    input wire [`ABT_CORE_W-1:0] lk_core,
    input wire [`ABT_ID_W-1:0] lk_id,
    input wire [`ABT_VPN_W-1:0] lk_vpn,
    input wire [`ABT_LTAG_W-1:0] lk_ltag,

    // maintenance and scrub slots
    output wire mnt_req,
    input wire mnt_grant,
    input wire scr_grant,
    input wire [`ABT_SET_W-1:0] scr_set,
    input wire [`ABT_NLTAG-1:0] scr_mask,
    output wire scr_done,

    // lookup result (cycle 2)
    output wire res_valid,
    output wire [`ABT_CORE_W-1:0] res_core,
    output wire [`ABT_ID_W-1:0] res_id,
    output wire res_hit,
    output wire [`ABT_VPN_W-1:0] res_vpn,
    output wire [`ABT_LTAG_W-1:0] res_ltag,
    output wire [`ABT_XL_W-1:0] res_xlate,

    // fill from the walker
    input wire fill_valid,
    output wire fill_ready,
    input wire [`ABT_CTX_W-1:0] fill_ctx,
    input wire [`ABT_LTAG_W-1:0] fill_ltag,
    input wire [`ABT_VPN_W-1:0] fill_vpn,
    input wire [`ABT_XL_W-1:0] fill_xlate,
    output wire fill_done,
    output wire [`ABT_CTX_W-1:0] fill_done_ctx,

    // probe from the shootdown engine
    input wire prb_valid,
    output wire prb_ready,
    input wire [`ABT_NLTAG-1:0] prb_mask,
    input wire [`ABT_VPN_W-1:0] prb_vpn,
    input wire [2:0] prb_pages,
    output wire prb_done,

    // retirement and flush
    input wire [`ABT_NLTAG-1:0] ret_mask,
    input wire flush_all,
    input wire [`ABT_NLTAG-1:0] ltag_active,
    output wire [`ABT_NLTAG-1:0] hold_mask
);

endmodule
