// Slicer pipeline of one pair
//
// S1 subtracts the tails and the lag 3 and 4 table terms from y, S2 the lag
// 2 terms. S3 resolves tap 1 by speculation: all sixteen candidates z - c1*a
// are sliced in parallel and the registered previous decision picks one, so
// the only loop is the decision register through a 17-way mux. The output
// stage rounds the chosen z to the soft value and forms the error.

`include "sec_defs.vh"

module sec_slicer_lane (
    input wire clk,
    input wire reset,
    input wire cfg_pam2,

    input wire [`SEC_FFE_OUT_W-1:0] y,
    input wire [  `SEC_SLICE_W-1:0] fext_tail,
    input wire [  `SEC_SLICE_W-1:0] dfe_tail,

    input wire [   `SEC_DFE_TABLE_TAPS*8*`SEC_FB_PROD_W-1:0] dfe_table,
    input wire [3*`SEC_FEXT_TABLE_LAGS*8*`SEC_FB_PROD_W-1:0] fext_table,

    input wire [  `SEC_LEVEL_W-1:0] own_lag2,
    input wire [  `SEC_LEVEL_W-1:0] own_lag3,
    input wire [  `SEC_LEVEL_W-1:0] own_lag4,
    input wire [3*`SEC_LEVEL_W-1:0] other_lag2,
    input wire [3*`SEC_LEVEL_W-1:0] other_lag3,
    input wire [3*`SEC_LEVEL_W-1:0] other_lag4,

    input wire decide,

    output reg [  `SEC_LEVEL_W-1:0] level_reg,
    output reg [`SEC_SYM_IDX_W-1:0] index_out_reg,
    output reg [   `SEC_SOFT_W-1:0] soft_reg,
    output reg [    `SEC_ERR_W-1:0] error_reg,
    output reg                      saturate
);

  localparam Z_W = `SEC_SLICE_W + 1;
  localparam PROD_W = `SEC_FB_PROD_W;
  localparam TABLE_W = 8 * PROD_W;
  localparam LEVEL_W = `SEC_LEVEL_W;
  localparam IDX_W = `SEC_SYM_IDX_W;
  localparam SOFT_W = `SEC_SOFT_W;
  localparam ERR_W = `SEC_ERR_W;
  localparam FRAC = `SEC_SLICE_FRAC;
  localparam SHIFT = `SEC_SOFT_SHIFT;
  localparam LAGS = `SEC_FEXT_TABLE_LAGS;
  localparam ROUND_W = Z_W - SHIFT + 2;
  localparam ERROR_HIGH_W = ERR_W - `SEC_SOFT_FRAC + 1;
  localparam HIGH_IDX = `SEC_PAM2_HIGH_IDX;
  localparam [Z_W-1:0] TWO = 2;
  localparam signed [ROUND_W-1:0] ROUND_ONE = 1;
  localparam signed [ROUND_W-1:0] SOFT_MAX = 2 ** (SOFT_W - 1) - 1;
  localparam signed [ROUND_W-1:0] SOFT_MIN = -(2 ** (SOFT_W - 1));
  localparam signed [ERROR_HIGH_W-1:0] HIGH_MAX = 2 ** (ERROR_HIGH_W - 2) - 1;
  localparam signed [ERROR_HIGH_W-1:0] HIGH_MIN = -(2 ** (ERROR_HIGH_W - 2));
  localparam LOW_IDX = `SEC_PAM2_LOW_IDX;

  // Slicing of one value, PAM2 or PAM16
  function automatic [IDX_W-1:0] slice;
    input [Z_W-1:0] value;
    input pam2;
    begin
      if (pam2) begin
        slice = value[Z_W-1] ? LOW_IDX[IDX_W-1:0] : HIGH_IDX[IDX_W-1:0];
      end else if (value[Z_W-1:FRAC+IDX_W] == {(Z_W - FRAC - IDX_W) {value[Z_W-1]}}) begin
        slice = {~value[FRAC+IDX_W], value[FRAC+IDX_W-1:FRAC+1]};
      end else begin
        slice = value[Z_W-1] ? {IDX_W{1'b0}} : {IDX_W{1'b1}};
      end
    end
  endfunction

  reg  [    Z_W-1:0] z1_reg;
  reg  [    Z_W-1:0] z1_next;
  reg  [    Z_W-1:0] z2_reg;
  reg  [    Z_W-1:0] z2_next;
  reg  [    Z_W-1:0] z3_reg;
  reg  [    Z_W-1:0] z3_next;
  reg  [  IDX_W-1:0] index_reg;
  reg  [  IDX_W-1:0] index_next;
  reg  [LEVEL_W-1:0] level_next;
  reg  [  IDX_W-1:0] index_out_next;
  reg  [ SOFT_W-1:0] soft_next;
  reg  [  ERR_W-1:0] error_next;

  // Table terms
  // Slot s of the fext_table slice is aggressor slot s of this pair, with
  // lags 2, 3 and 4 in that order.
  wire [    Z_W-1:0] term_operand   [0:11];
  wire [       11:0] term_carry;

  sec_slicer_term #(
      .OUT_W(Z_W)
  ) u_tap2 (
      .table_values(dfe_table[1*TABLE_W+:TABLE_W]),
      .level       (own_lag2),
      .operand     (term_operand[0]),
      .carry       (term_carry[0])
  );

  sec_slicer_term #(
      .OUT_W(Z_W)
  ) u_tap3 (
      .table_values(dfe_table[2*TABLE_W+:TABLE_W]),
      .level       (own_lag3),
      .operand     (term_operand[1]),
      .carry       (term_carry[1])
  );

  sec_slicer_term #(
      .OUT_W(Z_W)
  ) u_tap4 (
      .table_values(dfe_table[3*TABLE_W+:TABLE_W]),
      .level       (own_lag4),
      .operand     (term_operand[2]),
      .carry       (term_carry[2])
  );

  genvar s;
  generate
    for (s = 0; s < 3; s = s + 1) begin : g_slot
      sec_slicer_term #(
          .OUT_W(Z_W)
      ) u_lag2 (
          .table_values(fext_table[(s*LAGS+0)*TABLE_W+:TABLE_W]),
          .level       (other_lag2[s*LEVEL_W+:LEVEL_W]),
          .operand     (term_operand[3+3*s]),
          .carry       (term_carry[3+3*s])
      );

      sec_slicer_term #(
          .OUT_W(Z_W)
      ) u_lag3 (
          .table_values(fext_table[(s*LAGS+1)*TABLE_W+:TABLE_W]),
          .level       (other_lag3[s*LEVEL_W+:LEVEL_W]),
          .operand     (term_operand[4+3*s]),
          .carry       (term_carry[4+3*s])
      );

      sec_slicer_term #(
          .OUT_W(Z_W)
      ) u_lag4 (
          .table_values(fext_table[(s*LAGS+2)*TABLE_W+:TABLE_W]),
          .level       (other_lag4[s*LEVEL_W+:LEVEL_W]),
          .operand     (term_operand[5+3*s]),
          .carry       (term_carry[5+3*s])
      );
    end
  endgenerate

  // S1: y less both tails and the lag 3 and 4 terms
  wire [Z_W-1:0] y_wide = {{(Z_W - `SEC_FFE_OUT_W) {y[`SEC_FFE_OUT_W-1]}}, y};
  wire [Z_W-1:0] dfe_tail_wide = {{(Z_W - `SEC_SLICE_W) {dfe_tail[`SEC_SLICE_W-1]}}, dfe_tail};
  wire [Z_W-1:0] fext_tail_wide = {{(Z_W - `SEC_SLICE_W) {fext_tail[`SEC_SLICE_W-1]}}, fext_tail};

  always @* begin
    z1_next = y_wide + ~dfe_tail_wide + ~fext_tail_wide + TWO
        + term_operand[1] + term_operand[2]
        + term_operand[4] + term_operand[5]
        + term_operand[7] + term_operand[8]
        + term_operand[10] + term_operand[11]
        + term_carry[1] + term_carry[2]
        + term_carry[4] + term_carry[5]
        + term_carry[7] + term_carry[8]
        + term_carry[10] + term_carry[11];
  end

  // S2: lag 2 terms
  always @* begin
    z2_next = z1_reg + term_operand[0] + term_operand[3] + term_operand[6] + term_operand[9]
        + term_carry[0] + term_carry[3] + term_carry[6] + term_carry[9];
  end

  // S3: tap 1 by speculation
  // Candidate i assumes the previous decision had index i. The zero level
  // occurs only before the first decision after reset and while the slicer
  // holds its first decisions.
  reg [Z_W-1:0] candidate[0:15];
  reg [IDX_W-1:0] candidate_index[0:15];
  reg [PROD_W-1:0] multiple;
  integer i;

  always @* begin
    for (i = 0; i < 16; i = i + 1) begin
      if (i >= 8) begin
        multiple     = dfe_table[(i-8)*PROD_W+:PROD_W];
        candidate[i] = z2_reg - {{(Z_W - PROD_W) {multiple[PROD_W-1]}}, multiple};
      end else begin
        multiple     = dfe_table[(7-i)*PROD_W+:PROD_W];
        candidate[i] = z2_reg + {{(Z_W - PROD_W) {multiple[PROD_W-1]}}, multiple};
      end
      candidate_index[i] = slice(candidate[i], cfg_pam2);
    end
  end

  wire [IDX_W-1:0] previous = {~level_reg[LEVEL_W-1], level_reg[3:1]};

  always @* begin
    if (!level_reg[0]) begin
      z3_next    = z2_reg;
      index_next = slice(z2_reg, cfg_pam2);
    end else begin
      z3_next    = candidate[previous];
      index_next = candidate_index[previous];
    end
    level_next = decide ? {~index_next[IDX_W-1], index_next[IDX_W-2:0], 1'b1} : level_reg;
  end

  // Output: soft value and error
  reg signed [ROUND_W-1:0] rounded;
  reg signed [ERROR_HIGH_W-1:0] error_high;
  reg signed [LEVEL_W-1:0] level_out;
  reg soft_clip;
  reg error_clip;

  always @* begin
    rounded   = $signed({z3_reg[Z_W-1], z3_reg[Z_W-1:SHIFT-1]}) + ROUND_ONE;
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

    level_out = level_reg;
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

    index_out_next = index_reg;
    saturate       = soft_clip | error_clip;
  end

  // The decision register is the head of the decision history and is reset
  // to level 0. The rest of the pipeline is data.
  always @(posedge clk) begin
    if (reset) begin
      level_reg <= {LEVEL_W{1'b0}};
    end else begin
      level_reg <= level_next;
    end
  end

  always @(posedge clk) begin
    z1_reg        <= z1_next;
    z2_reg        <= z2_next;
    z3_reg        <= z3_next;
    index_reg     <= index_next;
    index_out_reg <= index_out_next;
    soft_reg      <= soft_next;
    error_reg     <= error_next;
  end

endmodule
