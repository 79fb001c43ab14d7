`include "abt_defs.vh"

// PTE decode and fault checks for one Sv48 or Sv48x4 page-table entry
module abt_pte_check (
    // PPN bits above the alignment checks, RSW and G take no part
    /* verilator lint_off UNUSEDSIGNAL */
    input wire [63:0] pte,
    /* verilator lint_on UNUSEDSIGNAL */
    input wire [1:0] level,
    input wire gstage,
    input wire implicit,
    output wire leaf,
    output wire fault,
    output wire [`ABT_SIZE_W-1:0] size
);

  wire valid;
  wire read;
  wire write;
  wire execute;
  wire user;
  wire accessed;
  wire dirty;
  wire napot;
  wire [26:0] ppn_low;
  wire level_zero;
  wire bad_encoding;
  wire bad_nonleaf;
  wire bad_napot;
  wire bad_align;
  wire bad_gstage;

  assign valid = pte[`ABT_PTE_V];
  assign read = pte[`ABT_PTE_R];
  assign write = pte[`ABT_PTE_W];
  assign execute = pte[`ABT_PTE_X];
  assign user = pte[`ABT_PTE_U];
  assign accessed = pte[`ABT_PTE_A];
  assign dirty = pte[`ABT_PTE_D];
  assign napot = pte[`ABT_PTE_N];
  assign ppn_low = pte[36:10];
  assign level_zero = level == 2'd0;

  assign leaf = read | execute;

  // reserved encodings and fields
  assign bad_encoding = ~valid | (write & ~read) | (|pte[`ABT_PTE_RSVD_R]) | (|pte[`ABT_PTE_PBMT_R]);

  // pointer entries carry no A, D, U or N, and level 0 holds leaves only
  assign bad_nonleaf = ~leaf & (accessed | dirty | user | napot | level_zero);

  // 64 KiB NAPOT: level 0 with PPN[3:0] = 1000 only
  assign bad_napot = leaf & napot & (~level_zero | ppn_low[3:0] != 4'b1000);

  // superpage alignment
  assign bad_align = leaf & ((level == 2'd1 && ppn_low[8:0] != 9'd0) ||
                             (level == 2'd2 && ppn_low[17:0] != 18'd0) ||
                             (level == 2'd3 && ppn_low[26:0] != 27'd0));

  // G-stage leaf needs U, and R and A for implicit VS-stage PTE reads
  assign bad_gstage = gstage & leaf & (~user | (implicit & (~read | ~accessed)));

  assign fault = bad_encoding | bad_nonleaf | bad_napot | bad_align | bad_gstage;

  assign size = (level == 2'd3) ? `ABT_SIZE_512G :
                (level == 2'd2) ? `ABT_SIZE_1G :
                (level == 2'd1) ? `ABT_SIZE_2M :
                napot ? `ABT_SIZE_64K : `ABT_SIZE_4K;

endmodule
