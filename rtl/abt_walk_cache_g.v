`include "abt_defs.vh"

// G-stage walk cache: 64 flop entries searched as a CAM, each a completed
// G-stage leaf of one VMID with its size, host PPN and permissions. A lookup
// returns the host PPN of the 4 KiB page that holds the GPA. Insertion first
// removes entries that overlap the new leaf, then writes the first of them, or
// the first free entry, or the entry under a round-robin pointer.
module abt_walk_cache_g (
    input wire clk,
    input wire rst_n,

    // lookup, answered in the same cycle
    input wire [`ABT_VMID_W-1:0] lk_vmid,
    input wire [`ABT_GPPN_W-1:0] lk_gpn,
    output wire lk_hit,
    output wire [`ABT_PPN_W-1:0] lk_ppn,
    output wire [`ABT_SIZE_W-1:0] lk_size,
    output wire [`ABT_GPERM_W-1:0] lk_perm,

    // insertion
    input wire ins_valid,
    input wire [`ABT_VMID_W-1:0] ins_vmid,
    input wire [`ABT_GPPN_W-1:0] ins_gpn,
    input wire [`ABT_SIZE_W-1:0] ins_size,
    input wire [`ABT_PPN_W-1:0] ins_ppn,
    input wire [`ABT_GPERM_W-1:0] ins_perm,

    // clearing
    input wire clr_valid,
    input wire clr_vmid_en,
    input wire [`ABT_VMID_W-1:0] clr_vmid,
    input wire clr_gpa_en,
    input wire [`ABT_GPPN_W-1:0] clr_gpn
);

  localparam integer ENTRIES = 64;
  localparam integer INDEX_W = 6;
  localparam integer LOW_W = 27;

  // page-number bits inside a leaf of the given size
  function automatic [LOW_W-1:0] low_mask;
    input [`ABT_SIZE_W-1:0] page_size;
    begin
      case (page_size)
        `ABT_SIZE_64K: low_mask = 27'h000000F;
        `ABT_SIZE_2M: low_mask = 27'h00001FF;
        `ABT_SIZE_1G: low_mask = 27'h003FFFF;
        `ABT_SIZE_512G: low_mask = 27'h7FFFFFF;
        default: low_mask = 27'h0000000;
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
  reg [`ABT_VMID_W-1:0] vmid_reg[0:ENTRIES-1];
  reg [`ABT_GPPN_W-1:0] gpn_reg[0:ENTRIES-1];
  reg [LOW_W-1:0] mask_reg[0:ENTRIES-1];
  reg [`ABT_SIZE_W-1:0] size_reg[0:ENTRIES-1];
  reg [`ABT_PPN_W-1:0] ppn_reg[0:ENTRIES-1];
  reg [`ABT_GPERM_W-1:0] perm_reg[0:ENTRIES-1];
  reg [INDEX_W-1:0] pointer_reg;

  reg [ENTRIES-1:0] match;
  reg [ENTRIES-1:0] overlap;
  reg [ENTRIES-1:0] cleared;
  reg [`ABT_PPN_W-1:0] select_ppn;
  reg [`ABT_SIZE_W-1:0] select_size;
  reg [`ABT_GPERM_W-1:0] select_perm;
  reg [LOW_W-1:0] select_mask;
  wire [LOW_W-1:0] ins_mask;
  wire clear_hits_insert;
  wire insert;
  wire use_pointer;
  wire [INDEX_W-1:0] victim;
  wire [ENTRIES-1:0] field_write;
  integer e;
  integer slot;

  assign ins_mask = low_mask(ins_size);

  // Each compare ignores the page bits inside the entry's own leaf. The
  // overlap test for an insertion ignores those of the larger of the two.
  always @(*) begin
    for (e = 0; e < ENTRIES; e = e + 1) begin
      match[e] = valid_reg[e] && vmid_reg[e] == lk_vmid &&
          ((gpn_reg[e] ^ lk_gpn) & ~{11'd0, mask_reg[e]}) == {`ABT_GPPN_W{1'b0}};
      overlap[e] = valid_reg[e] && vmid_reg[e] == ins_vmid &&
          ((gpn_reg[e] ^ ins_gpn) & ~{11'd0, mask_reg[e] | ins_mask}) == {`ABT_GPPN_W{1'b0}};
      cleared[e] = clr_valid && (!clr_vmid_en || vmid_reg[e] == clr_vmid) &&
          (!clr_gpa_en || ((gpn_reg[e] ^ clr_gpn) & ~{11'd0, mask_reg[e]}) == {`ABT_GPPN_W{1'b0}});
    end
  end

  always @(*) begin
    select_ppn  = {`ABT_PPN_W{1'b0}};
    select_size = {`ABT_SIZE_W{1'b0}};
    select_perm = {`ABT_GPERM_W{1'b0}};
    select_mask = {LOW_W{1'b0}};
    for (e = 0; e < ENTRIES; e = e + 1) begin
      select_ppn  = select_ppn | (match[e] ? ppn_reg[e] : {`ABT_PPN_W{1'b0}});
      select_size = select_size | (match[e] ? size_reg[e] : {`ABT_SIZE_W{1'b0}});
      select_perm = select_perm | (match[e] ? perm_reg[e] : {`ABT_GPERM_W{1'b0}});
      select_mask = select_mask | (match[e] ? mask_reg[e] : {LOW_W{1'b0}});
    end
  end

  assign lk_hit = |match;
  assign lk_ppn = select_ppn | {17'd0, lk_gpn[LOW_W-1:0] & select_mask};
  assign lk_size = select_size;
  assign lk_perm = select_perm;

  // A clear that covers the inserting VMID in the same cycle wins.
  assign clear_hits_insert = clr_valid && (!clr_vmid_en || ins_vmid == clr_vmid);
  assign insert = ins_valid && !clear_hits_insert;
  assign use_pointer = ~(|overlap) & (&valid_reg);
  assign victim = (|overlap) ? first_index(
      overlap
  ) : use_pointer ? pointer_reg : first_index(
      ~valid_reg
  );

  always @(posedge clk) begin
    if (!rst_n) begin
      valid_reg   <= {ENTRIES{1'b0}};
      pointer_reg <= {INDEX_W{1'b0}};
    end else begin
      valid_reg <= (valid_reg & ~cleared & ~(insert ? overlap : {ENTRIES{1'b0}})) |
          ({{(ENTRIES - 1) {1'b0}}, insert} << victim);
      if (insert && use_pointer) begin
        pointer_reg <= pointer_reg + 1'b1;
      end
    end
  end

  // Entry fields are also written into free and overlapped entries, which
  // stay or become invalid. This keeps the overlap priority out of the wide
  // field enables.
  assign field_write = insert ? ~valid_reg | overlap |
      (use_pointer ? {{(ENTRIES - 1) {1'b0}}, 1'b1} << pointer_reg : {ENTRIES{1'b0}}) :
      {ENTRIES{1'b0}};

  // entries hold the leaf base, so a lookup merges the GPA bits back in
  always @(posedge clk) begin
    for (slot = 0; slot < ENTRIES; slot = slot + 1) begin
      if (field_write[slot]) begin
        vmid_reg[slot] <= ins_vmid;
        gpn_reg[slot]  <= ins_gpn & ~{11'd0, ins_mask};
        mask_reg[slot] <= ins_mask;
        size_reg[slot] <= ins_size;
        ppn_reg[slot]  <= ins_ppn & ~{17'd0, ins_mask};
        perm_reg[slot] <= ins_perm;
      end
    end
  end

endmodule
