// Two-state flop models of the ASAP7 cells that synthesis uses, for Verilator
module DFFHQx4_ASAP7_75t_R (
    output reg Q,
    input wire D,
    input wire CLK
);
  always @(posedge CLK) Q <= D;
endmodule

module DFFHQNx1_ASAP7_75t_R (
    output reg QN,
    input wire D,
    input wire CLK
);
  always @(posedge CLK) QN <= ~D;
endmodule

module DFFHQNx2_ASAP7_75t_R (
    output reg QN,
    input wire D,
    input wire CLK
);
  always @(posedge CLK) QN <= ~D;
endmodule
