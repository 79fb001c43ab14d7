`include "abt_defs.vh"

// Background sweep of every set in every slice for the RETIRED local tags.
// A sweep starts when the map reports tags that need one and snapshots them
// as its mask. Each slice has a set counter that steps on every scrub grant,
// so consecutive scrub slots read consecutive sets. The sweep is done when
// every slice has been granted all 128 sets and the last clear has landed.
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
    input wire [`ABT_NSLICE-1:0] scr_grant,
    output wire [`ABT_NSLICE*`ABT_SET_W-1:0] scr_set,
    output wire [`ABT_NLTAG-1:0] scr_mask,
    output wire scr_urgent,
    input wire [`ABT_NSLICE-1:0] scr_done
);

  localparam integer NTAG = `ABT_NLTAG;
  localparam integer NSLICE = `ABT_NSLICE;
  localparam integer SET_W = `ABT_SET_W;

  // The set counter runs one past the last set, and its top bit marks a
  // slice that has been granted every set.
  localparam integer COUNT_W = SET_W + 1;

  // A slice reports scr_done two cycles after the grant, so at most two
  // scrubs of one slice are in flight.
  localparam integer FLIGHT_W = 2;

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

  // Set counter and scrubs in flight per slice. The grant arrives late from
  // the crossbar, so it only selects between values worked out beforehand.
  generate
    for (s = 0; s < NSLICE; s = s + 1) begin : g_slice
      reg  [ COUNT_W-1:0] count_reg;
      reg  [FLIGHT_W-1:0] flight_reg;
      wire [ COUNT_W-1:0] count_step;
      wire [FLIGHT_W-1:0] flight_left;
      wire [FLIGHT_W-1:0] flight_step;

      assign count_step  = count_reg + 1'b1;
      assign flight_left = flight_reg - {{(FLIGHT_W - 1) {1'b0}}, scr_done[s]};
      assign flight_step = flight_left + 1'b1;

      always @(posedge clk) begin
        if (!rst_n || start) begin
          count_reg  <= {COUNT_W{1'b0}};
          flight_reg <= {FLIGHT_W{1'b0}};
        end else if (scr_grant[s]) begin
          count_reg  <= count_step;
          flight_reg <= flight_step;
        end else begin
          flight_reg <= flight_left;
        end
      end

      // A slice is through in the cycle its last scr_done arrives
      assign slice_left[s] = ~count_reg[SET_W] | (flight_left != {FLIGHT_W{1'b0}});
      assign scr_req[s] = rst_n & busy_reg & ~count_reg[SET_W];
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
