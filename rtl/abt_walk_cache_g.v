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
  localparam integer GROUPS = 8;
  localparam integer INDEX_W = 6;
  localparam integer LOW_W = 27;
  localparam integer FIELDS = 4;
  localparam integer INSIDE_64K = 4;
  localparam integer INSIDE_2M = 9;
  localparam integer INSIDE_1G = 18;

  // low page-number fields inside a leaf of the given size
  function automatic [FIELDS-1:0] inner_fields;
    input [`ABT_SIZE_W-1:0] page_size;
    begin
      case (page_size)
        `ABT_SIZE_64K: inner_fields = 4'b0001;
        `ABT_SIZE_2M: inner_fields = 4'b0011;
        `ABT_SIZE_1G: inner_fields = 4'b0111;
        `ABT_SIZE_512G: inner_fields = 4'b1111;
        default: inner_fields = 4'b0000;
      endcase
    end
  endfunction

  // page-number bits of those fields
  function automatic [LOW_W-1:0] field_mask;
    input [FIELDS-1:0] fields;
    begin
      field_mask = {
        {(LOW_W - INSIDE_1G) {fields[3]}},
        {(INSIDE_1G - INSIDE_2M) {fields[2]}},
        {(INSIDE_2M - INSIDE_64K) {fields[1]}},
        {INSIDE_64K{fields[0]}}
      };
    end
  endfunction

  // Page numbers compare field by field, so a leaf's size gates four field
  // results rather than masking each of the 27 low bits.
  function automatic same_page;
    input [`ABT_GPPN_W-1:0] left;
    input [`ABT_GPPN_W-1:0] right;
    input [FIELDS-1:0] ignore;
    reg [FIELDS-1:0] same_low;
    begin
      same_low[0] = left[INSIDE_64K-1:0] == right[INSIDE_64K-1:0];
      same_low[1] = left[INSIDE_2M-1:INSIDE_64K] == right[INSIDE_2M-1:INSIDE_64K];
      same_low[2] = left[INSIDE_1G-1:INSIDE_2M] == right[INSIDE_1G-1:INSIDE_2M];
      same_low[3] = left[LOW_W-1:INSIDE_1G] == right[LOW_W-1:INSIDE_1G];
      same_page   = left[`ABT_GPPN_W-1:LOW_W] == right[`ABT_GPPN_W-1:LOW_W] && &(same_low | ignore);
    end
  endfunction

  // Lowest set bit of 64 as a one-hot vector. Each bit looks at the bits
  // below it in its group of eight and at the lower groups, which keeps the
  // depth at a few gates rather than a 64-long priority chain.
  function automatic [ENTRIES-1:0] first_set;
    input [ENTRIES-1:0] vector;
    reg [GROUPS-1:0] group_any;
    reg [7:0] group_bits;
    integer g;
    integer i;
    begin
      for (g = 0; g < GROUPS; g = g + 1) begin
        group_any[g] = |vector[8*g+:8];
      end
      for (i = 0; i < ENTRIES; i = i + 1) begin
        group_bits = vector[8*(i/8)+:8];
        first_set[i] = vector[i] && !(|(group_bits & ((8'd1 << (i % 8)) - 8'd1))) &&
            !(|(group_any & ((8'd1 << (i / 8)) - 8'd1)));
      end
    end
  endfunction

  reg [ENTRIES-1:0] valid_reg;
  reg [ENTRIES-1:0] live_reg;
  reg [`ABT_VMID_W-1:0] vmid_reg[0:ENTRIES-1];
  reg [`ABT_GPPN_W-1:0] gpn_reg[0:ENTRIES-1];
  reg [`ABT_SIZE_W-1:0] size_reg[0:ENTRIES-1];
  reg [FIELDS-1:0] inner_reg[0:ENTRIES-1];
  reg [`ABT_PPN_W-1:0] ppn_reg[0:ENTRIES-1];
  reg [`ABT_GPERM_W-1:0] perm_reg[0:ENTRIES-1];
  reg [INDEX_W-1:0] pointer_reg;

  reg [ENTRIES-1:0] same_key;
  reg [ENTRIES-1:0] match;
  reg [ENTRIES-1:0] overlap;
  reg [ENTRIES-1:0] cleared;
  wire [ENTRIES-1:0] live_match;
  reg [`ABT_GPERM_W-1:0] select_perm;
  reg [`ABT_PPN_W-1:0] select_ppn;
  reg [`ABT_SIZE_W-1:0] select_size;
  reg [FIELDS-1:0] select_inner;
  wire [FIELDS-1:0] ins_inner;
  wire [LOW_W-1:0] ins_mask;
  wire clear_hits_insert;
  wire insert;
  wire any_overlap;
  wire use_pointer;
  wire [ENTRIES-1:0] pointer_entry;
  wire [ENTRIES-1:0] first_overlap;
  wire [ENTRIES-1:0] first_free;
  wire [ENTRIES-1:0] victim;
  wire [ENTRIES-1:0] field_write;
  integer e;
  integer slot;

  assign ins_inner = inner_fields(ins_size);
  assign ins_mask  = field_mask(ins_inner);

  // Each compare ignores the fields inside the entry's own leaf. The
  // overlap test for an insertion ignores those of the larger of the two.
  always @(*) begin
    for (e = 0; e < ENTRIES; e = e + 1) begin
      same_key[e] = vmid_reg[e] == lk_vmid && same_page(gpn_reg[e], lk_gpn, inner_reg[e]);
      match[e] = valid_reg[e] && same_key[e];
      overlap[e] = valid_reg[e] && vmid_reg[e] == ins_vmid &&
          same_page(gpn_reg[e], ins_gpn, inner_reg[e] | ins_inner);
      cleared[e] = clr_valid && (!clr_vmid_en || vmid_reg[e] == clr_vmid) &&
          (!clr_gpa_en || same_page(gpn_reg[e], clr_gpn, inner_reg[e]));
    end
  end

  // The hit and the permissions are due 70 ps before the PPN, so they do not
  // wait for the valid match, which drives the wide PPN select. They are
  // taken from the live entries, which give the same answer (see live_reg
  // below).
  assign live_match = same_key & live_reg;

  always @(*) begin
    select_perm  = {`ABT_GPERM_W{1'b0}};
    select_ppn   = {`ABT_PPN_W{1'b0}};
    select_size  = {`ABT_SIZE_W{1'b0}};
    select_inner = {FIELDS{1'b0}};
    for (e = 0; e < ENTRIES; e = e + 1) begin
      select_perm  = select_perm | (live_match[e] ? perm_reg[e] : {`ABT_GPERM_W{1'b0}});
      select_ppn   = select_ppn | (match[e] ? ppn_reg[e] : {`ABT_PPN_W{1'b0}});
      select_size  = select_size | (match[e] ? size_reg[e] : {`ABT_SIZE_W{1'b0}});
      select_inner = select_inner | (match[e] ? inner_reg[e] : {FIELDS{1'b0}});
    end
  end

  assign lk_hit = |live_match;
  assign lk_ppn = select_ppn | {{(`ABT_PPN_W - LOW_W) {1'b0}}, lk_gpn[LOW_W-1:0] & field_mask(
      select_inner
  )};
  assign lk_size = select_size;
  assign lk_perm = select_perm;

  // A clear that covers the inserting VMID in the same cycle wins.
  assign clear_hits_insert = clr_valid && (!clr_vmid_en || ins_vmid == clr_vmid);
  assign insert = ins_valid && !clear_hits_insert;
  assign any_overlap = |overlap;
  assign use_pointer = !any_overlap && &valid_reg;
  assign pointer_entry = {{(ENTRIES - 1) {1'b0}}, 1'b1} << pointer_reg;
  assign first_overlap = first_set(overlap);
  assign first_free = first_set(~valid_reg);
  assign victim = any_overlap ? first_overlap : use_pointer ? pointer_entry : first_free;

  // Entry fields are also written into free and overlapped entries, which
  // stay or become invalid. This keeps the overlap priority out of the wide
  // field enables.
  assign field_write = insert ? ~valid_reg | overlap | (use_pointer ? pointer_entry : {ENTRIES{1'b0}}) :
      {ENTRIES{1'b0}};

  // Every entry written by an insertion holds the new leaf, so an entry that
  // is live but not valid is a copy of a valid entry, with the same key and
  // permissions. A clear looks at the entry fields alone and drops a copy
  // together with its original, and the next insertion rewrites every free
  // entry. Valid entries are always live.
  always @(posedge clk) begin
    if (!rst_n) begin
      valid_reg   <= {ENTRIES{1'b0}};
      live_reg    <= {ENTRIES{1'b0}};
      pointer_reg <= {INDEX_W{1'b0}};
    end else begin
      valid_reg <= (valid_reg & ~cleared & ~(insert ? overlap : {ENTRIES{1'b0}})) |
          (insert ? victim : {ENTRIES{1'b0}});
      live_reg <= (live_reg & ~cleared) | field_write;
      if (insert && use_pointer) begin
        pointer_reg <= pointer_reg + 1'b1;
      end
    end
  end

  // entries hold the leaf base, so a lookup merges the GPA bits back in
  always @(posedge clk) begin
    for (slot = 0; slot < ENTRIES; slot = slot + 1) begin
      if (field_write[slot]) begin
        vmid_reg[slot]  <= ins_vmid;
        gpn_reg[slot]   <= ins_gpn & ~{{(`ABT_GPPN_W - LOW_W) {1'b0}}, ins_mask};
        size_reg[slot]  <= ins_size;
        inner_reg[slot] <= ins_inner;
        ppn_reg[slot]   <= ins_ppn & ~{{(`ABT_PPN_W - LOW_W) {1'b0}}, ins_mask};
        perm_reg[slot]  <= ins_perm;
      end
    end
  end

endmodule
