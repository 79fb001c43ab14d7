`include "abt_defs.vh"

// Checker for abt_xbar
module abt_xbar_sva (
    input logic clk,
    input logic rst_n,
    input logic [`ABT_NCORE-1:0] lk_valid,
    input logic [`ABT_NCORE*`ABT_VPN_W-1:0] lk_vpn,
    input logic [`ABT_NCORE*`ABT_LTAG_W-1:0] lk_ltag,
    input logic [`ABT_NCORE*`ABT_ID_W-1:0] lk_id,
    input logic [`ABT_NCORE-1:0] lk_grant,
    input logic [`ABT_NSLICE-1:0] mnt_req,
    input logic [`ABT_NSLICE-1:0] scr_req,
    input logic scr_urgent,
    input logic [`ABT_NSLICE-1:0] sl_lk_valid,
    input logic [`ABT_NSLICE*`ABT_CORE_W-1:0] sl_lk_core,
    input logic [`ABT_NSLICE*`ABT_VPN_W-1:0] sl_lk_vpn,
    input logic [`ABT_NSLICE*`ABT_LTAG_W-1:0] sl_lk_ltag,
    input logic [`ABT_NSLICE*`ABT_ID_W-1:0] sl_lk_id,
    input logic [`ABT_NSLICE-1:0] sl_mnt_grant,
    input logic [`ABT_NSLICE-1:0] sl_scr_grant
);

  localparam NCORE = `ABT_NCORE;
  localparam NSLICE = `ABT_NSLICE;
  localparam VPN_W = `ABT_VPN_W;
  localparam CORE_W = `ABT_CORE_W;
  localparam SLICE_W = `ABT_SLICE_W;

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n); a_reset_quiet :
  assert property (@(posedge clk) disable iff (1'b0)
      !rst_n |-> lk_grant == '0 && sl_lk_valid == '0 && sl_mnt_grant == '0 && sl_scr_grant == '0);

  genvar s;
  genvar c;
  generate
    for (s = 0; s < NSLICE; s = s + 1) begin : g_slice
      wire [NCORE-1:0] target;
      wire urgent = scr_urgent && scr_req[s] && !mnt_req[s];

      for (c = 0; c < NCORE; c = c + 1) begin : g_target
        assign target[c] = lk_valid[c] && lk_vpn[c*VPN_W+:SLICE_W] == s;
      end

      // one operation per slot
      a_one_owner :
      assert property ($onehot0({sl_lk_valid[s], sl_mnt_grant[s], sl_scr_grant[s]}));
      a_mnt_first :
      assert property (mnt_req[s] |-> sl_mnt_grant[s]);
      a_mnt_only_asked :
      assert property (sl_mnt_grant[s] |-> mnt_req[s]);
      a_scr_only_asked :
      assert property (sl_scr_grant[s] |-> scr_req[s]);
      a_lk_only_asked :
      assert property (sl_lk_valid[s] |-> |target);

      // an idle slot goes to the scrubber
      a_scr_idle :
      assert property (scr_req[s] && !mnt_req[s] && target == '0 |-> sl_scr_grant[s]);

      // a lookup slot is never wasted
      a_lk_no_waste :
      assert property (|target && !mnt_req[s] && !sl_scr_grant[s] |-> sl_lk_valid[s]);

      // urgent scrub gets one of every two slots. Registered copies stand in
      // for a sequence and $past here, because Verilator 5.052 never fails
      // a property with a multi-cycle antecedent and an OR after it.
      logic urgent_q;
      logic scr_grant_q;

      always_ff @(posedge clk) begin
        urgent_q <= rst_n && urgent;
        scr_grant_q <= sl_scr_grant[s];
      end

      a_scr_urgent :
      assert property (urgent && urgent_q |-> sl_scr_grant[s] || scr_grant_q);
    end

    for (c = 0; c < NCORE; c = c + 1) begin : g_core
      wire [SLICE_W-1:0] slice = lk_vpn[c*VPN_W+:SLICE_W];
      logic [3:0] denied_reg;
      logic [SLICE_W-1:0] slice_reg;

      // grant routing
      a_grant_valid :
      assert property (lk_grant[c] |-> lk_valid[c]);
      a_grant_route :
      assert property (lk_grant[c] |-> sl_lk_valid[slice] &&
          sl_lk_core[slice*CORE_W+:CORE_W] == c &&
          sl_lk_vpn[slice*VPN_W+:VPN_W] == lk_vpn[c*VPN_W+:VPN_W] &&
          sl_lk_ltag[slice*`ABT_LTAG_W+:`ABT_LTAG_W] == lk_ltag[c*`ABT_LTAG_W+:`ABT_LTAG_W] &&
          sl_lk_id[slice*`ABT_ID_W+:`ABT_ID_W] == lk_id[c*`ABT_ID_W+:`ABT_ID_W]);
      a_slot_owner :
      assert property (lk_valid[c] && sl_lk_valid[slice] &&
          sl_lk_core[slice*CORE_W+:CORE_W] == c |-> lk_grant[c]);

      // round-robin: a core that keeps asking one slice loses to at most
      // the others
      always_ff @(posedge clk) begin
        slice_reg <= slice;
        if (!rst_n || !lk_valid[c] || lk_grant[c]) begin
          denied_reg <= '0;
        end else if (slice != slice_reg) begin
          denied_reg <= {3'd0, sl_lk_valid[slice]};
        end else if (sl_lk_valid[slice]) begin
          denied_reg <= denied_reg + 1'b1;
        end
      end

      a_fair :
      assert property (denied_reg < NCORE);
    end
  endgenerate

endmodule

bind abt_xbar abt_xbar_sva u_xbar_sva (.*);
