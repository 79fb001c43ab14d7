`include "abt_defs.vh"

module abt_shootdown #(
    parameter GSTAGE_EN = 1,
    parameter XLINK_EN = 1
) (
    input wire clk,
    input wire rst_n,

    // local fences from the core ports
    input wire [`ABT_NCORE-1:0] fn_valid,
    output wire [`ABT_NCORE-1:0] fn_ready,
    input wire [`ABT_NCORE*`ABT_CMD_W-1:0] fn_cmd,
    output wire [`ABT_NCORE-1:0] fn_done,

    // global commands from the queue
    input wire gq_valid,
    output wire gq_ready,
    input wire [`ABT_CMD_W-1:0] gq_cmd,
    output wire gq_done,

    // remote commands from the link
    input wire lr_valid,
    output wire lr_ready,
    input wire [`ABT_CMD_W-1:0] lr_cmd,
    output wire lr_done,

    // global commands out on the link
    output wire ls_valid,
    input wire ls_ready,
    output wire [`ABT_CMD_W-1:0] ls_cmd,

    // local tag map
    input wire [`ABT_NLTAG-1:0] ltag_active,
    input wire [`ABT_NLTAG-1:0] ent_virt,
    input wire [`ABT_NLTAG*`ABT_VMID_W-1:0] ent_vmid,
    input wire [`ABT_NLTAG*`ABT_ASID_W-1:0] ent_asid,
    input wire [`ABT_NLTAG-1:0] ent_split,
    input wire split_valid,
    input wire [`ABT_LTAG_W-1:0] split_ltag,
    output wire rt_valid,
    output wire [`ABT_NLTAG-1:0] rt_mask,
    output wire flush_swept,

    // walks
    output wire rs_valid,
    output wire [`ABT_NLTAG-1:0] rs_mask,
    input wire [`ABT_NLTAG-1:0] prot_mask,

    // walk caches and arrays
    output wire [`ABT_NLTAG-1:0] vsc_clr_mask,
    output wire gc_clr_valid,
    output wire gc_clr_vmid_en,
    output wire [`ABT_VMID_W-1:0] gc_clr_vmid,
    output wire gc_clr_gpa_en,
    output wire [`ABT_GPPN_W-1:0] gc_clr_gpn,
    output wire flush_all,

    // probes
    output wire [`ABT_NSLICE-1:0] prb_valid,
    input wire [`ABT_NSLICE-1:0] prb_ready,
    output wire [`ABT_NLTAG-1:0] prb_mask,
    output wire [`ABT_VPN_W-1:0] prb_vpn,
    output wire [2:0] prb_pages,
    input wire [`ABT_NSLICE-1:0] prb_done,

    // L1 invalidation broadcast
    output wire l1_inv_valid,
    output wire [`ABT_NCORE-1:0] l1_inv_mask,
    output wire [`ABT_CMD_W-1:0] l1_inv_cmd,

    // status
    output wire busy
);

endmodule
