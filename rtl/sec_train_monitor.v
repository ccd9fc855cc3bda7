// Monitors of one pair: the leaky averages of raw sample power and residual
// power taken in CANCEL, and of squared slicer error (the MSE), each landing
// three cycles after its input. Every average keeps 8 fraction bits below the
// square's LSB, and the MSE drops them. The MSE also drives the divergence run
// count and the SNR, which follows it by two cycles through a log2 table.

`include "sec_defs.vh"

module sec_train_monitor (
    input wire clk,
    input wire reset,
    input wire clear,

    input wire [ 3:0] cfg_mse_leak,
    input wire [23:0] cfg_mse_div,
    input wire [19:0] cfg_div_count,

    input wire                   ing_valid,
    input wire [`SEC_TRIM_W-1:0] ing_sample,
    input wire                   take_sample,
    input wire [ `SEC_RES_W-1:0] res_data,
    input wire                   take_error,
    input wire [ `SEC_ERR_W-1:0] slc_error,
    input wire                   in_track,

    output wire [          38:0] raw_power,
    output wire [          38:0] res_power,
    output wire [          38:0] error_power,
    output wire [`SEC_MSE_W-1:0] mse,
    output wire [`SEC_SNR_W-1:0] snr,
    output wire                  diverged
);

  localparam TRIM_W = `SEC_TRIM_W;
  localparam RES_W = `SEC_RES_W;
  localparam ERR_W = `SEC_ERR_W;
  localparam MSE_W = `SEC_MSE_W;
  localparam SNR_W = `SEC_SNR_W;
  localparam SQUARE_W = 31;
  localparam FRAC_BITS = `SEC_MON_FRAC;
  localparam POWER_W = SQUARE_W + FRAC_BITS;
  localparam LEAK_W = 4;
  localparam LOW_W = (1 << LEAK_W) - 1;
  localparam COUNT_W = 20;
  localparam LEAD_W = 5;
  localparam FRAC_W = 5;
  localparam LOG_W = 8;
  localparam G_W = LEAD_W + 1 + LOG_W;
  localparam PROD_W = G_W + 11;
  localparam [POWER_W-FRAC_BITS-1:0] MSE_MAX = (1 << MSE_W) - 1;
  localparam [COUNT_W-1:0] COUNT_MAX = {COUNT_W{1'b1}};
  localparam signed [PROD_W-1:0] SNR_BASE = `SEC_SNR_BASE;
  localparam signed [11:0] SNR_SLOPE = `SEC_SNR_SLOPE;
  localparam [LEAD_W:0] LEAD_BIAS = 6'd16;

  // One leaky step, A + ((x - A) >>> leak), with x already scaled by 2^8. The
  // shift is taken apart as (x >> leak) - (A >> leak) less a borrow out of the
  // low bits, which is exact for non-negative A and x and leaves a single
  // carry chain in the loop instead of a subtract followed by an add.
  function [POWER_W-1:0] leak_step;
    input [POWER_W-1:0] average;
    input [POWER_W-1:0] sample;
    input [LEAK_W-1:0] leak;
    reg [LOW_W-1:0] low_mask;
    reg borrow;
    begin
      low_mask = ~({LOW_W{1'b1}} << leak);
      borrow = (sample[LOW_W-1:0] & low_mask) < (average[LOW_W-1:0] & low_mask);
      leak_step = average + (sample >> leak) - (average >> leak) - {{(POWER_W - 1) {1'b0}}, borrow};
    end
  endfunction

  // Operands
  reg [TRIM_W-1:0] sample_hold_reg;
  reg [TRIM_W-1:0] raw_operand_reg;
  reg [ RES_W-1:0] res_operand_reg;
  reg [ ERR_W-1:0] err_operand_reg;
  reg              sample_take_reg;
  reg              error_take_reg;

  always @(posedge clk) begin
    if (ing_valid) sample_hold_reg <= ing_sample;
    raw_operand_reg <= sample_hold_reg;
    res_operand_reg <= res_data;
    err_operand_reg <= slc_error;
  end

  // Squares
  wire signed [    TRIM_W:0] raw_double = {raw_operand_reg, 1'b0};
  wire signed [2*TRIM_W+1:0] raw_product = raw_double * raw_double;
  wire        [SQUARE_W-1:0] raw_square = {{(SQUARE_W - 2 * TRIM_W - 2) {1'b0}}, raw_product};
  // The square of the most negative code is 2^30, so the top bit is never set
  /* verilator lint_off UNUSEDSIGNAL */
  wire signed [ 2*RES_W-1:0] res_product = $signed(res_operand_reg) * $signed(res_operand_reg);
  wire signed [ 2*ERR_W-1:0] err_product = $signed(err_operand_reg) * $signed(err_operand_reg);
  /* verilator lint_on UNUSEDSIGNAL */

  reg         [SQUARE_W-1:0] raw_square_reg;
  reg         [SQUARE_W-1:0] res_square_reg;
  reg         [SQUARE_W-1:0] err_square_reg;
  reg                        sample_square_reg;
  reg                        error_square_reg;

  always @(posedge clk) begin
    raw_square_reg <= raw_square;
    res_square_reg <= res_product[SQUARE_W-1:0];
    err_square_reg <= err_product[SQUARE_W-1:0];
  end

  // Averages
  reg [POWER_W-1:0] raw_average_reg;
  reg [POWER_W-1:0] raw_average_next;
  reg [POWER_W-1:0] res_average_reg;
  reg [POWER_W-1:0] res_average_next;
  reg [POWER_W-1:0] err_average_reg;
  reg [POWER_W-1:0] err_average_next;
  reg [  MSE_W-1:0] mse_reg;
  reg [  MSE_W-1:0] mse_next;
  reg               landed_reg;
  reg               landed_next;

  always @* begin
    raw_average_next = raw_average_reg;
    res_average_next = res_average_reg;
    err_average_next = err_average_reg;
    mse_next = mse_reg;
    if (sample_square_reg) begin
      raw_average_next =
          leak_step(raw_average_reg, {raw_square_reg, {FRAC_BITS{1'b0}}}, cfg_mse_leak);
      res_average_next =
          leak_step(res_average_reg, {res_square_reg, {FRAC_BITS{1'b0}}}, cfg_mse_leak);
    end
    if (error_square_reg) begin
      err_average_next =
          leak_step(err_average_reg, {err_square_reg, {FRAC_BITS{1'b0}}}, cfg_mse_leak);
      if (err_average_next[POWER_W-1:FRAC_BITS] > MSE_MAX) mse_next = MSE_MAX[MSE_W-1:0];
      else mse_next = err_average_next[FRAC_BITS+:MSE_W];
    end
    landed_next = error_square_reg;
    if (clear) begin
      raw_average_next = {POWER_W{1'b0}};
      res_average_next = {POWER_W{1'b0}};
      err_average_next = {POWER_W{1'b0}};
      mse_next = {MSE_W{1'b0}};
      landed_next = 1'b0;
    end
  end

  always @(posedge clk) begin
    if (reset) begin
      sample_take_reg <= 1'b0;
      error_take_reg <= 1'b0;
      sample_square_reg <= 1'b0;
      error_square_reg <= 1'b0;
      raw_average_reg <= {POWER_W{1'b0}};
      res_average_reg <= {POWER_W{1'b0}};
      err_average_reg <= {POWER_W{1'b0}};
      mse_reg <= {MSE_W{1'b0}};
      landed_reg <= 1'b0;
    end else begin
      sample_take_reg <= take_sample;
      error_take_reg <= take_error;
      sample_square_reg <= sample_take_reg;
      error_square_reg <= error_take_reg;
      raw_average_reg <= raw_average_next;
      res_average_reg <= res_average_next;
      err_average_reg <= err_average_next;
      mse_reg <= mse_next;
      landed_reg <= landed_next;
    end
  end

  // Divergence run
  reg  [COUNT_W-1:0] run_reg;
  reg  [COUNT_W-1:0] run_next;

  wire               above = (mse_reg > cfg_mse_div);
  wire [  COUNT_W:0] run_ahead = {1'b0, run_reg} + 1'b1;

  always @* begin
    run_next = run_reg;
    if (!in_track) run_next = {COUNT_W{1'b0}};
    else if (landed_reg && !above) run_next = {COUNT_W{1'b0}};
    else if (landed_reg && run_reg != COUNT_MAX) run_next = run_ahead[COUNT_W-1:0];
  end

  always @(posedge clk) begin
    if (reset) run_reg <= {COUNT_W{1'b0}};
    else run_reg <= run_next;
  end

  // A DIV_COUNT of 0 counts as 1, which the compare gives for free
  assign diverged = landed_reg && above && (run_ahead >= {1'b0, cfg_div_count});

  // Leading one and the five bits below it
  reg                        zero_reg;
  reg     [      LEAD_W-1:0] lead_reg;
  reg     [      FRAC_W-1:0] frac_reg;
  reg     [      LEAD_W-1:0] lead;
  wire    [MSE_W+FRAC_W-1:0] mse_padded = {mse_reg, {FRAC_W{1'b0}}};
  integer                    b;

  always @* begin
    lead = {LEAD_W{1'b0}};
    for (b = 1; b < MSE_W; b = b + 1) begin
      if (mse_reg[b]) lead = b[LEAD_W-1:0];
    end
  end

  always @(posedge clk) begin
    if (reset) begin
      zero_reg <= 1'b1;
      lead_reg <= {LEAD_W{1'b0}};
      frac_reg <= {FRAC_W{1'b0}};
    end else begin
      zero_reg <= (mse_reg == {MSE_W{1'b0}});
      lead_reg <= lead;
      frac_reg <= mse_padded[lead+:FRAC_W];
    end
  end

  // log2 table, round(256 * log2(1 + f / 32))
  reg [LOG_W-1:0] log_frac;

  always @* begin
    case (frac_reg)
      5'd0: log_frac = 8'd0;
      5'd1: log_frac = 8'd11;
      5'd2: log_frac = 8'd22;
      5'd3: log_frac = 8'd33;
      5'd4: log_frac = 8'd44;
      5'd5: log_frac = 8'd54;
      5'd6: log_frac = 8'd63;
      5'd7: log_frac = 8'd73;
      5'd8: log_frac = 8'd82;
      5'd9: log_frac = 8'd92;
      5'd10: log_frac = 8'd100;
      5'd11: log_frac = 8'd109;
      5'd12: log_frac = 8'd118;
      5'd13: log_frac = 8'd126;
      5'd14: log_frac = 8'd134;
      5'd15: log_frac = 8'd142;
      5'd16: log_frac = 8'd150;
      5'd17: log_frac = 8'd157;
      5'd18: log_frac = 8'd165;
      5'd19: log_frac = 8'd172;
      5'd20: log_frac = 8'd179;
      5'd21: log_frac = 8'd186;
      5'd22: log_frac = 8'd193;
      5'd23: log_frac = 8'd200;
      5'd24: log_frac = 8'd207;
      5'd25: log_frac = 8'd213;
      5'd26: log_frac = 8'd220;
      5'd27: log_frac = 8'd226;
      5'd28: log_frac = 8'd232;
      5'd29: log_frac = 8'd238;
      5'd30: log_frac = 8'd244;
      default: log_frac = 8'd250;
    endcase
  end

  // SNR in dB
  // The largest value is 17275 at an MSE of 1, so only the floor at zero
  // needs a clamp and the bits above the SNR are only read for the sign.
  wire signed [G_W-1:0] log_mse = {lead_reg - LEAD_BIAS, log_frac};
  wire signed [PROD_W-1:0] log_scaled = log_mse * SNR_SLOPE;
  /* verilator lint_off UNUSEDSIGNAL */
  wire signed [PROD_W-1:0] snr_calc = SNR_BASE - (log_scaled >>> LOG_W);
  /* verilator lint_on UNUSEDSIGNAL */

  reg [SNR_W-1:0] snr_reg;
  reg [SNR_W-1:0] snr_next;

  always @* begin
    if (zero_reg) snr_next = {SNR_W{1'b1}};
    else if (snr_calc < 0) snr_next = {SNR_W{1'b0}};
    else snr_next = snr_calc[SNR_W-1:0];
  end

  always @(posedge clk) begin
    if (reset) snr_reg <= {SNR_W{1'b0}};
    else snr_reg <= snr_next;
  end

  assign raw_power   = raw_average_reg;
  assign res_power   = res_average_reg;
  assign error_power = err_average_reg;
  assign mse         = mse_reg;
  assign snr         = snr_reg;

endmodule
