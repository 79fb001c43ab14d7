`include "abt_defs.vh"

// Map from translation contexts to the 32 local tags, and the life cycle of
// each tag (FREE, ACTIVE, RETIRED). One core port is resolved per cycle: a
// context that matches an ACTIVE key gets that tag, otherwise a FREE tag is
// allocated, otherwise the least recently resolved tag that no core holds is
// retired and the port waits with a claim. Claims are served oldest first
// from an age matrix, and a RETIRED tag is freed once a sweep (or a
// flush-all) has passed over it and nothing holds it any more.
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
    input  wire [`ABT_LTAG_W-1:0] mr_ltag,
    output wire [ `ABT_KEY_W-1:0] mr_key,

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

  localparam integer NTAG = `ABT_NLTAG;
  localparam integer NPORT = `ABT_NCORE;
  localparam integer NSLICE = `ABT_NSLICE;
  localparam integer TAG_W = `ABT_LTAG_W;
  localparam integer KEY_W = `ABT_KEY_W;
  localparam integer VMID_W = `ABT_VMID_W;
  localparam integer ASID_W = `ABT_ASID_W;

  // A flush-all raises flush_swept three cycles after the cycle in which it
  // cleared the arrays and retired every tag. Only tags retired at or before
  // that clear may count it, so each RETIRED tag keeps a saturating age.
  localparam [1:0] AGE_FLUSHED = 2'd3;

  // Tag state
  reg [NTAG-1:0] active_reg;
  reg [NTAG-1:0] retired_reg;
  reg [NTAG-1:0] swept_reg;
  reg [NTAG-1:0] split_reg;
  reg [NTAG-1:0] hold_reg;
  reg [NTAG-1:0] standing_reg;
  wire [NTAG*KEY_W-1:0] key_flat;

  // Resolve stage and waiting ports
  reg sel_valid_reg;
  reg [NPORT-1:0] sel_port_reg;
  reg [NPORT-1:0] wait_reg;
  reg wait_any_reg;
  wire [NPORT-1:0] wait_next;
  reg [NPORT-1:0] claim_reg;
  wire [NPORT*NPORT-1:0] claim_after;
  reg evict_valid_reg;
  reg [NTAG-1:0] evict_mask_reg;

  wire [NTAG-1:0] free_vec;
  wire [NTAG-1:0] engine_ret;
  wire [NTAG-1:0] evicting;
  wire [NTAG-1:0] retiring;
  wire [NTAG-1:0] blocked;

  wire [NPORT-1:0] pick;
  wire [NPORT-1:0] rr_pick;
  wire sel_live;
  reg [KEY_W-1:0] sel_key;
  wire [NTAG-1:0] key_match;
  wire [NTAG-1:0] hit_vec;
  wire hit;
  wire ack;
  wire [TAG_W-1:0] hit_ltag;
  wire miss_free;
  wire miss_full;
  wire [NTAG-1:0] alloc_vec;
  wire [NTAG-1:0] alloc_now;
  wire evict_start;
  wire evict_now;
  wire sel_claim;
  wire sel_first;
  wire claim_backed;
  wire [NPORT-1:0] claim_live;
  wire [NPORT-1:0] claim_new;
  wire [NPORT-1:0] claim_ahead;
  wire [NPORT-1:0] serve_cand;
  wire [NPORT-1:0] serve_first;
  wire serve_claim;
  wire spare_free;
  wire can_alloc;
  reg [TAG_W:0] free_count;
  reg [TAG_W:0] claim_count;
  wire [NTAG-1:0] touch_vec;

  wire [NTAG-1:0] hold_now;
  wire [NTAG-1:0] port_hold_any;
  wire [NTAG-1:0] evict_cand;
  wire [NTAG-1:0] evict_clean;
  wire [NTAG-1:0] evict_pool;
  wire [NTAG-1:0] evict_vec;
  wire [NTAG-1:0] split_set;
  wire [NTAG-1:0] sweep_count;
  wire [NTAG-1:0] flush_count;
  wire [NTAG-1:0] free_now;

  integer i;
  genvar t;
  genvar u;

  assign free_vec = ~active_reg & ~retired_reg;

  // Retirements this cycle. Acks and ltag_active treat every tag in the
  // engine's scope as retiring, whether or not rt_valid comes. The engine's
  // split decision arrives late in the cycle, so it only reaches ret_mask and
  // the state registers.
  assign evicting = (rst_n & evict_valid_reg) ? (evict_mask_reg & active_reg) : {NTAG{1'b0}};
  assign engine_ret = rt_valid ? (rt_mask & active_reg) : {NTAG{1'b0}};
  assign retiring = engine_ret | evicting;
  assign blocked = rt_mask | evicting;
  assign ret_mask = retiring;

  // ltag_active takes rt_mask through a gate of its own by the pins. Built
  // from active_reg, that gate was shared with the other users of blocked,
  // which spread over the map, and the pass-through missed its budget. So
  // the ACTIVE tags that no eviction takes are kept in a register of their
  // own (standing_reg), which synthesis cannot merge with active_reg.
  assign ltag_active = (standing_reg | (rst_n ? {NTAG{1'b0}} : active_reg)) & ~rt_mask;

  // Port pick for next cycle. While a FREE tag waits for a claim, the oldest
  // claim is picked ahead of the round robin, which keeps its pointer. The
  // port in its answer cycle is left out, because its claim clears a cycle
  // after the ack.
  abt_rr_arbiter #(
      .N(NPORT)
  ) u_pick (
      .clk(clk),
      .rst_n(rst_n),
      .req(rv_req),
      .advance(~miss_free & ~serve_claim),
      .grant(rr_pick)
  );

  assign serve_cand = claim_live & ~(sel_valid_reg ? sel_port_reg : {NPORT{1'b0}});
  assign serve_claim = |free_vec & |serve_cand;
  assign pick = serve_claim ? serve_first : rr_pick;

  // Key compare of the selected port
  assign sel_live = rst_n & sel_valid_reg & |(rv_req & sel_port_reg);

  always @(*) begin
    sel_key = {KEY_W{1'b0}};
    for (i = 0; i < NPORT; i = i + 1) begin
      if (sel_port_reg[i]) begin
        sel_key = sel_key | rv_key[i*KEY_W+:KEY_W];
      end
    end
  end

  assign hit_vec = active_reg & key_match;
  assign hit = |hit_vec;

  // A port never loads a tag that is retiring in the same cycle.
  assign ack = sel_live & |(hit_vec & ~blocked);
  assign rv_ack = ack ? sel_port_reg : {NPORT{1'b0}};
  assign rv_ltag = hit_ltag;

  generate
    for (u = 0; u < TAG_W; u = u + 1) begin : g_encode
      wire [NTAG-1:0] bit_set;
      for (t = 0; t < NTAG; t = t + 1) begin : g_tag
        assign bit_set[t] = hit_vec[t] & ((t >> u) % 2 == 1);
      end
      assign hit_ltag[u] = |bit_set;
    end
  endgenerate

  // Tags owed to claims
  always @(*) begin
    free_count  = {(TAG_W + 1) {1'b0}};
    claim_count = {(TAG_W + 1) {1'b0}};
    for (i = 0; i < NTAG; i = i + 1) begin
      free_count = free_count + free_vec[i];
    end
    for (i = 0; i < NPORT; i = i + 1) begin
      claim_count = claim_count + claim_reg[i];
    end
  end

  // A port that evicted is owed one of the tags that come back, and claims
  // take them in the order they began. A port without a claim allocates only
  // when there are more FREE tags than claims, otherwise it evicts a tag of
  // its own.
  assign sel_claim = |(claim_reg & sel_port_reg);
  assign sel_first = ~|(claim_ahead & sel_port_reg);
  assign spare_free = free_count > claim_count;
  assign can_alloc = sel_claim ? sel_first & |free_vec : spare_free;

  // Allocation of the lowest free tag
  assign alloc_vec = free_vec & ~(free_vec -{{(NTAG - 1) {1'b0}}, 1'b1});
  assign miss_free = sel_live & ~hit & can_alloc;
  assign miss_full = sel_live & ~hit & ~can_alloc;
  assign alloc_now = miss_free ? alloc_vec : {NTAG{1'b0}};

  // Eviction, one per waiting port. A claim holds the port back only while
  // some tag is RETIRED, being evicted or FREE for an older claim. With none
  // left, nothing will come back for it (its key changed, or its new tag was
  // retired before the ack), so the port evicts again.
  assign claim_backed = |retired_reg | evict_valid_reg | |free_vec;
  assign evict_start = miss_full & ~(sel_claim & claim_backed) & ~evict_valid_reg;
  assign evict_now = evict_start & |evict_cand;
  assign touch_vec = ack ? hit_vec : alloc_now;

  // Holders of every tag
  generate
    for (t = 0; t < NTAG; t = t + 1) begin : g_hold
      wire [ NPORT-1:0] port_bits;
      wire [NSLICE-1:0] slice_bits;
      for (u = 0; u < NPORT; u = u + 1) begin : g_port
        assign port_bits[u] = port_hold[u*NTAG+t];
      end
      for (u = 0; u < NSLICE; u = u + 1) begin : g_slice
        assign slice_bits[u] = slice_hold[u*NTAG+t];
      end
      assign port_hold_any[t] = |port_bits;
      assign hold_now[t] = |port_bits | |slice_bits | miss_hold[t];
    end
  endgenerate

  // Least recently resolved tag that no core port holds. A tag that nothing
  // else holds either is taken first, because a tag held by a miss stays
  // RETIRED until its walk answers, however many sweeps pass.
  assign evict_cand  = active_reg & ~port_hold_any & ~blocked;
  assign evict_clean = evict_cand & ~hold_now;
  assign evict_pool  = |evict_clean ? evict_clean : evict_cand;

  abt_ltag_lru #(
      .N(NTAG)
  ) u_lru (
      .clk(clk),
      .rst_n(rst_n),
      .touch(touch_vec),
      .cand(evict_pool),
      .oldest(evict_vec)
  );

  // Claim order. claim_after[p*NPORT+q] is set when the claim of port p began
  // after that of port q. Only the selected port starts a claim, so no two
  // begin in one cycle. A port that evicts again keeps its place.
  assign claim_live = claim_reg & rv_req;
  assign claim_new  = (evict_now & ~sel_claim) ? sel_port_reg : {NPORT{1'b0}};

  generate
    for (t = 0; t < NPORT; t = t + 1) begin : g_claim_row
      for (u = 0; u < NPORT; u = u + 1) begin : g_claim_col
        if (t < u) begin : g_pair
          reg after_reg;

          always @(posedge clk) begin
            if (!rst_n) begin
              after_reg <= 1'b0;
            end else if (claim_new[t]) begin
              after_reg <= 1'b1;
            end else if (claim_new[u]) begin
              after_reg <= 1'b0;
            end
          end

          assign claim_after[t*NPORT+u] = after_reg;
          assign claim_after[u*NPORT+t] = ~after_reg;
        end else if (t == u) begin : g_self
          assign claim_after[t*NPORT+u] = 1'b0;
        end
      end

      assign claim_ahead[t] = |(claim_after[t*NPORT+:NPORT] & claim_live);
      assign serve_first[t] = serve_cand[t] & ~|(claim_after[t*NPORT+:NPORT] & serve_cand);
    end
  endgenerate

  // Sweep and flush credit
  assign sweep_count = sweep_done ? sweep_mask : {NTAG{1'b0}};
  assign free_now = retired_reg & swept_reg & ~hold_reg;

  // Tag state update
  always @(posedge clk) begin
    if (!rst_n) begin
      active_reg <= {NTAG{1'b0}};
      retired_reg <= {NTAG{1'b0}};
      swept_reg <= {NTAG{1'b0}};
      split_reg <= {NTAG{1'b0}};
      hold_reg <= {NTAG{1'b0}};
      standing_reg <= {NTAG{1'b0}};
    end else begin
      active_reg <= (active_reg & ~retiring) | alloc_now;
      standing_reg <= ((active_reg & ~retiring) | alloc_now) & ~(evict_now ? evict_vec : {NTAG{1'b0}});
      retired_reg <= (retired_reg & ~free_now) | retiring;
      swept_reg <= retired_reg & ~free_now & (swept_reg | sweep_count | flush_count);
      split_reg <= (split_reg | split_set) & ~alloc_now;
      hold_reg <= hold_now;
    end
  end

  // Entries
  generate
    for (t = 0; t < NTAG; t = t + 1) begin : g_entry
      reg [1:0] age_reg;
      reg [KEY_W-1:0] key_reg;

      // A tag still in the mask of a running sweep waits for that sweep,
      // because freeing it now would let the sweep's done credit a later
      // retirement of the same tag.
      assign flush_count[t] = flush_swept && age_reg == AGE_FLUSHED && !sweep_mask[t];
      assign split_set[t] = split_valid && split_ltag == t;
      assign key_match[t] = key_reg == sel_key;
      assign key_flat[t*KEY_W+:KEY_W] = key_reg;

      always @(posedge clk) begin
        if (!rst_n) begin
          age_reg <= 2'd0;
        end else if (retiring[t]) begin
          age_reg <= 2'd1;
        end else if (retired_reg[t] && age_reg != AGE_FLUSHED) begin
          age_reg <= age_reg + 2'd1;
        end
      end

      // Keys are data and go without reset. The lowest FREE entry takes the
      // selected key in every resolve cycle, hit or not, so the write enable
      // does not wait for the compare. Fields of a FREE entry are never used.
      always @(posedge clk) begin
        if (sel_live && alloc_vec[t]) begin
          key_reg <= sel_key;
        end
      end

      assign ent_virt[t] = key_reg[`ABT_KEY_VIRT] & ~free_vec[t];
      assign ent_vmid[t*VMID_W+:VMID_W] = key_reg[`ABT_KEY_VMID_R] & {VMID_W{~free_vec[t]}};
      assign ent_asid[t*ASID_W+:ASID_W] = key_reg[`ABT_KEY_ASID_R] & {ASID_W{~free_vec[t]}};
    end
  endgenerate

  // Resolve stage. A port that allocated stays selected for one more cycle,
  // in which its new entry is ACTIVE and the ack goes through the same
  // checks as any other hit.
  always @(posedge clk) begin
    if (!rst_n) begin
      sel_valid_reg <= 1'b0;
      sel_port_reg  <= {NPORT{1'b0}};
    end else if (miss_free) begin
      sel_valid_reg <= 1'b1;
    end else begin
      sel_valid_reg <= |rv_req;
      sel_port_reg  <= pick;
    end
  end

  // Waiting ports and their evictions. tag_wait is due at the scrubber early
  // in the cycle, so it leaves from a flop of its own rather than through an
  // OR of the waiting ports.
  assign wait_next = (wait_reg | (miss_full ? sel_port_reg : {NPORT{1'b0}})) & rv_req & ~rv_ack;

  always @(posedge clk) begin
    if (!rst_n) begin
      wait_reg <= {NPORT{1'b0}};
      wait_any_reg <= 1'b0;
      claim_reg <= {NPORT{1'b0}};
      evict_valid_reg <= 1'b0;
      evict_mask_reg <= {NTAG{1'b0}};
    end else begin
      wait_reg <= wait_next;
      wait_any_reg <= |wait_next;
      claim_reg <= (claim_reg | (evict_now ? sel_port_reg : {NPORT{1'b0}})) & rv_req & ~rv_ack;
      evict_valid_reg <= evict_now;
      evict_mask_reg <= evict_vec;
    end
  end

  assign tag_wait   = rst_n & wait_any_reg;

  assign ent_split  = split_reg & ~free_vec;
  // A tag that the flush credits this cycle is left out, because a sweep
  // that starts now would snapshot it before sweep_mask shows it.
  assign sweep_need = retired_reg & ~swept_reg & ~flush_count;
  assign ltag_free  = free_vec;

  // Key read for the walker. Each half of mr_ltag is predecoded, and every
  // tag ANDs one line of each with its FREE check. We OR the keys in groups
  // that share the upper half and keep these nets, because synthesis left
  // alone chained the 32-way OR four gates deep and the read missed its
  // budget after routing.
  localparam integer READ_LO_W = TAG_W - TAG_W / 2;
  localparam integer READ_HI_W = TAG_W / 2;
  localparam integer GROUP_N = 1 << READ_LO_W;
  localparam integer NGROUP = (NTAG + GROUP_N - 1) / GROUP_N;

  (* keep *) wire [(1 << READ_HI_W)-1:0] read_hi;
  (* keep *) wire [GROUP_N-1:0] read_lo;
  (* keep *) wire [NTAG-1:0] read_pick;
  (* keep *) wire [NGROUP*KEY_W-1:0] read_group;
  reg [KEY_W-1:0] read_key;

  generate
    for (u = 0; u < (1 << READ_HI_W); u = u + 1) begin : g_read_hi
      assign read_hi[u] = (mr_ltag >> READ_LO_W) == u;
    end

    for (u = 0; u < GROUP_N; u = u + 1) begin : g_read_lo
      assign read_lo[u] = mr_ltag[READ_LO_W-1:0] == u;
    end

    for (t = 0; t < NTAG; t = t + 1) begin : g_read_pick
      assign read_pick[t] = read_hi[t/GROUP_N] & read_lo[t%GROUP_N] & ~free_vec[t];
    end

    for (u = 0; u < NGROUP; u = u + 1) begin : g_read_group
      reg [KEY_W-1:0] group_key;
      integer k;

      always @(*) begin
        group_key = {KEY_W{1'b0}};
        for (k = u * GROUP_N; k < (u + 1) * GROUP_N && k < NTAG; k = k + 1) begin
          group_key = group_key | (key_flat[k*KEY_W+:KEY_W] & {KEY_W{read_pick[k]}});
        end
      end

      assign read_group[u*KEY_W+:KEY_W] = group_key;
    end
  endgenerate

  always @(*) begin
    read_key = {KEY_W{1'b0}};
    for (i = 0; i < NGROUP; i = i + 1) begin
      read_key = read_key | read_group[i*KEY_W+:KEY_W];
    end
  end

  assign mr_key = read_key;

endmodule
