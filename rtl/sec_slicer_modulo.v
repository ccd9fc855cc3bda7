// Modulo slicer pipeline of one pair (THP build)
//
// S1 subtracts the lag 3 FEXT terms from y, S2 the lag 2 terms, the FEXT tail
// and the lag 4 products on the rebuilt operand, which arrive one cycle after
// y. Each short-lag term X*u is split as X*a from the level table and X*32*k
// from its first entry, shifted. S3 folds z into -16 to 16 with a
// saturating modulo count k and slices the folded value, and the output stage
// rounds it to the soft value and forms the error against the folded level.
// PAM2 decisions take a second path that also subtracts the training
// feedback, resolves its tap 1 between two candidates and does not fold.

`include "sec_defs.vh"

module sec_slicer_modulo (
    input wire clk,
    input wire reset,
    input wire cfg_pam2,

    input wire [        `SEC_FFE_OUT_W-1:0] y,
    input wire [      `SEC_THP_SLICE_W-1:0] fext_tail,
    input wire [3*`SEC_THP_FEXT_PROD_W-1:0] fext_lag4,

    // The lag 4 entries of the tables are not used, lag 4 comes as products
    /* verilator lint_off UNUSEDSIGNAL */
    input wire [3*`SEC_FEXT_TABLE_LAGS*8*`SEC_FB_PROD_W-1:0] fext_table,
    /* verilator lint_on UNUSEDSIGNAL */

    input wire [3*`SEC_UNFOLD_W-1:0] other_lag2,
    input wire [3*`SEC_UNFOLD_W-1:0] other_lag3,

    input wire [`SEC_DFE_TABLE_TAPS*`SEC_TFB_NINE_W-1:0] fb_nine,
    input wire [                       `SEC_SLICE_W-1:0] fb_tail,
    input wire                                           own_lag2_negative,
    input wire                                           own_lag3_negative,
    input wire                                           own_lag4_negative,

    input wire decide,

    output reg [ `SEC_UNFOLD_W-1:0] level_reg,
    output reg [`SEC_SYM_IDX_W-1:0] index_out_reg,
    output reg [   `SEC_SOFT_W-1:0] soft_reg,
    output reg [    `SEC_ERR_W-1:0] error_reg,
    output reg                      saturate
);

  localparam Z_W = `SEC_THP_Z_W;
  localparam TAIL_W = `SEC_THP_SLICE_W;
  localparam LAG4_W = `SEC_THP_FEXT_PROD_W;
  localparam TABLE_LAGS = `SEC_FEXT_REBUILT_LAG - `SEC_FEXT_FIRST_LAG;
  localparam PROD_W = `SEC_FB_PROD_W;
  localparam TABLE_W = 8 * PROD_W;
  localparam LEVEL_W = `SEC_LEVEL_W;
  localparam UNFOLD_W = `SEC_UNFOLD_W;
  localparam IDX_W = `SEC_SYM_IDX_W;
  localparam SOFT_W = `SEC_SOFT_W;
  localparam ERR_W = `SEC_ERR_W;
  localparam FRAC = `SEC_SLICE_FRAC;
  localparam SHIFT = `SEC_SOFT_SHIFT;
  localparam LAGS = `SEC_FEXT_TABLE_LAGS;
  localparam FOLD = `SEC_FOLD_SHIFT;
  localparam COUNT_W = `SEC_FOLD_COUNT_W;
  localparam RAW_W = Z_W - FOLD + 2;
  localparam ROUND_W = Z_W - SHIFT + 2;
  localparam ERROR_HIGH_W = ERR_W - `SEC_SOFT_FRAC + 1;
  localparam HIGH_IDX = `SEC_PAM2_HIGH_IDX;
  localparam LOW_IDX = `SEC_PAM2_LOW_IDX;
  localparam signed [RAW_W-1:0] COUNT_MAX = `SEC_FOLD_COUNT_MAX;
  localparam signed [RAW_W-1:0] COUNT_MIN = -`SEC_FOLD_COUNT_MAX;
  localparam [Z_W-1:0] ONE = 1;
  localparam NINE_W = `SEC_TFB_NINE_W;
  localparam [LEVEL_W-1:0] PAM2_HIGH = 5'd9;
  localparam [LEVEL_W-1:0] PAM2_LOW = -5'sd9;
  localparam signed [RAW_W-1:0] RAW_ONE = 1;
  localparam signed [ROUND_W-1:0] ROUND_ONE = 1;
  localparam signed [ROUND_W-1:0] SOFT_MAX = 2 ** (SOFT_W - 1) - 1;
  localparam signed [ROUND_W-1:0] SOFT_MIN = -(2 ** (SOFT_W - 1));
  localparam signed [ERROR_HIGH_W-1:0] HIGH_MAX = 2 ** (ERROR_HIGH_W - 2) - 1;
  localparam signed [ERROR_HIGH_W-1:0] HIGH_MIN = -(2 ** (ERROR_HIGH_W - 2));

  // PAM16 slicing of one folded value
  function automatic [IDX_W-1:0] slice;
    input [Z_W-1:0] value;
    begin
      if (value[Z_W-1:FRAC+IDX_W] == {(Z_W - FRAC - IDX_W) {value[Z_W-1]}}) begin
        slice = {~value[FRAC+IDX_W], value[FRAC+IDX_W-1:FRAC+1]};
      end else begin
        slice = value[Z_W-1] ? {IDX_W{1'b0}} : {IDX_W{1'b1}};
      end
    end
  endfunction

  // Subtract X * 32 * k, where u = a + 32 * k and a = u[4:0]. X is the first
  // table entry. A positive k adds the complement plus a carry.
  function automatic [Z_W:0] count_term;
    input [UNFOLD_W-1:0] unfolded;
    input [PROD_W-1:0] first_entry;
    reg [COUNT_W-1:0] periods;
    reg [Z_W-1:0] multiple;
    begin
      periods  = unfolded[UNFOLD_W-1:LEVEL_W] + {{(COUNT_W - 1) {1'b0}}, unfolded[LEVEL_W-1]};
      multiple = {{(Z_W - PROD_W) {first_entry[PROD_W-1]}}, first_entry} << LEVEL_W;
      if (periods[COUNT_W-1] ? (periods != {COUNT_W{1'b1}}) : (periods != 0 && periods != 1))
        multiple = multiple << 1;
      if (periods == 0) count_term = {(Z_W + 1) {1'b0}};
      else if (periods[COUNT_W-1]) count_term = {multiple, 1'b0};
      else count_term = {~multiple, 1'b1};
    end
  endfunction

  reg  [     Z_W-1:0] z1_reg;
  reg  [     Z_W-1:0] z1_next;
  reg  [     Z_W-1:0] z2_reg;
  reg  [     Z_W-1:0] z2_next;
  reg  [     Z_W-1:0] folded_reg;
  reg  [     Z_W-1:0] folded_next;
  reg  [   IDX_W-1:0] index_reg;
  reg  [   IDX_W-1:0] index_next;
  reg  [UNFOLD_W-1:0] level_next;
  reg  [  SOFT_W-1:0] soft_next;
  reg  [   ERR_W-1:0] error_next;

  // Table terms, slot s of lags 2 and 3 at 2s and 2s+1
  wire [     Z_W-1:0] term_operand [0:5];
  wire [         5:0] term_carry;
  wire [     Z_W-1:0] count_operand[0:5];
  wire [         5:0] count_carry;

  genvar s;
  genvar l;
  generate
    for (s = 0; s < 3; s = s + 1) begin : g_slot
      for (l = 0; l < TABLE_LAGS; l = l + 1) begin : g_lag
        wire [TABLE_W-1:0] values = fext_table[(s*LAGS+l)*TABLE_W+:TABLE_W];
        wire [UNFOLD_W-1:0] unfolded = (l == 0) ? other_lag2[s*UNFOLD_W+:UNFOLD_W] :
            other_lag3[s*UNFOLD_W+:UNFOLD_W];

        sec_slicer_term #(
            .OUT_W(Z_W)
        ) u_term (
            .table_values(values),
            .level       (unfolded[LEVEL_W-1:0]),
            .operand     (term_operand[TABLE_LAGS*s+l]),
            .carry       (term_carry[TABLE_LAGS*s+l])
        );

        assign {count_operand[TABLE_LAGS*s+l], count_carry[TABLE_LAGS*s+l]} = count_term(
            unfolded, values[0+:PROD_W]
        );
      end
    end
  endgenerate

  // Training feedback terms to subtract, -b*9*c with b the sign of the own
  // decision. The negation is an inverted operand and a carry into the
  // adder tree, so no increment sits ahead of it.
  function automatic [Z_W:0] feedback_less;
    input [NINE_W-1:0] nine;
    input negative;
    reg [Z_W-1:0] wide;
    begin
      wide = {{(Z_W - NINE_W) {nine[NINE_W-1]}}, nine};
      feedback_less = negative ? {wide, 1'b0} : {~wide, 1'b1};
    end
  endfunction

  wire [Z_W-1:0] fb_tap1 = {{(Z_W - NINE_W) {fb_nine[NINE_W-1]}}, fb_nine[0+:NINE_W]};
  wire [Z_W-1:0] less_tap2;
  wire [Z_W-1:0] less_tap3;
  wire [Z_W-1:0] less_tap4;
  wire less_carry2;
  wire less_carry3;
  wire less_carry4;
  wire [Z_W-1:0] fb_tail_wide = {{(Z_W - `SEC_SLICE_W) {fb_tail[`SEC_SLICE_W-1]}}, fb_tail};

  assign {less_tap2, less_carry2} = feedback_less(fb_nine[1*NINE_W+:NINE_W], own_lag2_negative);
  assign {less_tap3, less_carry3} = feedback_less(fb_nine[2*NINE_W+:NINE_W], own_lag3_negative);
  assign {less_tap4, less_carry4} = feedback_less(fb_nine[3*NINE_W+:NINE_W], own_lag4_negative);

  reg  [Z_W-1:0] less1_reg;
  reg  [Z_W-1:0] trained2_reg;
  reg  [Z_W-1:0] trained2_next;

  // S1: y less the lag 3 terms
  wire [Z_W-1:0] y_wide = {{(Z_W - `SEC_FFE_OUT_W) {y[`SEC_FFE_OUT_W-1]}}, y};

  always @* begin
    z1_next = y_wide
        + term_operand[1] + count_operand[1] + term_operand[3] + count_operand[3]
        + term_operand[5] + count_operand[5]
        + term_carry[1] + count_carry[1] + term_carry[3] + count_carry[3]
        + term_carry[5] + count_carry[5];
  end

  // S2: lag 2 terms, the tail and the lag 4 products
  // The PAM2 path keeps its own sum, so that the slicer mode of S3 alone
  // decides whether a decision carries the feedback.
  wire [Z_W-1:0] tail_wide = {{(Z_W - TAIL_W) {fext_tail[TAIL_W-1]}}, fext_tail};
  wire [Z_W-1:0] lag4_wide[0:2];
  reg [Z_W-1:0] lag2_sum;

  generate
    for (s = 0; s < 3; s = s + 1) begin : g_lag4
      assign lag4_wide[s] = {
        {(Z_W - LAG4_W) {fext_lag4[s*LAG4_W+LAG4_W-1]}}, fext_lag4[s*LAG4_W+:LAG4_W]
      };
    end
  endgenerate

  // The tail and the products are subtracted as inverted operands with
  // their four carries folded into one constant.
  localparam [Z_W-1:0] FOUR = 4;

  always @* begin
    lag2_sum = term_operand[0] + term_operand[2] + term_operand[4]
        + count_operand[0] + count_operand[2] + count_operand[4]
        + term_carry[0] + term_carry[2] + term_carry[4]
        + count_carry[0] + count_carry[2] + count_carry[4]
        + ~tail_wide + ~lag4_wide[0] + ~lag4_wide[1] + ~lag4_wide[2] + FOUR;
    z2_next = z1_reg + lag2_sum;
    trained2_next = z1_reg + lag2_sum + less1_reg + less_tap2 + {{(Z_W - 1) {1'b0}}, less_carry2};
  end

  // S3 on PAM2: tap 1 by a choice of two candidates, no fold
  wire       [    Z_W-1:0] candidate_high = trained2_reg + ~fb_tap1 + ONE;
  wire       [    Z_W-1:0] candidate_low = trained2_reg + fb_tap1;
  wire                     previous_negative = level_reg[UNFOLD_W-1];
  wire       [    Z_W-1:0] trained = previous_negative ? candidate_low : candidate_high;

  // S3: fold and slice
  // The raw count is (z + 16) >>> 5 in level units, from the bits at and
  // above 16 levels. Only the bits at and above 32 levels change by the fold.
  reg signed [  RAW_W-1:0] raw_count;
  reg        [COUNT_W-1:0] count;
  reg        [LEVEL_W-1:0] level_folded;

  always @* begin
    raw_count = ($signed({z2_reg[Z_W-1], z2_reg[Z_W-1:FOLD-1]}) + RAW_ONE) >>> 1;
    if (raw_count > COUNT_MAX) count = COUNT_MAX[COUNT_W-1:0];
    else if (raw_count < COUNT_MIN) count = COUNT_MIN[COUNT_W-1:0];
    else count = raw_count[COUNT_W-1:0];
    folded_next = {
      z2_reg[Z_W-1:FOLD] - {{(Z_W - FOLD - COUNT_W) {count[COUNT_W-1]}}, count}, z2_reg[FOLD-1:0]
    };
    index_next = slice(folded_next);
    level_folded = {~index_next[IDX_W-1], index_next[IDX_W-2:0], 1'b1};
    level_next = {{(UNFOLD_W - LEVEL_W) {level_folded[LEVEL_W-1]}}, level_folded} +
        {count, {LEVEL_W{1'b0}}};
    if (cfg_pam2) begin
      folded_next = trained;
      index_next = trained[Z_W-1] ? LOW_IDX[IDX_W-1:0] : HIGH_IDX[IDX_W-1:0];
      level_next = {{(UNFOLD_W - LEVEL_W) {trained[Z_W-1]}}, trained[Z_W-1] ? PAM2_LOW : PAM2_HIGH};
    end
    if (!decide) level_next = level_reg;
  end

  // Output: soft value and error against the folded level
  reg signed [ROUND_W-1:0] rounded;
  reg signed [ERROR_HIGH_W-1:0] error_high;
  reg signed [LEVEL_W-1:0] level_out;
  reg soft_clip;
  reg error_clip;

  always @* begin
    rounded   = $signed({folded_reg[Z_W-1], folded_reg[Z_W-1:SHIFT-1]}) + ROUND_ONE;
    rounded   = rounded >>> 1;
    soft_clip = 1'b0;
    if (rounded > SOFT_MAX) begin
      soft_next = {1'b0, {(SOFT_W - 1) {1'b1}}};
      soft_clip = 1'b1;
    end else if (rounded < SOFT_MIN) begin
      soft_next = {1'b1, {(SOFT_W - 1) {1'b0}}};
      soft_clip = 1'b1;
    end else begin
      soft_next = rounded[SOFT_W-1:0];
    end

    level_out = {~index_reg[IDX_W-1], index_reg[IDX_W-2:0], 1'b1};
    error_high = $signed({soft_next[SOFT_W-1], soft_next[SOFT_W-1:`SEC_SOFT_FRAC]}) -
        $signed({{(ERROR_HIGH_W - LEVEL_W) {level_out[LEVEL_W-1]}}, level_out});
    error_clip = 1'b0;
    if (error_high > HIGH_MAX) begin
      error_next = {1'b0, {(ERR_W - 1) {1'b1}}};
      error_clip = 1'b1;
    end else if (error_high < HIGH_MIN) begin
      error_next = {1'b1, {(ERR_W - 1) {1'b0}}};
      error_clip = 1'b1;
    end else begin
      error_next = {error_high[ERR_W-`SEC_SOFT_FRAC-1:0], soft_next[`SEC_SOFT_FRAC-1:0]};
    end

    saturate = soft_clip | error_clip;
  end

  // The decision register heads the decision history and is reset to 0
  always @(posedge clk) begin
    if (reset) begin
      level_reg <= {UNFOLD_W{1'b0}};
    end else begin
      level_reg <= level_next;
    end
  end

  always @(posedge clk) begin
    z1_reg <= z1_next;
    less1_reg     <= ~fb_tail_wide + less_tap3 + less_tap4 + ONE + {{(Z_W - 1) {1'b0}}, less_carry3}
        + {{(Z_W - 1) {1'b0}}, less_carry4};
    z2_reg <= z2_next;
    trained2_reg <= trained2_next;
    folded_reg <= folded_next;
    index_reg <= index_next;
    index_out_reg <= index_reg;
    soft_reg <= soft_next;
    error_reg <= error_next;
  end

endmodule
