// Assertions for the miss table, bound into every instance
`include "abt_defs.vh"

module abt_miss_table_sva #(
    parameter int NCORE = `ABT_NCORE,
    parameter int NSLICE = `ABT_NSLICE,
    parameter int NID = `ABT_NID,
    parameter int NCTX = `ABT_NCTX,
    parameter int NENTRY = NCORE * NID,
    parameter int KEY_W = `ABT_LTAG_W + `ABT_VPN_W,
    // a new miss is compared within one pass over every queued miss
    parameter int COMPARE_BOUND = NENTRY + NCORE,
    parameter int SETTLE = 3
) (
    input logic clk,
    input logic rst_n,

    // ports
    input logic [NSLICE-1:0] res_valid,
    input logic [NSLICE-1:0] res_hit,
    input logic [NSLICE*`ABT_CORE_W-1:0] res_core,
    input logic [NSLICE*`ABT_ID_W-1:0] res_id,
    input logic [NSLICE*`ABT_VPN_W-1:0] res_vpn,
    input logic [NSLICE*`ABT_LTAG_W-1:0] res_ltag,
    input logic ws_valid,
    input logic ws_ready,
    input logic [`ABT_CTX_W-1:0] ws_ctx,
    input logic [`ABT_VPN_W-1:0] ws_vpn,
    input logic [`ABT_LTAG_W-1:0] ws_ltag,
    input logic wd_valid,
    input logic [`ABT_CTX_W-1:0] wd_ctx,
    input logic [NSLICE-1:0] fd_valid,
    input logic [NSLICE*`ABT_CTX_W-1:0] fd_ctx,
    input logic rs_valid,
    input logic [`ABT_NLTAG-1:0] rs_mask,
    input logic [`ABT_NLTAG-1:0] prot_mask,
    input logic [NCORE-1:0] wr_valid,
    input logic [NCORE-1:0] wr_ack,
    input logic [NCORE*`ABT_ID_W-1:0] wr_id,
    input logic [NCORE*`ABT_VPN_W-1:0] wr_vpn,
    input logic [`ABT_NLTAG-1:0] hold_mask,
    input logic [NCTX-1:0] ctx_busy,

    // internal state
    input logic [2:0] entry_state_reg[NENTRY],
    input logic [KEY_W-1:0] entry_key_reg[NENTRY],
    input logic [`ABT_CTX_W-1:0] entry_ctx_reg[NENTRY],
    input logic [1:0] ctx_state_reg[NCTX],
    input logic [NCTX-1:0] ctx_stale_reg,
    input logic [KEY_W-1:0] ctx_key_reg[NCTX],
    input logic [`ABT_CORE_W-1:0] ctx_owner_reg[NCTX],
    input logic [2:0] ctx_marks_reg[NCTX],
    input logic [2:0] ctx_fills_reg[NCTX],
    input logic [2:0] owned_reg[NCORE],
    input logic [NCTX-1:0] free_ready,
    input logic [NCTX-1:0] free,
    input logic [`ABT_ID_W:0] queue_count_reg[NCORE],
    input logic [NCORE-1:0] queue_push,
    input logic [NCORE-1:0] queue_pop
);

  localparam logic [2:0] ENTRY_FREE = 3'd0;
  localparam logic [2:0] ENTRY_NEW = 3'd1;
  localparam logic [2:0] ENTRY_WAIT = 3'd2;
  localparam logic [2:0] ENTRY_ATTACHED = 3'd3;
  localparam logic [2:0] ENTRY_SENT = 3'd4;
  localparam logic [1:0] CTX_IDLE = 2'd0;
  localparam logic [1:0] CTX_WALK = 2'd2;
  localparam logic [1:0] CTX_ANSWER = 2'd3;

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // Shadow of every miss, written from the ports only
  logic [NENTRY-1:0] outstanding;
  logic [KEY_W-1:0] shadow_key[NENTRY];
  logic [NENTRY-1:0] arrive;
  logic [KEY_W-1:0] arrive_key[NENTRY];
  logic [NCORE-1:0] fire;
  logic [NCTX-1:0] in_walker;
  logic [NCTX-1:0] fill_done;
  int unsigned cycle;
  int unsigned arrive_cycle[NENTRY];
  int unsigned fill_cycle[NCTX];
  logic [NCTX-1:0] filled;

  always_comb begin
    arrive = '0;
    for (int e = 0; e < NENTRY; e++) arrive_key[e] = '0;
    for (int s = 0; s < NSLICE; s++) begin
      if (res_valid[s] && !res_hit[s]) begin
        arrive[{res_core[s*`ABT_CORE_W+:`ABT_CORE_W], res_id[s*`ABT_ID_W+:`ABT_ID_W]}] = 1'b1;
        arrive_key[{
          res_core[s*`ABT_CORE_W+:`ABT_CORE_W], res_id[s*`ABT_ID_W+:`ABT_ID_W]
        }] = {
          res_ltag[s*`ABT_LTAG_W+:`ABT_LTAG_W], res_vpn[s*`ABT_VPN_W+:`ABT_VPN_W]
        };
      end
    end
    fire = wr_valid & wr_ack;
    fill_done = '0;
    for (int s = 0; s < NSLICE; s++) begin
      if (fd_valid[s]) fill_done[fd_ctx[s*`ABT_CTX_W+:`ABT_CTX_W]] = 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      outstanding <= '0;
      in_walker <= '0;
      filled <= '0;
      cycle <= 0;
    end else begin
      cycle <= cycle + 1;
      for (int e = 0; e < NENTRY; e++) begin
        if (arrive[e]) begin
          outstanding[e]  <= 1'b1;
          shadow_key[e]   <= arrive_key[e];
          arrive_cycle[e] <= cycle;
        end
      end
      for (int c = 0; c < NCORE; c++) begin
        if (fire[c]) outstanding[{c[`ABT_CORE_W-1:0], wr_id[c*`ABT_ID_W+:`ABT_ID_W]}] <= 1'b0;
      end
      if (ws_valid && ws_ready) in_walker[ws_ctx] <= 1'b1;
      if (wd_valid) in_walker[wd_ctx] <= 1'b0;
      for (int k = 0; k < NCTX; k++) begin
        if (fill_done[k]) begin
          fill_cycle[k] <= cycle;
          filled[k] <= 1'b1;
        end else if (ws_valid && ws_ready && int'(ws_ctx) == k) begin
          filled[k] <= 1'b0;
        end
      end
    end
  end

  // Cycles each context has been ready to free without being freed
  int unsigned release_wait[NCTX];
  int unsigned release_wait_max;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int k = 0; k < NCTX; k++) release_wait[k] <= 0;
      release_wait_max <= 0;
    end else begin
      for (int k = 0; k < NCTX; k++) begin
        release_wait[k] <= free_ready[k] && !free[k] ? release_wait[k] + 1 : 0;
        if (free[k] && release_wait[k] > release_wait_max) release_wait_max <= release_wait[k];
      end
    end
  end

  final $display("FIGURE miss_release_wait_max=%0d", release_wait_max);

  // Registered copies for the loops below, which must not use sampled
  // functions (Verilator 5.052 evaluates some of them wrongly there)
  logic [NCORE-1:0] wr_wait_q;
  logic [NCORE*`ABT_ID_W-1:0] wr_id_q;

  always_ff @(posedge clk) begin
    wr_wait_q <= rst_n ? wr_valid & ~wr_ack : '0;
    wr_id_q   <= wr_id;
  end

  // Misses in and responses out
  generate
    for (genvar s = 0; s < NSLICE; s++) begin : g_slice
      for (genvar t = s + 1; t < NSLICE; t++) begin : g_other
        a_one_miss_per_core :
        assert property (res_valid[s] && !res_hit[s] && res_valid[t] && !res_hit[t] |->
            res_core[s*`ABT_CORE_W+:`ABT_CORE_W] != res_core[t*`ABT_CORE_W+:`ABT_CORE_W]);
      end
    end

    for (genvar e = 0; e < NENTRY; e++) begin : g_entry
      a_id_not_reused :
      assert property (arrive[e] |-> !outstanding[e]);
      a_entry_tracks_miss :
      assert property (outstanding[e] == (entry_state_reg[e] != ENTRY_FREE));
      a_attached_to_busy_walk :
      assert property (entry_state_reg[e] == ENTRY_ATTACHED || entry_state_reg[e] == ENTRY_SENT
          |-> ctx_state_reg[entry_ctx_reg[e]] != CTX_IDLE);
      a_new_compared_in_time :
      assert property (entry_state_reg[e] == ENTRY_NEW |-> cycle - arrive_cycle[e] <= COMPARE_BOUND);
      for (genvar k = 0; k < NCTX; k++) begin : g_ctx
        a_waiting_not_walked :
        assert property (entry_state_reg[e] == ENTRY_WAIT && ctx_state_reg[k] != CTX_IDLE &&
            !(ctx_state_reg[k] == CTX_ANSWER && ctx_stale_reg[k]) |->
            entry_key_reg[e] != ctx_key_reg[k]);
      end
    end

    for (genvar c = 0; c < NCORE; c++) begin : g_core
      a_response_once :
      assert property (wr_valid[c] |->
          outstanding[{c[`ABT_CORE_W-1:0], wr_id[c*`ABT_ID_W+:`ABT_ID_W]}] &&
          entry_state_reg[{c[`ABT_CORE_W-1:0], wr_id[c*`ABT_ID_W+:`ABT_ID_W]}] == ENTRY_SENT);
      a_response_own_vpn :
      assert property (wr_valid[c] |-> wr_vpn[c*`ABT_VPN_W+:`ABT_VPN_W] ==
          shadow_key[{c[`ABT_CORE_W-1:0], wr_id[c*`ABT_ID_W+:`ABT_ID_W]}][`ABT_VPN_W-1:0]);
      // only a restart mark may withdraw a response
      a_response_held :
      assert property (wr_wait_q[c] |-> (wr_valid[c] &&
          wr_id[c*`ABT_ID_W+:`ABT_ID_W] == wr_id_q[c*`ABT_ID_W+:`ABT_ID_W]) || rs_valid);
      a_owned_cap :
      assert property (owned_reg[c] <= `ABT_MAX_WALKS_PER_CORE);
    end

    // Walk contexts
    for (genvar k = 0; k < NCTX; k++) begin : g_ctx
      a_busy_state :
      assert property (ctx_busy[k] == (ctx_state_reg[k] != CTX_IDLE));
      a_marks_limit :
      assert property (ctx_marks_reg[k] <= 3'd4);
      a_fill_count :
      assert property (fill_done[k] |-> ctx_fills_reg[k] != 3'd0);
      a_fill_no_overflow :
      assert property (ctx_fills_reg[k] != 3'd7);
      a_prot_held :
      assert property (ctx_marks_reg[k] == 3'd4 && ctx_state_reg[k] != CTX_IDLE |->
          prot_mask[ctx_key_reg[k][`ABT_VPN_W+:`ABT_LTAG_W]]);
      a_walk_done_expected :
      assert property (wd_valid && wd_ctx == k |-> ctx_state_reg[k] == CTX_WALK);
      a_wd_not_marked :
      assert property (wd_valid && wd_ctx == k |->
          !(rs_valid && rs_mask[ctx_key_reg[k][`ABT_VPN_W+:`ABT_LTAG_W]]));
      a_wd_from_walker :
      assert property (wd_valid && wd_ctx == k |-> in_walker[k]);
      a_ws_to_idle_walker :
      assert property (ws_valid && ws_ctx == k |-> !in_walker[k]);
      a_free_unattached :
      assert property (free[k] |-> ctx_state_reg[k] == CTX_ANSWER && ctx_fills_reg[k] == 3'd0);

      // A context ready to free is freed within NCTX cycles, whatever the
      // other contexts do, so a finished walk stops counting against the cap.
      a_free_in_time :
      assert property (free_ready[k] |-> release_wait[k] < NCTX);
      c_free_waited :
      cover property (free[k] && release_wait[k] >= 4);

      // A context that filled must outlive every miss that could have read
      // the set before the fill.
      for (genvar e = 0; e < NENTRY; e++) begin : g_settle
        a_free_no_miss_left :
        assert property (free[k] |-> !((entry_state_reg[e] == ENTRY_ATTACHED ||
            entry_state_reg[e] == ENTRY_SENT) && entry_ctx_reg[e] == k));
        a_fill_settled :
        assert property (free[k] && !ctx_stale_reg[k] && filled[k] &&
            entry_state_reg[e] == ENTRY_NEW && entry_key_reg[e] == ctx_key_reg[k] |->
            arrive_cycle[e] > fill_cycle[k] + SETTLE);
      end

      for (genvar j = k + 1; j < NCTX; j++) begin : g_pair
        a_one_walk_per_key :
        assert property (ctx_state_reg[k] != CTX_IDLE && ctx_state_reg[j] != CTX_IDLE &&
            !(ctx_state_reg[k] == CTX_ANSWER && ctx_stale_reg[k]) &&
            !(ctx_state_reg[j] == CTX_ANSWER && ctx_stale_reg[j]) |->
            ctx_key_reg[k] != ctx_key_reg[j]);
      end
    end
  endgenerate

  // owner counts match the contexts
  always_comb begin
    if (rst_n) begin
      for (int c = 0; c < NCORE; c++) begin
        automatic int count = 0;
        for (int k = 0; k < NCTX; k++) begin
          if (ctx_state_reg[k] != CTX_IDLE && int'(ctx_owner_reg[k]) == c) count++;
        end
        a_owned_count : assert (count == int'(owned_reg[c]));
      end
    end
  end

  // Handshakes and masks
  a_ws_held :
  assert property (ws_valid && !ws_ready |=> ws_valid && $stable(
      ws_ctx
  ) && $stable(
      ws_vpn
  ) && $stable(
      ws_ltag
  ));
  a_prot_held_tags :
  assert property ((prot_mask & ~hold_mask) == '0);
  a_one_free :
  assert property ($onehot0(free));
  a_quiet_in_reset :
  assert property (@(posedge clk) disable iff (1'b0) !rst_n |-> !ws_valid && wr_valid == '0);

  // New-miss queues, NID deep per core
  for (genvar c = 0; c < NCORE; c++) begin : g_queue
    a_queue_depth :
    assert property (queue_count_reg[c] <= (`ABT_ID_W + 1)'(NID));
    a_queue_no_overflow :
    assert property (queue_push[c] && !queue_pop[c] |-> queue_count_reg[c] < (`ABT_ID_W + 1)'(NID));
    a_queue_no_underflow :
    assert property (queue_pop[c] |-> queue_count_reg[c] != '0);
  end

endmodule

bind abt_miss_table abt_miss_table_sva u_sva (
    .clk(clk),
    .rst_n(rst_n),
    .res_valid(res_valid),
    .res_hit(res_hit),
    .res_core(res_core),
    .res_id(res_id),
    .res_vpn(res_vpn),
    .res_ltag(res_ltag),
    .ws_valid(ws_valid),
    .ws_ready(ws_ready),
    .ws_ctx(ws_ctx),
    .ws_vpn(ws_vpn),
    .ws_ltag(ws_ltag),
    .wd_valid(wd_valid),
    .wd_ctx(wd_ctx),
    .fd_valid(fd_valid),
    .fd_ctx(fd_ctx),
    .rs_valid(rs_valid),
    .rs_mask(rs_mask),
    .prot_mask(prot_mask),
    .wr_valid(wr_valid),
    .wr_ack(wr_ack),
    .wr_id(wr_id),
    .wr_vpn(wr_vpn),
    .hold_mask(hold_mask),
    .ctx_busy(ctx_busy),
    .entry_state_reg(entry_state_reg),
    .entry_key_reg(entry_key_reg),
    .entry_ctx_reg(entry_ctx_reg),
    .ctx_state_reg(ctx_state_reg),
    .ctx_stale_reg(ctx_stale_reg),
    .ctx_key_reg(ctx_key_reg),
    .ctx_owner_reg(ctx_owner_reg),
    .ctx_marks_reg(ctx_marks_reg),
    .ctx_fills_reg(ctx_fills_reg),
    .owned_reg(owned_reg),
    .free_ready(free_ready),
    .free(free),
    .queue_count_reg(queue_count_reg),
    .queue_push(queue_push),
    .queue_pop(queue_pop)
);
