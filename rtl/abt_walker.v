`include "abt_defs.vh"

module abt_walker #(
    parameter GSTAGE_EN = 1
) (
    input wire clk,
    input wire rst_n,

    // walk start
    input wire ws_valid,
    output wire ws_ready,
    input wire [`ABT_CTX_W-1:0] ws_ctx,
    input wire [`ABT_VPN_W-1:0] ws_vpn,
    input wire [`ABT_LTAG_W-1:0] ws_ltag,

    // map read of the walk's context key
    output wire [`ABT_LTAG_W-1:0] mr_ltag,
    input wire [`ABT_KEY_W-1:0] mr_key,

    // walk done
    output wire wd_valid,
    output wire [`ABT_CTX_W-1:0] wd_ctx,
    output wire [`ABT_FAULT_W-1:0] wd_fault,
    output wire wd_implicit,
    output wire [`ABT_GPA_W-1:0] wd_gpa,
    output wire [`ABT_XL_W-1:0] wd_xlate,
    output wire wd_fill,

    // fill to the owning slice
    output wire [`ABT_NSLICE-1:0] fill_valid,
    input wire [`ABT_NSLICE-1:0] fill_ready,
    output wire [`ABT_CTX_W-1:0] fill_ctx,
    output wire [`ABT_LTAG_W-1:0] fill_ltag,
    output wire [`ABT_VPN_W-1:0] fill_vpn,
    output wire [`ABT_XL_W-1:0] fill_xlate,

    // split flag to the map
    output wire split_valid,
    output wire [`ABT_LTAG_W-1:0] split_ltag,

    // restart marks and tag state
    input wire rs_valid,
    input wire [`ABT_NLTAG-1:0] rs_mask,
    input wire [`ABT_NLTAG-1:0] ltag_active,

    // VS-stage walk cache
    output wire [`ABT_LTAG_W-1:0] vsc_lk_ltag,
    output wire [35:0] vsc_lk_vpn,
    input wire vsc_lk_hit,
    input wire [1:0] vsc_lk_level,
    input wire [`ABT_PPN_W-1:0] vsc_lk_ppn,
    output wire vsc_ins_valid,
    output wire [`ABT_LTAG_W-1:0] vsc_ins_ltag,
    output wire [1:0] vsc_ins_level,
    output wire [35:0] vsc_ins_vpn,
    output wire [`ABT_PPN_W-1:0] vsc_ins_ppn,

    // G-stage walk cache
    output wire [`ABT_VMID_W-1:0] gc_lk_vmid,
    output wire [`ABT_GPPN_W-1:0] gc_lk_gpn,
    input wire gc_lk_hit,
    input wire [`ABT_PPN_W-1:0] gc_lk_ppn,
    input wire [`ABT_SIZE_W-1:0] gc_lk_size,
    input wire [`ABT_GPERM_W-1:0] gc_lk_perm,
    output wire gc_ins_valid,
    output wire [`ABT_VMID_W-1:0] gc_ins_vmid,
    output wire [`ABT_GPPN_W-1:0] gc_ins_gpn,
    output wire [`ABT_SIZE_W-1:0] gc_ins_size,
    output wire [`ABT_PPN_W-1:0] gc_ins_ppn,
    output wire [`ABT_GPERM_W-1:0] gc_ins_perm,

    // PTE reads
    output wire rd_valid,
    input wire rd_ready,
    output wire [`ABT_CTX_W-1:0] rd_ctx,
    output wire [`ABT_PA_W-1:0] rd_addr,
    input wire pr_valid,
    output wire pr_ready,
    input wire [`ABT_CTX_W-1:0] pr_ctx,
    input wire [63:0] pr_data,
    input wire pr_err
);

endmodule
