// Canceller error sign of one pair
`include "sec_defs.vh"

// We keep the quantized slicer errors eq and the residual signs of one pair
// and pick the sign that drives its echo and NEXT updates: the residual in
// CANCEL, otherwise the slicer error, filtered by the FFE copies Fq when asked.
// The filtered sum over 32 errors is a four-stage pipeline that starts one
// cycle after the newest error arrives and ends two cycles after the
// canceller decision cycle, when the group update needs the sign. The FFE
// registers each copy, so the errors are picked in the cycle the copy is made
// and multiplied with it one cycle later.
module sec_adapt_error #(
    parameter FFE_TAPS = `SEC_FFE_TAPS,
    parameter FFE_PRE  = `SEC_FFE_PRE
) (
    input wire clk,
    input wire reset,
    input wire cfg_rate,

    input wire res_valid,
    input wire res_negative,

    input wire slc_valid,
    /* verilator lint_off UNUSEDSIGNAL */
    // eq drops the four lowest bits of the error
    input wire [`SEC_ERR_W-1:0] slc_error,
    /* verilator lint_on UNUSEDSIGNAL */

    input wire [`SEC_FFE_TAPS*`SEC_FFEQ_W-1:0] ffe_q,

    input wire use_residual,
    input wire use_filtered,

    output wire negative
);

  localparam ERR_W = `SEC_ERR_W;
  localparam EQ_W = `SEC_ERRQ_W;
  localparam FQ_W = `SEC_FFEQ_W;
  localparam EQ_SHIFT = `SEC_ERRQ_SHIFT;
  localparam SLOTS = `SEC_EF_TAPS;
  localparam LEAD = `SEC_EF_LEAD;
  localparam PROD_W = EQ_W + FQ_W;
  localparam QUAD_W = PROD_W + 2;
  localparam TOTAL_W = PROD_W + 5;
  localparam QUADS = SLOTS / 4;

  // One cycle after the error of decision n arrives, eq(n) heads the history,
  // so eq(j - FFE_PRE + m) of sample j = n - LEAD sits at LEAD + FFE_PRE - m.
  localparam EQ_DEPTH = LEAD + FFE_PRE + 1;

  // In that cycle, T0(j + 31) + 13, the residual of sample j is 38 deep at
  // 400 MBd and 34 deep at 200 MBd.
  localparam RES_DEPTH_FULL = 38;
  localparam RES_DEPTH_HALF = 34;
  localparam RES_DEPTH = RES_DEPTH_FULL + 1;

  integer m;

  // Quantized error history
  reg [EQ_DEPTH*EQ_W-1:0] eq_reg;
  reg [EQ_DEPTH*EQ_W-1:0] eq_next;
  reg [ERR_W-EQ_SHIFT-1:0] error_scaled;
  reg [EQ_W-1:0] error_quantized;

  always @* begin
    error_scaled = slc_error[ERR_W-1:EQ_SHIFT];
    if (error_scaled[ERR_W-EQ_SHIFT-1:EQ_W-1] == {(ERR_W - EQ_SHIFT - EQ_W + 1) {1'b0}} ||
        error_scaled[ERR_W-EQ_SHIFT-1:EQ_W-1] == {(ERR_W - EQ_SHIFT - EQ_W + 1) {1'b1}}) begin
      error_quantized = error_scaled[EQ_W-1:0];
    end else begin
      error_quantized = {
        error_scaled[ERR_W-EQ_SHIFT-1], {(EQ_W - 1) {~error_scaled[ERR_W-EQ_SHIFT-1]}}
      };
    end

    eq_next = eq_reg;
    if (slc_valid) eq_next = {eq_reg[(EQ_DEPTH-1)*EQ_W-1:0], error_quantized};
  end

  // Errors of decisions before the first after reset count as zero
  always @(posedge clk) begin
    if (reset) eq_reg <= {(EQ_DEPTH * EQ_W) {1'b0}};
    else eq_reg <= eq_next;
  end

  // Residual sign history
  reg [RES_DEPTH-1:0] res_sign_reg;

  always @(posedge clk) begin
    if (res_valid) res_sign_reg <= {res_sign_reg[RES_DEPTH-2:0], res_negative};
  end

  // Errors of the copy cycle
  reg [SLOTS*EQ_W-1:0] pick_reg;
  reg [SLOTS*EQ_W-1:0] pick_next;

  always @* begin
    pick_next = {(SLOTS * EQ_W) {1'b0}};
    for (m = 0; m < FFE_TAPS; m = m + 1) begin
      pick_next[m*EQ_W+:EQ_W] = eq_reg[(LEAD+FFE_PRE-m)*EQ_W+:EQ_W];
    end
  end

  always @(posedge clk) pick_reg <= pick_next;

  // Products
  reg [SLOTS*PROD_W-1:0] prod_reg;
  reg [SLOTS*PROD_W-1:0] prod_next;
  reg signed [FQ_W-1:0] coef;
  reg signed [EQ_W-1:0] error_at;

  always @* begin
    prod_next = {(SLOTS * PROD_W) {1'b0}};
    for (m = 0; m < FFE_TAPS; m = m + 1) begin
      coef = ffe_q[m*FQ_W+:FQ_W];
      error_at = pick_reg[m*EQ_W+:EQ_W];
      prod_next[m*PROD_W+:PROD_W] = coef * error_at;
    end
  end

  always @(posedge clk) prod_reg <= prod_next;

  // Sums of four, then all eight in one carry-save tree
  reg [QUADS*QUAD_W-1:0] quad_reg;
  reg [QUADS*QUAD_W-1:0] quad_next;
  reg [     TOTAL_W-1:0] term      [0:QUADS-1];
  reg [     TOTAL_W-1:0] save_sum  [      0:3];
  reg [     TOTAL_W-1:0] save_carry[      0:3];
  reg [     TOTAL_W-1:0] total;

  // One row of full adders, three operands in, sum and carry out
  function [2*TOTAL_W-1:0] compress;
    input [TOTAL_W-1:0] first;
    input [TOTAL_W-1:0] second;
    input [TOTAL_W-1:0] third;
    reg [TOTAL_W-2:0] carry;
    begin
      carry = (first[TOTAL_W-2:0] & second[TOTAL_W-2:0]) | (first[TOTAL_W-2:0] & third[TOTAL_W-2:0]) |
          (second[TOTAL_W-2:0] & third[TOTAL_W-2:0]);
      compress = {carry, 1'b0, first ^ second ^ third};
    end
  endfunction

  always @* begin
    for (m = 0; m < QUADS; m = m + 1) begin
      quad_next[m*QUAD_W+:QUAD_W] =
          {{2{prod_reg[(4*m+1)*PROD_W-1]}}, prod_reg[4*m*PROD_W+:PROD_W]} +
          {{2{prod_reg[(4*m+2)*PROD_W-1]}}, prod_reg[(4*m+1)*PROD_W+:PROD_W]} +
          {{2{prod_reg[(4*m+3)*PROD_W-1]}}, prod_reg[(4*m+2)*PROD_W+:PROD_W]} +
          {{2{prod_reg[(4*m+4)*PROD_W-1]}}, prod_reg[(4*m+3)*PROD_W+:PROD_W]};
    end

    for (m = 0; m < QUADS; m = m + 1) begin
      term[m] = {{(TOTAL_W - QUAD_W) {quad_reg[(m+1)*QUAD_W-1]}}, quad_reg[m*QUAD_W+:QUAD_W]};
    end

    // Eight terms to six, four, three and two, then a single carry chain
    {save_carry[0], save_sum[0]} = compress(term[0], term[1], term[2]);
    {save_carry[1], save_sum[1]} = compress(term[3], term[4], term[5]);
    {save_carry[2], save_sum[2]} = compress(save_sum[0], save_carry[0], save_sum[1]);
    {save_carry[3], save_sum[3]} = compress(save_carry[1], term[6], term[7]);
    {save_carry[0], save_sum[0]} = compress(save_sum[2], save_carry[2], save_sum[3]);
    {save_carry[1], save_sum[1]} = compress(save_sum[0], save_carry[0], save_carry[3]);
    total = save_sum[1] + save_carry[1];
  end

  always @(posedge clk) quad_reg <= quad_next;

  // Plain and residual signs ride along with the sum
  reg [2:0] plain_sign_reg;
  reg [2:0] res_pick_reg;
  reg use_residual_reg;
  reg use_filtered_reg;
  reg negative_reg;
  reg negative_next;

  always @* begin
    if (use_residual_reg) negative_next = res_pick_reg[2];
    else if (use_filtered_reg) negative_next = total[TOTAL_W-1];
    else negative_next = plain_sign_reg[2];
  end

  always @(posedge clk) begin
    plain_sign_reg <= {plain_sign_reg[1:0], eq_reg[(LEAD+1)*EQ_W-1]};
    res_pick_reg <= {
      res_pick_reg[1:0], cfg_rate ? res_sign_reg[RES_DEPTH_HALF] : res_sign_reg[RES_DEPTH_FULL]
    };
    use_residual_reg <= use_residual;
    use_filtered_reg <= use_filtered;
    negative_reg <= negative_next;
  end

  assign negative = negative_reg;

endmodule
