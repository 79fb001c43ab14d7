// Single-port RAM wrapper, registered read, no write mask
module abt_sram_1rw #(
    parameter DEPTH  = 128,
    parameter ADDR_W = 7,
    parameter DATA_W = 64
) (
    input wire clk,
    input wire ce,
    input wire we,
    input wire [ADDR_W-1:0] addr,
    input wire [DATA_W-1:0] wdata,
    output wire [DATA_W-1:0] rdata
);

`ifdef ABT_FAKERAM
  localparam MACRO_DEPTH = 128;
  localparam MACRO_ADDR_W = 7;
  localparam MACRO_W = 64;
  localparam USE_MACRO = DEPTH == MACRO_DEPTH && ADDR_W == MACRO_ADDR_W && DATA_W % MACRO_W == 0;
  genvar column;
`else
  localparam USE_MACRO = 0;
`endif

  generate
    if (USE_MACRO) begin : g_macro
`ifdef ABT_FAKERAM
      // ASAP7 fakeram columns side by side
      for (column = 0; column < DATA_W / MACRO_W; column = column + 1) begin : g_column
        fakeram7_128x64 u_macro (
            .rd_out(rdata[column*MACRO_W+:MACRO_W]),
            .addr_in(addr),
            .we_in(we),
            .wd_in(wdata[column*MACRO_W+:MACRO_W]),
            .clk(clk),
            .ce_in(ce)
        );
      end
`endif
    end else begin : g_model
      // The read register holds its value through writes and idle cycles, as
      // the macro does.
      reg [DATA_W-1:0] mem_reg[0:DEPTH-1];
      reg [DATA_W-1:0] rdata_reg;

      always @(posedge clk) begin
        if (ce) begin
          if (we) begin
            mem_reg[addr] <= wdata;
          end else begin
            rdata_reg <= mem_reg[addr];
          end
        end
      end

      assign rdata = rdata_reg;
    end
  endgenerate

endmodule
