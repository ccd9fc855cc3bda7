// Bound assertions for sec_fext_rebuild

`include "sec_defs.vh"

module sec_fext_rebuild_chk (
    input logic                                      clk,
    input logic                                      reset,
    input logic                                      track_reg,
    input logic                                      dec_valid,
    input logic [      `SEC_PAIRS*`SEC_UNFOLD_W-1:0] dec_level,
    input logic                                      operand_valid,
    input logic [`SEC_PAIRS*`SEC_FEXT_OPERAND_W-1:0] operand
);

  localparam int PAIRS = `SEC_PAIRS;
  localparam int UNFOLD_W = `SEC_UNFOLD_W;
  localparam int OPERAND_W = `SEC_FEXT_OPERAND_W;

  logic settled;

  always_ff @(posedge clk) begin
    if (reset) settled <= 1'b0;
    else settled <= 1'b1;
  end

  // One operand per decision, one cycle later
  a_valid :
  assert property (@(posedge clk) disable iff (reset) settled |-> operand_valid == $past(
      dec_valid
  ));

  // Outside TRACK FEXT sees 32 u
  for (genvar p = 0; p < PAIRS; p++) begin : g_pair
    a_level_outside_track :
    assert property (@(posedge clk) disable iff (reset) dec_valid && !track_reg |=> operand[OPERAND_W*p+:OPERAND_W] == {
      $past(
        dec_level[UNFOLD_W*p+:UNFOLD_W]
    ), {`SEC_THP_FRAC{1'b0}}});

    // A rebuilt value lies in -16 to 16 - 2^-5
    a_rebuilt_range :
    assert property (@(posedge clk) disable iff (reset) dec_valid && track_reg |=> $signed(
        operand[OPERAND_W*p+:OPERAND_W]
    ) >= -(16 << `SEC_THP_FRAC) && $signed(
        operand[OPERAND_W*p+:OPERAND_W]
    ) < (16 << `SEC_THP_FRAC));
  end

endmodule

bind sec_fext_rebuild sec_fext_rebuild_chk u_fext_rebuild_chk (
    .clk          (clk),
    .reset        (reset),
    .track_reg    (track_reg),
    .dec_valid    (dec_valid),
    .dec_level    (dec_level),
    .operand_valid(operand_valid),
    .operand      (operand)
);
