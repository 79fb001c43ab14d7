`include "abt_defs.vh"

// Assertions for the local tag map
/* verilator lint_off UNUSEDSIGNAL */
// The checker reads only the fields that it checks.
module abt_ltag_map_sva (
    input wire clk,
    input wire rst_n,
    input wire [`ABT_NCORE-1:0] rv_req,
    input wire [`ABT_NCORE*`ABT_KEY_W-1:0] rv_key,
    input wire [`ABT_NCORE-1:0] rv_ack,
    input wire [`ABT_LTAG_W-1:0] rv_ltag,
    input wire [`ABT_NLTAG-1:0] ltag_active,
    input wire [`ABT_NLTAG-1:0] ret_mask,
    input wire [`ABT_NLTAG-1:0] sweep_need,
    input wire [`ABT_NLTAG-1:0] ltag_free,
    input wire [`ABT_NLTAG-1:0] active_reg,
    input wire [`ABT_NLTAG-1:0] retired_reg,
    input wire [`ABT_NLTAG-1:0] swept_reg,
    input wire [`ABT_NLTAG-1:0] hold_now,
    input wire [`ABT_NLTAG-1:0] hit_vec,
    input wire [`ABT_NLTAG-1:0] alloc_vec,
    input wire [`ABT_NLTAG-1:0] evict_cand,
    input wire [`ABT_NLTAG-1:0] evict_vec,
    input wire miss_free,
    input wire sel_live,
    input wire hit,
    input wire ack,
    input wire miss_full,
    input wire evict_now,
    input wire evict_valid_reg,
    input wire [`ABT_NLTAG-1:0] evict_mask_reg,
    input wire sel_claim,
    input wire [`ABT_NCORE-1:0] claim_reg,
    input wire [`ABT_NCORE-1:0] wait_reg,
    input wire [`ABT_NCORE-1:0] sel_port_reg,
    input wire tag_wait,
    input wire [`ABT_NLTAG-1:0] sweep_mask,
    input wire [`ABT_NLTAG-1:0] rt_mask,
    input wire [`ABT_NLTAG*`ABT_KEY_W-1:0] key_flat,
    input wire [`ABT_LTAG_W-1:0] mr_ltag,
    input wire [`ABT_KEY_W-1:0] mr_key
);

  localparam integer NTAG = `ABT_NLTAG;
  localparam integer NPORT = `ABT_NCORE;
  localparam integer KEY_W = `ABT_KEY_W;

  reg [KEY_W-1:0] ack_key;
  reg dup_key;
  integer i;
  integer j;

  always @(*) begin
    ack_key = {KEY_W{1'b0}};
    for (i = 0; i < NPORT; i = i + 1) begin
      if (rv_ack[i]) ack_key = rv_key[i*KEY_W+:KEY_W];
    end
  end

  always @(*) begin
    dup_key = 1'b0;
    for (i = 0; i < NTAG; i = i + 1) begin
      for (j = i + 1; j < NTAG; j = j + 1) begin
        if (active_reg[i] && active_reg[j] && key_flat[i*KEY_W+:KEY_W] == key_flat[j*KEY_W+:KEY_W])
          dup_key = 1'b1;
      end
    end
  end

  // A reset frees every tag at once, so the step from RETIRED to FREE is
  // checked only between two cycles out of reset.
  reg out_of_reset;
  reg [NTAG-1:0] free_last;
  reg [NTAG-1:0] swept_last;

  always @(posedge clk) begin
    out_of_reset <= rst_n;
    free_last <= ltag_free;
    swept_last <= retired_reg & swept_reg;
  end

  // Cycles in which a request is pending while every tag is ACTIVE, none
  // retires and one could be evicted. A request dropped before its ack ends
  // the count, because the port gave up rather than being refused.
  localparam integer STALL_LIMIT = 3;
  reg [NPORT-1:0] req_last;
  reg [NPORT-1:0] ack_last;
  reg [2:0] stall_count;
  wire stall;
  wire dropped;

  assign stall = (rv_req & ~rv_ack) != '0 && rv_ack == '0 && ltag_free == '0 && retired_reg == '0
      && ret_mask == '0 && rt_mask == '0 && evict_cand != '0;
  assign dropped = (req_last & ~ack_last & ~rv_req) != '0;

  always @(posedge clk) begin
    req_last <= rst_n ? rv_req : '0;
    ack_last <= rst_n ? rv_ack : '0;
    if (!rst_n || !stall || dropped) stall_count <= 3'd0;
    else if (stall_count != 3'd7) stall_count <= stall_count + 3'd1;
  end

  // Claim order, kept from the cycle each claim began
  longint cycle;
  longint claim_began[NPORT];
  reg [NPORT-1:0] claim_last;
  longint sel_began;
  reg older_claim;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    claim_last <= rst_n ? claim_reg : '0;
    for (i = 0; i < NPORT; i = i + 1) begin
      if (claim_reg[i] && !claim_last[i]) claim_began[i] <= cycle;
    end
  end

  always @(*) begin
    older_claim = 1'b0;
    sel_began   = cycle;
    for (j = 0; j < NPORT; j = j + 1) begin
      if (sel_port_reg[j] && claim_last[j]) sel_began = claim_began[j];
    end
    for (i = 0; i < NPORT; i = i + 1) begin
      if (!sel_port_reg[i] && claim_reg[i] && rv_req[i] && claim_last[i] && claim_began[i] < sel_began)
        older_claim = 1'b1;
    end
  end

  // Cycles in which a claim waits while a tag is FREE and no claim gets it,
  // as in the tag-map proof
  localparam integer SERVE_LIMIT = 3;
  reg alloc_last;
  reg [2:0] serve_count;
  wire serve_wait;

  assign serve_wait = (claim_reg & rv_req) != '0 && ltag_free != '0 && !(miss_free && sel_claim)
      && rv_ack == '0 && rt_mask == '0 && !(sel_live && hit && !ack);

  always @(posedge clk) begin
    alloc_last <= rst_n && miss_free;
    if (!rst_n || !serve_wait || dropped || (alloc_last && miss_free)) serve_count <= 3'd0;
    else if (serve_count != 3'd7) serve_count <= serve_count + 3'd1;
  end

  // Wait for a tag: two urgent sweeps of 258 cycles under full load, and 84
  // cycles to retire a tag and hand out the freed ones. A sweep is urgent
  // while a port waits. Its cycles after 258 urgent ones in a row are left
  // out, because each fill or probe slot lengthens it by one and the
  // scrubber's own checker bounds it.
  localparam integer URGENT_SWEEP = 258;
  localparam integer TAG_WAIT_LIMIT = 600;
  integer sweep_age;
  integer tag_wait_count[NPORT];
  integer tag_wait_limit[NPORT];
  wire sweep_late;

  assign sweep_late = sweep_mask != '0 && sweep_age >= URGENT_SWEEP;

  // A tag held past the end of its sweep stays RETIRED until the holder lets
  // go. Such cycles are left out only while they leave the port short, that
  // is, while the FREE tags and the unheld tags it counts on are fewer than
  // the ports served before it, plus one. A port counts on the tags RETIRED
  // from its first waiting cycle to its own claim's retirement. Older claims
  // are served before a claim. A port without a claim takes only spare tags,
  // in round-robin order, so every other waiting port may go first.
  reg [NTAG-1:0] hold_last;
  reg [NTAG-1:0] counted[NPORT];
  wire [NTAG-1:0] held_back;
  wire [NPORT-1:0] claim_set;
  reg [NPORT-1:0] hold_short;
  integer need;
  integer supply;

  assign held_back = retired_reg & swept_reg & hold_last;
  assign claim_set = claim_reg & claim_last & rv_req;

  always @(*) begin
    for (int p = 0; p < NPORT; p++) begin
      need = 1;
      for (int q = 0; q < NPORT; q++) begin
        if (q != p && rv_req[q] && !rv_ack[q] && (claim_set[q] ? !claim_set[p] ||
            claim_began[q] < claim_began[p] : !claim_set[p] && wait_reg[q]))
          need = need + 1;
      end
      supply = $countones(ltag_free) + $countones(counted[p] & retired_reg & ~held_back);
      hold_short[p] = (counted[p] & held_back) != '0 && supply < need;
    end
  end

  // A tag retired in the cycle it is handed out sends the port back to wait
  // for the next sweep, and a claim keeps its place, so the ports whose
  // claims are behind it (or have not begun) wait a sweep longer too.
  wire handout_ret;
  reg [NPORT-1:0] handout_late;

  assign handout_ret = sel_live && (hit_vec & ret_mask) != '0;

  always @(*) begin
    for (int p = 0; p < NPORT; p++) begin
      handout_late[p] = handout_ret && rv_req[p] && (sel_port_reg[p] || ((sel_port_reg & claim_set) != '0
          && !(claim_set[p] && claim_began[p] < sel_began)));
    end
  end

  always @(posedge clk) begin
    hold_last <= rst_n ? hold_now : '0;
    if (!rst_n || sweep_mask == '0 || !tag_wait) sweep_age <= 0;
    else sweep_age <= sweep_age + 1;
    for (int p = 0; p < NPORT; p++) begin
      if (!rst_n || !rv_req[p] || rv_ack[p]) begin
        tag_wait_count[p] <= 0;
        tag_wait_limit[p] <= TAG_WAIT_LIMIT;
        counted[p] <= '0;
      end else begin
        if (!sweep_late && !hold_short[p]) tag_wait_count[p] <= tag_wait_count[p] + 1;
        if (handout_late[p]) tag_wait_limit[p] <= tag_wait_limit[p] + URGENT_SWEEP;
        counted[p] <= (counted[p] & ~ltag_free) | (claim_set[p] ? '0 : retired_reg | ret_mask)
            | (handout_late[p] ? ret_mask : '0);
      end
    end
  end

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // Resolve answers
  a_ack_onehot :
  assert property ($onehot0(rv_ack));
  a_ack_req :
  assert property ((rv_ack & ~rv_req) == '0);
  a_ack_live :
  assert property (|rv_ack |-> ltag_active[rv_ltag] && !ret_mask[rv_ltag]);
  a_ack_key :
  assert property (|rv_ack |-> key_flat[rv_ltag*KEY_W+:KEY_W] == ack_key);
  a_key_unique :
  assert property (!dup_key);

  // Key read of any tag. A FREE tag reads as zero, whatever its entry holds.
  a_key_read :
  assert property (mr_key == (ltag_free[mr_ltag] ? '0 : key_flat[mr_ltag*KEY_W+:KEY_W]));

  // Tag life cycle
  a_state_onehot :
  assert property ((active_reg & retired_reg) == '0);
  a_free_state :
  assert property (ltag_free == ~(active_reg | retired_reg));
  a_ret_active :
  assert property ((ret_mask & ~active_reg) == '0);
  a_active_out :
  assert property ((ltag_active & ~active_reg) == '0 && (ltag_active & ret_mask) == '0);
  a_active_exact :
  assert property (ltag_active == (active_reg & ~rt_mask & ~(evict_valid_reg ? evict_mask_reg : '0)));
  a_need_retired :
  assert property ((sweep_need & ~retired_reg) == '0);
  a_reset_free :
  assert property (!out_of_reset |-> ltag_free == '1);
  a_free_swept :
  assert property (out_of_reset |-> (ltag_free & ~free_last) == (swept_last & ltag_free));
  a_alloc_free :
  assert property (miss_free |-> $onehot(alloc_vec) && (alloc_vec & ~ltag_free) == '0);
  a_evict_onehot :
  assert property (evict_cand != '0 |-> $onehot(evict_vec) && (evict_vec & ~evict_cand) == '0);
  a_quiet_in_reset :
  assert property (@(posedge clk) disable iff (1'b0) !rst_n |-> rv_ack == '0);

  // Waiting for a tag. A port that finds no tag and does not evict always
  // has a RETIRED tag (or one being evicted) on its way back to FREE, and a
  // FREE tag owed to a claim goes to a port without one only if spare.
  a_wait_progress :
  assert property (miss_full && !evict_now |-> retired_reg != '0 || evict_valid_reg || evict_cand == '0
      || ltag_free != '0);
  a_alloc_owed :
  assert property (miss_free && !sel_claim |-> $countones(ltag_free) > $countones(claim_reg));
  a_stall_bound :
  assert property (stall_count <= STALL_LIMIT);

  // Claims are answered oldest first: a FREE tag goes to a claiming port only
  // if no claim that began earlier is still waiting.
  a_claim_first :
  assert property (miss_free && sel_claim |-> !older_claim);
  a_claim_serve :
  assert property (serve_count <= SERVE_LIMIT);

  generate
    for (genvar p = 0; p < NPORT; p = p + 1) begin : g_wait
      a_tag_wait_limit :
      assert property (tag_wait_count[p] <= tag_wait_limit[p]);
    end
  endgenerate

  // Holders: a held tag is never FREE, and a holder only appears for a tag
  // that was live or already held a cycle before.
  a_hold_not_free :
  assert property ((hold_now & ltag_free) == '0);
  a_alloc_unheld :
  assert property (miss_free |-> (alloc_vec & hold_now) == '0);
  a_reuse_unheld :
  assert property (($past(ltag_free) & ~ltag_free & (hold_now | $past(hold_now))) == '0);
  a_hold_source :
  assert property ((hold_now & ~$past(hold_now) & ~$past(ltag_active)) == '0);

endmodule
/* verilator lint_on UNUSEDSIGNAL */

bind abt_ltag_map abt_ltag_map_sva u_ltag_map_sva (.*);
