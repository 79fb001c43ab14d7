`include "abt_defs.vh"

// Step stage of the walker. It takes a context's state with a start or a
// returned PTE, looks up the G-stage cache once, and decides the next memory
// reference or the result. VS-stage table addresses are translated through the
// G stage on the way, so a context only ever waits on memory.
module abt_walker_step #(
    parameter GSTAGE_EN = 1
) (
    // operation
    input wire op_start,
    input wire [63:0] pte,
    input wire pte_err,

    // walk context
    input wire [`ABT_VPN_W-1:0] vpn,
    input wire virt,
    input wire smode,
    input wire [`ABT_PPN_W-1:0] sppn,
    input wire gmode,
    input wire [`ABT_PPN_W-1:2] groot,
    input wire gstage,
    input wire [1:0] vs_level,
    input wire [1:0] g_level,
    input wire [`ABT_GPPN_W-1:0] g_gpn,
    input wire g_final,
    input wire [`ABT_VSPERM_W-1:0] vs_perm,
    input wire [`ABT_SIZE_W-1:0] vs_size,

    // VS-stage cache answer
    input wire vsc_hit,
    input wire [1:0] vsc_level,
    input wire [`ABT_PPN_W-1:0] vsc_ppn,

    // G-stage cache lookup
    output wire [`ABT_GPPN_W-1:0] gc_gpn,
    input wire gc_hit,
    input wire [`ABT_PPN_W-1:0] gc_ppn,
    input wire [`ABT_SIZE_W-1:0] gc_size,
    input wire [`ABT_GPERM_W-1:0] gc_perm,

    // next memory reference
    output wire read,
    output wire [`ABT_PA_W-1:0] read_addr,

    // next context state
    output wire next_gstage,
    output reg [1:0] next_vs_level,
    output wire [1:0] next_g_level,
    output wire [`ABT_GPPN_W-1:0] next_g_gpn,
    output wire next_g_final,
    output reg [`ABT_VSPERM_W-1:0] next_vs_perm,
    output reg [`ABT_SIZE_W-1:0] next_vs_size,

    // walk-cache insertions
    output wire vsc_ins,
    output wire [1:0] vsc_ins_level,
    output wire [`ABT_PPN_W-1:0] vsc_ins_ppn,
    output reg gc_ins,
    output reg [`ABT_GPPN_W-1:0] gc_ins_gpn,
    output reg [`ABT_SIZE_W-1:0] gc_ins_size,
    output reg [`ABT_PPN_W-1:0] gc_ins_ppn,
    output reg [`ABT_GPERM_W-1:0] gc_ins_perm,

    // result
    output wire done,
    output wire [`ABT_FAULT_W-1:0] fault,
    output wire implicit,
    output wire [`ABT_GPA_W-1:0] gpa,
    output reg [`ABT_XL_W-1:0] xlate,
    output wire split
);

  localparam GSTAGE_ON = (GSTAGE_EN != 0);
  localparam [1:0] ROOT_LEVEL = 2'd3;
  localparam [`ABT_VSPERM_W-1:0] BARE_VSPERM = 7'h6F;
  localparam [`ABT_GPERM_W-1:0] BARE_GPERM = 6'h3F;
  localparam [`ABT_GPERM_W-1:0] NO_GPERM = 6'h00;
  localparam integer GPERM_R = 0;
  localparam integer GPERM_U = 3;
  localparam integer GPERM_A = 4;
  localparam [5:0] GPA_HIGH_ZERO = 6'd0;

  // table index of a VS-stage level, from VA[47:12]
  function automatic [8:0] vs_index;
    input [35:0] page;
    input [1:0] level;
    begin
      case (level)
        2'd0: vs_index = page[8:0];
        2'd1: vs_index = page[17:9];
        2'd2: vs_index = page[26:18];
        default: vs_index = page[35:27];
      endcase
    end
  endfunction

  // page offset bits below a leaf of the given size
  function automatic [26:0] low_mask;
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

  // 4 KiB page inside a leaf
  function automatic [`ABT_PPN_W-1:0] merge_page;
    input [`ABT_PPN_W-1:0] base;
    input [26:0] page;
    input [`ABT_SIZE_W-1:0] page_size;
    reg [26:0] mask;
    begin
      mask = low_mask(page_size);
      merge_page = {base[43:27], (base[26:0] & ~mask) | (page[26:0] & mask)};
    end
  endfunction

  function automatic [`ABT_SIZE_W-1:0] min_size;
    input [`ABT_SIZE_W-1:0] first;
    input [`ABT_SIZE_W-1:0] second;
    begin
      min_size = (first < second) ? first : second;
    end
  endfunction

  wire two_stage;
  wire [`ABT_PPN_W-1:0] pte_ppn;
  wire [`ABT_GPERM_W-1:0] pte_gperm;
  wire [1:0] pte_level;
  wire pte_leaf;
  wire pte_fault;
  wire [`ABT_SIZE_W-1:0] pte_size;
  wire [`ABT_PPN_W-1:0] vs_leaf_page;
  wire [`ABT_PPN_W-1:0] g_leaf_page;
  wire [`ABT_PPN_W-1:0] gc_key;
  wire [`ABT_PPN_W-1:0] g_page;
  wire [`ABT_PA_W-1:0] g_root_addr;

  wire gpa_too_wide;
  wire [8:0] g_next_index;

  reg table_walk;
  reg [1:0] table_level;
  reg final_walk;

  // outcome without the G-cache answer
  reg base_read;
  reg [`ABT_PA_W-1:0] base_read_addr;
  reg base_next_gstage;
  reg [1:0] base_next_g_level;
  reg base_vsc_ins;
  reg [1:0] base_vsc_ins_level;
  reg [`ABT_PPN_W-1:0] base_vsc_ins_ppn;
  reg base_done;
  reg [`ABT_FAULT_W-1:0] base_fault;
  reg base_implicit;
  reg [`ABT_GPA_W-1:0] base_gpa;
  reg [`ABT_XL_W-1:0] base_xlate;
  reg base_split;

  // outcomes of the G-cache answer
  wire walk_in_range;
  wire table_perm_ok;
  wire table_hit;
  wire table_fault;
  wire final_hit;
  wire final_fault;
  wire g_miss;
  wire gc_smaller;
  wire [11:0] table_offset;
  wire [`ABT_GPA_W-1:0] table_gpa;
  wire [`ABT_GPA_W-1:0] final_gpa;

  assign two_stage = GSTAGE_ON & virt & gmode;
  assign pte_ppn = pte[`ABT_PTE_PPN_R];
  assign pte_gperm = {
    pte[`ABT_PTE_D],
    pte[`ABT_PTE_A],
    pte[`ABT_PTE_U],
    pte[`ABT_PTE_X],
    pte[`ABT_PTE_W],
    pte[`ABT_PTE_R]
  };
  assign pte_level = gstage ? g_level : vs_level;

  abt_pte_check u_pte_check (
      .pte(pte),
      .level(pte_level),
      .gstage(gstage),
      .implicit(~g_final),
      .leaf(pte_leaf),
      .fault(pte_fault),
      .size(pte_size)
  );

  assign vs_leaf_page = merge_page(pte_ppn, vpn[26:0], pte_size);
  assign g_leaf_page = merge_page(pte_ppn, g_gpn[26:0], pte_size);

  // G-stage cache key: root table at start (or the GPA itself when the VS
  // stage is Bare), next table from a pointer PTE, final GPA from a leaf
  assign gc_key = op_start ? (smode ? sppn : {6'd0, vpn}) : (pte_leaf ? vs_leaf_page : pte_ppn);
  assign gc_gpn = gc_key[`ABT_GPPN_W-1:0];
  assign g_page = {{(`ABT_PPN_W - `ABT_GPPN_W) {1'b0}}, g_gpn};
  assign gpa_too_wide = gc_key[43:38] != GPA_HIGH_ZERO;

  // The Sv48x4 root is 16 KiB, indexed by GPA[49:39], and hgatp.PPN[1:0] reads
  // as zero.
  assign g_root_addr = {groot[43:2], gc_key[37:27], 3'b000};
  assign g_next_index = (g_level == 2'd3) ? g_gpn[26:18] : (g_level == 2'd2) ? g_gpn[17:9] : g_gpn[8:0];

  // Each step ends in exactly one of a read, a result, a table walk or a
  // final walk. The last two wait for the G-cache answer below.
  always @(*) begin
    base_read = 1'b0;
    base_read_addr = {`ABT_PA_W{1'b0}};
    base_next_gstage = gstage;
    next_vs_level = vs_level;
    base_next_g_level = g_level;
    next_vs_perm = vs_perm;
    next_vs_size = vs_size;
    base_vsc_ins = 1'b0;
    base_vsc_ins_level = 2'd0;
    base_vsc_ins_ppn = {`ABT_PPN_W{1'b0}};
    gc_ins = 1'b0;
    gc_ins_gpn = g_gpn;
    gc_ins_size = pte_size;
    gc_ins_ppn = pte_ppn;
    gc_ins_perm = pte_gperm;
    base_done = 1'b0;
    base_fault = `ABT_FAULT_NONE;
    base_implicit = 1'b0;
    base_gpa = {`ABT_GPA_W{1'b0}};
    base_xlate = {`ABT_XL_W{1'b0}};
    base_split = 1'b0;
    table_walk = 1'b0;
    table_level = ROOT_LEVEL;
    final_walk = 1'b0;

    if (op_start) begin
      // walk start
      if (virt && !GSTAGE_ON) begin
        base_done  = 1'b1;
        base_fault = `ABT_FAULT_ACCESS;
      end else if (smode) begin
        if (vsc_hit) begin
          base_read = 1'b1;
          base_read_addr = {vsc_ppn, vs_index(vpn[35:0], vsc_level), 3'b000};
          base_next_gstage = 1'b0;
          next_vs_level = vsc_level;
        end else if (two_stage) begin
          table_walk = 1'b1;
        end else begin
          base_read = 1'b1;
          base_read_addr = {sppn, vs_index(vpn[35:0], ROOT_LEVEL), 3'b000};
          base_next_gstage = 1'b0;
          next_vs_level = ROOT_LEVEL;
        end
      end else if (two_stage) begin
        next_vs_perm = BARE_VSPERM;
        next_vs_size = `ABT_SIZE_512G;
        final_walk   = 1'b1;
      end else begin
        base_done = 1'b1;
        base_xlate[`ABT_XL_PPN_R] = {6'd0, vpn};
        base_xlate[`ABT_XL_SIZE_R] = `ABT_SIZE_4K;
        base_xlate[`ABT_XL_VSPERM_R] = BARE_VSPERM;
        base_xlate[`ABT_XL_GPERM_R] = virt ? BARE_GPERM : NO_GPERM;
        base_xlate[`ABT_XL_GPPN_R] = virt ? vpn : {`ABT_GPPN_W{1'b0}};
      end
    end else if (pte_err) begin
      base_done  = 1'b1;
      base_fault = `ABT_FAULT_ACCESS;
    end else if (!gstage) begin
      // VS-stage or single-stage PTE
      if (pte_fault) begin
        base_done  = 1'b1;
        base_fault = `ABT_FAULT_PAGE;
      end else if (!pte_leaf) begin
        if (two_stage) begin
          table_walk  = 1'b1;
          table_level = vs_level - 2'd1;
        end else begin
          base_read = 1'b1;
          base_read_addr = {pte_ppn, vs_index(vpn[35:0], vs_level - 2'd1), 3'b000};
          next_vs_level = vs_level - 2'd1;
          base_vsc_ins = 1'b1;
          base_vsc_ins_level = vs_level - 2'd1;
          base_vsc_ins_ppn = pte_ppn;
        end
      end else begin
        next_vs_perm = pte[7:1];
        next_vs_size = pte_size;
        if (two_stage) begin
          final_walk = 1'b1;
        end else begin
          base_done = 1'b1;
          base_xlate[`ABT_XL_PPN_R] = vs_leaf_page;
          base_xlate[`ABT_XL_SIZE_R] = pte_size;
          base_xlate[`ABT_XL_VSPERM_R] = pte[7:1];
          base_xlate[`ABT_XL_GPERM_R] = virt ? BARE_GPERM : NO_GPERM;
          base_xlate[`ABT_XL_GPPN_R] = virt ? vs_leaf_page[`ABT_GPPN_W-1:0] : {`ABT_GPPN_W{1'b0}};
        end
      end
    end else begin
      // G-stage PTE
      if (pte_fault) begin
        base_done = 1'b1;
        base_fault = `ABT_FAULT_GUEST;
        base_implicit = ~g_final;
        base_gpa = g_final ? {g_page, 12'd0} : {g_page, vs_index(vpn[35:0], vs_level), 3'b000};
        base_xlate[`ABT_XL_VSPERM_R] = g_final ? vs_perm : {`ABT_VSPERM_W{1'b0}};
      end else if (!pte_leaf) begin
        base_read = 1'b1;
        base_read_addr = {pte_ppn, g_next_index, 3'b000};
        base_next_g_level = g_level - 2'd1;
      end else begin
        gc_ins = 1'b1;
        if (g_final) begin
          base_done = 1'b1;
          base_xlate[`ABT_XL_PPN_R] = g_leaf_page;
          base_xlate[`ABT_XL_SIZE_R] = min_size(vs_size, pte_size);
          base_xlate[`ABT_XL_VSPERM_R] = vs_perm;
          base_xlate[`ABT_XL_GPERM_R] = pte_gperm;
          base_xlate[`ABT_XL_GPPN_R] = g_gpn;
          base_split = smode && pte_size < vs_size;
        end else begin
          base_read = 1'b1;
          base_read_addr = {g_leaf_page, vs_index(vpn[35:0], vs_level), 3'b000};
          base_next_gstage = 1'b0;
          base_vsc_ins = vs_level != ROOT_LEVEL;
          base_vsc_ins_level = vs_level;
          base_vsc_ins_ppn = g_leaf_page;
        end
      end
    end

    if (table_walk) begin
      next_vs_level = table_level;
    end
  end

  // G-cache answer. It arrives late in the cycle, so every outcome of a table
  // walk (VS-stage table address through the G stage, an implicit access) or
  // a final walk (final GPA through the G stage) is built from the step
  // registers, and the answer only selects one of them in the last gates.
  assign walk_in_range = ~gpa_too_wide;
  assign table_perm_ok = gc_perm[GPERM_R] & gc_perm[GPERM_A] & gc_perm[GPERM_U];
  assign table_hit = table_walk & walk_in_range & gc_hit & table_perm_ok;
  assign table_fault = table_walk & (gpa_too_wide | (gc_hit & ~table_perm_ok));
  assign final_hit = final_walk & walk_in_range & gc_hit & gc_perm[GPERM_U];
  assign final_fault = final_walk & (gpa_too_wide | (gc_hit & ~gc_perm[GPERM_U]));
  assign g_miss = (table_walk | final_walk) & walk_in_range & ~gc_hit;
  assign gc_smaller = gc_size < next_vs_size;

  assign table_offset = {vs_index(vpn[35:0], table_level), 3'b000};
  assign table_gpa = {gc_key, table_offset};
  assign final_gpa = {gc_key, 12'd0};

  assign read = base_read | table_hit | g_miss;
  assign read_addr = base_read_addr | ({`ABT_PA_W{table_hit}} & {gc_ppn, table_offset}) |
      ({`ABT_PA_W{g_miss}} & g_root_addr);
  assign next_gstage = (base_next_gstage & ~table_hit) | g_miss;
  assign next_g_level = g_miss ? ROOT_LEVEL : base_next_g_level;
  assign next_g_gpn = g_miss ? gc_gpn : g_gpn;
  assign next_g_final = g_miss ? final_walk : g_final;
  assign vsc_ins = base_vsc_ins | (table_hit & (table_level != ROOT_LEVEL));
  assign vsc_ins_level = table_walk ? table_level : base_vsc_ins_level;
  assign vsc_ins_ppn = table_walk ? gc_ppn : base_vsc_ins_ppn;
  assign done = base_done | table_fault | final_hit | final_fault;
  assign fault = base_fault | ((table_fault | final_fault) ? `ABT_FAULT_GUEST : `ABT_FAULT_NONE);
  assign implicit = base_implicit | table_fault;
  assign gpa = base_gpa | ({`ABT_GPA_W{table_fault}} & table_gpa) |
      ({`ABT_GPA_W{final_fault}} & final_gpa);
  assign split = base_split | (final_hit & smode & gc_smaller);

  // The L1 checks the VS leaf before it reports a guest fault on the final
  // address, so the leaf's permissions travel with the fault.
  always @(*) begin
    xlate = base_xlate;
    if (final_hit) begin
      xlate[`ABT_XL_PPN_R] = gc_ppn;
      xlate[`ABT_XL_SIZE_R] = gc_smaller ? gc_size : next_vs_size;
      xlate[`ABT_XL_VSPERM_R] = next_vs_perm;
      xlate[`ABT_XL_GPERM_R] = gc_perm;
      xlate[`ABT_XL_GPPN_R] = gc_gpn;
    end else if (final_fault) begin
      xlate[`ABT_XL_VSPERM_R] = next_vs_perm;
    end
  end

endmodule
