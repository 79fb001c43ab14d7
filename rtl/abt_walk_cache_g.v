`include "abt_defs.vh"

module abt_walk_cache_g (
    input wire clk,
    input wire rst_n,

    // lookup, answered in the same cycle
    input wire [`ABT_VMID_W-1:0] lk_vmid,
    input wire [`ABT_GPPN_W-1:0] lk_gpn,
    output wire lk_hit,
    output wire [`ABT_PPN_W-1:0] lk_ppn,
    output wire [`ABT_SIZE_W-1:0] lk_size,
    output wire [`ABT_GPERM_W-1:0] lk_perm,

    // insertion
    input wire ins_valid,
    input wire [`ABT_VMID_W-1:0] ins_vmid,
    input wire [`ABT_GPPN_W-1:0] ins_gpn,
    input wire [`ABT_SIZE_W-1:0] ins_size,
    input wire [`ABT_PPN_W-1:0] ins_ppn,
    input wire [`ABT_GPERM_W-1:0] ins_perm,

    // clearing
    input wire clr_valid,
    input wire clr_vmid_en,
    input wire [`ABT_VMID_W-1:0] clr_vmid,
    input wire clr_gpa_en,
    input wire [`ABT_GPPN_W-1:0] clr_gpn
);

endmodule
