`include "abt_defs.vh"

// Checker bound into abt_miss_table, with the ports left free: slices that
// send each {core, id} miss once, a walker that answers every walk it holds
// with the key of that walk, and slices that finish only issued fills. One
// walk result, picked by the solver, carries a mark, so a stale answer shows
// at the response port. The invariants further down tie the table state to
// the misses and walks seen at the ports, which makes the response
// properties inductive.
module miss_table_formal #(
    parameter int NCORE = `ABT_NCORE,
    parameter int NID = `ABT_NID,
    parameter int NSLICE = `ABT_NSLICE,
    parameter int NCTX = `ABT_NCTX,
    parameter int NENTRY = `ABT_NCORE * `ABT_NID,
    parameter int KEY_W = `ABT_LTAG_W + `ABT_VPN_W
) (
    input logic clk,
    input logic rst_n,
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
    input logic [`ABT_XL_W-1:0] wd_xlate,
    input logic wd_fill,
    input logic [NSLICE-1:0] fd_valid,
    input logic [NSLICE*`ABT_CTX_W-1:0] fd_ctx,
    input logic rs_valid,
    input logic [`ABT_NLTAG-1:0] rs_mask,
    input logic [NCORE-1:0] wr_valid,
    input logic [NCORE-1:0] wr_ack,
    input logic [NCORE*`ABT_ID_W-1:0] wr_id,
    input logic [NCORE*`ABT_VPN_W-1:0] wr_vpn,
    input logic [NCORE*`ABT_XL_W-1:0] wr_xlate,
    input logic [`ABT_NLTAG-1:0] prot_mask,
    input logic [2:0] entry_state_reg[NENTRY],
    input logic [KEY_W-1:0] entry_key_reg[NENTRY],
    input logic [`ABT_CTX_W-1:0] entry_ctx_reg[NENTRY],
    input logic [`ABT_CORE_W+`ABT_ID_W-1:0] entry_group_reg[NENTRY],
    input logic [`ABT_ID_W-1:0] queue_reg[NENTRY],
    input logic [`ABT_ID_W-1:0] queue_head_reg[NCORE],
    input logic [`ABT_ID_W-1:0] queue_tail_reg[NCORE],
    input logic [`ABT_ID_W:0] queue_count_reg[NCORE],
    input logic candidate_valid_reg,
    input logic [`ABT_CORE_W+`ABT_ID_W-1:0] candidate_index_reg,
    input logic [KEY_W-1:0] candidate_key_reg,
    input logic [1:0] ctx_state_reg[NCTX],
    input logic [NCTX-1:0] ctx_stale_reg,
    input logic [KEY_W-1:0] ctx_key_reg[NCTX],
    input logic [`ABT_XL_W-1:0] ctx_xlate_reg[NCTX],
    input logic [`ABT_CORE_W-1:0] ctx_owner_reg[NCTX],
    input logic [2:0] owned_reg[NCORE],
    input logic ws_valid_reg,
    input logic [`ABT_CTX_W-1:0] ws_ctx_reg,
    input logic [KEY_W-1:0] ws_key_reg,
    input logic [NCORE-1:0] response_valid_reg,
    input logic [`ABT_ID_W-1:0] response_id_reg[NCORE],
    input logic [`ABT_CTX_W-1:0] response_ctx_reg[NCORE],
    input logic [`ABT_LTAG_W-1:0] response_ltag_reg[NCORE],
    input logic [NCTX-1:0] free_ready,
    input logic [NCTX-1:0] free,
    input logic [NCTX-1:0] ctx_hit
);

  localparam int CORE_W = `ABT_CORE_W;
  localparam int ID_W = `ABT_ID_W;
  localparam int VPN_W = `ABT_VPN_W;
  localparam int LTAG_W = `ABT_LTAG_W;
  localparam logic [2:0] ENTRY_FREE = 3'd0;
  localparam logic [2:0] ENTRY_NEW = 3'd1;
  localparam logic [2:0] ENTRY_WAIT = 3'd2;
  localparam logic [2:0] ENTRY_ATTACHED = 3'd3;
  localparam logic [2:0] ENTRY_SENT = 3'd4;
  localparam logic [1:0] CTX_IDLE = 2'd0;
  localparam logic [1:0] CTX_RESTART = 2'd1;
  localparam logic [1:0] CTX_WALK = 2'd2;
  localparam logic [1:0] CTX_ANSWER = 2'd3;

  logic past_valid = 1'b0;
  always_ff @(posedge clk) past_valid <= 1'b1;

  // Shadows from the ports
  logic [NENTRY-1:0] outstanding_reg;
  logic [KEY_W-1:0] miss_key_reg[NENTRY];
  logic [NCTX-1:0] in_walker_reg;
  logic [KEY_W-1:0] walk_key_reg[NCTX];
  logic [2:0] fills_reg[NCTX];
  logic [NCTX-1:0] fill_done;
  logic [NCORE-1:0] core_two;
  logic tracked_reg;
  logic stale_reg;
  logic [LTAG_W-1:0] tracked_ltag_reg;
  wire track_now = wd_valid && wd_xlate[0];
  wire [KEY_W-1:0] wd_key = walk_key_reg[wd_ctx];

  always_comb begin
    fill_done = '0;
    for (int s = 0; s < NSLICE; s++) begin
      if (fd_valid[s]) fill_done[fd_ctx[s*`ABT_CTX_W+:`ABT_CTX_W]] = 1'b1;
    end
    core_two = '0;
    for (int s = 0; s < NSLICE; s++) begin
      for (int t = s + 1; t < NSLICE; t++) begin
        if (res_valid[s] && !res_hit[s] && res_valid[t] && !res_hit[t] &&
            res_core[s*CORE_W+:CORE_W] == res_core[t*CORE_W+:CORE_W]) begin
          core_two[res_core[s*CORE_W+:CORE_W]] = 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      outstanding_reg <= '0;
      in_walker_reg   <= '0;
      for (int k = 0; k < NCTX; k++) fills_reg[k] <= 3'd0;
      tracked_reg <= 1'b0;
      stale_reg   <= 1'b0;
    end else begin
      for (int s = 0; s < NSLICE; s++) begin
        if (res_valid[s] && !res_hit[s]) begin
          outstanding_reg[{res_core[s*CORE_W+:CORE_W], res_id[s*ID_W+:ID_W]}] <= 1'b1;
          miss_key_reg[{
            res_core[s*CORE_W+:CORE_W], res_id[s*ID_W+:ID_W]
          }] <= {
            res_ltag[s*LTAG_W+:LTAG_W], res_vpn[s*VPN_W+:VPN_W]
          };
        end
      end
      for (int c = 0; c < NCORE; c++) begin
        if (wr_valid[c] && wr_ack[c]) outstanding_reg[{c[CORE_W-1:0], wr_id[c*ID_W+:ID_W]}] <= 1'b0;
      end
      if (ws_valid && ws_ready) begin
        in_walker_reg[ws_ctx] <= 1'b1;
        walk_key_reg[ws_ctx]  <= {ws_ltag, ws_vpn};
      end
      if (wd_valid) in_walker_reg[wd_ctx] <= 1'b0;
      for (int k = 0; k < NCTX; k++) begin
        fills_reg[k] <= fills_reg[k] + 3'(wd_valid && wd_ctx == k && wd_fill) - 3'(fill_done[k]);
      end
      if (track_now) begin
        tracked_reg <= 1'b1;
        tracked_ltag_reg <= wd_key[VPN_W+:LTAG_W];
      end
      if ((tracked_reg && rs_valid && rs_mask[tracked_ltag_reg]) ||
          (track_now && rs_valid && rs_mask[wd_key[VPN_W+:LTAG_W]])) begin
        stale_reg <= 1'b1;
      end
    end
  end

  // Cycles each context has been ready to free without being freed
  logic [3:0] release_wait_reg[NCTX];

  always_ff @(posedge clk) begin
    for (int k = 0; k < NCTX; k++) begin
      if (!rst_n || !free_ready[k] || free[k]) release_wait_reg[k] <= 4'd0;
      else if (release_wait_reg[k] != 4'd15) release_wait_reg[k] <= release_wait_reg[k] + 4'd1;
    end
  end

  // Environment
  always_comb begin
    if (!past_valid) assume (!rst_n);
    if (!rst_n) assume (res_valid == '0 && !wd_valid && fd_valid == '0 && !rs_valid);

    // a core has one lookup a cycle and never reuses an outstanding id
    assume (core_two == '0);
    for (int s = 0; s < NSLICE; s++) begin
      if (res_valid[s] && !res_hit[s]) begin
        assume (!outstanding_reg[{res_core[s*CORE_W+:CORE_W], res_id[s*ID_W+:ID_W]}]);
      end
    end

    // The walker answers only walks it holds, with their key and never in
    // a cycle that marks the tag, and it marks one result at most. Slices
    // finish only fills that were issued.
    if (wd_valid) begin
      assume (wd_ctx < NCTX);
      assume (in_walker_reg[wd_ctx]);
      assume (wd_xlate[1+:KEY_W] == wd_key);
      assume (!(rs_valid && rs_mask[wd_key[VPN_W+:LTAG_W]]));
      if (tracked_reg) assume (!wd_xlate[0]);
    end
    for (int k = 0; k < NCTX; k++) begin
      if (fill_done[k]) assume (fills_reg[k] != 3'd0);
      assume (fills_reg[k] != 3'd7);
    end
    for (int s = 0; s < NSLICE; s++) begin
      if (fd_valid[s]) assume (fd_ctx[s*`ABT_CTX_W+:`ABT_CTX_W] < NCTX);
      for (int t = s + 1; t < NSLICE; t++) begin
        if (fd_valid[s] && fd_valid[t]) begin
          assume (fd_ctx[s*`ABT_CTX_W+:`ABT_CTX_W] != fd_ctx[t*`ABT_CTX_W+:`ABT_CTX_W]);
        end
      end
    end

    // the engine never marks a protected tag
    if (rs_valid) assume ((rs_mask & prot_mask) == '0);
  end

  // Reachability
  always_comb begin
    if (past_valid && rst_n) begin
      cover (wr_valid[0] && wr_ack[0] && free != '0);
      cover (rs_valid && response_valid_reg != '0 && wr_valid == '0);
      cover (owned_reg[1] == `ABT_MAX_WALKS_PER_CORE && entry_state_reg[NID] == ENTRY_WAIT);
      cover (wr_valid[1] && wr_xlate[`ABT_XL_W]);
    end
  end

  function automatic logic attached(logic [2:0] state);
    return state == ENTRY_ATTACHED || state == ENTRY_SENT;
  endfunction

  function automatic logic matchable(int k);
    return ctx_state_reg[k] == CTX_WALK || ctx_state_reg[k] == CTX_RESTART ||
        (ctx_state_reg[k] == CTX_ANSWER && !ctx_stale_reg[k]);
  endfunction

  always_comb begin
    if (past_valid && !rst_n) assert (!ws_valid && wr_valid == '0);
    if (past_valid && rst_n) begin
      for (int k = 0; k < NCTX; k++) begin
        // a context frees only in a cycle with no attach, and never while
        // a miss is attached to it
        if (free[k]) assert (!(candidate_valid_reg && ctx_hit[k]));

        // one context frees a cycle, and a ready one within NCTX cycles
        if (free[k]) assert (free_ready[k] && (free & ~(NCTX'(1) << k)) == '0);
        if (free_ready[k]) assert (release_wait_reg[k] < NCTX);
        for (int e = 0; e < NENTRY; e++) begin
          if (attached(entry_state_reg[e]) && entry_ctx_reg[e] == k) begin
            assert (!free[k]);
            assert (ctx_state_reg[k] != CTX_IDLE);
          end
        end
      end

      // walks go only to a free walker context
      assert (!ws_valid || !in_walker_reg[ws_ctx]);

      // Every response answers an outstanding miss of its own core and id,
      // with a fresh translation of its own page and tag.
      for (int c = 0; c < NCORE; c++) begin
        if (wr_valid[c]) begin
          automatic int e = c * NID + wr_id[c*ID_W+:ID_W];
          assert (outstanding_reg[e]);
          assert (wr_vpn[c*VPN_W+:VPN_W] == miss_key_reg[e][VPN_W-1:0]);
          assert (wr_xlate[c*`ABT_XL_W+1+:KEY_W] == miss_key_reg[e]);
          assert (!(wr_xlate[c*`ABT_XL_W] && stale_reg));
        end
      end

      // per-core cap, counted from the contexts
      for (int c = 0; c < NCORE; c++) begin
        automatic int count = 0;
        for (int k = 0; k < NCTX; k++) begin
          if (ctx_state_reg[k] != CTX_IDLE && ctx_owner_reg[k] == c) count++;
        end
        assert (count <= `ABT_MAX_WALKS_PER_CORE);
        assert (count == int'(owned_reg[c]));
      end

      // entries follow the misses
      for (int e = 0; e < NENTRY; e++) begin
        assert (outstanding_reg[e] == (entry_state_reg[e] != ENTRY_FREE));
        assert (entry_state_reg[e] <= ENTRY_SENT);
        if (entry_state_reg[e] != ENTRY_FREE) assert (entry_key_reg[e] == miss_key_reg[e]);
        if (attached(entry_state_reg[e])) begin
          assert (entry_ctx_reg[e] < NCTX);
          assert (ctx_key_reg[entry_ctx_reg[e]] == entry_key_reg[e]);
          assert (ctx_state_reg[entry_ctx_reg[e]] != CTX_IDLE);
          assert (!(ctx_state_reg[entry_ctx_reg[e]] == CTX_ANSWER && ctx_stale_reg[entry_ctx_reg[e]]));
        end
        if (entry_state_reg[e] == ENTRY_SENT) begin
          assert (response_valid_reg[e/NID] && response_id_reg[e/NID] == e % NID);
        end
        if (entry_state_reg[e] == ENTRY_WAIT) begin
          assert (entry_state_reg[entry_group_reg[e]] == ENTRY_WAIT);
          assert (entry_group_reg[entry_group_reg[e]] == entry_group_reg[e]);
          for (int k = 0; k < NCTX; k++) begin
            if (matchable(k)) assert (ctx_key_reg[k] != entry_key_reg[e]);
          end
          for (int f = 0; f < NENTRY; f++) begin
            if (entry_state_reg[f] == ENTRY_WAIT) begin
              assert ((entry_key_reg[f] == entry_key_reg[e]) ==
                      (entry_group_reg[f] == entry_group_reg[e]));
            end
          end
        end

        // a NEW miss waits in its core queue or is under compare, once
        begin
          automatic int c = e / NID;
          automatic int places = 0;
          for (int j = 0; j < NID; j++) begin
            if (j < queue_count_reg[c] && queue_reg[c*NID+((queue_head_reg[c]+j)%NID)] == e % NID)
              places++;
          end
          if (candidate_valid_reg && candidate_index_reg == e) places++;
          assert (places == (entry_state_reg[e] == ENTRY_NEW ? 1 : 0));
        end
      end
      for (int c = 0; c < NCORE; c++) begin
        assert (queue_count_reg[c] <= NID);
        assert (queue_tail_reg[c] == ID_W'(queue_head_reg[c] + queue_count_reg[c]));
      end
      if (candidate_valid_reg) assert (candidate_key_reg == entry_key_reg[candidate_index_reg]);

      // one live walk per key, and walks carry their key to the walker
      for (int k = 0; k < NCTX; k++) begin
        for (int j = k + 1; j < NCTX; j++) begin
          if (matchable(k) && matchable(j)) assert (ctx_key_reg[k] != ctx_key_reg[j]);
        end
        if (in_walker_reg[k]) assert (ctx_state_reg[k] == CTX_WALK);
        if (ctx_stale_reg[k])
          assert (ctx_state_reg[k] == CTX_ANSWER || ctx_state_reg[k] == CTX_IDLE);
        if (ctx_state_reg[k] == CTX_ANSWER) begin
          assert (ctx_xlate_reg[k][1+:KEY_W] == ctx_key_reg[k]);
          assert (!ctx_xlate_reg[k][0] || tracked_reg);
          assert (!ctx_xlate_reg[k][0] || ctx_key_reg[k][VPN_W+:LTAG_W] == tracked_ltag_reg);
          assert (!(ctx_xlate_reg[k][0] && stale_reg) || ctx_stale_reg[k]);
        end
      end
      for (int k = 0; k < NCTX; k++) begin
        if (in_walker_reg[k]) assert (walk_key_reg[k] == ctx_key_reg[k]);
      end
      assert (!stale_reg || tracked_reg);
      if (ws_valid_reg) begin
        assert (ws_ctx_reg < NCTX);
        assert (ctx_state_reg[ws_ctx_reg] == CTX_WALK && !in_walker_reg[ws_ctx_reg]);
        assert (ws_key_reg == ctx_key_reg[ws_ctx_reg]);
      end

      // held responses
      for (int c = 0; c < NCORE; c++) begin
        if (response_valid_reg[c]) begin
          automatic int e = c * NID + response_id_reg[c];
          assert (entry_state_reg[e] == ENTRY_SENT);
          assert (response_ctx_reg[c] < NCTX);
          assert (response_ctx_reg[c] == entry_ctx_reg[e]);
          assert (response_ltag_reg[c] == entry_key_reg[e][VPN_W+:LTAG_W]);
          assert (ctx_state_reg[response_ctx_reg[c]] == CTX_ANSWER);
        end
      end
    end
  end

endmodule

bind abt_miss_table miss_table_formal u_formal (.*);

// The arrival order of the miss table stays a total order, so the oldest
// eligible miss is unique.
module miss_table_formal_age #(
    parameter int N = 4
) (
    input logic clk,
    input logic rst_n,
    input logic [N*N-1:0] ahead,
    input logic [N-1:0] eligible,
    input logic [N-1:0] pick
);

  logic past_valid = 1'b0;
  always_ff @(posedge clk) past_valid <= 1'b1;

  always_comb begin
    if (past_valid && rst_n) begin
      for (int a = 0; a < N; a++) begin
        for (int b = 0; b < N; b++) begin
          for (int c = 0; c < N; c++) begin
            if (a != b && b != c && a != c) begin
              assert (!(ahead[b*N+a] && ahead[c*N+b] && ahead[a*N+c]));
            end
          end
        end
      end
      assert (eligible == '0 || (pick != '0 && (pick & (pick - 1'b1)) == '0));
    end
  end

endmodule

bind abt_miss_age miss_table_formal_age #(.N(N)) u_formal_age (.*);
