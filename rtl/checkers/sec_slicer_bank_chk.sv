// Bound checks for sec_slicer_bank: each DFE in-place update saturates to its exact value

`include "sec_defs.vh"

module sec_slicer_bank_chk #(
    parameter DFE_TAPS = 24
) (
    input logic                             clk,
    input logic                             upd_en,
    input logic                             upd_negative,
    input logic [                      4:0] upd_shift,
    input logic [DFE_TAPS*`SEC_LEVEL_W-1:0] upd_levels,
    input logic                             init,
    input logic [             DFE_TAPS-1:0] swap_tap,
    input logic [ DFE_TAPS*`SEC_LIVE_W-1:0] live_reg,
    input logic [ DFE_TAPS*`SEC_LIVE_W-1:0] live_next,
    input logic                             saturated
);

  localparam LIVE_W = `SEC_LIVE_W;
  localparam LEVEL_W = `SEC_LEVEL_W;
  localparam UPDATE_POINT = `SEC_FB_COEF_FRAC + `SEC_GUARD_W;
  localparam STEP_W = LEVEL_W + UPDATE_POINT;
  localparam WIDE_W = ((STEP_W > LIVE_W) ? STEP_W : LIVE_W) + 2;
  localparam logic signed [WIDE_W-1:0] HIGH = (WIDE_W'(1) <<< (LIVE_W - 1)) - 1;
  localparam logic signed [WIDE_W-1:0] LOW = -(WIDE_W'(1) <<< (LIVE_W - 1));

  logic [DFE_TAPS-1:0] saturates;

  // The bank forms its step inside its loop, so we form it again from the level
  for (genvar k = 0; k < DFE_TAPS; k++) begin : g_tap
    logic signed [STEP_W-1:0] scaled;
    logic signed [STEP_W-1:0] step;
    logic signed [WIDE_W-1:0] exact;
    logic [LIVE_W-1:0] expected;
    logic updated;

    assign scaled = {upd_levels[k*LEVEL_W+:LEVEL_W], {UPDATE_POINT{1'b0}}};
    assign step = scaled >>> upd_shift;
    assign updated = upd_en && !init && !swap_tap[k];
    assign exact = upd_negative ? WIDE_W'($signed(
        live_reg[k*LIVE_W+:LIVE_W]
    )) - WIDE_W'(step) : WIDE_W'($signed(
        live_reg[k*LIVE_W+:LIVE_W]
    )) + WIDE_W'(step);
    assign saturates[k] = updated && ((exact > HIGH) || (exact < LOW));
    assign expected = (exact > HIGH) ? HIGH[LIVE_W-1:0] :
        ((exact < LOW) ? LOW[LIVE_W-1:0] : exact[LIVE_W-1:0]);

    a_update_exact :
    assert property (@(posedge clk) updated |-> live_next[k*LIVE_W+:LIVE_W] == expected);
  end

  a_flag_exact :
  assert property (@(posedge clk) saturated == |saturates);

endmodule

bind sec_slicer_bank sec_slicer_bank_chk #(
    .DFE_TAPS(DFE_TAPS)
) u_bank_chk (
    .clk         (clk),
    .upd_en      (upd_en),
    .upd_negative(upd_negative),
    .upd_shift   (upd_shift),
    .upd_levels  (upd_levels),
    .init        (init),
    .swap_tap    (swap_tap),
    .live_reg    (live_reg),
    .live_next   (live_next),
    .saturated   (saturated)
);
