`include "abt_defs.vh"

// Grants each slice one operation per cycle. Maintenance holds the slot while
// it asks, an urgent scrub takes every other slot, lookups share the rest
// round-robin by core and the scrubber gets what is left idle. The grant and
// the payload select are combinational because the grant is the core port
// handshake, and each slice registers what it was granted.
module abt_xbar (
    input wire clk,
    input wire rst_n,

    // lookups from the core ports
    input wire [`ABT_NCORE-1:0] lk_valid,
    input wire [`ABT_NCORE*`ABT_VPN_W-1:0] lk_vpn,
    input wire [`ABT_NCORE*`ABT_LTAG_W-1:0] lk_ltag,
    input wire [`ABT_NCORE*`ABT_ID_W-1:0] lk_id,
    output wire [`ABT_NCORE-1:0] lk_grant,

    // slot requests per slice
    input wire [`ABT_NSLICE-1:0] mnt_req,
    input wire [`ABT_NSLICE-1:0] scr_req,
    input wire scr_urgent,

    // grants per slice
    output wire [`ABT_NSLICE-1:0] sl_lk_valid,
    output wire [`ABT_NSLICE*`ABT_CORE_W-1:0] sl_lk_core,
    output wire [`ABT_NSLICE*`ABT_VPN_W-1:0] sl_lk_vpn,
    output wire [`ABT_NSLICE*`ABT_LTAG_W-1:0] sl_lk_ltag,
    output wire [`ABT_NSLICE*`ABT_ID_W-1:0] sl_lk_id,
    output wire [`ABT_NSLICE-1:0] sl_mnt_grant,
    output wire [`ABT_NSLICE-1:0] sl_scr_grant
);

  localparam NCORE = `ABT_NCORE;
  localparam NSLICE = `ABT_NSLICE;
  localparam CORE_W = `ABT_CORE_W;
  localparam SLICE_W = `ABT_SLICE_W;
  localparam VPN_W = `ABT_VPN_W;
  localparam LTAG_W = `ABT_LTAG_W;
  localparam ID_W = `ABT_ID_W;

  // Lookup requests by target slice, one row of core bits per slice
  reg [NSLICE*NCORE-1:0] slice_req;
  integer c;
  integer t;

  always @(*) begin
    for (t = 0; t < NSLICE; t = t + 1) begin
      for (c = 0; c < NCORE; c = c + 1) begin
        slice_req[t*NCORE+c] = lk_valid[c] && lk_vpn[c*VPN_W+:SLICE_W] == t[SLICE_W-1:0];
      end
    end
  end

  // Urgent scrub turn. After a slot that the scrubber wanted but did not
  // get, its next free slot beats the lookups.
  reg  [NSLICE-1:0] scr_turn_reg;
  wire [NSLICE-1:0] scr_pending;
  wire [NSLICE-1:0] scr_first;
  wire [NSLICE-1:0] lk_any;
  wire [NSLICE-1:0] lk_slot;

  assign scr_pending = scr_req & {NSLICE{scr_urgent}};
  assign scr_first   = scr_pending & scr_turn_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      scr_turn_reg <= {NSLICE{1'b0}};
    end else begin
      scr_turn_reg <= scr_pending & ~sl_scr_grant;
    end
  end

  // Per-slice grants
  wire [NSLICE*NCORE-1:0] slice_pick;
  reg [NCORE-1:0] grant_any;
  reg [NSLICE*CORE_W-1:0] grant_core;
  reg [NSLICE*VPN_W-1:0] grant_vpn;
  reg [NSLICE*LTAG_W-1:0] grant_ltag;
  reg [NSLICE*ID_W-1:0] grant_id;

  genvar s;
  generate
    for (s = 0; s < NSLICE; s = s + 1) begin : g_slice
      assign lk_any[s]  = |slice_req[s*NCORE+:NCORE];
      assign lk_slot[s] = rst_n && lk_any[s] && !mnt_req[s] && !scr_first[s];

      abt_rr_arbiter #(
          .N(NCORE)
      ) u_arbiter (
          .clk(clk),
          .rst_n(rst_n),
          .req(slice_req[s*NCORE+:NCORE]),
          .advance(lk_slot[s]),
          .grant(slice_pick[s*NCORE+:NCORE])
      );
    end
  endgenerate

  assign sl_mnt_grant = mnt_req & {NSLICE{rst_n}};
  assign sl_scr_grant = scr_req & ~mnt_req & (scr_first | ~lk_any) & {NSLICE{rst_n}};
  assign sl_lk_valid  = lk_slot;

  // Payload select, AND-OR over the one-hot pick
  always @(*) begin
    grant_any  = {NCORE{1'b0}};
    grant_core = {NSLICE * CORE_W{1'b0}};
    grant_vpn  = {NSLICE * VPN_W{1'b0}};
    grant_ltag = {NSLICE * LTAG_W{1'b0}};
    grant_id   = {NSLICE * ID_W{1'b0}};
    for (t = 0; t < NSLICE; t = t + 1) begin
      for (c = 0; c < NCORE; c = c + 1) begin
        if (slice_pick[t*NCORE+c]) begin
          grant_any[c] = grant_any[c] | lk_slot[t];
          grant_core[t*CORE_W+:CORE_W] = grant_core[t*CORE_W+:CORE_W] | c[CORE_W-1:0];
          grant_vpn[t*VPN_W+:VPN_W] = grant_vpn[t*VPN_W+:VPN_W] | lk_vpn[c*VPN_W+:VPN_W];
          grant_ltag[t*LTAG_W+:LTAG_W] = grant_ltag[t*LTAG_W+:LTAG_W] | lk_ltag[c*LTAG_W+:LTAG_W];
          grant_id[t*ID_W+:ID_W] = grant_id[t*ID_W+:ID_W] | lk_id[c*ID_W+:ID_W];
        end
      end
    end
  end

  assign lk_grant   = grant_any;
  assign sl_lk_core = grant_core;
  assign sl_lk_vpn  = grant_vpn;
  assign sl_lk_ltag = grant_ltag;
  assign sl_lk_id   = grant_id;

endmodule
