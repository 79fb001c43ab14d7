`include "abt_defs.vh"

// Background sweep of every set in every slice for the RETIRED local tags.
// A sweep starts when the map reports tags that need one, snapshots them as
// its mask, and walks a set counter per slice from 0 to 127 as the slices
// report each set done. When all eight are through, sweep_done returns the
// mask to the map.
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

  localparam integer NTAG = `ABT_NLTAG;
  localparam integer NSLICE = `ABT_NSLICE;
  localparam integer SET_W = `ABT_SET_W;

  // The set counter runs one past the last set, and its top bit marks a
  // slice that has finished.
  localparam integer COUNT_W = SET_W + 1;

  // A slice reports scr_done two cycles after it took the set, and the set
  // stays on scr_set until then, so it may be taken up to twice more. The
  // counter counts one done and then ignores the next two, which belong to
  // those repeated reads of the same set.
  localparam [1:0] DONE_DELAY = 2'd2;

  reg busy_reg;
  reg [NTAG-1:0] mask_reg;

  wire [NSLICE-1:0] slice_left;
  wire all_done;
  wire start;

  genvar s;

  assign all_done = ~|slice_left;
  assign start = ~busy_reg & |sweep_need;

  // Sweep state
  always @(posedge clk) begin
    if (!rst_n) begin
      busy_reg <= 1'b0;
      mask_reg <= {NTAG{1'b0}};
    end else if (start) begin
      busy_reg <= 1'b1;
      mask_reg <= sweep_need;
    end else if (busy_reg && all_done) begin
      busy_reg <= 1'b0;
    end
  end

  // Set counter per slice
  generate
    for (s = 0; s < NSLICE; s = s + 1) begin : g_slice
      reg [COUNT_W-1:0] count_reg;
      reg [1:0] skip_reg;
      wire take;

      assign take = busy_reg & scr_done[s] & slice_left[s] & (skip_reg == 2'd0);

      always @(posedge clk) begin
        if (!rst_n || start) begin
          count_reg <= {COUNT_W{1'b0}};
          skip_reg  <= DONE_DELAY;
        end else if (take) begin
          count_reg <= count_reg + 1'b1;
          skip_reg  <= DONE_DELAY;
        end else if (skip_reg != 2'd0) begin
          skip_reg <= skip_reg - 2'd1;
        end
      end

      assign slice_left[s] = ~count_reg[SET_W];
      assign scr_req[s] = rst_n & busy_reg & slice_left[s];
      assign scr_set[s*SET_W+:SET_W] = count_reg[SET_W-1:0];
    end
  endgenerate

  // The mask stays on sweep_mask for the whole sweep, so the map can tell
  // which tags a running sweep will still credit.
  assign sweep_done = rst_n & busy_reg & all_done;
  assign sweep_mask = (rst_n & busy_reg) ? mask_reg : {NTAG{1'b0}};
  assign scr_mask   = mask_reg;
  assign scr_urgent = tag_wait;

endmodule
