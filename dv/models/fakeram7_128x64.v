// Simulation model of the ASAP7 fakeram7_128x64 macro
module fakeram7_128x64 (
    output reg [63:0] rd_out,
    input wire [6:0] addr_in,
    input wire we_in,
    input wire [63:0] wd_in,
    input wire clk,
    input wire ce_in
);

  reg [63:0] mem_reg[0:127];

  // The read port is registered and keeps its value while the macro writes
  // or is idle.
  always @(posedge clk) begin
    if (ce_in) begin
      if (we_in) begin
        mem_reg[addr_in] <= wd_in;
      end else begin
        rd_out <= mem_reg[addr_in];
      end
    end
  end

endmodule
