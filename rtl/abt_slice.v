`include "abt_defs.vh"

// One TLB slice: 128 sets of eight 4 KiB ways in SRAM plus a 32-entry
// superpage array. A granted lookup is registered at the input, reads the
// macros in cycle 1 and is compared and selected in cycle 2, and it never
// stalls. Fills and probes wait in one in-order queue for crossbar slots, and
// scrub slots clear the ways of retired tags one set at a time.
module abt_slice #(
    parameter SLICE_ID = 0
) (
    input wire clk,
    input wire rst_n,

    // lookup granted by the crossbar (cycle 0)
    input wire lk_valid,
    input wire [`ABT_CORE_W-1:0] lk_core,
    input wire [`ABT_ID_W-1:0] lk_id,
    input wire [`ABT_VPN_W-1:0] lk_vpn,
    input wire [`ABT_LTAG_W-1:0] lk_ltag,

    // maintenance and scrub slots
    output wire mnt_req,
    input wire mnt_grant,
    input wire scr_grant,
    input wire [`ABT_SET_W-1:0] scr_set,
    input wire [`ABT_NLTAG-1:0] scr_mask,
    output wire scr_done,

    // lookup result (cycle 2, unregistered)
    output wire res_valid,
    output wire [`ABT_CORE_W-1:0] res_core,
    output wire [`ABT_ID_W-1:0] res_id,
    output wire res_hit,
    output wire [`ABT_VPN_W-1:0] res_vpn,
    output wire [`ABT_LTAG_W-1:0] res_ltag,
    output wire [`ABT_XL_W-1:0] res_xlate,

    // fill from the walker
    input wire fill_valid,
    output wire fill_ready,
    input wire [`ABT_CTX_W-1:0] fill_ctx,
    input wire [`ABT_LTAG_W-1:0] fill_ltag,
    input wire [`ABT_VPN_W-1:0] fill_vpn,
    input wire [`ABT_XL_W-1:0] fill_xlate,
    output wire fill_done,
    output wire [`ABT_CTX_W-1:0] fill_done_ctx,

    // probe from the shootdown engine
    input wire prb_valid,
    output wire prb_ready,
    input wire [`ABT_NLTAG-1:0] prb_mask,
    input wire [`ABT_VPN_W-1:0] prb_vpn,
    input wire [2:0] prb_pages,
    output wire prb_done,

    // retirement and flush
    input wire [`ABT_NLTAG-1:0] ret_mask,
    input wire flush_all,
    input wire [`ABT_NLTAG-1:0] ltag_active,
    output wire [`ABT_NLTAG-1:0] hold_mask
);

  localparam NWAY = `ABT_NWAY;
  localparam WAY_W = `ABT_WAY_W;
  localparam SET_W = `ABT_SET_W;
  localparam NSP = `ABT_NSP;
  localparam NLTAG = `ABT_NLTAG;
  localparam VPN_W = `ABT_VPN_W;
  localparam TAG_W = `ABT_TAG_W;
  localparam LTAG_W = `ABT_LTAG_W;
  localparam CTX_W = `ABT_CTX_W;
  localparam XL_W = `ABT_XL_W;
  localparam ENT_W = `ABT_ENT_W;
  localparam KEY_W = TAG_W + LTAG_W;
  localparam SLICE_W = `ABT_SLICE_W;
  localparam PAGE_W = VPN_W - SLICE_W;
  localparam integer SLICE_NUMBER = SLICE_ID;
  localparam [SLICE_W-1:0] SLICE = SLICE_NUMBER[SLICE_W-1:0];

  // Queue. A fill is taken while two places are free and a probe while one
  // is, so both can arrive in one cycle and a probe never waits behind fills
  // alone.
  localparam QUEUE_DEPTH = 4;
  localparam COUNT_W = 3;
  localparam [COUNT_W-1:0] FILL_LIMIT = 3'd2;
  localparam [COUNT_W-1:0] PROBE_LIMIT = 3'd3;

  // Fill entry fields
  localparam Q_CTX = 0;
  localparam Q_LTAG = Q_CTX + CTX_W;
  localparam Q_VPN = Q_LTAG + LTAG_W;
  localparam Q_XLATE = Q_VPN + VPN_W;
  localparam Q_W = Q_XLATE + XL_W;

  // Probe entry fields, with the owned page of this slice worked out on entry
  localparam Q_MASK = 0;
  localparam Q_FIRST = Q_MASK + NLTAG;
  localparam Q_LAST = Q_FIRST + VPN_W;
  localparam Q_OWN = Q_LAST + VPN_W;
  localparam Q_PAGE = Q_OWN + 1;
  localparam Q_PROBE_W = Q_PAGE + PAGE_W;

  // Head steps
  localparam PHASE_W = 2;
  localparam [PHASE_W-1:0] PHASE_ISSUE = 2'd0;
  localparam [PHASE_W-1:0] PHASE_READ = 2'd1;
  localparam [PHASE_W-1:0] PHASE_COMPARE = 2'd2;
  localparam [PHASE_W-1:0] PHASE_WRITE = 2'd3;

  integer i;

  // Probe preparation
  wire [SLICE_W-1:0] probe_offset;
  wire probe_own;
  wire probe_carry;
  // The low bits of the owned page always equal SLICE, so only the carry is
  // used. The add keeps slice 7 free of a constant compare.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [SLICE_W-1:0] probe_low;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [PAGE_W-1:0] probe_page;
  wire [VPN_W-1:0] probe_last;
  wire [Q_W-1:0] probe_entry;
  wire [Q_W-1:0] fill_entry;

  assign probe_offset = SLICE - prb_vpn[SLICE_W-1:0];
  assign probe_own = probe_offset <= prb_pages;
  assign {probe_carry, probe_low} = {1'b0, prb_vpn[SLICE_W-1:0]} + {1'b0, probe_offset};
  assign probe_page = prb_vpn[VPN_W-1:SLICE_W] + {{(PAGE_W - 1) {1'b0}}, probe_carry};
  assign probe_last = prb_vpn + {{(VPN_W - 3) {1'b0}}, prb_pages};

  assign probe_entry = {
    {(Q_W - Q_PROBE_W) {1'b0}}, probe_page, probe_own, probe_last, prb_vpn, prb_mask
  };
  assign fill_entry = {fill_xlate, fill_vpn, fill_ltag, fill_ctx};

  // Queue storage, head at place 0
  reg [Q_W-1:0] queue_data_reg[0:QUEUE_DEPTH-1];
  reg [QUEUE_DEPTH-1:0] queue_probe_reg;
  reg [COUNT_W-1:0] queue_count_reg;
  wire fill_push;
  wire probe_push;
  wire queue_pop;
  wire [COUNT_W-1:0] count_kept;
  wire [COUNT_W-1:0] probe_place;

  wire [COUNT_W-1:0] count_next;
  reg fill_room_reg;

  assign fill_ready  = rst_n && fill_room_reg;
  assign prb_ready   = rst_n && queue_count_reg <= PROBE_LIMIT;
  assign fill_push   = fill_valid && fill_ready;
  assign probe_push  = prb_valid && prb_ready;

  assign count_kept  = queue_count_reg - {{(COUNT_W - 1) {1'b0}}, queue_pop};
  assign probe_place = count_kept + {{(COUNT_W - 1) {1'b0}}, fill_push};
  assign count_next  = probe_place + {{(COUNT_W - 1) {1'b0}}, probe_push};

  // The fill room is registered from the next count, because fill_ready
  // must reach the walker early in the cycle. It is set in reset, so a fill
  // can be taken in the first cycle after.
  always @(posedge clk) begin
    if (!rst_n) begin
      queue_count_reg <= {COUNT_W{1'b0}};
      fill_room_reg   <= 1'b1;
    end else begin
      queue_count_reg <= count_next;
      fill_room_reg   <= count_next <= FILL_LIMIT;
    end
  end

  genvar place;
  generate
    for (place = 0; place < QUEUE_DEPTH; place = place + 1) begin : g_queue
      wire [Q_W-1:0] kept_data;
      wire kept_probe;

      if (place < QUEUE_DEPTH - 1) begin : g_shift
        assign kept_data  = queue_pop ? queue_data_reg[place+1] : queue_data_reg[place];
        assign kept_probe = queue_pop ? queue_probe_reg[place+1] : queue_probe_reg[place];
      end else begin : g_last
        assign kept_data  = queue_data_reg[place];
        assign kept_probe = queue_probe_reg[place];
      end

      always @(posedge clk) begin
        if (fill_push && count_kept == place) begin
          queue_data_reg[place] <= fill_entry;
        end else if (probe_push && probe_place == place) begin
          queue_data_reg[place] <= probe_entry;
        end else begin
          queue_data_reg[place] <= kept_data;
        end
      end

      always @(posedge clk) begin
        if (!rst_n) begin
          queue_probe_reg[place] <= 1'b0;
        end else if (fill_push && count_kept == place) begin
          queue_probe_reg[place] <= 1'b0;
        end else if (probe_push && probe_place == place) begin
          queue_probe_reg[place] <= 1'b1;
        end else begin
          queue_probe_reg[place] <= kept_probe;
        end
      end
    end
  endgenerate

  // Head fields
  wire [Q_W-1:0] head;
  wire head_valid;
  wire head_probe;
  wire [CTX_W-1:0] head_ctx;
  wire [LTAG_W-1:0] head_ltag;
  wire [VPN_W-1:0] head_vpn;
  wire [XL_W-1:0] head_xlate;
  wire head_superpage;
  wire [NLTAG-1:0] head_mask;
  wire [VPN_W-1:0] head_first;
  wire [VPN_W-1:0] head_last;
  wire head_own;
  wire [PAGE_W-1:0] head_page;
  wire [SET_W-1:0] maint_set;
  wire [TAG_W-1:0] maint_tag;

  assign head = queue_data_reg[0];
  assign head_valid = queue_count_reg != {COUNT_W{1'b0}};
  assign head_probe = queue_probe_reg[0];
  assign head_ctx = head[Q_CTX+:CTX_W];
  assign head_ltag = head[Q_LTAG+:LTAG_W];
  assign head_vpn = head[Q_VPN+:VPN_W];
  assign head_xlate = head[Q_XLATE+:XL_W];
  assign head_superpage = head_xlate[`ABT_XL_SIZE_R] != `ABT_SIZE_4K;
  assign head_mask = head[Q_MASK+:NLTAG];
  assign head_first = head[Q_FIRST+:VPN_W];
  assign head_last = head[Q_LAST+:VPN_W];
  assign head_own = head[Q_OWN];
  assign head_page = head[Q_PAGE+:PAGE_W];
  assign maint_set = head_probe ? head_page[SET_W-1:0] : head_vpn[SET_W+SLICE_W-1:SLICE_W];
  assign maint_tag = head_probe ? head_page[PAGE_W-1:SET_W] : head_vpn[VPN_W-1:VPN_W-TAG_W];

  // Head sequencing. A slot is only registered here, and the step it grants
  // runs in the next cycle. A 4 KiB fill reads its set, compares, and asks
  // for its write slot in the compare cycle. An owned probe reads and clears.
  // A superpage fill writes the array in the cycle after its slot, and a
  // probe that owns no page needs no slot.
  reg [PHASE_W-1:0] phase_reg;
  reg [PHASE_W-1:0] phase_next;
  reg refused_reg;
  wire [PHASE_W-1:0] phase;
  wire issue;
  wire fill_compare;
  wire probe_compare;
  wire fill_read;
  wire probe_read;
  wire probe_skip;
  wire fill_write;
  wire superpage_fill;

  // The maintenance grant arrives late from the crossbar, so phase_reg steps
  // as if every request were granted, and a refusal, registered on its own,
  // sends the head back to issue. A refused read slot is asked for again,
  // and a fill whose write slot is refused reads its set again, because the
  // macro outputs move on.
  assign phase = refused_reg ? PHASE_ISSUE : phase_reg;

  assign issue = phase == PHASE_ISSUE && head_valid;
  assign fill_compare = phase == PHASE_COMPARE && !head_probe;
  assign probe_compare = phase == PHASE_COMPARE && head_probe;
  assign mnt_req = (issue && (!head_probe || head_own)) || fill_compare;

  assign fill_read = phase == PHASE_READ && !head_probe;
  assign probe_read = phase == PHASE_READ && head_probe;
  assign probe_skip = issue && head_probe && !head_own;
  assign fill_write = phase == PHASE_WRITE && !head_superpage;
  assign superpage_fill = phase == PHASE_WRITE && head_superpage;
  assign queue_pop = phase == PHASE_WRITE || probe_compare || probe_skip;

  always @(*) begin
    phase_next = phase;
    case (phase)
      PHASE_ISSUE: begin
        if (mnt_req) begin
          phase_next = !head_probe && head_superpage ? PHASE_WRITE : PHASE_READ;
        end
      end
      PHASE_READ: begin
        phase_next = PHASE_COMPARE;
      end
      PHASE_COMPARE: begin
        phase_next = fill_compare ? PHASE_WRITE : PHASE_ISSUE;
      end
      default: begin
        phase_next = PHASE_ISSUE;
      end
    endcase
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      phase_reg   <= PHASE_ISSUE;
      refused_reg <= 1'b0;
    end else begin
      phase_reg   <= phase_next;
      refused_reg <= mnt_req && !mnt_grant;
    end
  end

  // Input registers (cycle 1). Grants and the lookup cross long wires from
  // the crossbar and arrive late in cycle 0. We register the lookup and the
  // scrub set and mask every cycle, without enables, and pick the SRAM set
  // after the registers, so no grant selects or enables anything in cycle 0.
  reg s1_lookup_reg;
  reg s1_scrub_reg;
  reg [SET_W-1:0] s1_set_reg;
  reg [`ABT_CORE_W-1:0] s1_core_reg;
  reg [`ABT_ID_W-1:0] s1_id_reg;
  reg [VPN_W-1:0] s1_vpn_reg;
  reg [LTAG_W-1:0] s1_ltag_reg;
  reg [NLTAG-1:0] s1_mask_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      s1_lookup_reg <= 1'b0;
      s1_scrub_reg  <= 1'b0;
    end else begin
      s1_lookup_reg <= lk_valid;
      s1_scrub_reg  <= scr_grant;
    end
  end

  always @(posedge clk) begin
    s1_core_reg <= lk_core;
    s1_id_reg   <= lk_id;
    s1_vpn_reg  <= lk_vpn;
    s1_ltag_reg <= lk_ltag;
    s1_set_reg  <= scr_set;
    s1_mask_reg <= scr_mask;
  end

  // SRAM access (cycle 1)
  wire ram_read;
  wire [SET_W-1:0] ram_set;
  wire [ENT_W-1:0] ram_wdata;
  wire ram_write_keep;
  wire [NWAY*ENT_W-1:0] ram_rdata;
  wire [NWAY-1:0] look_valid;
  wire [WAY_W-1:0] look_victim;
  reg [WAY_W-1:0] fill_way_reg;

  // A maintenance step takes its set from the queue head, which stays put
  // from its slot to its last step.
  assign ram_read = s1_lookup_reg || s1_scrub_reg || fill_read || probe_read;
  assign ram_set = s1_lookup_reg ? s1_vpn_reg[SET_W+SLICE_W-1:SLICE_W] :
      s1_scrub_reg ? s1_set_reg : maint_set;
  assign ram_wdata = {
    head_xlate[`ABT_XL_GPPN_R],
    head_xlate[`ABT_XL_GPERM_R],
    head_xlate[`ABT_XL_VSPERM_R],
    head_xlate[`ABT_XL_PPN_R],
    head_ltag,
    maint_tag
  };

  // A fill whose tag is no longer active still writes the macro but leaves
  // the way invalid, which keeps ltag_active out of the macro enables.
  assign ram_write_keep = ltag_active[head_ltag];

  // Superpage compare (cycle 1), registered for the way compare
  wire sp_hit;
  wire [NSP-1:0] sp_match;
  wire [XL_W-1:0] sp_xlate;
  reg [NSP-1:0] s3_sp_touch_reg;

  abt_superpage u_superpage (
      .clk(clk),
      .rst_n(rst_n),
      .look_vpn(s1_vpn_reg),
      .look_ltag(s1_ltag_reg),
      .look_hit(sp_hit),
      .look_match(sp_match),
      .look_xlate(sp_xlate),
      .touch_match(s3_sp_touch_reg),
      .fill_en(superpage_fill),
      .fill_keep(ltag_active[head_ltag]),
      .fill_ltag(head_ltag),
      .fill_vpn(head_vpn),
      .fill_xlate(head_xlate),
      .probe_en(probe_read || probe_skip),
      .probe_mask(head_mask),
      .probe_first(head_first),
      .probe_last(head_last),
      .ret_mask(ret_mask),
      .flush_all(flush_all)
  );

  // Cycle 2 registers
  reg s2_valid_reg;
  reg s2_scrub_reg;
  reg [SET_W-1:0] s2_set_reg;
  reg [`ABT_CORE_W-1:0] s2_core_reg;
  reg [`ABT_ID_W-1:0] s2_id_reg;
  reg [VPN_W-1:0] s2_vpn_reg;
  reg [LTAG_W-1:0] s2_ltag_reg;
  reg [NLTAG-1:0] s2_mask_reg;
  reg s2_sp_hit_reg;
  reg [NSP-1:0] s2_sp_match_reg;
  reg [XL_W-1:0] s2_sp_xlate_reg;
  reg [TAG_W-1:0] s2_cmp_tag_reg;
  reg [LTAG_W-1:0] s2_cmp_ltag_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      s2_valid_reg <= 1'b0;
      s2_scrub_reg <= 1'b0;
    end else begin
      s2_valid_reg <= s1_lookup_reg;
      s2_scrub_reg <= s1_scrub_reg;
    end
  end

  always @(posedge clk) begin
    s2_set_reg <= ram_set;
    s2_cmp_tag_reg <= s1_lookup_reg ? s1_vpn_reg[VPN_W-1:VPN_W-TAG_W] : maint_tag;
    s2_cmp_ltag_reg <= s1_lookup_reg ? s1_ltag_reg : head_ltag;
    if (s1_lookup_reg) begin
      s2_core_reg     <= s1_core_reg;
      s2_id_reg       <= s1_id_reg;
      s2_vpn_reg      <= s1_vpn_reg;
      s2_ltag_reg     <= s1_ltag_reg;
      s2_sp_hit_reg   <= sp_hit;
      s2_sp_match_reg <= sp_match;
      s2_sp_xlate_reg <= sp_xlate;
    end
    if (s1_scrub_reg) begin
      s2_mask_reg <= s1_mask_reg;
    end
  end

  // Way compare (cycle 2). The key is registered in cycle 1, from the lookup
  // or from the queue head, so the head's wide fanout stays off the result.
  // The head stays put until its operation pops, and a maintenance read
  // never shares cycle 1 with a lookup.
  wire [ TAG_W-1:0] cmp_tag;
  wire [LTAG_W-1:0] cmp_ltag;
  wire [ NLTAG-1:0] cmp_mask;
  wire [  NWAY-1:0] tag_equal;
  wire [  NWAY-1:0] ltag_equal;
  wire [  NWAY-1:0] in_mask;
  wire [  NWAY-1:0] key_match;

  assign cmp_tag  = s2_cmp_tag_reg;
  assign cmp_ltag = s2_cmp_ltag_reg;
  assign cmp_mask = s2_scrub_reg ? s2_mask_reg : head_mask;

  genvar way;
  generate
    for (way = 0; way < NWAY; way = way + 1) begin : g_cmp
      // tag and local tag sit at the bottom of the entry
      wire [KEY_W-1:0] entry_key;

      assign entry_key = ram_rdata[way*ENT_W+:KEY_W];
      assign tag_equal[way] = entry_key[`ABT_ENT_TAG_R] == cmp_tag;
      assign ltag_equal[way] = entry_key[`ABT_ENT_LTAG_R] == cmp_ltag;
      assign in_mask[way] = cmp_mask[entry_key[`ABT_ENT_LTAG_R]];
    end
  endgenerate

  assign key_match = look_valid & tag_equal & ltag_equal;

  // Hit way select, AND-OR over the one-hot match
  reg [ENT_W-1:0] way_entry;
  reg [WAY_W-1:0] way_index;
  integer w;

  always @(*) begin
    way_entry = {ENT_W{1'b0}};
    way_index = {WAY_W{1'b0}};
    for (w = 0; w < NWAY; w = w + 1) begin
      way_entry = way_entry | ({ENT_W{key_match[w]}} & ram_rdata[w*ENT_W+:ENT_W]);
      way_index = way_index | ({WAY_W{key_match[w]}} & w[WAY_W-1:0]);
    end
  end

  // Fill way: the matching entry, else the first free way, else the victim
  reg [WAY_W-1:0] free_index;
  reg free_seen;

  always @(*) begin
    free_index = {WAY_W{1'b0}};
    free_seen  = 1'b0;
    for (w = 0; w < NWAY; w = w + 1) begin
      if (!look_valid[w] && !free_seen) begin
        free_index = w[WAY_W-1:0];
        free_seen  = 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (fill_compare) begin
      fill_way_reg <= |key_match ? way_index : free_seen ? free_index : look_victim;
    end
  end

  // Probe and scrub clears
  wire clear_en;
  wire [NWAY-1:0] clear_ways;

  assign clear_en   = probe_compare || s2_scrub_reg;
  assign clear_ways = s2_scrub_reg ? look_valid & in_mask : look_valid & tag_equal & in_mask;

  // Result (cycle 2). It leaves the slice unregistered, and the core port
  // registers it. A 4 KiB way wins over a superpage that covers the same
  // page under the same tag.
  wire way_hit;
  wire [XL_W-1:0] way_xlate;

  assign way_hit = |key_match;
  assign way_xlate = {
    way_entry[`ABT_ENT_GPPN_R],
    way_entry[`ABT_ENT_GPERM_R],
    way_entry[`ABT_ENT_VSPERM_R],
    `ABT_SIZE_4K,
    way_entry[`ABT_ENT_PPN_R]
  };

  assign res_valid = s2_valid_reg;
  assign res_core = s2_core_reg;
  assign res_id = s2_id_reg;
  assign res_hit = s2_valid_reg && (way_hit || s2_sp_hit_reg);
  assign res_vpn = s2_vpn_reg;
  assign res_ltag = s2_ltag_reg;
  assign res_xlate = way_hit ? way_xlate : s2_sp_xlate_reg;

  // Replacement update (cycle 3)
  reg s3_way_hit_reg;
  reg [SET_W-1:0] s3_set_reg;
  reg [WAY_W-1:0] s3_way_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      s3_way_hit_reg  <= 1'b0;
      s3_sp_touch_reg <= {NSP{1'b0}};
    end else begin
      s3_way_hit_reg  <= s2_valid_reg && way_hit;
      s3_sp_touch_reg <= s2_valid_reg && !way_hit ? s2_sp_match_reg : {NSP{1'b0}};
    end
  end

  always @(posedge clk) begin
    if (s2_valid_reg) begin
      s3_set_reg <= s2_set_reg;
      s3_way_reg <= way_index;
    end
  end

  // Way storage. A fill writes the set registered with its write slot.
  abt_slice_array u_array (
      .clk(clk),
      .rst_n(rst_n),
      .ram_read(ram_read),
      .ram_write(fill_write),
      .ram_set(ram_set),
      .ram_write_set(ram_set),
      .ram_write_way(fill_way_reg),
      .ram_write_keep(ram_write_keep),
      .ram_wdata(ram_wdata),
      .ram_rdata(ram_rdata),
      .look_set(s2_set_reg),
      .look_valid(look_valid),
      .look_victim(look_victim),
      .clear_en(clear_en),
      .clear_set(s2_set_reg),
      .clear_ways(clear_ways),
      .flush_all(flush_all),
      .touch_en(s3_way_hit_reg),
      .touch_set(s3_set_reg),
      .touch_way(s3_way_reg)
  );

  // Completion pulses. A probe or scrub reports in its clear cycle, because
  // nothing that acts on the pulse can reach the set before the clear lands.
  // A fill reports after its write, which the miss table's window counts on.
  reg fill_done_reg;
  reg [CTX_W-1:0] fill_done_ctx_reg;
  reg prb_done_reg;
  reg scr_done_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      fill_done_reg <= 1'b0;
      prb_done_reg  <= 1'b0;
      scr_done_reg  <= 1'b0;
    end else begin
      fill_done_reg <= fill_write || superpage_fill;
      prb_done_reg  <= probe_read || probe_skip;
      scr_done_reg  <= s1_scrub_reg;
    end
  end

  always @(posedge clk) begin
    if (fill_write || superpage_fill) begin
      fill_done_ctx_reg <= head_ctx;
    end
  end

  assign fill_done = fill_done_reg;
  assign fill_done_ctx = fill_done_ctx_reg;
  assign prb_done = prb_done_reg;
  assign scr_done = scr_done_reg;

  // Tags held by lookups in cycles 1 and 2 and by queued fills
  reg [NLTAG-1:0] hold;

  always @(*) begin
    hold = {NLTAG{1'b0}};
    hold[s1_ltag_reg] = s1_lookup_reg;
    hold[s2_ltag_reg] = hold[s2_ltag_reg] | s2_valid_reg;
    for (i = 0; i < QUEUE_DEPTH; i = i + 1) begin
      if (i < queue_count_reg && !queue_probe_reg[i]) begin
        hold[queue_data_reg[i][Q_LTAG+:LTAG_W]] = 1'b1;
      end
    end
  end

  assign hold_mask = hold;

endmodule
