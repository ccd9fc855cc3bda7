// ASAP7 rising-edge flip-flops that power up at a random value
//
// The decision history of the slicer has no reset and feeds the DFE taps,
// so an unknown start never leaves that loop in a four-state simulation,
// although every real start leaves it before SEC_FLUSH. The frozen gate run
// uses these in place of the PDK's flip-flop models, and a cell the
// netlist uses beyond them stops the compile.
`timescale 1ns / 10ps

module DFFHQNx1_ASAP7_75t_R (
    QN,
    D,
    CLK
);
  output reg QN;
  input D;
  input CLK;

  initial QN = $random;

  always @(posedge CLK) QN <= ~D;
endmodule

module DFFHQNx2_ASAP7_75t_R (
    QN,
    D,
    CLK
);
  output reg QN;
  input D;
  input CLK;

  initial QN = $random;

  always @(posedge CLK) QN <= ~D;
endmodule

module DFFHQNx3_ASAP7_75t_R (
    QN,
    D,
    CLK
);
  output reg QN;
  input D;
  input CLK;

  initial QN = $random;

  always @(posedge CLK) QN <= ~D;
endmodule
