// Dither carries of one update
`include "sec_defs.vh"

// Past POINT a step is (x + (rho mod 2^k)) >>> k with k = shift - POINT, which
// we form as (x >>> k) plus the carry out of bit k - 1 of x + rho, so the
// dither only adds a carry-in to the coefficient add. Above the regressor's
// own bits that carry depends only on its sign and on the dither, so each
// regressor adds just its low bits and the terms above are shared.
module sec_dither_carry #(
    parameter ENTRIES = 1,
    parameter SYM_W   = `SEC_LEVEL_W,
    parameter POINT   = `SEC_STEP_P_CANCEL,
    parameter FINE_W  = `SEC_STEP_FINEST - POINT,
    parameter SHIFT_W = 5
) (
    input  wire [      SHIFT_W-1:0] shift,
    input  wire [       FINE_W-1:0] dither,
    input  wire [ENTRIES*SYM_W-1:0] regressor,
    output wire                     dithered,
    output wire [      ENTRIES-1:0] carry
);

  localparam LOW_W = (FINE_W < SYM_W) ? FINE_W : SYM_W;
  localparam SPAN = 1 << SHIFT_W;
  localparam [31:0] POINT_WORD = POINT;
  localparam [SHIFT_W-1:0] POINT_SHIFT = POINT_WORD[SHIFT_W-1:0];

  // The stop code 31 of a 5-bit shift. A wider shift never reaches all ones,
  // its stopped updates are dropped before they get here.
  localparam [SHIFT_W-1:0] STOP = {SHIFT_W{1'b1}};

  assign dithered = (shift > POINT_SHIFT) && (shift != STOP);
  wire    [SHIFT_W-1:0] fine_shift = shift - POINT_SHIFT;

  // Carry past bit LOW_W - 1: a positive regressor passes its low carry on
  // only while the dither bits above are all ones, a negative one passes it
  // or any dither one above.
  reg     [   SPAN-1:0] high_all;
  reg     [   SPAN-1:0] high_any;
  integer               top;
  integer               b;

  always @* begin
    high_all = {SPAN{1'b0}};
    high_any = {SPAN{1'b0}};
    for (top = LOW_W + 1; top <= FINE_W; top = top + 1) begin
      high_all[top] = 1'b1;
      for (b = LOW_W; b < top; b = b + 1) begin
        high_all[top] = high_all[top] & dither[b];
        high_any[top] = high_any[top] | dither[b];
      end
    end
  end

  wire beyond = {{(32 - SHIFT_W) {1'b0}}, fine_shift} > LOW_W;
  wire beyond_all = high_all[fine_shift];
  wire beyond_any = high_any[fine_shift];

  genvar i;
  generate
    for (i = 0; i < ENTRIES; i = i + 1) begin : g_entry
      wire [LOW_W-1:0] low = regressor[i*SYM_W+:LOW_W];
      wire negative = regressor[i*SYM_W+SYM_W-1];
      wire [LOW_W:0] low_sum = {1'b0, low} + {1'b0, dither[LOW_W-1:0]};
      wire [SPAN-1:0] carries = {
        {(SPAN - 1 - LOW_W) {1'b0}},
        low_sum[LOW_W],
        low_sum[LOW_W-1:1] ^ low[LOW_W-1:1] ^ dither[LOW_W-1:1],
        1'b0
      };
      wire carry_high = negative ? (low_sum[LOW_W] | beyond_any) : (low_sum[LOW_W] & beyond_all);

      assign carry[i] = dithered && (beyond ? carry_high : carries[fine_shift]);
    end
  endgenerate

endmodule
