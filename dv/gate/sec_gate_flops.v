// ASAP7 rising-edge flip-flops that power up at a random value
//
// The slicer's decision history has no reset and feeds the DFE and FEXT
// taps. Started from X in Icarus, the RTL still has unknown decisions past
// SEC_FLUSH, because the four-state loop never drops the X that a real
// start flushes. The frozen gate run therefore uses these in place of the
// PDK's flip-flop models, and a sequential cell beyond them stops the compile.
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

module DFFHQx4_ASAP7_75t_R (
    Q,
    D,
    CLK
);
  output reg Q;
  input D;
  input CLK;

  initial Q = $random;

  always @(posedge CLK) Q <= D;
endmodule
