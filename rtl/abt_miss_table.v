`include "abt_defs.vh"

module abt_miss_table (
    input wire clk,
    input wire rst_n,

    // lookup results from the slices (cycle 2), misses only are taken
    input wire [`ABT_NSLICE-1:0] res_valid,
    input wire [`ABT_NSLICE-1:0] res_hit,
    input wire [`ABT_NSLICE*`ABT_CORE_W-1:0] res_core,
    input wire [`ABT_NSLICE*`ABT_ID_W-1:0] res_id,
    input wire [`ABT_NSLICE*`ABT_VPN_W-1:0] res_vpn,
    input wire [`ABT_NSLICE*`ABT_LTAG_W-1:0] res_ltag,

    // walk start
    output wire ws_valid,
    input wire ws_ready,
    output wire [`ABT_CTX_W-1:0] ws_ctx,
    output wire [`ABT_VPN_W-1:0] ws_vpn,
    output wire [`ABT_LTAG_W-1:0] ws_ltag,

    // walk done
    input wire wd_valid,
    input wire [`ABT_CTX_W-1:0] wd_ctx,
    input wire [`ABT_FAULT_W-1:0] wd_fault,
    input wire wd_implicit,
    input wire [`ABT_GPA_W-1:0] wd_gpa,
    input wire [`ABT_XL_W-1:0] wd_xlate,
    input wire wd_fill,

    // fill written or dropped in a slice
    input wire [`ABT_NSLICE-1:0] fd_valid,
    input wire [`ABT_NSLICE*`ABT_CTX_W-1:0] fd_ctx,

    // restart marks from the shootdown engine
    input wire rs_valid,
    input wire [`ABT_NLTAG-1:0] rs_mask,
    output wire [`ABT_NLTAG-1:0] prot_mask,

    // responses to the core ports
    output wire [`ABT_NCORE-1:0] wr_valid,
    input wire [`ABT_NCORE-1:0] wr_ack,
    output wire [`ABT_NCORE*`ABT_ID_W-1:0] wr_id,
    output wire [`ABT_NCORE*`ABT_FAULT_W-1:0] wr_fault,
    output wire [`ABT_NCORE-1:0] wr_implicit,
    output wire [`ABT_NCORE*`ABT_GPA_W-1:0] wr_gpa,
    output wire [`ABT_NCORE*`ABT_XL_W-1:0] wr_xlate,
    output wire [`ABT_NCORE*`ABT_VPN_W-1:0] wr_vpn,

    // tag holders and status
    output wire [`ABT_NLTAG-1:0] hold_mask,
    output wire [`ABT_NCTX-1:0] ctx_busy
);

endmodule
