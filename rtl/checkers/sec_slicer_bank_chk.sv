// Bound checks for sec_slicer_bank: each DFE in-place update saturates to its exact value

`include "sec_defs.vh"

module sec_slicer_bank_chk #(
    parameter DFE_TAPS = 24,
    parameter STEP_W   = 25
) (
    input logic                            clk,
    input logic                            upd_en,
    input logic                            upd_negative,
    input logic [     DFE_TAPS*STEP_W-1:0] upd_step,
    input logic [            DFE_TAPS-1:0] upd_carry,
    input logic                            init,
    input logic [            DFE_TAPS-1:0] swap_tap,
    input logic [DFE_TAPS*`SEC_LIVE_W-1:0] live_reg,
    input logic [DFE_TAPS*`SEC_LIVE_W-1:0] live_next,
    input logic                            saturated
);

  localparam LIVE_W = `SEC_LIVE_W;
  localparam WIDE_W = ((STEP_W > LIVE_W) ? STEP_W : LIVE_W) + 2;
  localparam logic signed [WIDE_W-1:0] HIGH = (WIDE_W'(1) <<< (LIVE_W - 1)) - 1;
  localparam logic signed [WIDE_W-1:0] LOW = -(WIDE_W'(1) <<< (LIVE_W - 1));

  logic [DFE_TAPS-1:0] saturates;

  // The step and its dither carry are taken where they enter the adder
  for (genvar k = 0; k < DFE_TAPS; k++) begin : g_tap
    logic signed [WIDE_W-1:0] coefficient;
    logic signed [WIDE_W-1:0] addend;
    logic signed [WIDE_W-1:0] exact;
    logic [LIVE_W-1:0] expected;
    logic updated;

    assign updated = upd_en && !init && !swap_tap[k];
    assign coefficient = WIDE_W'($signed(live_reg[k*LIVE_W+:LIVE_W]));
    assign addend = WIDE_W'($signed(upd_step[k*STEP_W+:STEP_W])) + WIDE_W'(upd_carry[k]);
    assign exact = upd_negative ? coefficient - addend : coefficient + addend;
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
    .DFE_TAPS(DFE_TAPS),
    .STEP_W  (STEP_W)
) u_bank_chk (
    .clk         (clk),
    .upd_en      (upd_en),
    .upd_negative(upd_negative),
    .upd_step    (upd_step),
    .upd_carry   (upd_carry),
    .init        (init),
    .swap_tap    (swap_tap),
    .live_reg    (live_reg),
    .live_next   (live_next),
    .saturated   (saturated)
);
