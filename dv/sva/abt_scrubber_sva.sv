`include "abt_defs.vh"

// Assertions for the scrubber
module abt_scrubber_sva (
    input wire clk,
    input wire rst_n,
    input wire [`ABT_NLTAG-1:0] sweep_need,
    input wire tag_wait,
    input wire sweep_done,
    input wire [`ABT_NLTAG-1:0] sweep_mask,
    input wire [`ABT_NSLICE-1:0] scr_req,
    input wire [`ABT_NSLICE*`ABT_SET_W-1:0] scr_set,
    input wire [`ABT_NLTAG-1:0] scr_mask,
    input wire scr_urgent,
    input wire [`ABT_NSLICE-1:0] scr_done,
    input wire busy_reg
);

  localparam integer SET_W = `ABT_SET_W;

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // A sweep starts from the tags that need one and keeps its mask
  a_start :
  assert property (!busy_reg && sweep_need != '0 |=> busy_reg && scr_mask == $past(
      sweep_need
  ) && scr_req == '1 && scr_set == '0);
  a_mask_stable :
  assert property (busy_reg && !sweep_done |=> $stable(scr_mask));
  a_mask_out :
  assert property (sweep_mask == (busy_reg ? scr_mask : '0));
  a_idle_quiet :
  assert property (!busy_reg |-> scr_req == '0 && !sweep_done);
  a_done_end :
  assert property (sweep_done |-> scr_req == '0 ##1 !busy_reg);
  a_urgent :
  assert property (scr_urgent == tag_wait);

  // Each slice takes its sets in order, at most one step a cycle and only
  // on a done
  genvar s;
  generate
    for (s = 0; s < `ABT_NSLICE; s = s + 1) begin : g_slice
      a_set_step :
      assert property (busy_reg && $past(
          busy_reg
      ) && scr_req[s] && scr_set[s*SET_W+:SET_W] != $past(
          scr_set[s*SET_W+:SET_W]
      ) |-> $past(
          scr_done[s]
      ) && scr_set[s*SET_W+:SET_W] == $past(
          scr_set[s*SET_W+:SET_W]
      ) + 1'b1);
      a_req_busy :
      assert property (scr_req[s] |-> busy_reg);
    end
  endgenerate

endmodule

bind abt_scrubber abt_scrubber_sva u_scrubber_sva (.*);
