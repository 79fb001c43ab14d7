`include "abt_defs.vh"

// Slice checker: slot grants, queue handshakes, hit uniqueness and clear rules
module abt_slice_sva (
    input wire clk,
    input wire rst_n,

    input wire lk_valid,
    input wire mnt_req,
    input wire mnt_grant,
    input wire scr_grant,
    input wire [`ABT_NLTAG-1:0] scr_mask,
    input wire scr_done,
    input wire res_valid,
    input wire fill_valid,
    input wire fill_ready,
    input wire [`ABT_XL_W-1:0] fill_xlate,
    input wire fill_done,
    input wire prb_valid,
    input wire prb_ready,
    input wire [`ABT_NLTAG-1:0] prb_mask,
    input wire [`ABT_VPN_W-1:0] prb_vpn,
    input wire [2:0] prb_pages,
    input wire prb_done,
    input wire flush_all,
    input wire [`ABT_NLTAG-1:0] ltag_active,
    input wire [`ABT_NLTAG-1:0] hold_mask,

    // internals
    input wire [2:0] queue_count_reg,
    input wire fill_room_reg,
    input wire fill_push,
    input wire probe_push,
    input wire queue_pop,
    input wire head_probe,
    input wire [`ABT_LTAG_W-1:0] head_ltag,
    input wire [`ABT_XL_W-1:0] head_xlate,
    input wire s1_lookup_reg,
    input wire s1_scrub_reg,
    input wire [`ABT_LTAG_W-1:0] s1_ltag_reg,
    input wire s2_valid_reg,
    input wire s2_scrub_reg,
    input wire [`ABT_LTAG_W-1:0] s2_ltag_reg,
    input wire [`ABT_VPN_W-1:0] s2_vpn_reg,
    input wire [`ABT_TAG_W-1:0] s2_cmp_tag_reg,
    input wire [`ABT_LTAG_W-1:0] s2_cmp_ltag_reg,
    input wire [`ABT_SET_W-1:0] s2_set_reg,
    input wire fill_compare,
    input wire probe_compare,
    input wire fill_write,
    input wire superpage_fill,
    input wire ram_write_keep,
    input wire [`ABT_SET_W-1:0] ram_set,
    input wire [`ABT_SET_W-1:0] maint_set,
    input wire [`ABT_TAG_W-1:0] maint_tag,
    input wire [`ABT_WAY_W-1:0] fill_way_reg,
    input wire [`ABT_NWAY-1:0] look_valid,
    input wire [`ABT_NWAY*`ABT_ENT_W-1:0] ram_rdata,
    input wire [`ABT_NWAY-1:0] key_match,
    input wire [`ABT_NSP-1:0] sp_match,
    input wire [`ABT_NSET*`ABT_NWAY-1:0] array_valid,
    input wire [`ABT_NSP-1:0] sp_valid
);

  localparam NWAY = `ABT_NWAY;
  localparam NSET = `ABT_NSET;
  localparam NSP = `ABT_NSP;
  localparam ENT_W = `ABT_ENT_W;
  localparam KEY_W = `ABT_TAG_W + `ABT_LTAG_W;
  localparam QUEUE_DEPTH = 4;

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // Slot grants
  a_grant_onehot :
  assert property ($onehot0({lk_valid, mnt_grant, scr_grant}))
  else $error("slice: two slot grants in one cycle");

  a_mnt_grant_req :
  assert property (mnt_grant |-> mnt_req)
  else $error("slice: maintenance grant without a request");

  a_lookup_latency :
  assert property (lk_valid |-> ##2 res_valid)
  else $error("slice: lookup without a result two cycles later");

  a_result_source :
  assert property (res_valid |-> $past(lk_valid, 2))
  else $error("slice: result without a lookup");

  a_scrub_done :
  assert property (scr_grant |-> ##2 scr_done)
  else $error("slice: scrub slot without scr_done");

  // Queue handshakes
  a_fill_only_ready :
  assert property (fill_valid |-> fill_ready)
  else $error("slice: fill offered while fill_ready is low");

  a_probe_hold :
  assert property (prb_valid && !prb_ready |=> prb_valid && $stable({prb_mask, prb_vpn, prb_pages}))
  else $error("slice: probe dropped or changed before its handshake");

  a_queue_bound :
  assert property (queue_count_reg <= QUEUE_DEPTH)
  else $error("slice: queue overflow");

  a_fill_room :
  assert property (fill_room_reg == (queue_count_reg <= 3'd2))
  else $error("slice: fill room differs from the queue count");

  a_queue_pop :
  assert property (queue_pop |-> queue_count_reg != 3'd0)
  else $error("slice: pop from an empty queue");

  a_queue_room :
  assert property (
      {1'b0, queue_count_reg} + {3'd0, fill_push} + {3'd0, probe_push} - {3'd0, queue_pop} <=
      QUEUE_DEPTH)
  else $error("slice: push into a full queue");

  // Completions match acceptances
  int fills_open;
  int probes_open;

  always @(posedge clk) begin
    if (!rst_n) begin
      fills_open  <= 0;
      probes_open <= 0;
    end else begin
      fills_open  <= fills_open + (fill_push ? 1 : 0) - (fill_done ? 1 : 0);
      probes_open <= probes_open + (probe_push ? 1 : 0) - (prb_done ? 1 : 0);
    end
  end

  a_fill_done_owed :
  assert property (fill_done |-> fills_open > 0)
  else $error("slice: fill_done without an open fill");

  a_probe_done_owed :
  assert property (prb_done |-> probes_open > 0)
  else $error("slice: prb_done without an open probe");

  // Hits are unique
  a_way_hit_onehot :
  assert property (s2_valid_reg |-> $onehot0(key_match))
  else $error("slice: two ways hit");

  a_fill_match_onehot :
  assert property (fill_compare |-> $onehot0(key_match))
  else $error("slice: fill matches two ways");

  a_superpage_hit_onehot :
  assert property (s1_lookup_reg |-> $onehot0(sp_match))
  else $error("slice: two superpage entries hit");

  // No two valid ways of a read set share tag and local tag
  function automatic bit set_has_duplicate(input logic [NWAY-1:0] valid,
                                           input logic [NWAY*ENT_W-1:0] data);
    set_has_duplicate = 1'b0;
    for (int i = 0; i < NWAY; i++) begin
      for (int j = i + 1; j < NWAY; j++) begin
        if (valid[i] && valid[j] && data[i*ENT_W+:KEY_W] == data[j*ENT_W+:KEY_W]) begin
          set_has_duplicate = 1'b1;
        end
      end
    end
  endfunction

  // The compare key registered in cycle 1 is that of the operation compared
  a_compare_key_lookup :
  assert property (s2_valid_reg |-> s2_cmp_tag_reg == s2_vpn_reg[`ABT_VPN_W-1:`ABT_VPN_W-`ABT_TAG_W] &&
                   s2_cmp_ltag_reg == s2_ltag_reg)
  else $error("slice: lookup compared with another key");

  a_compare_key_queue :
  assert property (fill_compare || probe_compare |-> s2_cmp_tag_reg == maint_tag &&
                   s2_cmp_ltag_reg == head_ltag)
  else $error("slice: queue head compared with another key");

  // The valid bits registered with the read are those of the set in cycle 2
  a_look_valid_row :
  assert property (look_valid == array_valid[int'(s2_set_reg)*NWAY+:NWAY])
  else $error("slice: compare valid bits differ from set %0d", s2_set_reg);

  // A write owns the macro address, which comes from the queue head
  a_write_set :
  assert property (fill_write |-> !s1_lookup_reg && !s1_scrub_reg && ram_set == maint_set)
  else $error("slice: write cycle shares the macro address");

  a_no_duplicate :
  assert property ((s2_valid_reg || s2_scrub_reg || fill_compare || probe_compare) |->
                   !set_has_duplicate(
      look_valid, ram_rdata
  ))
  else $error("slice: duplicate entry in set %0d", s2_set_reg);

  // Fills under inactive tags never become valid
  logic [NSET*NWAY-1:0] array_valid_q;
  logic [NSP-1:0] sp_valid_q;
  logic [NSET*NWAY-1:0] way_written_q;
  logic sp_written_q;

  always @(posedge clk) begin
    array_valid_q <= array_valid;
    sp_valid_q <= sp_valid;
    way_written_q <= '0;
    if (fill_write && ram_write_keep && ltag_active[head_ltag]) begin
      way_written_q[int'(ram_set)*NWAY+int'(fill_way_reg)] <= 1'b1;
    end
    sp_written_q <= superpage_fill && ltag_active[head_ltag];
  end

  a_way_valid_source :
  assert property (##1 (array_valid & ~array_valid_q & ~way_written_q) == '0)
  else $error("slice: way became valid without a fill under an active tag");

  a_superpage_valid_source :
  assert property (##1 $countones(sp_valid & ~sp_valid_q) <= (sp_written_q ? 1 : 0))
  else $error("slice: superpage entry became valid without a fill under an active tag");

  a_superpage_size :
  assert property (superpage_fill |-> head_xlate[`ABT_XL_SIZE_R] inside {
                   `ABT_SIZE_64K, `ABT_SIZE_2M, `ABT_SIZE_1G, `ABT_SIZE_512G})
  else $error("slice: superpage fill with an unknown size");

  // A scrub clear never removes the way a fill writes in the same cycle,
  // the only write that can land between the scrub read and its clear.
  a_scrub_spares_fill :
  assert property (s2_scrub_reg && fill_write && ram_write_keep && ram_set == s2_set_reg &&
                   !flush_all |=> array_valid[int'($past(
      ram_set
  ))*NWAY+int'($past(
      fill_way_reg
  ))])
  else $error("slice: scrub cleared a way written after its read");

  // A scrub clears every valid way of a masked tag in the set it read, except
  // the way a fill under an active tag writes in the clear cycle.
  logic [`ABT_NLTAG-1:0] scrub_grant_mask_q;
  logic [`ABT_NLTAG-1:0] scrub_mask_q;
  logic scrub_check_q;
  logic [`ABT_SET_W-1:0] scrub_set_q;
  logic [NWAY-1:0] scrub_ways_q;
  wire [NWAY-1:0] scrub_masked;
  wire [NWAY-1:0] scrub_spared;

  genvar way;
  generate
    for (way = 0; way < NWAY; way = way + 1) begin : g_scrub
      wire [KEY_W-1:0] key = ram_rdata[way*ENT_W+:KEY_W];

      assign scrub_masked[way] = look_valid[way] && scrub_mask_q[key[`ABT_ENT_LTAG_R]];
      assign scrub_spared[way] = fill_write && ram_write_keep && ram_set == s2_set_reg &&
          fill_way_reg == way;
    end
  endgenerate

  always @(posedge clk) begin
    scrub_grant_mask_q <= scr_mask;
    scrub_mask_q <= scrub_grant_mask_q;
    scrub_check_q <= s2_scrub_reg && !flush_all;
    scrub_set_q <= s2_set_reg;
    scrub_ways_q  <= scrub_masked & ~scrub_spared;
  end

  a_scrub_clears :
  assert property (scrub_check_q |-> (array_valid[int'(scrub_set_q)*NWAY+:NWAY] & scrub_ways_q) == '0)
  else $error("slice: scrub left a masked way valid in set %0d", scrub_set_q);

  // Holders
  a_hold_lookup :
  assert property (s1_lookup_reg |-> hold_mask[s1_ltag_reg])
  else $error("slice: lookup tag not held in cycle 1");

  a_hold_compare :
  assert property (s2_valid_reg |-> hold_mask[s2_ltag_reg])
  else $error("slice: lookup tag not held in cycle 2");

  a_hold_fill :
  assert property (queue_count_reg != 3'd0 && !head_probe |-> hold_mask[head_ltag])
  else $error("slice: queued fill tag not held");

endmodule

bind abt_slice abt_slice_sva u_slice_sva (
    .*,
    .array_valid(u_array.valid_reg),
    .sp_valid(u_superpage.valid_reg)
);
