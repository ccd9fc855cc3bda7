// Formal harness for the timing loop: the integrator saturates to its exact value on every taken or acquired decision, the lock average never wraps,
// lock never comes before the loop has settled, and an acquisition retry moves the phase by exactly its rule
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
  // A retry replaces every loop update of its cycle
  wire step = dut.run && (dut.take || dut.acquire) && !dut.acq_retry;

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
    if (checked && dut.run && dut.judge && !dut.acq_retry)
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

  // Retries: only a slave in EQUALIZE retries, the phase lands half a symbol
  // from where the proportional steps would have left it, and the move stays
  // within its saturation bounds
  localparam ACC_W = `SEC_TIMING_ACC_W;
  localparam MOVE_W = ACC_W + 2;
  wire [ACC_W-1:0] retry_phase = dut.phase_reg - dut.move_reg[ACC_W-1:0] + {1'b1, {(ACC_W - 1) {1'b0}}};
  reg retry_last = 1'b0;
  reg [ACC_W-1:0] retry_phase_last;

  always @(posedge clk) begin
    retry_last <= dut.acq_retry && !dut.reset && !dut.cfg_master;
    retry_phase_last <= retry_phase;
  end

  always @(*)
    if (reset_seen) begin
      if (dut.acq_retry_want) assert (dut.run && dut.train_state == `SEC_ST_EQUALIZE);
      assert ($signed(dut.move_reg) <= $signed(MOVE_W'(1) <<< ACC_W));
      assert ($signed(dut.move_reg) >= -$signed(MOVE_W'(1) <<< ACC_W));
      if (checked && retry_last && !reset_last) begin
        assert (dut.phase_reg == retry_phase_last);
        assert (dut.move_reg == '0 && dut.tries_reg == '0 && dut.integrator_reg == '0);
        assert (!dut.timing_settled && !dut.timing_lock && !dut.lock_lost);
      end
    end

endmodule
