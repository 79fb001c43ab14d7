`include "abt_defs.vh"

// Miss coalescer and walk scheduler. Each slice miss is parked in its
// {core, id} entry and compared, one per cycle and round-robin by core, with
// the walk contexts, so that misses to one page and local tag share a walk.
// A miss that finds no walk waits, and a free context goes to the oldest
// waiting miss whose core owns fewer than six walks. A finished walk answers
// each attached miss once, and its context frees only after its fill has
// landed and every lookup that could have missed that fill has been compared.
module abt_miss_table (
    input wire clk,
    input wire rst_n,

    // lookup results from the slices (cycle 2), misses only are taken
    input wire [`ABT_NSLICE-1:0] res_valid,
    input wire [`ABT_NSLICE-1:0] res_hit,
    input wire [`ABT_NSLICE*`ABT_CORE_W-1:0] res_core,
    input wire [`ABT_NSLICE*`ABT_ID_W-1:0] res_id,
    input wire [`ABT_NSLICE*`ABT_VPN_W-1:0] res_vpn,
    input wire [`ABT_NSLICE*`ABT_LTAG_W-1:0] res_ltag,

    // walk start
    output wire ws_valid,
    input wire ws_ready,
    output wire [`ABT_CTX_W-1:0] ws_ctx,
    output wire [`ABT_VPN_W-1:0] ws_vpn,
    output wire [`ABT_LTAG_W-1:0] ws_ltag,

    // walk done
    input wire wd_valid,
    input wire [`ABT_CTX_W-1:0] wd_ctx,
    input wire [`ABT_FAULT_W-1:0] wd_fault,
    input wire wd_implicit,
    input wire [`ABT_GPA_W-1:0] wd_gpa,
    input wire [`ABT_XL_W-1:0] wd_xlate,
    input wire wd_fill,

    // fill written or dropped in a slice
    input wire [`ABT_NSLICE-1:0] fd_valid,
    input wire [`ABT_NSLICE*`ABT_CTX_W-1:0] fd_ctx,

    // restart marks from the shootdown engine
    input wire rs_valid,
    input wire [`ABT_NLTAG-1:0] rs_mask,
    output wire [`ABT_NLTAG-1:0] prot_mask,

    // responses to the core ports
    output wire [`ABT_NCORE-1:0] wr_valid,
    output wire [`ABT_NCORE-1:0] wr_pending,
    input wire [`ABT_NCORE-1:0] wr_ack,
    output wire [`ABT_NCORE*`ABT_ID_W-1:0] wr_id,
    output wire [`ABT_NCORE*`ABT_FAULT_W-1:0] wr_fault,
    output wire [`ABT_NCORE-1:0] wr_implicit,
    output wire [`ABT_NCORE*`ABT_GPA_W-1:0] wr_gpa,
    output wire [`ABT_NCORE*`ABT_XL_W-1:0] wr_xlate,
    output wire [`ABT_NCORE*`ABT_VPN_W-1:0] wr_vpn,

    // tag holders and status
    output wire [`ABT_NLTAG-1:0] hold_mask,
    output wire [ `ABT_NCTX-1:0] ctx_busy
);

  localparam integer NCORE = `ABT_NCORE;
  localparam integer NSLICE = `ABT_NSLICE;
  localparam integer NID = `ABT_NID;
  localparam integer NCTX = `ABT_NCTX;
  localparam integer NLTAG = `ABT_NLTAG;
  localparam integer CORE_W = `ABT_CORE_W;
  localparam integer ID_W = `ABT_ID_W;
  localparam integer CTX_W = `ABT_CTX_W;
  localparam integer VPN_W = `ABT_VPN_W;
  localparam integer LTAG_W = `ABT_LTAG_W;
  localparam integer NENTRY = NCORE * NID;
  localparam integer ENTRY_W = CORE_W + ID_W;
  localparam integer KEY_W = LTAG_W + VPN_W;

  localparam [2:0] MAX_OWNED = `ABT_MAX_WALKS_PER_CORE;
  localparam [2:0] RESTART_LIMIT = 3'd4;

  // A lookup that read the set before a fill write reaches us at most this
  // many cycles after the fill-done pulse.
  localparam [1:0] FILL_SETTLE = 2'd3;

  // entry states
  localparam [2:0] ENTRY_FREE = 3'd0;
  localparam [2:0] ENTRY_NEW = 3'd1;
  localparam [2:0] ENTRY_WAIT = 3'd2;
  localparam [2:0] ENTRY_ATTACHED = 3'd3;
  localparam [2:0] ENTRY_SENT = 3'd4;

  // context states
  localparam [1:0] CTX_IDLE = 2'd0;
  localparam [1:0] CTX_RESTART = 2'd1;
  localparam [1:0] CTX_WALK = 2'd2;
  localparam [1:0] CTX_ANSWER = 2'd3;

  integer c;
  integer e;
  integer k;
  integer s;

  // State

  // entries by {core, id}, keyed by {ltag, vpn}
  reg [2:0] entry_state_reg[0:NENTRY-1];
  reg [KEY_W-1:0] entry_key_reg[0:NENTRY-1];
  reg [CTX_W-1:0] entry_ctx_reg[0:NENTRY-1];
  reg [ENTRY_W-1:0] entry_group_reg[0:NENTRY-1];

  // new-miss queues, one per core, holding ids in arrival order
  reg [ID_W-1:0] queue_reg[0:NENTRY-1];
  reg [ID_W-1:0] queue_head_reg[0:NCORE-1];
  reg [ID_W-1:0] queue_tail_reg[0:NCORE-1];
  reg [ID_W:0] queue_count_reg[0:NCORE-1];

  // miss under compare
  reg candidate_valid_reg;
  reg [ENTRY_W-1:0] candidate_index_reg;
  reg [KEY_W-1:0] candidate_key_reg;

  // walk contexts
  reg [1:0] ctx_state_reg[0:NCTX-1];
  reg [NCTX-1:0] ctx_stale_reg;
  reg [KEY_W-1:0] ctx_key_reg[0:NCTX-1];
  reg [CORE_W-1:0] ctx_owner_reg[0:NCTX-1];
  reg [2:0] ctx_marks_reg[0:NCTX-1];
  reg [2:0] ctx_fills_reg[0:NCTX-1];
  reg [1:0] ctx_settle_reg[0:NCTX-1];
  reg [NENTRY-1:0] ctx_pending_reg[0:NCTX-1];
  reg [`ABT_FAULT_W-1:0] ctx_fault_reg[0:NCTX-1];
  reg ctx_implicit_reg[0:NCTX-1];
  reg [`ABT_GPA_W-1:0] ctx_gpa_reg[0:NCTX-1];
  reg [`ABT_XL_W-1:0] ctx_xlate_reg[0:NCTX-1];

  // walks owned per core
  reg [2:0] owned_reg[0:NCORE-1];

  // walk start
  reg ws_valid_reg;
  reg [CTX_W-1:0] ws_ctx_reg;
  reg [KEY_W-1:0] ws_key_reg;

  // response held for each core
  reg [NCORE-1:0] response_valid_reg;
  reg [ID_W-1:0] response_id_reg[0:NCORE-1];
  reg [CTX_W-1:0] response_ctx_reg[0:NCORE-1];
  reg [LTAG_W-1:0] response_ltag_reg[0:NCORE-1];

  // Arrivals

  reg [NCORE-1:0] arrive;
  reg [ID_W-1:0] arrive_id[0:NCORE-1];
  reg [KEY_W-1:0] arrive_key[0:NCORE-1];
  reg [NENTRY-1:0] arrive_entry;

  always @(*) begin
    for (c = 0; c < NCORE; c = c + 1) begin
      arrive[c] = 1'b0;
      arrive_id[c] = {ID_W{1'b0}};
      arrive_key[c] = {KEY_W{1'b0}};
      for (s = 0; s < NSLICE; s = s + 1) begin
        if (res_valid[s] && !res_hit[s] && res_core[s*CORE_W+:CORE_W] == c[CORE_W-1:0]) begin
          arrive[c] = 1'b1;
          arrive_id[c] = arrive_id[c] | res_id[s*ID_W+:ID_W];
          arrive_key[c] = arrive_key[c] | {res_ltag[s*LTAG_W+:LTAG_W], res_vpn[s*VPN_W+:VPN_W]};
        end
      end
    end
    for (e = 0; e < NENTRY; e = e + 1) begin
      arrive_entry[e] = arrive[e/NID] && arrive_id[e/NID] == e[ID_W-1:0];
    end
  end

  // Pick of the next miss to compare

  reg [NCORE-1:0] queue_busy;
  reg [NCORE-1:0] queue_push;
  reg [NCORE-1:0] queue_pop;
  reg [ID_W-1:0] queue_first;
  wire [NCORE-1:0] compare_grant;
  reg candidate_next_valid;
  reg [ENTRY_W-1:0] candidate_next_index;
  reg [KEY_W-1:0] candidate_next_key;

  always @(*) begin
    for (c = 0; c < NCORE; c = c + 1) begin
      queue_busy[c] = queue_count_reg[c] != {(ID_W + 1) {1'b0}};
    end
  end

  abt_rr_arbiter #(
      .N(NCORE)
  ) u_compare_arbiter (
      .clk(clk),
      .rst_n(rst_n),
      .req(queue_busy | arrive),
      .advance(1'b1),
      .grant(compare_grant)
  );

  // An arrival goes straight to compare when its queue is empty and its
  // core wins, which saves a cycle on a lightly loaded table.
  always @(*) begin
    candidate_next_valid = |(queue_busy | arrive);
    candidate_next_index = {ENTRY_W{1'b0}};
    candidate_next_key   = {KEY_W{1'b0}};
    for (c = 0; c < NCORE; c = c + 1) begin
      queue_first   = queue_reg[{c[CORE_W-1:0], queue_head_reg[c]}];
      queue_pop[c]  = compare_grant[c] && queue_busy[c];
      queue_push[c] = arrive[c] && !(compare_grant[c] && !queue_busy[c]);
      if (compare_grant[c]) begin
        if (queue_busy[c]) begin
          candidate_next_index = {c[CORE_W-1:0], queue_first};
          candidate_next_key   = entry_key_reg[{c[CORE_W-1:0], queue_first}];
        end else begin
          candidate_next_index = {c[CORE_W-1:0], arrive_id[c]};
          candidate_next_key   = arrive_key[c];
        end
      end
    end
  end

  // Compare against the contexts and the waiting misses

  reg [NCTX-1:0] ctx_matchable;
  reg [NCTX-1:0] ctx_hit;
  reg [NENTRY-1:0] wait_hit;
  reg [NENTRY-1:0] compared;
  reg [CTX_W-1:0] hit_ctx;
  reg [ENTRY_W-1:0] hit_group;
  wire [CORE_W-1:0] candidate_core;
  wire candidate_new;

  always @(*) begin
    hit_ctx = {CTX_W{1'b0}};
    for (k = 0; k < NCTX; k = k + 1) begin
      ctx_matchable[k] = ctx_state_reg[k] == CTX_WALK || ctx_state_reg[k] == CTX_RESTART ||
          (ctx_state_reg[k] == CTX_ANSWER && !ctx_stale_reg[k]);
      ctx_hit[k] = candidate_valid_reg && ctx_matchable[k] && ctx_key_reg[k] == candidate_key_reg;
      if (ctx_hit[k]) begin
        hit_ctx = hit_ctx | k[CTX_W-1:0];
      end
    end
    hit_group = {ENTRY_W{1'b0}};
    for (e = 0; e < NENTRY; e = e + 1) begin
      wait_hit[e] = candidate_valid_reg && entry_state_reg[e] == ENTRY_WAIT &&
          entry_key_reg[e] == candidate_key_reg;
      compared[e] = candidate_valid_reg && candidate_index_reg == e[ENTRY_W-1:0];
      if (wait_hit[e]) begin
        hit_group = hit_group | entry_group_reg[e];
      end
    end
  end

  assign candidate_core = candidate_index_reg[ENTRY_W-1:ID_W];
  assign candidate_new  = candidate_valid_reg && !(|ctx_hit) && !(|wait_hit);

  // Restart marks

  reg [NCTX-1:0] marked;
  reg [NCTX-1:0] ctx_attached;

  always @(*) begin
    for (k = 0; k < NCTX; k = k + 1) begin
      marked[k] = rs_valid && rs_mask[ctx_key_reg[k][VPN_W+:LTAG_W]];
      ctx_attached[k] = 1'b0;
    end
    for (e = 0; e < NENTRY; e = e + 1) begin
      if (entry_state_reg[e] == ENTRY_ATTACHED || entry_state_reg[e] == ENTRY_SENT) begin
        ctx_attached[entry_ctx_reg[e]] = 1'b1;
      end
    end
  end

  // Walk start, restarts ahead of new walks

  reg [NCTX-1:0] restart_request;
  reg [NCTX-1:0] idle;
  reg [CTX_W-1:0] restart_ctx;
  reg [CTX_W-1:0] alloc_ctx;
  wire restart_seen;
  wire idle_seen;
  reg [NENTRY-1:0] eligible;
  wire [NENTRY-1:0] oldest;
  reg [KEY_W-1:0] oldest_key;
  reg [ENTRY_W-1:0] oldest_group;
  reg [CORE_W-1:0] oldest_core;
  wire ws_open;
  wire start_restart;
  wire alloc_wait;
  wire alloc_candidate;
  wire alloc;
  wire [KEY_W-1:0] alloc_key;
  wire [CORE_W-1:0] alloc_owner;
  wire candidate_to_alloc;

  // lowest restart and lowest idle context
  always @(*) begin
    for (k = 0; k < NCTX; k = k + 1) begin
      restart_request[k] = ctx_state_reg[k] == CTX_RESTART;
      idle[k] = ctx_state_reg[k] == CTX_IDLE;
    end
    restart_ctx = {CTX_W{1'b0}};
    alloc_ctx   = {CTX_W{1'b0}};
    for (k = 0; k < NCTX; k = k + 1) begin
      if (restart_request[k] && !(|(restart_request & ({NCTX{1'b1}} >> (NCTX - k))))) begin
        restart_ctx = restart_ctx | k[CTX_W-1:0];
      end
      if (idle[k] && !(|(idle & ({NCTX{1'b1}} >> (NCTX - k))))) begin
        alloc_ctx = alloc_ctx | k[CTX_W-1:0];
      end
    end
    for (e = 0; e < NENTRY; e = e + 1) begin
      eligible[e] = entry_state_reg[e] == ENTRY_WAIT && owned_reg[e/NID] < MAX_OWNED;
    end
  end

  assign restart_seen = |restart_request;
  assign idle_seen = |idle;

  abt_miss_age #(
      .N(NENTRY)
  ) u_age (
      .clk(clk),
      .rst_n(rst_n),
      .insert(arrive_entry),
      .eligible(eligible),
      .pick(oldest)
  );

  always @(*) begin
    oldest_key   = {KEY_W{1'b0}};
    oldest_group = {ENTRY_W{1'b0}};
    oldest_core  = {CORE_W{1'b0}};
    for (e = 0; e < NENTRY; e = e + 1) begin
      if (oldest[e]) begin
        oldest_key   = oldest_key | entry_key_reg[e];
        oldest_group = oldest_group | entry_group_reg[e];
        oldest_core  = oldest_core | e[ENTRY_W-1:ID_W];
      end
    end
  end

  // Waiting misses go first. The miss under compare takes a context directly
  // only when none of them is eligible, because its compare result comes too
  // late for the age pick.
  assign ws_open = !ws_valid_reg || ws_ready;
  assign start_restart = ws_open && restart_seen;
  assign alloc_wait = ws_open && !restart_seen && idle_seen && (|eligible);
  assign alloc_candidate = ws_open && !restart_seen && idle_seen && !(|eligible) &&
      candidate_new && owned_reg[candidate_core] < MAX_OWNED;
  assign alloc = alloc_wait || alloc_candidate;
  assign alloc_key = alloc_wait ? oldest_key : candidate_key_reg;
  assign alloc_owner = alloc_wait ? oldest_core : candidate_core;
  assign candidate_to_alloc = alloc_candidate ||
      (alloc_wait && (|wait_hit) && hit_group == oldest_group);

  always @(posedge clk) begin
    if (!rst_n) begin
      ws_valid_reg <= 1'b0;
    end else if (ws_open) begin
      ws_valid_reg <= start_restart || alloc;
    end
  end

  always @(posedge clk) begin
    if (ws_open) begin
      ws_ctx_reg <= start_restart ? restart_ctx : alloc_ctx;
      ws_key_reg <= start_restart ? ctx_key_reg[restart_ctx] : alloc_key;
    end
  end

  assign ws_valid = rst_n && ws_valid_reg;
  assign ws_ctx   = ws_ctx_reg;
  assign ws_vpn   = ws_key_reg[VPN_W-1:0];
  assign ws_ltag  = ws_key_reg[VPN_W+:LTAG_W];

  // Responses, one per core per cycle

  reg [  NCTX-1:0] answering;
  reg [ NCORE-1:0] cancel;
  reg [ NCORE-1:0] response_fire;
  reg [ NCORE-1:0] response_open;
  reg [ NCORE-1:0] response_load;
  reg [  ID_W-1:0] response_pick [0:NCORE-1];
  reg [NENTRY-1:0] answer_ready;
  reg [NENTRY-1:0] send;

  // A response whose walk is marked in this cycle is withdrawn before the
  // port can take it, so nothing stale leaves once a shootdown has started.
  // The held tag keeps that path to wr_valid short.
  always @(*) begin
    for (c = 0; c < NCORE; c = c + 1) begin
      cancel[c] = response_valid_reg[c] && rs_valid && rs_mask[response_ltag_reg[c]];
    end
  end

  always @(*) begin
    for (k = 0; k < NCTX; k = k + 1) begin
      answering[k] = ctx_state_reg[k] == CTX_ANSWER && !marked[k];
    end
    for (e = 0; e < NENTRY; e = e + 1) begin
      answer_ready[e] = entry_state_reg[e] == ENTRY_ATTACHED && answering[entry_ctx_reg[e]];
    end
    for (c = 0; c < NCORE; c = c + 1) begin
      response_fire[c] = response_valid_reg[c] && !cancel[c] && wr_ack[c];
      response_open[c] = !response_valid_reg[c] || response_fire[c] || cancel[c];
      response_load[c] = response_open[c] && (|answer_ready[c*NID+:NID]);
      response_pick[c] = {ID_W{1'b0}};
      for (e = 0; e < NID; e = e + 1) begin
        if (answer_ready[c*NID+e] &&
            !(|(answer_ready[c*NID+:NID] & ({NID{1'b1}} >> (NID - e))))) begin
          response_pick[c] = response_pick[c] | e[ID_W-1:0];
        end
      end
    end
    for (e = 0; e < NENTRY; e = e + 1) begin
      send[e] = response_load[e/NID] && response_pick[e/NID] == e[ID_W-1:0];
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      response_valid_reg <= {NCORE{1'b0}};
    end else begin
      response_valid_reg <= response_load | (response_valid_reg & ~response_open);
    end
  end

  always @(posedge clk) begin
    for (c = 0; c < NCORE; c = c + 1) begin
      if (response_load[c]) begin
        response_id_reg[c]   <= response_pick[c];
        response_ctx_reg[c]  <= entry_ctx_reg[{c[CORE_W-1:0], response_pick[c]}];
        response_ltag_reg[c] <= entry_key_reg[{c[CORE_W-1:0], response_pick[c]}][VPN_W+:LTAG_W];
      end
    end
  end

  genvar g;
  generate
    for (g = 0; g < NCORE; g = g + 1) begin : g_response
      assign wr_valid[g] = rst_n && response_valid_reg[g] && !cancel[g];
      assign wr_pending[g] = rst_n && response_valid_reg[g];
      assign wr_id[g*ID_W+:ID_W] = response_id_reg[g];
      assign wr_fault[g*`ABT_FAULT_W+:`ABT_FAULT_W] = ctx_fault_reg[response_ctx_reg[g]];
      assign wr_implicit[g] = ctx_implicit_reg[response_ctx_reg[g]];
      assign wr_gpa[g*`ABT_GPA_W+:`ABT_GPA_W] = ctx_gpa_reg[response_ctx_reg[g]];
      assign wr_xlate[g*`ABT_XL_W+:`ABT_XL_W] = ctx_xlate_reg[response_ctx_reg[g]];
      assign wr_vpn[g*VPN_W+:VPN_W] = ctx_key_reg[response_ctx_reg[g]][VPN_W-1:0];
    end
  endgenerate

  // Fill tracking and context free

  reg  [  NCTX-1:0] fill_done;
  reg  [  NCTX-1:0] settled;
  reg  [  NCTX-1:0] free_ready;
  wire [  NCTX-1:0] free;
  reg  [ NCORE-1:0] release_walk;
  reg  [NENTRY-1:0] still_new;

  always @(*) begin
    for (k = 0; k < NCTX; k = k + 1) begin
      fill_done[k] = 1'b0;
      for (s = 0; s < NSLICE; s = s + 1) begin
        if (fd_valid[s] && fd_ctx[s*CTX_W+:CTX_W] == k[CTX_W-1:0]) begin
          fill_done[k] = 1'b1;
        end
      end
    end

    // misses that will still be waiting for their compare next cycle
    for (e = 0; e < NENTRY; e = e + 1) begin
      still_new[e] = arrive_entry[e] || (entry_state_reg[e] == ENTRY_NEW && !compared[e]);
    end

    for (k = 0; k < NCTX; k = k + 1) begin
      settled[k] = ctx_stale_reg[k] ||
          (ctx_settle_reg[k] == 2'd0 && ctx_pending_reg[k] == {NENTRY{1'b0}});
      free_ready[k] = ctx_state_reg[k] == CTX_ANSWER && !ctx_attached[k] && !ctx_hit[k] &&
          !marked[k] && ctx_fills_reg[k] == 3'd0 && !fill_done[k] && settled[k];
    end
  end

  // One context frees per cycle, which keeps the owner counts simple. The
  // pick is round-robin because quick walks in low contexts would otherwise
  // hold a higher one off, and a held context still counts against its
  // owner's cap and holds its tag.
  abt_rr_arbiter #(
      .N(NCTX)
  ) u_free_arbiter (
      .clk(clk),
      .rst_n(rst_n),
      .req(free_ready),
      .advance(1'b1),
      .grant(free)
  );

  always @(*) begin
    for (c = 0; c < NCORE; c = c + 1) begin
      release_walk[c] = 1'b0;
      for (k = 0; k < NCTX; k = k + 1) begin
        if (free[k] && ctx_owner_reg[k] == c[CORE_W-1:0]) begin
          release_walk[c] = 1'b1;
        end
      end
    end
  end

  // Context update

  always @(posedge clk) begin
    if (!rst_n) begin
      ctx_stale_reg <= {NCTX{1'b0}};
      for (k = 0; k < NCTX; k = k + 1) begin
        ctx_state_reg[k]   <= CTX_IDLE;
        ctx_marks_reg[k]   <= 3'd0;
        ctx_fills_reg[k]   <= 3'd0;
        ctx_settle_reg[k]  <= 2'd0;
        ctx_pending_reg[k] <= {NENTRY{1'b0}};
      end
    end else begin
      for (k = 0; k < NCTX; k = k + 1) begin

        // state
        if (alloc && alloc_ctx == k[CTX_W-1:0]) begin
          ctx_state_reg[k] <= CTX_WALK;
          ctx_stale_reg[k] <= 1'b0;
        end else if (start_restart && restart_ctx == k[CTX_W-1:0]) begin
          ctx_state_reg[k] <= CTX_WALK;
        end else if (wd_valid && wd_ctx == k[CTX_W-1:0]) begin
          ctx_state_reg[k] <= CTX_ANSWER;
        end else if (ctx_state_reg[k] == CTX_ANSWER && marked[k]) begin
          // Walk again for the misses still unanswered. With none left,
          // the old result is only kept out of further compares.
          if (ctx_attached[k] || ctx_hit[k]) begin
            ctx_state_reg[k] <= CTX_RESTART;
          end else begin
            ctx_stale_reg[k] <= 1'b1;
          end
        end else if (free[k]) begin
          ctx_state_reg[k] <= CTX_IDLE;
        end

        // restart marks, cleared when the context is handed out again
        if (alloc && alloc_ctx == k[CTX_W-1:0]) begin
          ctx_marks_reg[k] <= 3'd0;
        end else if (ctx_state_reg[k] != CTX_IDLE && marked[k] &&
                     ctx_marks_reg[k] != RESTART_LIMIT) begin
          ctx_marks_reg[k] <= ctx_marks_reg[k] + 3'd1;
        end

        // fills issued and not yet done
        if (wd_valid && wd_ctx == k[CTX_W-1:0] && wd_fill && !fill_done[k]) begin
          ctx_fills_reg[k] <= ctx_fills_reg[k] + 3'd1;
        end else if (!(wd_valid && wd_ctx == k[CTX_W-1:0] && wd_fill) && fill_done[k]) begin
          ctx_fills_reg[k] <= ctx_fills_reg[k] - 3'd1;
        end

        // settle window after a fill, then the misses still to compare
        if (alloc && alloc_ctx == k[CTX_W-1:0]) begin
          ctx_settle_reg[k] <= 2'd0;
        end else if (fill_done[k]) begin
          ctx_settle_reg[k] <= FILL_SETTLE;
        end else if (ctx_settle_reg[k] != 2'd0) begin
          ctx_settle_reg[k] <= ctx_settle_reg[k] - 2'd1;
        end
        if (alloc && alloc_ctx == k[CTX_W-1:0]) begin
          ctx_pending_reg[k] <= {NENTRY{1'b0}};
        end else if (ctx_settle_reg[k] == 2'd1 && !fill_done[k]) begin
          ctx_pending_reg[k] <= still_new;
        end else begin
          ctx_pending_reg[k] <= ctx_pending_reg[k] & ~compared;
        end
      end
    end
  end

  always @(posedge clk) begin
    for (k = 0; k < NCTX; k = k + 1) begin
      if (alloc && alloc_ctx == k[CTX_W-1:0]) begin
        ctx_key_reg[k]   <= alloc_key;
        ctx_owner_reg[k] <= alloc_owner;
      end
      if (wd_valid && wd_ctx == k[CTX_W-1:0]) begin
        ctx_fault_reg[k]    <= wd_fault;
        ctx_implicit_reg[k] <= wd_implicit;
        ctx_gpa_reg[k]      <= wd_gpa;
        ctx_xlate_reg[k]    <= wd_xlate;
      end
    end
  end

  // walks owned per core
  always @(posedge clk) begin
    for (c = 0; c < NCORE; c = c + 1) begin
      if (!rst_n) begin
        owned_reg[c] <= 3'd0;
      end else if (alloc && alloc_owner == c[CORE_W-1:0]) begin
        if (!release_walk[c]) begin
          owned_reg[c] <= owned_reg[c] + 3'd1;
        end
      end else if (release_walk[c]) begin
        owned_reg[c] <= owned_reg[c] - 3'd1;
      end
    end
  end

  // Entry update

  reg [NENTRY-1:0] group_attach;

  always @(*) begin
    for (e = 0; e < NENTRY; e = e + 1) begin
      group_attach[e] = alloc_wait && entry_state_reg[e] == ENTRY_WAIT &&
          entry_group_reg[e] == oldest_group;
    end
  end

  always @(posedge clk) begin
    for (e = 0; e < NENTRY; e = e + 1) begin
      if (!rst_n) begin
        entry_state_reg[e] <= ENTRY_FREE;
      end else if (arrive_entry[e]) begin
        entry_state_reg[e] <= ENTRY_NEW;
      end else if (compared[e]) begin
        entry_state_reg[e] <= (|ctx_hit) || candidate_to_alloc ? ENTRY_ATTACHED : ENTRY_WAIT;
      end else if (group_attach[e]) begin
        entry_state_reg[e] <= ENTRY_ATTACHED;
      end else if (send[e]) begin
        entry_state_reg[e] <= ENTRY_SENT;
      end else if (entry_state_reg[e] == ENTRY_SENT) begin
        if (response_fire[e/NID]) begin
          entry_state_reg[e] <= ENTRY_FREE;
        end else if (cancel[e/NID]) begin
          entry_state_reg[e] <= ENTRY_ATTACHED;
        end
      end
    end
  end

  always @(posedge clk) begin
    for (e = 0; e < NENTRY; e = e + 1) begin
      if (arrive_entry[e]) begin
        entry_key_reg[e] <= arrive_key[e/NID];
      end
      if (compared[e]) begin
        entry_ctx_reg[e]   <= (|ctx_hit) ? hit_ctx : alloc_ctx;
        entry_group_reg[e] <= (|wait_hit) ? hit_group : e[ENTRY_W-1:0];
      end else if (group_attach[e]) begin
        entry_ctx_reg[e] <= alloc_ctx;
      end
    end
  end

  // New-miss queues and compare register

  always @(posedge clk) begin
    for (c = 0; c < NCORE; c = c + 1) begin
      if (!rst_n) begin
        queue_head_reg[c]  <= {ID_W{1'b0}};
        queue_tail_reg[c]  <= {ID_W{1'b0}};
        queue_count_reg[c] <= {(ID_W + 1) {1'b0}};
      end else begin
        if (queue_push[c]) begin
          queue_tail_reg[c] <= queue_tail_reg[c] + 1'b1;
        end
        if (queue_pop[c]) begin
          queue_head_reg[c] <= queue_head_reg[c] + 1'b1;
        end
        if (queue_push[c] && !queue_pop[c]) begin
          queue_count_reg[c] <= queue_count_reg[c] + 1'b1;
        end else if (queue_pop[c] && !queue_push[c]) begin
          queue_count_reg[c] <= queue_count_reg[c] - 1'b1;
        end
      end
    end
  end

  always @(posedge clk) begin
    for (c = 0; c < NCORE; c = c + 1) begin
      if (queue_push[c]) begin
        queue_reg[{c[CORE_W-1:0], queue_tail_reg[c]}] <= arrive_id[c];
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      candidate_valid_reg <= 1'b0;
    end else begin
      candidate_valid_reg <= candidate_next_valid;
    end
  end

  always @(posedge clk) begin
    candidate_index_reg <= candidate_next_index;
    candidate_key_reg   <= candidate_next_key;
  end

  // Tag holders and status

  reg [NLTAG-1:0] hold;
  reg [NLTAG-1:0] protect;

  always @(*) begin
    hold = {NLTAG{1'b0}};
    protect = {NLTAG{1'b0}};
    for (e = 0; e < NENTRY; e = e + 1) begin
      if (entry_state_reg[e] != ENTRY_FREE) begin
        hold[entry_key_reg[e][VPN_W+:LTAG_W]] = 1'b1;
      end
    end
    for (k = 0; k < NCTX; k = k + 1) begin
      if (ctx_state_reg[k] != CTX_IDLE) begin
        hold[ctx_key_reg[k][VPN_W+:LTAG_W]] = 1'b1;
        if (ctx_marks_reg[k] == RESTART_LIMIT) begin
          protect[ctx_key_reg[k][VPN_W+:LTAG_W]] = 1'b1;
        end
      end
    end
  end

  assign hold_mask = hold;
  assign prot_mask = protect;

  generate
    for (g = 0; g < NCTX; g = g + 1) begin : g_busy
      assign ctx_busy[g] = ctx_state_reg[g] != CTX_IDLE;
    end
  endgenerate

endmodule
