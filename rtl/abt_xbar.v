`include "abt_defs.vh"

module abt_xbar (
    input wire clk,
    input wire rst_n,

    // lookups from the core ports
    input wire [`ABT_NCORE-1:0] lk_valid,
    input wire [`ABT_NCORE*`ABT_VPN_W-1:0] lk_vpn,
    input wire [`ABT_NCORE*`ABT_LTAG_W-1:0] lk_ltag,
    input wire [`ABT_NCORE*`ABT_ID_W-1:0] lk_id,
    output wire [`ABT_NCORE-1:0] lk_grant,

    // slot requests per slice
    input wire [`ABT_NSLICE-1:0] mnt_req,
    input wire [`ABT_NSLICE-1:0] scr_req,
    input wire scr_urgent,

    // grants per slice
    output wire [`ABT_NSLICE-1:0] sl_lk_valid,
    output wire [`ABT_NSLICE*`ABT_CORE_W-1:0] sl_lk_core,
    output wire [`ABT_NSLICE*`ABT_VPN_W-1:0] sl_lk_vpn,
    output wire [`ABT_NSLICE*`ABT_LTAG_W-1:0] sl_lk_ltag,
    output wire [`ABT_NSLICE*`ABT_ID_W-1:0] sl_lk_id,
    output wire [`ABT_NSLICE-1:0] sl_mnt_grant,
    output wire [`ABT_NSLICE-1:0] sl_scr_grant
);

endmodule
