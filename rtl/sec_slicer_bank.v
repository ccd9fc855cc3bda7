// DFE coefficient banks of one pair with level tables, tail chain and update
//
// The live bank keeps SEC_GUARD_W guard bits below the 18 that the taps and
// the coefficient bus see. Taps 1 to 4 feed the slicer through level tables
// (their eight odd multiples), kept for both banks and exchanged with them.
// Taps 5 and up form their products when a decision arrives and sum them in
// a transposed chain, so the chain head carries the tail for decision n once
// decision n-5 has been absorbed. Every tap of an update shares one dither
// word, and its carry from sec_dither_carry enters the coefficient add with
// the sign's carry-in.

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

  // Dither word and carries, used by every update with a shift past the point
  wire [FINE_W-1:0] dither;
  wire dithered;
  wire [DFE_TAPS-1:0] carries;

  sec_dither_carry #(
      .ENTRIES(DFE_TAPS),
      .SYM_W  (LEVEL_W),
      .POINT  (UPDATE_POINT),
      .FINE_W (FINE_W)
  ) u_carry (
      .shift    (upd_shift),
      .dither   (dither),
      .regressor(upd_levels),
      .dithered (dithered),
      .carry    (carries)
  );

  sec_dither #(
      .INDEX(DITHER),
      .OUT_W(FINE_W)
  ) u_dither (
      .clk    (clk),
      .reset  (reset),
      .advance(upd_en && !init && dithered),
      .word   (dither)
  );

  integer k;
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
  // A subtraction takes the complement of the dither carry as its carry-in.
  always @* begin
    live_next = live_reg;
    saturated = 1'b0;
    for (k = 0; k < DFE_TAPS; k = k + 1) begin
      carry = carries[k];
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
