// Formal harness for the receive swap of a short canceller chain
`include "sec_defs.vh"

module sec_cancel_chain_formal #(
    parameter PRODUCT_REG = 0
) (
    input wire clk,
    input wire reset,
    input wire swap_mark
);

  localparam TAPS = 8;
  localparam SWAP_SPAN = TAPS + `SEC_SWAP_LEAD;
  localparam LIVE_W = `SEC_LIVE_W;

  // Other inputs are left open and so free in every cycle
  sec_cancel_chain #(
      .TAPS       (TAPS),
      .SWAP_SPAN  (SWAP_SPAN),
      .PRODUCT_REG(PRODUCT_REG)
  ) dut (
      .clk      (clk),
      .reset    (reset),
      .swap_mark(swap_mark)
  );

  // Start from reset, and mark a swap only between wavefronts as the
  // sequencer does
  reg first = 1'b1;

  always @(posedge clk) first <= 1'b0;

  always @(*) begin
    if (first) assume (reset);
    assume (!(swap_mark && dut.wave_busy_reg));
  end

  // Wavefront as seen from outside: from the cycle after the mark up to the
  // exchange of tap 0
  wire [TAPS-1:0] exchange;
  wire [TAPS-1:0] sum_enable;
  wire [TAPS-1:0] live_kept;

  genvar k;
  generate
    for (k = 0; k < TAPS; k = k + 1) begin : g_tap
      assign exchange[k]   = dut.g_tap[k].u_tap.exchange;
      assign sum_enable[k] = dut.g_tap[k].u_tap.sum_enable;
      assign live_kept[k]  = dut.g_tap[k].u_tap.live_next == dut.g_tap[k].u_tap.live_reg;
    end
  endgenerate

  reg wave;
  reg [TAPS-1:0] exchanged;

  always @(posedge clk) begin
    if (reset) begin
      wave <= 1'b0;
      exchanged <= {TAPS{1'b0}};
    end else if (swap_mark) begin
      wave <= 1'b1;
      exchanged <= {TAPS{1'b0}};
    end else begin
      if (exchange[0]) wave <= 1'b0;
      exchanged <= exchanged | exchange;
    end
  end

  // Set of every tap, and the sets each partial sum was formed from. A
  // registered product was formed from the set of the cycle before.
  reg [TAPS-1:0] tap_set;
  reg [TAPS-1:0] tap_set_last;
  wire [TAPS-1:0] product_set = (PRODUCT_REG != 0) ? tap_set_last : tap_set;
  reg [TAPS-1:0] sum_set;
  reg [TAPS-1:0] sum_mixed;
  reg output_mixed;
  integer i;

  always @(posedge clk) begin
    if (reset) begin
      tap_set   <= {TAPS{1'b0}};
      sum_set   <= {TAPS{1'b0}};
      sum_mixed <= {TAPS{1'b0}};
    end else begin
      tap_set <= tap_set ^ exchange;
      for (i = 0; i < TAPS; i = i + 1) begin
        if (sum_enable[i]) begin
          sum_set[i] <= product_set[i];
          if (i == TAPS - 1) sum_mixed[i] <= 1'b0;
          else sum_mixed[i] <= sum_mixed[i+1] || (sum_set[i+1] != product_set[i]);
        end
      end
    end
    tap_set_last <= tap_set;
    output_mixed <= sum_mixed[0];
  end

  always @(*) begin
    if (!reset && !first) begin
      // No write lands in the live bank during a wavefront
      for (i = 0; i < TAPS; i = i + 1) begin
        if (wave && !exchange[i]) assert (live_kept[i]);
      end

      // Each tap exchanges once per wavefront and never outside one
      assert ((exchange & exchanged) == {TAPS{1'b0}});
      if (exchange != {TAPS{1'b0}}) assert (wave);
      if (exchange[0]) assert ((exchanged | exchange) == {TAPS{1'b1}});

      // Every output is formed from one set
      if (dut.chain_valid) assert (!output_mixed);
    end
  end

  // A whole wavefront fits in the bound
  always @(*) if (!reset && !first) cover (dut.chain_valid && sum_set[0] && !output_mixed);

endmodule
