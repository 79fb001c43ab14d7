`include "abt_defs.vh"

// Way storage of one slice. Each way is two 128x64 macros holding the
// 128-bit entry, while the valid bits and the tree-PLRU bits stay in flops so
// that a probe, a scrub or a flush clears entries without an SRAM write.
// The valid bits of the set being read are registered with the macro read,
// including any clear or write of that cycle, and shown next to the macro
// outputs with the replacement state of the same set.
module abt_slice_array (
    input wire clk,
    input wire rst_n,

    // macro access (cycle 1)
    input wire ram_read,
    input wire ram_write,
    input wire [`ABT_SET_W-1:0] ram_set,
    input wire [`ABT_SET_W-1:0] ram_write_set,
    input wire [`ABT_WAY_W-1:0] ram_write_way,
    input wire ram_write_keep,
    input wire [`ABT_ENT_W-1:0] ram_wdata,
    output wire [`ABT_NWAY*`ABT_ENT_W-1:0] ram_rdata,

    // state of the set under compare (cycle 2)
    input  wire [`ABT_SET_W-1:0] look_set,
    output wire [ `ABT_NWAY-1:0] look_valid,
    output wire [`ABT_WAY_W-1:0] look_victim,

    // valid clear of one set
    input wire clear_en,
    input wire [`ABT_SET_W-1:0] clear_set,
    input wire [`ABT_NWAY-1:0] clear_ways,
    input wire flush_all,

    // replacement update on a hit
    input wire touch_en,
    input wire [`ABT_SET_W-1:0] touch_set,
    input wire [`ABT_WAY_W-1:0] touch_way
);

  localparam NSET = `ABT_NSET;
  localparam NWAY = `ABT_NWAY;
  localparam WAY_W = `ABT_WAY_W;
  localparam ENT_W = `ABT_ENT_W;
  localparam MACRO_W = 64;
  localparam PLRU_W = NWAY - 1;

  // Tree PLRU node order: root, the two halves, then the four pairs. A node
  // set to one sends the victim search to its upper child.
  function [PLRU_W-1:0] plru_touch;
    input [PLRU_W-1:0] tree;
    input [WAY_W-1:0] way;
    begin
      plru_touch = tree;
      plru_touch[0] = ~way[2];
      plru_touch[1+way[2]] = ~way[1];
      plru_touch[3+way[2:1]] = ~way[0];
    end
  endfunction

  function [WAY_W-1:0] plru_victim;
    input [PLRU_W-1:0] tree;
    reg half;
    reg quarter;
    begin
      half = tree[0];
      quarter = half ? tree[2] : tree[1];
      plru_victim = {half, quarter, tree[3+{half, quarter}]};
    end
  endfunction

  // Macros
  wire [NWAY-1:0] write_way_hot;
  genvar way;
  genvar half;
  generate
    for (way = 0; way < NWAY; way = way + 1) begin : g_way
      assign write_way_hot[way] = ram_write_way == way;

      for (half = 0; half < ENT_W / MACRO_W; half = half + 1) begin : g_half
        abt_sram_1rw #(
            .DEPTH (NSET),
            .ADDR_W(`ABT_SET_W),
            .DATA_W(MACRO_W)
        ) u_sram (
            .clk(clk),
            .ce(ram_read || (ram_write && write_way_hot[way])),
            .we(ram_write),
            .addr(ram_set),
            .wdata(ram_wdata[half*MACRO_W+:MACRO_W]),
            .rdata(ram_rdata[way*ENT_W+half*MACRO_W+:MACRO_W])
        );
      end
    end
  endgenerate

  // Valid and replacement state, one row per set. Each row works out its own
  // next value from the set compares, because indexed part-select writes
  // become barrel shifters over all 1,024 bits in synthesis.
  reg [NSET*NWAY-1:0] valid_reg;
  reg [NSET*PLRU_W-1:0] plru_reg;
  wire [NSET*NWAY-1:0] valid_next;
  wire [NWAY-1:0] keep_ways;
  genvar set;

  assign keep_ways = ram_write_keep ? write_way_hot : {NWAY{1'b0}};

  generate
    for (set = 0; set < NSET; set = set + 1) begin : g_set
      wire clear_hit;
      wire write_hit;
      wire touch_hit;
      wire [NWAY-1:0] row_cleared;
      wire [NWAY-1:0] row;
      wire [PLRU_W-1:0] tree;
      wire [PLRU_W-1:0] tree_touched;

      assign clear_hit = clear_en && clear_set == set;
      assign write_hit = ram_write && ram_write_set == set;
      assign touch_hit = touch_en && touch_set == set;
      assign row = valid_reg[set*NWAY+:NWAY];
      assign tree = plru_reg[set*PLRU_W+:PLRU_W];

      // A fill written in the cycle of a scrub clear wins, because the scrub
      // read the way before the fill replaced it.
      assign row_cleared = clear_hit ? row & ~clear_ways : row;

      assign valid_next[set*NWAY+:NWAY] = write_hit ? (row_cleared & ~write_way_hot) | keep_ways :
          row_cleared;

      always @(posedge clk) begin
        if (!rst_n || flush_all) begin
          valid_reg[set*NWAY+:NWAY] <= {NWAY{1'b0}};
        end else begin
          valid_reg[set*NWAY+:NWAY] <= valid_next[set*NWAY+:NWAY];
        end
      end

      // A hit and a fill in one set both count, the fill last
      assign tree_touched = touch_hit ? plru_touch(tree, touch_way) : tree;

      always @(posedge clk) begin
        if (!rst_n) begin
          plru_reg[set*PLRU_W+:PLRU_W] <= {PLRU_W{1'b0}};
        end else if (write_hit) begin
          plru_reg[set*PLRU_W+:PLRU_W] <= plru_touch(tree_touched, ram_write_way);
        end else begin
          plru_reg[set*PLRU_W+:PLRU_W] <= tree_touched;
        end
      end
    end
  endgenerate

  // Valid bits of the read set. The row is taken after this cycle's clear
  // and write, so the compare sees the same bits as a read of valid_reg in
  // the next cycle, and the 128-way select stays out of the compare cycle.
  reg [NWAY-1:0] look_valid_reg;

  always @(posedge clk) begin
    if (!rst_n || flush_all) begin
      look_valid_reg <= {NWAY{1'b0}};
    end else begin
      look_valid_reg <= valid_next[ram_set*NWAY+:NWAY];
    end
  end

  assign look_valid  = look_valid_reg;
  assign look_victim = plru_victim(plru_reg[look_set*PLRU_W+:PLRU_W]);

endmodule
