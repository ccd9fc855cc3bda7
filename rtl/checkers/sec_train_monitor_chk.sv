// Bound checks for sec_train_monitor: every average step lands its exact value

`include "sec_defs.vh"

module sec_train_monitor_chk #(
    parameter POWER_W  = 31 + `SEC_MON_FRAC,
    parameter SQUARE_W = 31
) (
    input logic                clk,
    input logic                reset,
    input logic                clear,
    input logic [         3:0] leak,
    input logic                sample_square,
    input logic                error_square,
    input logic [SQUARE_W-1:0] raw_square,
    input logic [SQUARE_W-1:0] res_square,
    input logic [SQUARE_W-1:0] err_square,
    input logic [ POWER_W-1:0] raw_average,
    input logic [ POWER_W-1:0] res_average,
    input logic [ POWER_W-1:0] err_average
);

  localparam W = POWER_W + 2;

  // A + ((x * 2^8 - A) >>> leak) in a width that cannot wrap
  function automatic logic signed [W-1:0] leak_exact(
      logic [POWER_W-1:0] average, logic [SQUARE_W-1:0] square, logic [3:0] shift);
    logic signed [W-1:0] average_wide;
    logic signed [W-1:0] sample_wide;
    average_wide = $signed({2'b00, average});
    sample_wide = $signed({{(W - SQUARE_W - `SEC_MON_FRAC) {1'b0}}, square, {`SEC_MON_FRAC{1'b0}}});
    return average_wide + ((sample_wide - average_wide) >>> shift);
  endfunction

  logic signed [W-1:0] raw_exact;
  logic signed [W-1:0] res_exact;
  logic signed [W-1:0] err_exact;

  assign raw_exact = leak_exact(raw_average, raw_square, leak);
  assign res_exact = leak_exact(res_average, res_square, leak);
  assign err_exact = leak_exact(err_average, err_square, leak);

  // Averages
  a_raw_exact :
  assert property (@(posedge clk) disable iff (reset) sample_square && !clear |=> $signed(
      {2'b00, raw_average}
  ) == $past(
      raw_exact
  ));
  a_res_exact :
  assert property (@(posedge clk) disable iff (reset) sample_square && !clear |=> $signed(
      {2'b00, res_average}
  ) == $past(
      res_exact
  ));
  a_err_exact :
  assert property (@(posedge clk) disable iff (reset) error_square && !clear |=> $signed(
      {2'b00, err_average}
  ) == $past(
      err_exact
  ));
  a_clear :
  assert property (@(posedge clk) disable iff (reset)
      clear |=> raw_average == '0 && res_average == '0 && err_average == '0);

endmodule

bind sec_train_monitor sec_train_monitor_chk u_chk (
    .clk          (clk),
    .reset        (reset),
    .clear        (clear),
    .leak         (cfg_mse_leak),
    .sample_square(sample_square_reg),
    .error_square (error_square_reg),
    .raw_square   (raw_square_reg),
    .res_square   (res_square_reg),
    .err_square   (err_square_reg),
    .raw_average  (raw_average_reg),
    .res_average  (res_average_reg),
    .err_average  (err_average_reg)
);
