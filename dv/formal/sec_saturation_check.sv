// Saturating add or subtract of a step and its carry against the exact value
module sec_saturation_check #(
    parameter A_W = 24,
    parameter B_W = 26,
    parameter R_W = 24
) (
    input  wire           enable,
    input  wire [A_W-1:0] a,
    input  wire [B_W-1:0] b,
    input  wire           carry,
    input  wire           negative,
    input  wire [R_W-1:0] result,
    output wire           saturates
);

  localparam W = ((A_W > B_W) ? A_W : B_W) + 2;
  localparam signed [W-1:0] HIGH = (1 <<< (R_W - 1)) - 1;
  localparam signed [W-1:0] LOW = -(1 <<< (R_W - 1));

  // Exact value in a width that cannot wrap
  wire signed [W-1:0] a_wide = $signed(a);
  wire signed [W-1:0] b_wide = $signed(b);
  wire signed [W-1:0] addend = b_wide + $signed({{(W - 1) {1'b0}}, carry});
  wire signed [W-1:0] exact = negative ? a_wide - addend : a_wide + addend;
  wire high = exact > HIGH;
  wire low = exact < LOW;
  wire [R_W-1:0] expected = high ? HIGH[R_W-1:0] : (low ? LOW[R_W-1:0] : exact[R_W-1:0]);

  assign saturates = high || low;

  always @(*) if (enable) assert (result == expected);

endmodule
