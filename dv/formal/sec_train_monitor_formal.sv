// Formal harness for the pair monitors: every average step is exact, the MSE reads the clipped average
`include "sec_defs.vh"

module sec_train_monitor_formal #(
    parameter LEAK_LOW = 0,
    parameter LEAK_HIGH = 15
) (
    input wire clk
);

  localparam MSE_W = `SEC_MSE_W;
  localparam FRAC_BITS = `SEC_MON_FRAC;
  localparam SQUARE_W = 31;
  localparam POWER_W = SQUARE_W + FRAC_BITS;
  localparam W = POWER_W + 2;
  localparam [POWER_W-1:0] MSE_MAX = (1 << MSE_W) - 1;

  // Inputs are left open and so free in every cycle
  sec_train_monitor dut (.clk(clk));

  reg checked = 1'b0;

  always @(posedge clk) checked <= 1'b1;

  // Each task takes its own range of leak values, as one solver call over
  // all sixteen takes far longer than the parts together
  always @(*) begin
    if (!checked) assume (dut.reset);
    assume (dut.cfg_mse_leak >= LEAK_LOW && dut.cfg_mse_leak <= LEAK_HIGH);
  end

  // A step lands R exactly when R - A is (x * 2^8 - A) >>> leak
  function exact_step;
    input [POWER_W-1:0] average;
    input [SQUARE_W-1:0] square;
    input [3:0] leak;
    input [POWER_W-1:0] result;
    reg signed [W-1:0] difference;
    reg signed [W-1:0] change;
    begin
      difference = $signed({{(W - SQUARE_W - FRAC_BITS) {1'b0}}, square, {FRAC_BITS{1'b0}}}) -
          $signed({4'b0, average});
      change = $signed({4'b0, result}) - $signed({4'b0, average});
      exact_step = change == (difference >>> leak);
    end
  endfunction

  // One check per leak value, because the solver handles constant shifts far faster
  reg raw_exact;
  reg res_exact;
  reg err_exact;
  integer leak;

  always @(*) begin
    raw_exact = 1'b0;
    res_exact = 1'b0;
    err_exact = 1'b0;
    for (leak = LEAK_LOW; leak <= LEAK_HIGH; leak = leak + 1)
      if (dut.cfg_mse_leak == leak) begin
        raw_exact = exact_step(dut.raw_average_reg, dut.raw_square_reg, leak, dut.raw_average_next);
        res_exact = exact_step(dut.res_average_reg, dut.res_square_reg, leak, dut.res_average_next);
        err_exact = exact_step(dut.err_average_reg, dut.err_square_reg, leak, dut.err_average_next);
      end
  end
  wire [POWER_W-1:0] err_whole = dut.err_average_next >> FRAC_BITS;
  wire [POWER_W-1:0] mse_expected = (err_whole > MSE_MAX) ? MSE_MAX : err_whole;

  always @(*)
    if (checked) begin
      // every step lands the exact value, so no average ever wraps
      if (dut.clear) begin
        assert (dut.raw_average_next == 0 && dut.res_average_next == 0);
        assert (dut.err_average_next == 0 && dut.mse_next == 0);
      end else begin
        if (dut.sample_square_reg) begin
          assert (raw_exact && res_exact);
        end else begin
          assert (dut.raw_average_next == dut.raw_average_reg);
          assert (dut.res_average_next == dut.res_average_reg);
        end
        if (dut.error_square_reg) begin
          assert (err_exact);
          assert (dut.mse_next == mse_expected);
        end else begin
          assert (dut.err_average_next == dut.err_average_reg);
          assert (dut.mse_next == dut.mse_reg);
        end
      end
    end

endmodule
