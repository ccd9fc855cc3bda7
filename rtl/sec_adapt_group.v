// Group update of one canceller or FEXT chain
`include "sec_defs.vh"

// Every entry of the group read gets d times the dithered step of its own
// regressor x, saturated to the live width, and the result is registered as
// the group write of the next cycle. A clear writes zero to the whole group
// instead, for INIT. Past STEP_POINT the dither enters the add as a carry-in
// from sec_dither_carry. With LEVEL_SHIFT set, an entry flagged in level_entry
// carries a level scaled up by 2^LEVEL_SHIFT whose own point lies that much
// higher, so its carry is taken against the dither word shifted up as well.
// With RULE set (echo and NEXT) an update with scaled high takes the
// regressor times the mantissa 8, 7, 6 or 5 and the wide shift rule_shift.
module sec_adapt_group #(
    parameter ENTRIES     = `SEC_ECHO_TAPS / `SEC_UPDATE_GROUPS,
    parameter TAPS        = `SEC_ECHO_TAPS,
    parameter SYM_W       = `SEC_LEVEL_W,
    parameter STEP_POINT  = `SEC_STEP_P_CANCEL,
    parameter DITHER      = 0,
    parameter LEVEL_SHIFT = 0,
    parameter RULE        = 0
) (
    input wire clk,
    input wire reset,

    input wire       update,
    input wire       negative,
    input wire [4:0] shift,
    input wire [2:0] group,
    input wire       clear,

    // Only a group with RULE set scales its steps
    /* verilator lint_off UNUSEDSIGNAL */
    input wire       scaled,
    input wire [5:0] rule_shift,
    input wire [1:0] mantissa,
    /* verilator lint_on UNUSEDSIGNAL */

    input wire [ENTRIES*`SEC_LIVE_W-1:0] rd_data,
    input wire [      ENTRIES*SYM_W-1:0] regressor,
    // Only a group with LEVEL_SHIFT set has level entries
    /* verilator lint_off UNUSEDSIGNAL */
    input wire [            ENTRIES-1:0] level_entry,
    /* verilator lint_on UNUSEDSIGNAL */

    output wire                           wr_en,
    output wire [ENTRIES*`SEC_LIVE_W-1:0] wr_data,
    output wire                           saturated
);

  localparam LIVE_W = `SEC_LIVE_W;
  localparam GROUPS = `SEC_UPDATE_GROUPS;

  // A scaled regressor has three more bits and its shift three more steps
  localparam SCALE_W = (RULE != 0) ? `SEC_RULE_MANTISSA_W : 0;
  localparam X_W = SYM_W + SCALE_W;
  localparam SHIFT_W = (RULE != 0) ? 6 : 5;
  localparam STEP_W = X_W + STEP_POINT;
  localparam SUM_W = ((STEP_W > LIVE_W) ? STEP_W : LIVE_W) + 1;

  // Dither span: the largest k of a shift below 31, or of a scaled shift
  // up to 33, and no more than the word has
  localparam FINE_W = `SEC_STEP_FINEST + SCALE_W - STEP_POINT;
  localparam WORD_W = (FINE_W < `SEC_DITHER_W) ? FINE_W : `SEC_DITHER_W;

  // Regressors and shift as the update takes them
  wire [ENTRIES*X_W-1:0] operand;
  wire [SHIFT_W-1:0] step_shift;

  genvar i;
  generate
    if (RULE != 0) begin : g_rule
      for (i = 0; i < ENTRIES; i = i + 1) begin : g_scale
        wire signed [X_W-1:0] x = {
          {SCALE_W{regressor[i*SYM_W+SYM_W-1]}}, regressor[i*SYM_W+:SYM_W]
        };
        reg signed [X_W-1:0] product;

        always @* begin
          case (mantissa)
            2'd0: product = x <<< 3;
            2'd1: product = (x <<< 3) - x;
            2'd2: product = (x <<< 2) + (x <<< 1);
            default: product = (x <<< 2) + x;
          endcase
        end

        assign operand[i*X_W+:X_W] = scaled ? product : x;
      end

      assign step_shift = scaled ? rule_shift : {1'b0, shift};
    end else begin : g_table
      assign operand = regressor;
      assign step_shift = shift;
    end
  endgenerate

  // Dither word and carries, used by every update with a shift past the point
  wire [WORD_W-1:0] word;
  wire [FINE_W-1:0] dither;

  generate
    if (FINE_W > WORD_W) begin : g_word_short
      assign dither = {{(FINE_W - WORD_W) {1'b0}}, word};
    end else begin : g_word_full
      assign dither = word;
    end
  endgenerate
  wire dithered;
  wire [ENTRIES-1:0] carries;
  wire [ENTRIES-1:0] plain_carries;

  sec_dither_carry #(
      .ENTRIES(ENTRIES),
      .SYM_W  (X_W),
      .POINT  (STEP_POINT),
      .FINE_W (FINE_W),
      .SHIFT_W(SHIFT_W)
  ) u_carry (
      .shift    (step_shift),
      .dither   (dither),
      .regressor(operand),
      .dithered (dithered),
      .carry    (plain_carries)
  );

  generate
    if (LEVEL_SHIFT > 0) begin : g_level
      wire [ENTRIES-1:0] level_carries;
      // Both instances decide the same dithered
      /* verilator lint_off UNUSEDSIGNAL */
      wire level_dithered;
      /* verilator lint_on UNUSEDSIGNAL */

      sec_dither_carry #(
          .ENTRIES(ENTRIES),
          .SYM_W  (X_W),
          .POINT  (STEP_POINT),
          .FINE_W (FINE_W),
          .SHIFT_W(SHIFT_W)
      ) u_level_carry (
          .shift    (step_shift),
          .dither   ({dither[FINE_W-LEVEL_SHIFT-1:0], {LEVEL_SHIFT{1'b0}}}),
          .regressor(operand),
          .dithered (level_dithered),
          .carry    (level_carries)
      );

      assign carries = (level_carries & level_entry) | (plain_carries & ~level_entry);
    end else begin : g_plain
      assign carries = plain_carries;
    end
  endgenerate

  sec_dither #(
      .INDEX(DITHER),
      .OUT_W(WORD_W)
  ) u_dither (
      .clk    (clk),
      .reset  (reset),
      .advance(update && !clear && dithered),
      .word   (word)
  );

  reg                       wr_en_reg;
  reg                       wr_en_next;
  reg  [ENTRIES*LIVE_W-1:0] wr_data_reg;
  reg  [ENTRIES*LIVE_W-1:0] wr_data_next;
  reg                       saturated_reg;
  reg                       saturated_next;

  wire [ENTRIES*LIVE_W-1:0] entry_sum;
  wire [       ENTRIES-1:0] entry_saturated;

  generate
    for (i = 0; i < ENTRIES; i = i + 1) begin : g_entry
      wire signed [STEP_W-1:0] aligned = {operand[i*X_W+:X_W], {STEP_POINT{1'b0}}};
      wire signed [STEP_W-1:0] step = aligned >>> step_shift;
      wire carry = carries[i];
      // The carry-in slot of the wide add is not part of the result
      /* verilator lint_off UNUSEDSIGNAL */
      wire [SUM_W:0] partial_wide;
      /* verilator lint_on UNUSEDSIGNAL */
      wire [SUM_W-1:0] base;
      wire [SUM_W-1:0] partial;
      wire [SUM_W-1:0] sum;

      // Taps past the end of a short chain read zero and are never written,
      // so they must not raise the overflow event either.
      wire [31:0] tap = GROUPS * i + {29'd0, group};
      wire present = tap < TAPS;

      // c - step is formed as ~(~c + step), which keeps one adder on the path.
      // The dither carry rides in below the LSB.
      assign base = {{(SUM_W - LIVE_W) {rd_data[i*LIVE_W+LIVE_W-1]}}, rd_data[i*LIVE_W+:LIVE_W]} ^
          {SUM_W{negative}};
      assign partial_wide = {base, 1'b1} + {{(SUM_W - STEP_W) {step[STEP_W-1]}}, step, carry};
      assign partial = partial_wide[SUM_W:1];
      assign sum = partial ^ {SUM_W{negative}};

      wire overflow = (sum[SUM_W-1:LIVE_W-1] != {(SUM_W - LIVE_W + 1) {1'b0}}) &&
          (sum[SUM_W-1:LIVE_W-1] != {(SUM_W - LIVE_W + 1) {1'b1}});

      assign entry_saturated[i] = present && overflow;
      assign entry_sum[i*LIVE_W+:LIVE_W] = overflow ?
          {sum[SUM_W-1], {(LIVE_W - 1) {~sum[SUM_W-1]}}} : sum[LIVE_W-1:0];
    end
  endgenerate

  always @* begin
    wr_en_next = clear || update;
    saturated_next = update && !clear && (|entry_saturated);
    if (clear) wr_data_next = {(ENTRIES * LIVE_W) {1'b0}};
    else wr_data_next = entry_sum;
  end

  always @(posedge clk) begin
    if (reset) begin
      wr_en_reg     <= 1'b0;
      saturated_reg <= 1'b0;
    end else begin
      wr_en_reg     <= wr_en_next;
      saturated_reg <= saturated_next;
    end
    wr_data_reg <= wr_data_next;
  end

  assign wr_en     = wr_en_reg;
  assign wr_data   = wr_data_reg;
  assign saturated = saturated_reg;

endmodule
