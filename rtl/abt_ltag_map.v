`include "abt_defs.vh"

module abt_ltag_map (
    input wire clk,
    input wire rst_n,

    // resolve requests from the core ports
    input wire [`ABT_NCORE-1:0] rv_req,
    input wire [`ABT_NCORE*`ABT_KEY_W-1:0] rv_key,
    output wire [`ABT_NCORE-1:0] rv_ack,
    output wire [`ABT_LTAG_W-1:0] rv_ltag,

    // tag holders
    input wire [`ABT_NCORE*`ABT_NLTAG-1:0] port_hold,
    input wire [`ABT_NSLICE*`ABT_NLTAG-1:0] slice_hold,
    input wire [`ABT_NLTAG-1:0] miss_hold,

    // entry state for scoping
    output wire [`ABT_NLTAG-1:0] ltag_active,
    output wire [`ABT_NLTAG-1:0] ent_virt,
    output wire [`ABT_NLTAG*`ABT_VMID_W-1:0] ent_vmid,
    output wire [`ABT_NLTAG*`ABT_ASID_W-1:0] ent_asid,
    output wire [`ABT_NLTAG-1:0] ent_split,

    // retirement request from the shootdown engine, and every retirement out
    input wire rt_valid,
    input wire [`ABT_NLTAG-1:0] rt_mask,
    output wire [`ABT_NLTAG-1:0] ret_mask,

    // key read for the walker
    input wire [`ABT_LTAG_W-1:0] mr_ltag,
    output wire [`ABT_KEY_W-1:0] mr_key,

    // split flag from the walker
    input wire split_valid,
    input wire [`ABT_LTAG_W-1:0] split_ltag,

    // scrubber
    output wire [`ABT_NLTAG-1:0] sweep_need,
    output wire tag_wait,
    input wire sweep_done,
    input wire [`ABT_NLTAG-1:0] sweep_mask,
    input wire flush_swept,

    // status
    output wire [`ABT_NLTAG-1:0] ltag_free
);

endmodule
