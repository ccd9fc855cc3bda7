// Bound checks for sec_timing

`include "sec_defs.vh"

module sec_timing_chk #(
    parameter Z_W = `SEC_TIMING_Z_W
) (
    input logic                                 clk,
    input logic                                 reset,
    input logic                                 cfg_master,
    input logic [             `SEC_PHASE_W-1:0] cfg_phase_master,
    input logic                                 run,
    input logic [             `SEC_STATE_W-1:0] train_state,
    input logic [              `SEC_GEAR_W-1:0] train_gear,
    input logic [              `SEC_GEAR_W-1:0] cfg_gain_gears,
    input logic                                 judge,
    input logic                                 take,
    input logic                                 acquire,
    input logic                                 closed,
    input logic                                 shut,
    input logic                                 restart_shift,
    input logic                                 mse_small,
    input logic                                 timing_settled,
    input logic [        `SEC_TIMING_INT_W-1:0] integrator,
    input logic [                      Z_W-1:0] loop_input,
    input logic [Z_W+`SEC_TIMING_LOCK_LEAK-1:0] average,
    input logic [        `SEC_TIMING_ACC_W-1:0] integral,
    input logic                                 in_window,
    input logic [                         12:0] count,
    input logic [                         12:0] open_count,
    input logic [        `SEC_TIMING_ACC_W-1:0] phase,
    input logic [             `SEC_PHASE_W-1:0] phase_code,
    input logic                                 timing_lock,
    input logic                                 lock_lost,
    input logic                                 ovf_timing,
    input logic                                 acq_retry,
    input logic                                 acq_retry_want,
    input logic [  `SEC_TIMING_ACC_W+1:0]       move,
    input logic [     `SEC_ACQ_LIMIT_W-1:0]     tries,
    input logic [   `SEC_ACQ_RETRIES_W-1:0]     retries,
    input logic [        `SEC_TIMING_ACC_W-1:0] prop
);

  localparam logic [12:0] LOCK_WAIT = `SEC_TIMING_LOCK_WAIT;
  localparam logic signed [`SEC_TIMING_ACC_W-1:0] FREQ_LIMIT = `SEC_TIMING_LOCK_FREQ;

  logic steady;
  assign steady = $signed(integral) < FREQ_LIMIT && $signed(integral) > -FREQ_LIMIT;

  logic reset_seen;

  always_ff @(posedge clk) begin
    if (reset) reset_seen <= 1'b1;
  end

  // Reset values
  a_reset_clears :
  assert property (@(posedge clk)
      reset |=> phase_code == '0 && !timing_lock && !lock_lost && !ovf_timing);

  a_known :
  assert property (@(posedge clk) reset_seen && !reset |-> !$isunknown(
      {phase_code, timing_lock, lock_lost, ovf_timing}
  ));

  // Phase
  a_master_holds_code :
  assert property (@(posedge clk) disable iff (reset) cfg_master |=> phase_code == $past(
      cfg_phase_master
  ));

  // Only a decision taken or acquired, or a slave's restart after EQUALIZE,
  // moves the phase
  logic outside_still, taken_still, moved;
  logic [`SEC_PHASE_W-1:0] half;
  assign outside_still = !cfg_master && !run && !restart_shift;
  assign taken_still = !cfg_master && !take && !acquire && !restart_shift && !acq_retry;
  assign moved = !cfg_master && restart_shift;
  assign half = phase_code + 7'd64;

  a_still_outside_loop :
  assert property (@(posedge clk) disable iff (reset) outside_still |=> $stable(phase_code));

  a_still_without_decision :
  assert property (@(posedge clk) disable iff (reset) taken_still |=> $stable(phase_code));

  // A slave's EQUALIZE that ends in a restart moves the phase by half a symbol
  a_restart_half_symbol :
  assert property (@(posedge clk) disable iff (reset) moved |=> phase_code == $past(half));

  a_restart_outside_loop :
  assert property (@(posedge clk) disable iff (reset) restart_shift |-> !run);

  a_cleared_outside_loop :
  assert property (@(posedge clk) disable iff (reset) !run |=> integrator == '0 && count == '0);

  a_overflow_on_decision :
  assert property (@(posedge clk) disable iff (reset) !take && !acquire |=> !ovf_timing);

  // Lock
  a_count_limit :
  assert property (@(posedge clk) disable iff (reset) count <= LOCK_WAIT);

  // Only a judged beat with an open eye counts, and a closed eye or a large
  // error restarts the wait
  a_count_on_judge :
  assert property (@(posedge clk) disable iff (reset)
      run && !judge && !closed && mse_small && !acq_retry |=> $stable(count));

  a_count_closed :
  assert property (@(posedge clk) disable iff (reset) closed |=> count == '0);

  a_count_mse :
  assert property (@(posedge clk) disable iff (reset) run && !mse_small |=> count == '0);

  // A closed eye counts at once outside TRACK, and in TRACK only once it
  // ends a run of CLOSED_RUN closed eyes. Before that it counts as open.
  localparam logic [4:0] RUN_LAST = 5'(`SEC_TIMING_CLOSED_RUN - 1);
  logic [4:0] shut_seen;

  always_ff @(posedge clk) begin
    if (reset || !run) shut_seen <= '0;
    else if (shut) shut_seen <= (shut_seen == 5'd31) ? shut_seen : shut_seen + 5'd1;
    else if (judge) shut_seen <= '0;
  end

  a_closed_shut :
  assert property (@(posedge clk) disable iff (reset) closed |-> shut);

  a_closed_outside_track :
  assert property (@(posedge clk) disable iff (reset)
      reset_seen && shut && train_state != `SEC_ST_TRACK |-> closed);

  a_closed_track_run :
  assert property (@(posedge clk) disable iff (reset)
      reset_seen && shut && train_state == `SEC_ST_TRACK |-> closed == (shut_seen >= RUN_LAST));

  a_short_run_counts :
  assert property (@(posedge clk) disable iff (reset)
      shut && !closed && in_window && mse_small && count != LOCK_WAIT |=> count == $past(count) + 13'd1);

  // Settling: the phase waits for a full run of open eyes, and the first
  // precursor hold starts with the first beat that may move it
  a_open_count_limit :
  assert property (@(posedge clk) disable iff (reset) open_count <= LOCK_WAIT);

  a_open_count_closed :
  assert property (@(posedge clk) disable iff (reset) closed |=> open_count == '0);

  // The gain gears of EQUALIZE keep the eye closed and the wait at zero
  logic gain_gear;
  assign gain_gear = train_state == `SEC_ST_EQUALIZE && train_gear < cfg_gain_gears;

  a_gain_not_judged :
  assert property (@(posedge clk) disable iff (reset) gain_gear |-> !judge && !take);

  a_gain_open_count :
  assert property (@(posedge clk) disable iff (reset)
      run && gain_gear |=> open_count == '0 && count == '0);

  a_take_judged :
  assert property (@(posedge clk) disable iff (reset) take |-> judge);

  // Frequency acquisition while settling: a judged beat the wait keeps from
  // being taken moves the phase by the integral term alone
  a_acquire_settling :
  assert property (@(posedge clk) disable iff (reset)
      acquire |-> judge && !take && train_state == `SEC_ST_EQUALIZE && !timing_settled);

  a_acquire_all_held :
  assert property (@(posedge clk) disable iff (reset) judge && !take |-> acquire);

  a_acquire_integral_only :
  assert property (@(posedge clk) disable iff (reset)
      acquire && !restart_shift && !cfg_master && !acq_retry |=> phase == $past(phase + integral));

  a_held_settling :
  assert property (@(posedge clk) disable iff (reset)
      judge && !take |-> !timing_settled && open_count != LOCK_WAIT);

  a_settled_take :
  assert property (@(posedge clk) disable iff (reset) take && !acq_retry |=> timing_settled);

  a_count_within_open :
  assert property (@(posedge clk) disable iff (reset) count <= open_count);

  a_settled_lock :
  assert property (@(posedge clk) disable iff (reset) timing_lock |-> timing_settled);

  a_settled_run :
  assert property (@(posedge clk) disable iff (reset) !run |=> !timing_settled);

  a_settled_first :
  assert property (@(posedge clk) disable iff (reset)
      !timing_settled && !take && open_count != LOCK_WAIT |=> !timing_settled);

  a_settled_kept :
  assert property (@(posedge clk) disable iff (reset)
      timing_settled && run && !acq_retry |=> timing_settled);

  a_lock_in_loop :
  assert property (@(posedge clk) disable iff (reset) !run |=> !timing_lock);

  a_lock_after_wait :
  assert property (@(posedge clk) disable iff (reset) count != LOCK_WAIT |=> !timing_lock);

  a_lock_steady :
  assert property (@(posedge clk) disable iff (reset) !steady |=> !timing_lock);

  a_lock_small_error :
  assert property (@(posedge clk) disable iff (reset) !mse_small |=> !timing_lock);

  a_count_restarts :
  assert property (@(posedge clk) disable iff (reset) run && judge && !in_window |=> count == '0);

  a_lost_on_fall :
  assert property (@(posedge clk) disable iff (reset)
      timing_lock && run && !acq_retry |=> lock_lost == !timing_lock);

  a_lost_only_on_fall :
  assert property (@(posedge clk) disable iff (reset)
      !(timing_lock && run) || acq_retry |=> !lock_lost);

  // Integrator: the exact sum, clipped to the register width, and the
  // overflow event exactly when it clips
  localparam INT_W = `SEC_TIMING_INT_W;
  localparam logic signed [INT_W+1:0] INT_HIGH = ((INT_W + 2)'(1) <<< (INT_W - 1)) - 1;
  localparam logic signed [INT_W+1:0] INT_LOW = -((INT_W + 2)'(1) <<< (INT_W - 1));

  logic signed [INT_W+1:0] integrator_exact;
  logic integrator_clips;
  logic [INT_W-1:0] integrator_expected;

  assign integrator_exact = (INT_W + 2)'($signed(integrator)) + (INT_W + 2)'($signed(loop_input));
  assign integrator_clips = integrator_exact > INT_HIGH || integrator_exact < INT_LOW;
  assign integrator_expected = (integrator_exact > INT_HIGH) ? INT_HIGH[INT_W-1:0] :
      ((integrator_exact < INT_LOW) ? INT_LOW[INT_W-1:0] : integrator_exact[INT_W-1:0]);

  a_integrator_exact :
  assert property (@(posedge clk) disable iff (reset)
      run && (take || acquire) && !acq_retry |=> integrator == $past(integrator_expected));
  a_integrator_flag :
  assert property (@(posedge clk) disable iff (reset) 1'b1 |=> ovf_timing == $past(
      run && (take || acquire) && integrator_clips && !acq_retry
  ));

  // Lock average: S + z - (S >>> leak), which never wraps
  localparam LEAK = `SEC_TIMING_LOCK_LEAK;
  localparam AVG_W = Z_W + LEAK;

  logic signed [AVG_W+1:0] average_wide;
  logic signed [AVG_W+1:0] average_exact;

  assign average_wide = (AVG_W + 2)'($signed(average));
  assign average_exact = average_wide + (AVG_W + 2)'($signed(loop_input)) - (average_wide >>> LEAK);

  a_average_exact :
  assert property (@(posedge clk) disable iff (reset) run && judge && !acq_retry |=> (AVG_W + 2)'($signed(
      average
  )) == $past(
      average_exact
  ));

  a_lost_pulse :
  assert property (@(posedge clk) disable iff (reset) lock_lost |=> !lock_lost);

  // Acquisition retries
  localparam MOVE_W = `SEC_TIMING_ACC_W + 2;
  localparam logic signed [MOVE_W-1:0] MOVE_MAX = MOVE_W'(1) <<< `SEC_TIMING_ACC_W;
  localparam logic [`SEC_TIMING_ACC_W-1:0] HALF = `SEC_TIMING_ACC_W'(1) << (`SEC_TIMING_ACC_W - 1);

  logic attempt;
  assign attempt = run && train_state == `SEC_ST_EQUALIZE;

  // Only a slave in EQUALIZE retries, and only when it wants to
  a_retry_in_attempt :
  assert property (@(posedge clk) disable iff (reset) acq_retry |-> acq_retry_want && attempt);

  a_want_in_attempt :
  assert property (@(posedge clk) disable iff (reset) acq_retry_want |-> attempt && !cfg_master);

  // The phase lands half a symbol from where the proportional steps would have left it
  a_retry_phase :
  assert property (@(posedge clk) disable iff (reset)
      acq_retry |=> phase == $past(phase - move[`SEC_TIMING_ACC_W-1:0] + HALF));

  a_retry_clears :
  assert property (@(posedge clk) disable iff (reset) acq_retry |=>
      integrator == '0 && integral == '0 && count == '0 && open_count == '0 && !timing_settled
      && !timing_lock && !lock_lost && !ovf_timing && move == '0 && tries == '0);

  // The move counts the proportional path only, within its bounds
  a_move_bound :
  assert property (@(posedge clk) disable iff (reset)
      $signed(move) <= MOVE_MAX && $signed(move) >= -MOVE_MAX);

  logic signed [MOVE_W-1:0] move_step;
  logic signed [MOVE_W-1:0] move_expected;
  assign move_step = $signed(move) + MOVE_W'($signed(prop));
  assign move_expected = (move_step > MOVE_MAX) ? MOVE_MAX :
      ((move_step < -MOVE_MAX) ? -MOVE_MAX : move_step);

  a_move_sum :
  assert property (@(posedge clk) disable iff (reset)
      attempt && take && !acq_retry |=> move == $past(move_expected));

  a_move_acquire :
  assert property (@(posedge clk) disable iff (reset)
      attempt && !take && !acq_retry |=> $stable(move));

  a_move_outside :
  assert property (@(posedge clk) disable iff (reset) !attempt |=> move == '0 && tries == '0);

  // A retry wanted on the deadline comes only before the loop settles
  a_want_move_or_unsettled :
  assert property (@(posedge clk) disable iff (reset)
      acq_retry_want && timing_settled |-> $signed(move) >= $signed(MOVE_W'(HALF))
      || $signed(move) <= -$signed(MOVE_W'(HALF)));

  a_retries_count :
  assert property (@(posedge clk) disable iff (reset)
      train_state != `SEC_ST_INIT && !acq_retry |=> $stable(retries));

  a_retries_init :
  assert property (@(posedge clk) disable iff (reset) train_state == `SEC_ST_INIT |=> retries == '0);

  a_retries_step :
  assert property (@(posedge clk) disable iff (reset)
      acq_retry && retries != '1 |=> retries == $past(retries) + 1'b1);

endmodule

bind sec_timing sec_timing_chk #(
    .Z_W(Z_W)
) u_chk (
    .clk(clk),
    .reset(reset),
    .cfg_master(cfg_master),
    .cfg_phase_master(cfg_phase_master),
    .run(run),
    .train_state(train_state),
    .train_gear(train_gear),
    .cfg_gain_gears(cfg_gain_gears),
    .judge(judge),
    .take(take),
    .acquire(acquire),
    .closed(closed),
    .shut(shut),
    .restart_shift(restart_shift),
    .mse_small(mse_small),
    .timing_settled(timing_settled),
    .integrator(integrator_reg),
    .loop_input(loop_input_reg),
    .average(average_reg),
    .integral(integral_reg),
    .in_window(in_window),
    .count(count_reg),
    .open_count(open_count_reg),
    .phase(phase_reg),
    .phase_code(phase_code),
    .timing_lock(timing_lock),
    .lock_lost(lock_lost),
    .ovf_timing(ovf_timing),
    .acq_retry(acq_retry),
    .acq_retry_want(acq_retry_want),
    .move(move_reg),
    .tries(tries_reg),
    .retries(retries_reg),
    .prop(prop_reg)
);
