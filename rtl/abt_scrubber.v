`include "abt_defs.vh"

module abt_scrubber (
    input wire clk,
    input wire rst_n,

    // local tag map
    input wire [`ABT_NLTAG-1:0] sweep_need,
    input wire tag_wait,
    output wire sweep_done,
    output wire [`ABT_NLTAG-1:0] sweep_mask,

    // slices
    output wire [`ABT_NSLICE-1:0] scr_req,
    output wire [`ABT_NSLICE*`ABT_SET_W-1:0] scr_set,
    output wire [`ABT_NLTAG-1:0] scr_mask,
    output wire scr_urgent,
    input wire [`ABT_NSLICE-1:0] scr_done
);

endmodule
