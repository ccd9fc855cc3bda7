// DFE coefficient banks of one pair with level tables, tail chain and update
//
// The live bank keeps SEC_GUARD_W guard bits below the 18 that the taps and
// the coefficient bus see. Taps 1 to 4 feed the slicer through level tables
// (their eight odd multiples), kept for both banks and exchanged with them.
// Taps 5 and up form their products when a decision arrives and sum them in
// a transposed chain, so the chain head carries the tail for decision n once
// decision n-5 has been absorbed. Every tap of an update shares one dither
// word, and its carry enters the coefficient add with the sign's carry-in.
// As in sec_adapt_group, each tap adds only its level bits to the dither and
// takes the carry past them from terms the taps share.

`include "sec_defs.vh"

module sec_slicer_bank #(
    parameter DFE_TAPS = `SEC_DFE_TAPS,
    parameter TAIL_W   = `SEC_SLICE_W,
    parameter DITHER   = `SEC_DITHER_DFE
) (
    input wire clk,
    input wire reset,
    input wire cfg_rate,

    input wire                    chain_shift,
    input wire [`SEC_LEVEL_W-1:0] decision,

    input wire                             upd_en,
    input wire                             upd_negative,
    input wire [                      4:0] upd_shift,
    input wire [DFE_TAPS*`SEC_LEVEL_W-1:0] upd_levels,
    input wire                             init,

    input wire [DFE_TAPS-1:0] swap_tap,

    input  wire                   wr_en,
    input  wire [            4:0] wr_tap,
    input  wire [`SEC_COEF_W-1:0] wr_data,
    input  wire [            2:0] wr_mask,
    input  wire                   rd_bank,
    input  wire [            4:0] rd_tap,
    output reg  [`SEC_COEF_W-1:0] rd_data_reg,

    output reg  [`SEC_DFE_TABLE_TAPS*8*`SEC_FB_PROD_W-1:0] table_reg,
    output wire [                              TAIL_W-1:0] tail,
    output reg                                             saturated
);

  localparam COEF_W = `SEC_COEF_W;
  localparam LIVE_W = `SEC_LIVE_W;
  localparam GUARD_W = `SEC_GUARD_W;
  localparam LEVEL_W = `SEC_LEVEL_W;
  localparam PROD_W = `SEC_FB_PROD_W;
  localparam TABLE_TAPS = `SEC_DFE_TABLE_TAPS;
  localparam TABLE_W = 8 * PROD_W;
  localparam TAIL_TAPS = DFE_TAPS - TABLE_TAPS;
  localparam UPDATE_POINT = `SEC_FB_COEF_FRAC + `SEC_GUARD_W;
  localparam STEP_W = LEVEL_W + UPDATE_POINT;
  localparam SUM_W = LIVE_W + 2;
  localparam signed [SUM_W-1:0] SUM_MAX = 2 ** (LIVE_W - 1) - 1;
  localparam signed [SUM_W-1:0] SUM_MIN = -(2 ** (LIVE_W - 1));

  // Dither span: the largest k of a shift below 31
  localparam FINE_W = `SEC_STEP_FINEST - UPDATE_POINT;
  localparam [31:0] POINT_WORD = UPDATE_POINT;
  localparam [4:0] POINT = POINT_WORD[4:0];
  localparam LOW_W = (FINE_W < LEVEL_W) ? FINE_W : LEVEL_W;

  function automatic [TABLE_W-1:0] odd_multiples;
    input [COEF_W-1:0] multiplicand;
    integer m;
    reg signed [PROD_W-1:0] value;
    reg signed [PROD_W-1:0] factor;
    begin
      odd_multiples = {TABLE_W{1'b0}};
      value = {{(PROD_W - COEF_W) {multiplicand[COEF_W-1]}}, multiplicand};
      for (m = 0; m < 8; m = m + 1) begin
        factor = {m[PROD_W-2:0], 1'b1};
        odd_multiples[m*PROD_W+:PROD_W] = value * factor;
      end
    end
  endfunction

  reg [DFE_TAPS*LIVE_W-1:0] live_reg;
  reg [DFE_TAPS*LIVE_W-1:0] live_next;
  reg [DFE_TAPS*COEF_W-1:0] shadow_reg;
  reg [DFE_TAPS*COEF_W-1:0] shadow_next;
  reg [TABLE_TAPS*TABLE_W-1:0] table_next;
  reg [TABLE_TAPS*TABLE_W-1:0] shadow_table_reg;
  reg [TABLE_TAPS*TABLE_W-1:0] shadow_table_next;
  reg [TAIL_TAPS*PROD_W-1:0] product_reg;
  reg [TAIL_TAPS*PROD_W-1:0] product_next;
  reg [TAIL_TAPS*TAIL_W-1:0] chain_reg;
  reg [TAIL_TAPS*TAIL_W-1:0] chain_next;
  reg [TAIL_W-1:0] hold_reg;
  reg [TAIL_W-1:0] hold_next;
  reg [TAIL_W-1:0] hold2_reg;
  reg [TAIL_W-1:0] hold2_next;
  reg [COEF_W-1:0] rd_data_next;

  // Dither word, used by every update with a shift past the point
  wire [FINE_W-1:0] dither;
  wire dithered = (upd_shift > POINT) && (upd_shift != `SEC_STEP_STOP);
  wire [4:0] fine_shift = upd_shift - POINT;

  sec_dither #(
      .INDEX(DITHER),
      .OUT_W(FINE_W)
  ) u_dither (
      .clk    (clk),
      .reset  (reset),
      .advance(upd_en && !init && dithered),
      .word   (dither)
  );

  // Carry past bit LOW_W - 1 for a positive and a negative level
  reg     [31:0] high_all;
  reg     [31:0] high_any;
  integer        b;
  integer        top;

  always @* begin
    high_all = 32'd0;
    high_any = 32'd0;
    for (top = LOW_W + 1; top <= FINE_W; top = top + 1) begin
      high_all[top] = 1'b1;
      for (b = LOW_W; b < top; b = b + 1) begin
        high_all[top] = high_all[top] & dither[b];
        high_any[top] = high_any[top] | dither[b];
      end
    end
  end

  wire beyond = {27'd0, fine_shift} > LOW_W;
  wire beyond_all = high_all[fine_shift];
  wire beyond_any = high_any[fine_shift];

  integer k;
  reg [LOW_W-1:0] low;
  reg [LOW_W:0] low_sum;
  reg [31:0] carries;
  reg carry;
  reg signed [STEP_W-1:0] step;
  reg [SUM_W-1:0] addend;
  reg signed [SUM_W-1:0] sum;
  reg [COEF_W-1:0] written;
  reg signed [COEF_W-1:0] coef;
  reg signed [LEVEL_W-1:0] level;

  // Each tap's step and dither carry, named for the bound checks only
  /* verilator lint_off UNUSEDSIGNAL */
  reg [DFE_TAPS*STEP_W-1:0] upd_step;
  reg [DFE_TAPS-1:0] upd_carry;
  /* verilator lint_on UNUSEDSIGNAL */

  // Live bank: initialization, swap, then in-place update
  // The step past the point is (x >>> k) plus the carry out of bit k - 1 of
  // x + rho. A subtraction takes the complement of that carry as its carry-in.
  always @* begin
    live_next = live_reg;
    saturated = 1'b0;
    for (k = 0; k < DFE_TAPS; k = k + 1) begin
      low = upd_levels[k*LEVEL_W+:LOW_W];
      low_sum = {1'b0, low} + {1'b0, dither[LOW_W-1:0]};
      carries = {
        {(31 - LOW_W) {1'b0}},
        low_sum[LOW_W],
        low_sum[LOW_W-1:1] ^ low[LOW_W-1:1] ^ dither[LOW_W-1:1],
        1'b0
      };
      if (beyond) begin
        if (upd_levels[k*LEVEL_W+LEVEL_W-1]) carry = dithered && (low_sum[LOW_W] || beyond_any);
        else carry = dithered && low_sum[LOW_W] && beyond_all;
      end else begin
        carry = dithered && carries[fine_shift];
      end
      step = {upd_levels[k*LEVEL_W+:LEVEL_W], {UPDATE_POINT{1'b0}}};
      step = step >>> upd_shift;
      upd_step[k*STEP_W+:STEP_W] = step;
      upd_carry[k] = carry;
      addend = {{(SUM_W - STEP_W) {step[STEP_W-1]}}, step};
      if (upd_negative) addend = ~addend;
      sum = $signed({{(SUM_W - LIVE_W) {live_reg[k*LIVE_W+LIVE_W-1]}}, live_reg[k*LIVE_W+:LIVE_W]})
          + $signed(addend) + $signed({{(SUM_W - 1) {1'b0}}, upd_negative ^ carry});
      if (init) begin
        live_next[k*LIVE_W+:LIVE_W] = {LIVE_W{1'b0}};
      end else if (swap_tap[k]) begin
        live_next[k*LIVE_W+:LIVE_W] = {shadow_reg[k*COEF_W+:COEF_W], {GUARD_W{1'b0}}};
      end else if (upd_en) begin
        if (sum > SUM_MAX) begin
          live_next[k*LIVE_W+:LIVE_W] = SUM_MAX[LIVE_W-1:0];
          saturated = 1'b1;
        end else if (sum < SUM_MIN) begin
          live_next[k*LIVE_W+:LIVE_W] = SUM_MIN[LIVE_W-1:0];
          saturated = 1'b1;
        end else begin
          live_next[k*LIVE_W+:LIVE_W] = sum[LIVE_W-1:0];
        end
      end
    end
  end

  // Shadow bank: swap, then masked bus write
  always @* begin
    shadow_next = shadow_reg;
    for (k = 0; k < DFE_TAPS; k = k + 1) begin
      written = shadow_reg[k*COEF_W+:COEF_W];
      if (wr_mask[0]) written[7:0] = wr_data[7:0];
      if (wr_mask[1]) written[15:8] = wr_data[15:8];
      if (wr_mask[2]) written[COEF_W-1:16] = wr_data[COEF_W-1:16];
      if (swap_tap[k]) begin
        shadow_next[k*COEF_W+:COEF_W] = live_reg[k*LIVE_W+GUARD_W+:COEF_W];
      end else if (wr_en && wr_tap == k[4:0]) begin
        shadow_next[k*COEF_W+:COEF_W] = written;
      end
    end
  end

  // Level tables
  // The live table follows its coefficient one cycle later. At the swap
  // both tables trade places in the cycle the coefficients do, so no
  // decision sees a table from the other set.
  always @* begin
    for (k = 0; k < TABLE_TAPS; k = k + 1) begin
      if (swap_tap[k]) begin
        table_next[k*TABLE_W+:TABLE_W]        = shadow_table_reg[k*TABLE_W+:TABLE_W];
        shadow_table_next[k*TABLE_W+:TABLE_W] = table_reg[k*TABLE_W+:TABLE_W];
      end else begin
        table_next[k*TABLE_W+:TABLE_W] = odd_multiples(live_reg[k*LIVE_W+GUARD_W+:COEF_W]);
        shadow_table_next[k*TABLE_W+:TABLE_W] = odd_multiples(shadow_reg[k*COEF_W+:COEF_W]);
      end
    end
  end

  // Tail products and chain
  // Products are formed in the cycle a decision is absorbed and summed in
  // the next one. The chain head holds the tail of decision n from two
  // cycles after decision n-5 arrives. At 200 MBd two more decisions have
  // been absorbed by the time decision n enters the slicer, so the tail is
  // taken from the second hold register.
  always @* begin
    chain_next = chain_reg;
    hold_next  = hold_reg;
    hold2_next = hold2_reg;
    for (k = 0; k < TAIL_TAPS; k = k + 1) begin
      coef = live_reg[(TABLE_TAPS+k)*LIVE_W+GUARD_W+:COEF_W];
      level = decision;
      product_next[k*PROD_W+:PROD_W] = coef * level;
    end
    if (chain_shift) begin
      for (k = 0; k < TAIL_TAPS; k = k + 1) begin
        if (k == TAIL_TAPS - 1) begin
          chain_next[k*TAIL_W+:TAIL_W] = {
            {(TAIL_W - PROD_W) {product_reg[k*PROD_W+PROD_W-1]}}, product_reg[k*PROD_W+:PROD_W]
          };
        end else begin
          chain_next[k*TAIL_W+:TAIL_W] = chain_reg[(k+1)*TAIL_W+:TAIL_W]
              + {{(TAIL_W - PROD_W) {product_reg[k*PROD_W+PROD_W-1]}}, product_reg[k*PROD_W+:PROD_W]};
        end
      end
      hold_next  = chain_reg[TAIL_W-1:0];
      hold2_next = hold_reg;
    end
  end

  assign tail = cfg_rate ? hold2_reg : chain_reg[TAIL_W-1:0];

  // Bus read, second stage of three
  always @* begin
    if (rd_bank) begin
      rd_data_next = shadow_reg[rd_tap*COEF_W+:COEF_W];
    end else begin
      rd_data_next = live_reg[rd_tap*LIVE_W+GUARD_W+:COEF_W];
    end
  end

  // Coefficient storage and the tail chain are data and are not reset
  always @(posedge clk) begin
    live_reg         <= live_next;
    shadow_reg       <= shadow_next;
    table_reg        <= table_next;
    shadow_table_reg <= shadow_table_next;
    product_reg      <= product_next;
    chain_reg        <= chain_next;
    hold_reg         <= hold_next;
    hold2_reg        <= hold2_next;
    rd_data_reg      <= rd_data_next;
  end

endmodule
