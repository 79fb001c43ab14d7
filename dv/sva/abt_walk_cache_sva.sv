// Walk-cache invariants, bound into both walk caches
`include "abt_defs.vh"

module abt_walk_cache_vs_sva (
    input logic clk,
    input logic rst_n,
    input logic [63:0] valid_reg,
    input logic [63:0] match_level0,
    input logic [63:0] match_level1,
    input logic [63:0] match_level2,
    input logic [63:0] same_key,
    input logic ins_valid,
    input logic insert,
    input logic [`ABT_LTAG_W-1:0] ins_ltag,
    input logic [`ABT_NLTAG-1:0] clr_mask,
    input logic clr_all
);

  // one entry per key, so at most one hit on each level
  a_level0_unique :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(match_level0));
  a_level1_unique :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(match_level1));
  a_level2_unique :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(match_level2));
  a_key_unique :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(same_key));

  // clears win over a same-cycle insertion
  a_clear_all :
  assert property (@(posedge clk) disable iff (!rst_n) clr_all |=> valid_reg == '0);
  a_clear_beats_insert :
  assert property (@(posedge clk) disable iff (!rst_n) ins_valid && clr_mask[ins_ltag] |-> !insert);

endmodule

module abt_walk_cache_g_sva (
    input logic clk,
    input logic rst_n,
    input logic [63:0] valid_reg,
    input logic [63:0] live_reg,
    input logic [63:0] match,
    input logic [`ABT_GPERM_W-1:0] perm_reg[64],
    input logic lk_hit,
    input logic [`ABT_GPERM_W-1:0] lk_perm,
    input logic ins_valid,
    input logic insert,
    input logic clr_valid,
    input logic clr_vmid_en,
    input logic clr_gpa_en,
    input logic [`ABT_VMID_W-1:0] clr_vmid,
    input logic [`ABT_VMID_W-1:0] ins_vmid
);

  // overlapping leaves are removed on insertion, so a GPA hits one entry
  a_hit_unique :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(match));

  // The hit and permissions are selected from the live entries, and must
  // equal what the valid entries give.
  logic [`ABT_GPERM_W-1:0] valid_perm;
  always_comb begin
    valid_perm = '0;
    for (int e = 0; e < 64; e++) begin
      if (match[e]) valid_perm |= perm_reg[e];
    end
  end

  a_valid_is_live :
  assert property (@(posedge clk) disable iff (!rst_n) (valid_reg & ~live_reg) == '0);
  a_live_hit :
  assert property (@(posedge clk) disable iff (!rst_n) lk_hit == |match);
  a_live_perm :
  assert property (@(posedge clk) disable iff (!rst_n) lk_perm == valid_perm);

  a_clear_all :
  assert property (@(posedge clk) disable iff (!rst_n)
      clr_valid && !clr_vmid_en && !clr_gpa_en |=> valid_reg == '0);
  a_clear_beats_insert :
  assert property (@(posedge clk) disable iff (!rst_n)
      ins_valid && clr_valid && (!clr_vmid_en || clr_vmid == ins_vmid) |-> !insert);

endmodule

bind abt_walk_cache_vs abt_walk_cache_vs_sva u_walk_cache_vs_sva (
    .clk(clk),
    .rst_n(rst_n),
    .valid_reg(valid_reg),
    .match_level0(match_level0),
    .match_level1(match_level1),
    .match_level2(match_level2),
    .same_key(same_key),
    .ins_valid(ins_valid),
    .insert(insert),
    .ins_ltag(ins_ltag),
    .clr_mask(clr_mask),
    .clr_all(clr_all)
);

bind abt_walk_cache_g abt_walk_cache_g_sva u_walk_cache_g_sva (
    .clk(clk),
    .rst_n(rst_n),
    .valid_reg(valid_reg),
    .live_reg(live_reg),
    .match(match),
    .perm_reg(perm_reg),
    .lk_hit(lk_hit),
    .lk_perm(lk_perm),
    .ins_valid(ins_valid),
    .insert(insert),
    .clr_valid(clr_valid),
    .clr_vmid_en(clr_vmid_en),
    .clr_gpa_en(clr_gpa_en),
    .clr_vmid(clr_vmid),
    .ins_vmid(ins_vmid)
);
