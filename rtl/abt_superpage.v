`include "abt_defs.vh"

// Fully associative array of 64 KiB NAPOT, 2 MiB, 1 GiB and 512 GiB entries
// in flops. Every entry is compared with the lookup in cycle 1 and the hit
// entry's PPN and guest PPN get the page offset bits of the lookup VPN. A
// fill first removes every entry of its local tag that overlaps it, so at most
// one entry can hit, and replacement is not-recently-used.
module abt_superpage (
    input wire clk,
    input wire rst_n,

    // lookup compare (cycle 1)
    input wire [`ABT_VPN_W-1:0] look_vpn,
    input wire [`ABT_LTAG_W-1:0] look_ltag,
    output wire look_hit,
    output wire [`ABT_NSP-1:0] look_match,
    output wire [`ABT_XL_W-1:0] look_xlate,

    // replacement update on a hit
    input wire [`ABT_NSP-1:0] touch_match,

    // fill
    input wire fill_en,
    input wire fill_keep,
    input wire [`ABT_LTAG_W-1:0] fill_ltag,
    input wire [`ABT_VPN_W-1:0] fill_vpn,
    input wire [`ABT_XL_W-1:0] fill_xlate,

    // probe of a page range
    input wire probe_en,
    input wire [`ABT_NLTAG-1:0] probe_mask,
    input wire [`ABT_VPN_W-1:0] probe_first,
    input wire [`ABT_VPN_W-1:0] probe_last,

    // retirement and flush
    input wire [`ABT_NLTAG-1:0] ret_mask,
    input wire flush_all
);

  localparam NSP = `ABT_NSP;
  localparam VPN_W = `ABT_VPN_W;
  localparam LTAG_W = `ABT_LTAG_W;
  localparam XL_W = `ABT_XL_W;
  localparam PPN_W = `ABT_PPN_W;
  localparam SIZE_W = `ABT_SIZE_W;

  // VPN bits inside a page of each size
  localparam [VPN_W-1:0] OFFSET_64K = 38'h00_0000_000f;
  localparam [VPN_W-1:0] OFFSET_2M = 38'h00_0000_01ff;
  localparam [VPN_W-1:0] OFFSET_1G = 38'h00_0003_ffff;
  localparam [VPN_W-1:0] OFFSET_512G = 38'h00_07ff_ffff;

  function [VPN_W-1:0] page_offset;
    input [SIZE_W-1:0] size;
    begin
      case (size)
        `ABT_SIZE_64K: page_offset = OFFSET_64K;
        `ABT_SIZE_2M: page_offset = OFFSET_2M;
        `ABT_SIZE_1G: page_offset = OFFSET_1G;
        default: page_offset = OFFSET_512G;
      endcase
    end
  endfunction

  // lowest set bit
  function [NSP-1:0] first_one;
    input [NSP-1:0] bits;
    begin
      first_one = bits & (~bits + 1'b1);
    end
  endfunction

  // Entries
  reg [NSP-1:0] valid_reg;
  reg [NSP-1:0] used_reg;
  reg [LTAG_W-1:0] ltag_reg[0:NSP-1];
  reg [VPN_W-1:0] vpn_reg[0:NSP-1];
  reg [XL_W-1:0] xlate_reg[0:NSP-1];

  // Compares
  wire [VPN_W-1:0] fill_page = ~page_offset(fill_xlate[`ABT_XL_SIZE_R]);
  reg [NSP-1:0] look_hits;
  reg [NSP-1:0] fill_overlap;
  reg [NSP-1:0] probe_hits;
  reg [NSP-1:0] retire_hits;
  reg [VPN_W-1:0] entry_page;
  integer i;
  integer slot;

  always @(*) begin
    for (i = 0; i < NSP; i = i + 1) begin
      entry_page = ~page_offset(xlate_reg[i][`ABT_XL_SIZE_R]);
      look_hits[i] = valid_reg[i] && ltag_reg[i] == look_ltag &&
          ((vpn_reg[i] ^ look_vpn) & entry_page) == {VPN_W{1'b0}};
      fill_overlap[i] = valid_reg[i] && ltag_reg[i] == fill_ltag &&
          ((vpn_reg[i] ^ fill_vpn) & entry_page & fill_page) == {VPN_W{1'b0}};
      probe_hits[i] = valid_reg[i] && probe_mask[ltag_reg[i]] &&
          (((vpn_reg[i] ^ probe_first) & entry_page) == {VPN_W{1'b0}} ||
           ((vpn_reg[i] ^ probe_last) & entry_page) == {VPN_W{1'b0}});
      retire_hits[i] = ret_mask[ltag_reg[i]];
    end
  end

  // Hit select and offset merge
  reg  [ XL_W-1:0] hit_entry;
  wire [VPN_W-1:0] hit_offset;
  wire [VPN_W-1:0] hit_ppn_low;
  wire [VPN_W-1:0] hit_gppn;

  always @(*) begin
    hit_entry = {XL_W{1'b0}};
    for (i = 0; i < NSP; i = i + 1) begin
      hit_entry = hit_entry | ({XL_W{look_hits[i]}} & xlate_reg[i]);
    end
  end

  assign hit_offset = page_offset(hit_entry[`ABT_XL_SIZE_R]);
  assign hit_ppn_low = (hit_entry[VPN_W-1:0] & ~hit_offset) | (look_vpn & hit_offset);
  // A V=0 entry has no G-stage permissions and must report a zero guest PPN
  assign hit_gppn = (hit_entry[`ABT_XL_GPPN_R] & ~hit_offset) |
      (look_vpn & hit_offset & {VPN_W{|hit_entry[`ABT_XL_GPERM_R]}});

  assign look_hit = |look_hits;
  assign look_match = look_hits;
  assign look_xlate = {
    hit_gppn,
    hit_entry[`ABT_XL_GPERM_R],
    hit_entry[`ABT_XL_VSPERM_R],
    hit_entry[`ABT_XL_SIZE_R],
    hit_entry[PPN_W-1:VPN_W],
    hit_ppn_low
  };

  // Replacement: an overlapping entry, else a free one, else one not used
  // since the last wrap of the used bits
  wire [NSP-1:0] fill_slot;
  wire [NSP-1:0] fill_write;
  wire [NSP-1:0] field_write;
  wire [NSP-1:0] used_set;
  wire [NSP-1:0] used_next;

  assign fill_slot = |fill_overlap ? first_one(
      fill_overlap
  ) : ~&valid_reg ? first_one(
      ~valid_reg
  ) : first_one(
      ~used_reg
  );
  assign fill_write = fill_en ? fill_slot : {NSP{1'b0}};

  // Entry fields are also written into free and overlapped entries, which
  // stay or become invalid. This keeps the overlap priority out of the wide
  // field enables.
  assign field_write = fill_en ? ~valid_reg | fill_overlap | fill_slot : {NSP{1'b0}};

  assign used_set = used_reg | touch_match | fill_write;
  assign used_next = &used_set ? (touch_match | fill_write) : used_set;

  always @(posedge clk) begin
    if (!rst_n || flush_all) begin
      valid_reg <= {NSP{1'b0}};
    end else begin
      valid_reg <= (valid_reg & ~(fill_en ? fill_overlap : {NSP{1'b0}}) &
          ~(probe_en ? probe_hits : {NSP{1'b0}}) & ~retire_hits & ~fill_write) |
          (fill_keep ? fill_write : {NSP{1'b0}});
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      used_reg <= {NSP{1'b0}};
    end else begin
      used_reg <= used_next;
    end
  end

  always @(posedge clk) begin
    for (slot = 0; slot < NSP; slot = slot + 1) begin
      if (field_write[slot]) begin
        ltag_reg[slot]  <= fill_ltag;
        vpn_reg[slot]   <= fill_vpn;
        xlate_reg[slot] <= fill_xlate;
      end
    end
  end

endmodule
