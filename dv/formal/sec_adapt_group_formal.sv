// Formal harness for the group update: every entry saturates to its exact value
`include "sec_defs.vh"

module sec_adapt_group_formal (
    input wire clk
);

  localparam ENTRIES = 2;
  localparam TAPS = 12;
  localparam SYM_W = `SEC_LEVEL_W;
  localparam STEP_POINT = `SEC_STEP_P_CANCEL;
  localparam LIVE_W = `SEC_LIVE_W;
  localparam STEP_W = SYM_W + STEP_POINT;

  // Inputs are left open and so free in every cycle
  sec_adapt_group #(
      .ENTRIES   (ENTRIES),
      .TAPS      (TAPS),
      .SYM_W     (SYM_W),
      .STEP_POINT(STEP_POINT)
  ) dut (
      .clk(clk)
  );

  wire [ENTRIES-1:0] saturates;
  wire [ENTRIES-1:0] present;

  genvar i;
  generate
    for (i = 0; i < ENTRIES; i = i + 1) begin : g_entry
      sec_saturation_check #(
          .A_W(LIVE_W),
          .B_W(STEP_W),
          .R_W(LIVE_W)
      ) u_check (
          .enable   (1'b1),
          .a        (dut.rd_data[i*LIVE_W+:LIVE_W]),
          .b        (dut.g_entry[i].step),
          .carry    (dut.g_entry[i].carry),
          .negative (dut.negative),
          .result   (dut.entry_sum[i*LIVE_W+:LIVE_W]),
          .saturates(saturates[i])
      );

      assign present[i] = (`SEC_UPDATE_GROUPS * i + dut.group) < TAPS;
    end
  endgenerate

  // The write and the flag of the next cycle
  reg checked = 1'b0;
  reg reset_last;
  reg update_last;
  reg clear_last;
  reg [ENTRIES-1:0] event_last;
  reg [ENTRIES*LIVE_W-1:0] sum_last;

  always @(posedge clk) begin
    checked <= 1'b1;
    reset_last <= dut.reset;
    update_last <= dut.update;
    clear_last <= dut.clear;
    event_last <= saturates & present;
    sum_last <= dut.entry_sum;
  end

  always @(*)
    if (checked) begin
      if (!reset_last) begin
        assert (dut.saturated == (update_last && !clear_last && |event_last));
        assert (dut.wr_en == (update_last || clear_last));
      end
      assert (dut.wr_data == (clear_last ? {(ENTRIES * LIVE_W) {1'b0}} : sum_last));
    end

endmodule
