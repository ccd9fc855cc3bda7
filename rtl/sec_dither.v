// Dither word of one updater, an LFSR on x^20 + x^17 + 1
`include "sec_defs.vh"

module sec_dither #(
    parameter INDEX = 0,
    parameter OUT_W = `SEC_DITHER_W
) (
    input  wire             clk,
    input  wire             reset,
    input  wire             advance,
    output wire [OUT_W-1:0] word
);

  localparam WORD_W = `SEC_DITHER_W;
  localparam [31:0] PRODUCT = `SEC_DITHER_SEED * (INDEX + 1);
  localparam [WORD_W-1:0] SEED = PRODUCT[WORD_W-1:0];

  reg     [WORD_W-1:0] word_reg;
  reg     [WORD_W-1:0] word_next;
  reg     [WORD_W-1:0] stepped;
  integer              i;

  // Nineteen single steps per use. Twenty would share the factor 5 with the
  // period 2^20 - 1 and keep the words on a fifth of the states, which skews
  // the finest steps, while 19 steps still renew every bit a step can use.
  always @* begin
    stepped = word_reg;
    for (i = 0; i < `SEC_DITHER_STEPS; i = i + 1) begin
      stepped = {stepped[WORD_W-2:0], stepped[WORD_W-1] ^ stepped[`SEC_DITHER_TAP]};
    end
    word_next = advance ? stepped : word_reg;
  end

  always @(posedge clk) begin
    if (reset) word_reg <= SEED;
    else word_reg <= word_next;
  end

  assign word = word_reg[OUT_W-1:0];

endmodule
