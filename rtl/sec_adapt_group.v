// Group update of one canceller or FEXT chain
`include "sec_defs.vh"

// Every entry of the group read gets d times the dithered step of its own
// regressor x, saturated to the live width, and the result is registered as
// the group write of the next cycle. A clear writes zero to the whole group
// instead, for INIT. Past STEP_POINT the dither enters the add as a carry-in
// from sec_dither_carry. With LEVEL_SHIFT set, an entry flagged in level_entry
// carries a level scaled up by 2^LEVEL_SHIFT whose own point lies that much
// higher, so its carry is taken against the dither word shifted up as well.
module sec_adapt_group #(
    parameter ENTRIES     = `SEC_ECHO_TAPS / `SEC_UPDATE_GROUPS,
    parameter TAPS        = `SEC_ECHO_TAPS,
    parameter SYM_W       = `SEC_LEVEL_W,
    parameter STEP_POINT  = `SEC_STEP_P_CANCEL,
    parameter DITHER      = 0,
    parameter LEVEL_SHIFT = 0
) (
    input wire clk,
    input wire reset,

    input wire       update,
    input wire       negative,
    input wire [4:0] shift,
    input wire [2:0] group,
    input wire       clear,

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
  localparam STEP_W = SYM_W + STEP_POINT;
  localparam SUM_W = ((STEP_W > LIVE_W) ? STEP_W : LIVE_W) + 1;

  // Dither span: the largest k of a shift below 31
  localparam FINE_W = `SEC_STEP_FINEST - STEP_POINT;

  // Dither word and carries, used by every update with a shift past the point
  wire [FINE_W-1:0] dither;
  wire dithered;
  wire [ENTRIES-1:0] carries;
  wire [ENTRIES-1:0] plain_carries;

  sec_dither_carry #(
      .ENTRIES(ENTRIES),
      .SYM_W  (SYM_W),
      .POINT  (STEP_POINT),
      .FINE_W (FINE_W)
  ) u_carry (
      .shift    (shift),
      .dither   (dither),
      .regressor(regressor),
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
          .SYM_W  (SYM_W),
          .POINT  (STEP_POINT),
          .FINE_W (FINE_W)
      ) u_level_carry (
          .shift    (shift),
          .dither   ({dither[FINE_W-LEVEL_SHIFT-1:0], {LEVEL_SHIFT{1'b0}}}),
          .regressor(regressor),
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
      .OUT_W(FINE_W)
  ) u_dither (
      .clk    (clk),
      .reset  (reset),
      .advance(update && !clear && dithered),
      .word   (dither)
  );

  reg                       wr_en_reg;
  reg                       wr_en_next;
  reg  [ENTRIES*LIVE_W-1:0] wr_data_reg;
  reg  [ENTRIES*LIVE_W-1:0] wr_data_next;
  reg                       saturated_reg;
  reg                       saturated_next;

  wire [ENTRIES*LIVE_W-1:0] entry_sum;
  wire [       ENTRIES-1:0] entry_saturated;

  genvar i;
  generate
    for (i = 0; i < ENTRIES; i = i + 1) begin : g_entry
      wire signed [STEP_W-1:0] scaled = {regressor[i*SYM_W+:SYM_W], {STEP_POINT{1'b0}}};
      wire signed [STEP_W-1:0] step = scaled >>> shift;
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
