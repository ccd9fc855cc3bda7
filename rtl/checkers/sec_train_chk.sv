// Bound checks for sec_train and its per-pair monitors

`include "sec_defs.vh"

module sec_train_chk #(
    parameter int THP      = 0,
    parameter int MONITORS = `SEC_PAIRS,
    parameter int POWER_W  = 31 + `SEC_MON_FRAC
) (
    input logic                             clk,
    input logic                             reset,
    input logic                             beat,
    input logic                             cfg_auto_retrain,
    input logic                             cmd_start,
    input logic                             cmd_halt,
    input logic                             swap_pending,
    input logic                             cfg_master,
    input logic                             timing_lock,
    input logic [                     19:0] cfg_lock_limit,
    input logic                             unlocked_over,
    input logic                             entry,
    input logic                             fail_event,
    input logic                             diverge_event,
    input logic                             rate_event,
    input logic                             deferred_reg,
    input logic                             restart_fire,
    input logic [         `SEC_STATE_W-1:0] train_state,
    input logic [          `SEC_GEAR_W-1:0] train_gear,
    input logic                             init_busy,
    input logic                             init_due,
    input logic                             init_start,
    input logic                             train_fail,
    input logic                             diverge,
    input logic                             train_done,
    input logic                             retrain_req,
    input logic                             precoder_armed,
    input logic                             partner_armed,
    input logic                             exchange_pass,
    input logic                             set_ready,
    input logic                             set_ready_event,
    input logic                             acq_retry,
    input logic                             lock_restart,
    input logic [`SEC_PAIRS*`SEC_MSE_W-1:0] mse,
    input logic [`SEC_PAIRS*`SEC_SNR_W-1:0] snr,
    input logic [   `SEC_PAIRS*POWER_W-1:0] raw_power,
    input logic [   `SEC_PAIRS*POWER_W-1:0] res_power,
    input logic [   `SEC_PAIRS*POWER_W-1:0] error_power
);

  localparam logic [2:0] IDLE = `SEC_ST_IDLE;
  localparam logic [2:0] INIT = `SEC_ST_INIT;
  localparam logic [2:0] CANCEL = `SEC_ST_CANCEL;
  localparam logic [2:0] QUIET = `SEC_ST_QUIET;
  localparam logic [2:0] EQUALIZE = `SEC_ST_EQUALIZE;
  localparam logic [2:0] TRACK = `SEC_ST_TRACK;
  localparam logic [2:0] EXCHANGE = `SEC_ST_EXCHANGE;
  localparam logic [2:0] LAST_STATE = (THP != 0) ? EXCHANGE : TRACK;

  function automatic logic legal_move(logic [2:0] from, logic [2:0] to);
    if (to == from || to == IDLE) return 1'b1;
    case (from)
      IDLE: return to == INIT;
      INIT: return to == CANCEL || to == QUIET;
      CANCEL: return to == INIT || to == QUIET || to == EQUALIZE;
      QUIET: return to == INIT || to == CANCEL || to == EQUALIZE;
      EQUALIZE: return to == INIT || to == ((THP != 0) ? EXCHANGE : TRACK);
      EXCHANGE: return THP != 0 && (to == INIT || to == TRACK);
      TRACK: return to == INIT;
      default: return 1'b0;
    endcase
  endfunction

  // Previous cycle
  logic [`SEC_STATE_W-1:0] state_before;
  logic [ `SEC_GEAR_W-1:0] gear_before;
  logic                    auto_retrain_before;
  logic                    cause_before;
  logic                    reentry_before;
  logic                    pass_before;
  logic [             1:0] reset_before;

  wire                     cause = fail_event || diverge_event || rate_event || deferred_reg;

  always_ff @(posedge clk) begin
    state_before <= train_state;
    gear_before <= train_gear;
    auto_retrain_before <= cfg_auto_retrain;
    cause_before <= cause;
    reentry_before <= cmd_start || restart_fire;
    pass_before <= exchange_pass;
    reset_before <= {reset_before[0], reset};
  end

  // States and moves
  a_state_legal :
  assert property (@(posedge clk) disable iff (reset) train_state <= LAST_STATE);

  a_move_legal :
  assert property (@(posedge clk) disable iff (reset) legal_move(state_before, train_state));

  a_busy_is_init :
  assert property (@(posedge clk) disable iff (reset) init_busy == (train_state == INIT));

  // INIT entries
  a_init_start_in_init :
  assert property (@(posedge clk) disable iff (reset) init_start |-> train_state == INIT);

  a_init_entered :
  assert property (@(posedge clk) disable iff (reset)
      train_state == INIT && state_before != INIT |-> init_start);

  a_start_enters :
  assert property (@(posedge clk) disable iff (reset) cmd_start && !cmd_halt |=> init_start);

  a_init_start_on_entry :
  assert property (@(posedge clk) disable iff (reset)
      init_start && state_before == INIT |-> reentry_before);

  // Restarts
  a_retrain_cause :
  assert property (@(posedge clk) disable iff (reset) retrain_req |-> cause_before);

  a_retrain_target :
  assert property (@(posedge clk) disable iff (reset)
      retrain_req |-> train_state == (auto_retrain_before ? INIT : IDLE));

  a_restart_waits :
  assert property (@(posedge clk) disable iff (reset)
      cause && swap_pending && !cmd_start && !cmd_halt |=> train_state == state_before &&
      !retrain_req);

  a_no_event_while_waiting :
  assert property (@(posedge clk) disable iff (reset)
      deferred_reg |-> !fail_event && !diverge_event && !rate_event);

  // One-cycle events
  a_fail_pulse :
  assert property (@(posedge clk) disable iff (reset) train_fail |=> !train_fail);

  // Beats of a slave in TRACK without lock, counted apart from the design
  int unsigned beats_unlocked;
  wire unlocked_due = beat && train_state == TRACK && !cfg_master && !timing_lock &&
      cfg_lock_limit != 0 && beats_unlocked + 1 >= cfg_lock_limit;

  always_ff @(posedge clk) begin
    if (reset || train_state != TRACK || cfg_master) beats_unlocked <= 0;
    else if (beat && timing_lock) beats_unlocked <= 0;
    else if (beat && beats_unlocked < 20'hF_FFFF) beats_unlocked <= beats_unlocked + 1;
  end

  a_lock_limit :
  assert property (@(posedge clk) disable iff (reset) unlocked_over == unlocked_due);

  a_lock_limit_event :
  assert property (@(posedge clk) disable iff (reset) unlocked_due && !deferred_reg |-> diverge_event);

  a_diverge_pulse :
  assert property (@(posedge clk) disable iff (reset) diverge |=> !diverge);

  a_done_pulse :
  assert property (@(posedge clk) disable iff (reset) train_done |=> !train_done);

  // Only a rate change can restart again in the first cycle of a restart
  a_retrain_pulse :
  assert property (@(posedge clk) disable iff (reset) retrain_req && !rate_event |=> !retrain_req);

  a_init_start_pulse :
  assert property (@(posedge clk) disable iff (reset)
      init_start && !cmd_start && !restart_fire |=> !init_start);

  // The management port refuses SWAP and ARM on init_due, so every INIT
  // that no START brings must be announced by it in the cycle before
  a_init_due :
  assert property (@(posedge clk) disable iff (reset) init_start && !$past(
      cmd_start
  ) |-> $past(
      init_due
  ));

  a_done_on_track :
  assert property (@(posedge clk) disable iff (reset)
      train_done |-> train_state == TRACK && state_before == ((THP != 0) ? EXCHANGE : EQUALIZE));

  a_fail_after_check :
  assert property (@(posedge clk) disable iff (reset)
      train_fail |-> state_before == CANCEL || state_before == EQUALIZE ||
      state_before == EXCHANGE);

  // Link-wide TRACK entry
  a_track_needs_both_arms :
  assert property (@(posedge clk) disable iff (reset)
      exchange_pass |-> precoder_armed && partner_armed && beat);

  a_exchange_pass_enters_track :
  assert property (@(posedge clk) disable iff (reset) exchange_pass |=> train_state == TRACK);

  a_track_entry_passed :
  assert property (@(posedge clk) disable iff (reset)
      train_state == TRACK && state_before == EXCHANGE |-> pass_before);

  a_set_ready_state :
  assert property (@(posedge clk) disable iff (reset)
      reset_before == 2'b00 |-> set_ready ==
      (THP != 0 && (state_before == EXCHANGE || state_before == TRACK)));

  a_set_ready_event :
  assert property (@(posedge clk) disable iff (reset)
      set_ready_event |-> train_state == EXCHANGE && state_before != EXCHANGE);

  a_diverge_after_track :
  assert property (@(posedge clk) disable iff (reset) diverge |-> state_before == TRACK);

  // Gear
  // Within a phase the gear only climbs, one gear per beat at most, and the
  // states without a step-table row stay at gear 0. A slave's acquisition
  // retry starts the gears of EQUALIZE again.
  a_gear_zero_on_entry :
  assert property (@(posedge clk) disable iff (reset) entry || acq_retry |=> train_gear == '0);

  a_retry_in_equalize :
  assert property (@(posedge clk) disable iff (reset)
      acq_retry |-> train_state == EQUALIZE && !entry && !swap_pending && !fail_event
      && !rate_event && !deferred_reg);

  a_retry_keeps_state :
  assert property (@(posedge clk) disable iff (reset) acq_retry |=> train_state == EQUALIZE);

  // The flag for the half-symbol move is set only by the lock count in TRACK
  a_lock_restart_source :
  assert property (@(posedge clk) disable iff (reset)
      !lock_restart && !(train_state == TRACK && unlocked_over && !deferred_reg) |=> !lock_restart);

  a_lock_restart_track :
  assert property (@(posedge clk) disable iff (reset) train_state != TRACK |=> !lock_restart);

  a_gear_steps_up :
  assert property (@(posedge clk) disable iff (reset)
      !entry && !acq_retry |=> train_gear == gear_before ||
      (gear_before != '1 && train_gear == gear_before + 1'b1));

  a_gear_moves_on_beats :
  assert property (@(posedge clk) disable iff (reset)
      !entry && !acq_retry && !beat |=> train_gear == gear_before);

  a_gear_zero_without_row :
  assert property (@(posedge clk) disable iff (reset)
      train_state != CANCEL && train_state != EQUALIZE && train_state != TRACK |-> train_gear == '0);

  // Monitors
  localparam logic [POWER_W-1:0] MSE_MAX = (POWER_W'(1) << `SEC_MSE_W) - POWER_W'(1);
  localparam logic [POWER_W-1:0] POWER_MAX = POWER_W'(1) << (POWER_W - 1);

  genvar p;
  generate
    for (p = 0; p < MONITORS; p = p + 1) begin : g_pair
      wire  [   POWER_W-1:0] raw = raw_power[POWER_W*p+:POWER_W];
      wire  [   POWER_W-1:0] res = res_power[POWER_W*p+:POWER_W];
      wire  [   POWER_W-1:0] err = error_power[POWER_W*p+:POWER_W];
      wire  [   POWER_W-1:0] err_whole = err >> `SEC_MON_FRAC;
      wire  [`SEC_MSE_W-1:0] pair_mse = mse[`SEC_MSE_W*p+:`SEC_MSE_W];
      wire  [`SEC_SNR_W-1:0] pair_snr = snr[`SEC_SNR_W*p+:`SEC_SNR_W];
      logic [`SEC_MSE_W-1:0] mse_before                               [2];

      always_ff @(posedge clk) mse_before <= '{pair_mse, mse_before[0]};

      a_mse_saturated :
      assert property (@(posedge clk) disable iff (reset)
          pair_mse == (err_whole > MSE_MAX ? MSE_MAX[`SEC_MSE_W-1:0] : err_whole[`SEC_MSE_W-1:0]));

      // An average stays between the smallest and the largest square
      a_power_range :
      assert property (@(posedge clk) disable iff (reset)
          raw <= POWER_MAX && res <= POWER_MAX && err <= POWER_MAX);

      a_cleared_in_init :
      assert property (@(posedge clk) disable iff (reset)
          train_state == INIT |-> raw == '0 && res == '0 && err == '0);

      // SNR reads all ones exactly when the MSE two cycles earlier was zero
      a_snr_of_zero :
      assert property (@(posedge clk) disable iff (reset)
          reset_before == 2'b00 |-> (pair_snr == '1) == (mse_before[1] == '0));
    end
  endgenerate

endmodule

bind sec_train sec_train_chk #(
    .THP     (THP),
    .MONITORS(MONITORS)
) u_chk (
    .clk(clk),
    .reset(reset),
    .beat(beat),
    .cfg_auto_retrain(cfg_auto_retrain),
    .cmd_start(cmd_start),
    .cmd_halt(cmd_halt),
    .swap_pending(swap_pending),
    .cfg_master(cfg_master),
    .timing_lock(timing_lock),
    .cfg_lock_limit(cfg_lock_limit),
    .unlocked_over(unlocked_over),
    .entry(entry),
    .fail_event(fail_event),
    .diverge_event(diverge_event),
    .rate_event(rate_event),
    .deferred_reg(deferred_reg),
    .restart_fire(restart_fire),
    .train_state(train_state),
    .train_gear(train_gear),
    .init_busy(init_busy),
    .init_due(init_due),
    .init_start(init_start),
    .train_fail(train_fail),
    .diverge(diverge),
    .train_done(train_done),
    .retrain_req(retrain_req),
    .precoder_armed(precoder_armed),
    .partner_armed(partner_armed),
    .exchange_pass(exchange_pass),
    .set_ready(set_ready),
    .set_ready_event(set_ready_event),
    .acq_retry(acq_retry),
    .lock_restart(lock_restart),
    .mse(mse),
    .snr(snr),
    .raw_power(raw_power),
    .res_power(res_power),
    .error_power(error_power)
);
