// Formal harness for the timing loop: the integrator saturates to its exact value on every taken or acquired decision, the lock average never wraps,
// and lock never comes before the loop has settled
`include "sec_defs.vh"

module sec_timing_formal (
    input wire clk
);

  localparam INT_W = `SEC_TIMING_INT_W;
  localparam Z_W = `SEC_TIMING_Z_W;
  localparam LEAK = `SEC_TIMING_LOCK_LEAK;
  localparam AVG_W = Z_W + LEAK;
  localparam W = AVG_W + 2;

  // Inputs are left open and so free in every cycle
  sec_timing #(.THP(0)) dut (.clk(clk));

  wire saturates;
  wire step = dut.run && (dut.take || dut.acquire);

  sec_saturation_check #(
      .A_W(INT_W),
      .B_W(Z_W),
      .R_W(INT_W)
  ) u_check (
      .enable   (step),
      .a        (dut.integrator_reg),
      .b        (dut.loop_input_reg),
      .carry    (1'b0),
      .negative (1'b0),
      .result   (dut.integrator_next),
      .saturates(saturates)
  );

  reg checked = 1'b0;
  reg reset_last;
  reg event_last;

  always @(posedge clk) begin
    checked <= 1'b1;
    reset_last <= dut.reset;
    event_last <= step && saturates;
  end

  always @(*) if (checked && !reset_last) assert (dut.ovf_timing == event_last);

  // Lock average, S + z - (S >>> leak) in a width that cannot wrap
  wire signed [W-1:0] average_wide = $signed(dut.average_reg);
  wire signed [W-1:0] average_exact = average_wide + $signed(dut.loop_input_reg) - (average_wide >>> LEAK);

  always @(*)
    if (checked && dut.run && dut.judge)
      assert ($signed(dut.average_next) == average_exact);

  // The lock count never passes the open count, so lock never comes before
  // settled. Both hold from the first reset on, not from any power-up state.
  reg reset_seen = 1'b0;

  always @(posedge clk) if (dut.reset) reset_seen <= 1'b1;

  always @(*)
    if (reset_seen) begin
      assert (dut.open_count_reg <= `SEC_TIMING_LOCK_WAIT);
      assert (dut.count_reg <= dut.open_count_reg);
      assert (!dut.timing_lock || dut.timing_settled);
    end

endmodule
