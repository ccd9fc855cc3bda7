// Formal harness for the DFE in-place update: every tap saturates to its exact value
`include "sec_defs.vh"

module sec_slicer_bank_formal (
    input wire clk
);

  localparam DFE_TAPS = `SEC_DFE_TABLE_TAPS + 2;
  localparam LEVEL_W = `SEC_LEVEL_W;
  localparam LIVE_W = `SEC_LIVE_W;
  localparam UPDATE_POINT = `SEC_FB_COEF_FRAC + `SEC_GUARD_W;
  localparam STEP_W = LEVEL_W + UPDATE_POINT;

  // Inputs are left open and so free in every cycle
  sec_slicer_bank #(
      .DFE_TAPS(DFE_TAPS)
  ) dut (
      .clk(clk)
  );

  wire [DFE_TAPS-1:0] saturates;
  wire [DFE_TAPS-1:0] updated;

  genvar k;
  generate
    for (k = 0; k < DFE_TAPS; k = k + 1) begin : g_tap
      assign updated[k] = dut.upd_en && !dut.init && !dut.swap_tap[k];

      sec_saturation_check #(
          .A_W(LIVE_W),
          .B_W(STEP_W),
          .R_W(LIVE_W)
      ) u_check (
          .enable   (updated[k]),
          .a        (dut.live_reg[k*LIVE_W+:LIVE_W]),
          .b        (dut.upd_step[k*STEP_W+:STEP_W]),
          .carry    (dut.upd_carry[k]),
          .negative (dut.upd_negative),
          .result   (dut.live_next[k*LIVE_W+:LIVE_W]),
          .saturates(saturates[k])
      );
    end
  endgenerate

  always @(*) assert (dut.saturated == |(saturates & updated));

endmodule
