`include "abt_defs.vh"

module abt_walk_cache_vs (
    input wire clk,
    input wire rst_n,

    // lookup, answered in the same cycle
    input wire [`ABT_LTAG_W-1:0] lk_ltag,
    input wire [35:0] lk_vpn,
    output wire lk_hit,
    output wire [1:0] lk_level,
    output wire [`ABT_PPN_W-1:0] lk_ppn,

    // insertion
    input wire ins_valid,
    input wire [`ABT_LTAG_W-1:0] ins_ltag,
    input wire [1:0] ins_level,
    input wire [35:0] ins_vpn,
    input wire [`ABT_PPN_W-1:0] ins_ppn,

    // clearing
    input wire [`ABT_NLTAG-1:0] clr_mask,
    input wire clr_all
);

endmodule
