`include "abt_defs.vh"

// VS-stage walk cache: 64 flop entries searched as a CAM. An entry at level L
// holds the host PPN of a level-L table for one local tag and the VA prefix
// above that level, and a lookup returns the deepest level that matches.
// Insertion replaces an entry with the same key, else takes the first free
// entry, else the entry under a round-robin pointer.
module abt_walk_cache_vs (
    input wire clk,
    input wire rst_n,

    // lookup, answered in the same cycle
    input wire [`ABT_LTAG_W-1:0] lk_ltag,
    // the level-0 table index takes no part in any key
    /* verilator lint_off UNUSEDSIGNAL */
    input wire [35:0] lk_vpn,
    /* verilator lint_on UNUSEDSIGNAL */
    output wire lk_hit,
    output wire [1:0] lk_level,
    output wire [`ABT_PPN_W-1:0] lk_ppn,

    // insertion
    input wire ins_valid,
    input wire [`ABT_LTAG_W-1:0] ins_ltag,
    input wire [1:0] ins_level,
    /* verilator lint_off UNUSEDSIGNAL */
    input wire [35:0] ins_vpn,
    /* verilator lint_on UNUSEDSIGNAL */
    input wire [`ABT_PPN_W-1:0] ins_ppn,

    // clearing
    input wire [`ABT_NLTAG-1:0] clr_mask,
    input wire clr_all
);

  localparam integer ENTRIES = 64;
  localparam integer INDEX_W = 6;
  localparam integer PREFIX_W = 27;

  // VA prefix bits above a table level, VPN[35:9] at level 0
  function automatic [PREFIX_W-1:0] prefix_mask;
    input [1:0] level;
    begin
      case (level)
        2'd0: prefix_mask = 27'h7FFFFFF;
        2'd1: prefix_mask = 27'h7FFFE00;
        2'd2: prefix_mask = 27'h7FC0000;
        default: prefix_mask = 27'h0000000;
      endcase
    end
  endfunction

  // lowest set bit of eight
  function automatic [2:0] first_of_eight;
    input [7:0] vector;
    begin
      casez (vector)
        8'b???????1: first_of_eight = 3'd0;
        8'b??????10: first_of_eight = 3'd1;
        8'b?????100: first_of_eight = 3'd2;
        8'b????1000: first_of_eight = 3'd3;
        8'b???10000: first_of_eight = 3'd4;
        8'b??100000: first_of_eight = 3'd5;
        8'b?1000000: first_of_eight = 3'd6;
        default: first_of_eight = 3'd7;
      endcase
    end
  endfunction

  // Lowest set bit of 64, found per group of eight so the depth stays at two
  // small encoders and a mux rather than a 64-long priority chain.
  function automatic [INDEX_W-1:0] first_index;
    input [ENTRIES-1:0] vector;
    reg [7:0] group_any;
    reg [2:0] group;
    reg [7:0] group_bits;
    integer k;
    begin
      for (k = 0; k < 8; k = k + 1) begin
        group_any[k] = |vector[8*k+:8];
      end
      group = first_of_eight(group_any);
      group_bits = vector[8*group+:8];
      first_index = {group, first_of_eight(group_bits)};
    end
  endfunction

  reg [ENTRIES-1:0] valid_reg;
  reg [`ABT_LTAG_W-1:0] ltag_reg[0:ENTRIES-1];
  reg [1:0] level_reg[0:ENTRIES-1];
  reg [PREFIX_W-1:0] prefix_reg[0:ENTRIES-1];
  reg [`ABT_PPN_W-1:0] ppn_reg[0:ENTRIES-1];
  reg [INDEX_W-1:0] pointer_reg;

  reg [ENTRIES-1:0] match;
  reg [ENTRIES-1:0] match_level0;
  reg [ENTRIES-1:0] match_level1;
  reg [ENTRIES-1:0] match_level2;
  reg [ENTRIES-1:0] same_key;
  reg [ENTRIES-1:0] cleared;
  reg [ENTRIES-1:0] select;
  reg [`ABT_PPN_W-1:0] select_ppn;
  wire [PREFIX_W-1:0] lk_prefix;
  wire [PREFIX_W-1:0] ins_prefix;
  wire insert;
  wire [INDEX_W-1:0] victim;
  wire use_pointer;
  wire [ENTRIES-1:0] field_write;
  integer e;
  integer slot;

  assign lk_prefix  = lk_vpn[35:9];
  assign ins_prefix = ins_vpn[35:9] & prefix_mask(ins_level);

  // compare
  always @(*) begin
    for (e = 0; e < ENTRIES; e = e + 1) begin
      match[e] = valid_reg[e] && ltag_reg[e] == lk_ltag &&
          ((prefix_reg[e] ^ lk_prefix) & prefix_mask(level_reg[e])) == {PREFIX_W{1'b0}};
      match_level0[e] = match[e] && level_reg[e] == 2'd0;
      match_level1[e] = match[e] && level_reg[e] == 2'd1;
      match_level2[e] = match[e] && level_reg[e] == 2'd2;
      same_key[e] = valid_reg[e] && ltag_reg[e] == ins_ltag && level_reg[e] == ins_level &&
          prefix_reg[e] == ins_prefix;
      cleared[e] = clr_all || clr_mask[ltag_reg[e]];
    end
  end

  // deepest level first
  always @(*) begin
    if (|match_level0) begin
      select = match_level0;
    end else if (|match_level1) begin
      select = match_level1;
    end else if (|match_level2) begin
      select = match_level2;
    end else begin
      select = match;
    end
    select_ppn = {`ABT_PPN_W{1'b0}};
    for (e = 0; e < ENTRIES; e = e + 1) begin
      select_ppn = select_ppn | (select[e] ? ppn_reg[e] : {`ABT_PPN_W{1'b0}});
    end
  end

  assign lk_hit = |match;
  assign lk_level = (|match_level0) ? 2'd0 : (|match_level1) ? 2'd1 : (|match_level2) ? 2'd2 : 2'd3;
  assign lk_ppn = select_ppn;

  // A clear of the inserting tag in the same cycle wins over the insertion.
  assign insert = ins_valid && !clr_all && !clr_mask[ins_ltag];
  assign use_pointer = ~(|same_key) & (&valid_reg);
  assign victim = (|same_key) ? first_index(
      same_key
  ) : use_pointer ? pointer_reg : first_index(
      ~valid_reg
  );

  always @(posedge clk) begin
    if (!rst_n) begin
      valid_reg   <= {ENTRIES{1'b0}};
      pointer_reg <= {INDEX_W{1'b0}};
    end else begin
      valid_reg <= (valid_reg & ~cleared) | ({{(ENTRIES - 1) {1'b0}}, insert} << victim);
      if (insert && use_pointer) begin
        pointer_reg <= pointer_reg + 1'b1;
      end
    end
  end

  // Entry fields are also written into every free entry, which stays invalid,
  // and into the entry of the same key, if any. This keeps the key priority
  // out of the wide field enables.
  assign field_write = insert ? ~valid_reg | same_key |
      (use_pointer ? {{(ENTRIES - 1) {1'b0}}, 1'b1} << pointer_reg : {ENTRIES{1'b0}}) :
      {ENTRIES{1'b0}};

  always @(posedge clk) begin
    for (slot = 0; slot < ENTRIES; slot = slot + 1) begin
      if (field_write[slot]) begin
        ltag_reg[slot]   <= ins_ltag;
        level_reg[slot]  <= ins_level;
        prefix_reg[slot] <= ins_prefix;
        ppn_reg[slot]    <= ins_ppn;
      end
    end
  end

endmodule
