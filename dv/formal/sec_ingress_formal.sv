// Formal harness for the ingress trim: each pair rounds and saturates to its exact value
`include "sec_defs.vh"

module sec_ingress_formal (
    input wire clk
);

  localparam PAIRS = `SEC_PAIRS;
  localparam TRIM_W = `SEC_TRIM_W;
  localparam PROD_W = `SEC_SAMPLE_W + 1 + `SEC_GAIN_W + 1;
  localparam SHIFT = `SEC_TRIM_SHIFT;
  localparam W = PROD_W + 2;
  localparam signed [W-1:0] HIGH = (1 <<< (TRIM_W - 1)) - 1;
  localparam signed [W-1:0] LOW = -(1 <<< (TRIM_W - 1));
  localparam signed [W-1:0] PRODUCT_MAX = (1 <<< `SEC_SAMPLE_W) * ((1 <<< `SEC_GAIN_W) - 1);

  // Inputs are left open and so free in every cycle
  sec_ingress dut (.clk(clk));

  wire [PAIRS-1:0] saturates;
  reg checked = 1'b0;

  always @(posedge clk) checked <= 1'b1;

  always @(*) if (!checked) assume (dut.reset);

  genvar p;
  generate
    for (p = 0; p < PAIRS; p = p + 1) begin : g_pair
      // Round half up, then clip to the trim width
      wire signed [W-1:0] product = $signed(dut.prod_reg[p*PROD_W+:PROD_W]);
      wire signed [W-1:0] exact = (product + (1 <<< (SHIFT - 1))) >>> SHIFT;
      wire high = exact > HIGH;
      wire low = exact < LOW;
      wire [TRIM_W-1:0] expected = high ? HIGH[TRIM_W-1:0] : (low ? LOW[TRIM_W-1:0] : exact[TRIM_W-1:0]);

      assign saturates[p] = high || low;

      // A valid product is a sample difference times an unsigned gain
      always @(*)
        if (checked && dut.prod_valid_reg) begin
          assert (product <= PRODUCT_MAX && product >= -PRODUCT_MAX);
          assert (dut.trim_next[p*TRIM_W+:TRIM_W] == expected);
        end
    end
  endgenerate

  always @(*) if (checked) assert (dut.ovf_next == (dut.prod_valid_reg && |saturates));

endmodule
