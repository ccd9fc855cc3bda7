// Timing recovery of the slave. A Mueller-Muller detector weighs each soft
// value's distance from its level with the neighbouring decisions, and a
// proportional and integral filter turns the sum over the selected pairs into
// a step of a wrapping 24-bit phase accumulator whose top bits drive
// phase_code. In EQUALIZE a beat moves the phase only while the eye is open,
// with every selected pair within two levels of its decisions, and, while the
// first precursor hold waits for the loop, by the integral term alone until
// the eye has stayed open for the lock wait. The gain gears of EQUALIZE count
// as a closed eye. Lock needs a leaky average of the detector that stayed
// inside LOCK_CFG.WINDOW, with the eye open, for the whole wait and an
// integral term below the frequency limit, so a loop whose phase keeps
// turning cannot claim it. Lock also needs every selected pair's MSE below
// LOCK_MSE. A slave retries its acquisition in EQUALIZE, half a symbol away
// and with its receive equalizers cleared, when the proportional path has
// moved the phase half a symbol or the attempt runs past ACQ_TRY.LIMIT
// without settling, and a slave whose EQUALIZE ends in a restart, or whose
// TRACK ends by the lock count, moves its phase by half a symbol.

`include "sec_defs.vh"

module sec_timing #(
    parameter THP = 0
) (
    input wire clk,
    input wire reset,

    input wire                             cfg_master,
    input wire [           `SEC_PAIRS-1:0] cfg_timing_pairs,
    input wire [  `SEC_TIMING_SHIFT_W-1:0] cfg_kp_shift,
    input wire [  `SEC_TIMING_SHIFT_W-1:0] cfg_ki_shift,
    input wire [         `SEC_PHASE_W-1:0] cfg_phase_master,
    input wire [ `SEC_TIMING_WINDOW_W-1:0] cfg_lock_window,
    input wire [           `SEC_MSE_W-1:0] cfg_lock_mse,
    input wire                             cfg_hold_live,
    input wire [         `SEC_STATE_W-1:0] train_state,
    input wire [          `SEC_GEAR_W-1:0] train_gear,
    input wire [          `SEC_GEAR_W-1:0] cfg_gain_gears,
    input wire [`SEC_PAIRS*`SEC_MSE_W-1:0] mse,
    input wire [     `SEC_ACQ_LIMIT_W-1:0] cfg_acq_limit,
    input wire                             acq_retry,
    input wire                             lock_restart,

    input wire [`SEC_PAIRS*((THP != 0) ? `SEC_UNFOLD_W : `SEC_LEVEL_W)-1:0] dec_level,
    input wire                                                              slc_valid,
    input wire [                                 `SEC_PAIRS*`SEC_DEC_W-1:0] slc_decision,

    output wire [`SEC_PHASE_W-1:0] phase_code,
    output wire                    timing_lock,
    output wire                    lock_lost,
    output wire                    timing_settled,
    output wire                    ovf_timing,
    output wire                    acq_retry_want,
    output wire [`SEC_ACQ_RETRIES_W-1:0] acq_retries
);

  localparam PAIRS = `SEC_PAIRS;
  localparam DEC_W = (THP != 0) ? `SEC_UNFOLD_W : `SEC_LEVEL_W;
  localparam SOFT_W = `SEC_SOFT_W;
  localparam IDX_W = `SEC_SYM_IDX_W;
  localparam DIFF_W = `SEC_TIMING_DIFF_W;
  localparam PROD_W = DIFF_W + DEC_W;
  localparam TERM_W = PROD_W + 1;
  localparam Z_W = (THP != 0) ? `SEC_TIMING_THP_Z_W : `SEC_TIMING_Z_W;
  localparam ACC_W = `SEC_TIMING_ACC_W;
  localparam PHASE_W = `SEC_PHASE_W;
  localparam FRAC_W = ACC_W - PHASE_W;
  localparam INT_W = `SEC_TIMING_INT_W;
  localparam GAIN = `SEC_TIMING_GAIN_SHIFT;
  localparam SHIFT_W = `SEC_TIMING_SHIFT_W;
  localparam SCALED_W = INT_W + GAIN;
  localparam LEAK = `SEC_TIMING_LOCK_LEAK;
  localparam AVG_W = Z_W + LEAK;
  localparam WINDOW_W = `SEC_TIMING_WINDOW_W;
  localparam MSE_W = `SEC_MSE_W;
  localparam COUNT_W = 13;
  localparam [COUNT_W-1:0] LOCK_WAIT = `SEC_TIMING_LOCK_WAIT;
  localparam signed [ACC_W-1:0] FREQ_LIMIT = `SEC_TIMING_LOCK_FREQ;
  localparam RUN_W = 4;
  localparam [RUN_W-1:0] CLOSED_RUN = `SEC_TIMING_CLOSED_RUN;
  localparam signed [DIFF_W-1:0] LEVEL_BIAS = 15 * 256;
  localparam signed [DIFF_W-1:0] GATE = `SEC_TIMING_GATE;
  // Decision n is sliced on PAM2 or PAM16 by the state of T0(n + 8) + 10
  localparam EQ_DELAY = `SEC_TIMING_UPDATE - 10;

  localparam [`SEC_STATE_W-1:0] ST_EQUALIZE = `SEC_ST_EQUALIZE;
  localparam [`SEC_STATE_W-1:0] ST_TRACK = `SEC_ST_TRACK;
  localparam [`SEC_STATE_W-1:0] ST_EXCHANGE = `SEC_ST_EXCHANGE;
  localparam [`SEC_STATE_W-1:0] ST_IDLE = `SEC_ST_IDLE;
  localparam [`SEC_STATE_W-1:0] ST_INIT = `SEC_ST_INIT;
  // Half a symbol in the accumulator
  localparam [ACC_W-1:0] HALF_SYMBOL = {1'b1, {(ACC_W - 1) {1'b0}}};
  localparam MOVE_W = ACC_W + 2;
  localparam signed [MOVE_W-1:0] MOVE_MAX = {2'b01, {ACC_W{1'b0}}};
  localparam signed [MOVE_W-1:0] MOVE_MIN = -MOVE_MAX;
  localparam signed [MOVE_W-1:0] MOVE_HALF = {3'b001, {(ACC_W - 1) {1'b0}}};
  localparam LIMIT_W = `SEC_ACQ_LIMIT_W;
  localparam RETRIES_W = `SEC_ACQ_RETRIES_W;

  // round(value * 2^(GAIN - shift)) mod 2^ACC_W, rounding half up. The bit
  // just below the kept part is bit shift of the value doubled, which is zero
  // for shift 0, so no case is needed for it.
  function [ACC_W-1:0] scale_round;
    input signed [INT_W-1:0] value;
    input [SHIFT_W-1:0] shift;
    reg signed [SCALED_W:0] doubled;
    // Only the bits below ACC_W + 1 are kept, because the phase wraps
    /* verilator lint_off UNUSEDSIGNAL */
    reg signed [SCALED_W:0] shifted;
    /* verilator lint_on UNUSEDSIGNAL */
    begin
      doubled = {value, {(GAIN + 1) {1'b0}}};
      shifted = doubled >>> shift;
      scale_round = shifted[ACC_W:1] + {{(ACC_W - 1) {1'b0}}, shifted[0]};
    end
  endfunction

  wire run = !cfg_master && (train_state == ST_EQUALIZE || train_state == ST_EXCHANGE ||
                             train_state == ST_TRACK);

  // Detector history
  reg [PAIRS*DEC_W-1:0] level_reg;

  always @(posedge clk) begin
    level_reg <= dec_level;
  end

  reg [PAIRS*DIFF_W-1:0] diff_cur_reg;
  reg [PAIRS*DIFF_W-1:0] diff_prev_reg;
  reg [ PAIRS*DEC_W-1:0] level_cur_reg;
  reg [ PAIRS*DEC_W-1:0] level_prev_reg;
  reg [PAIRS*TERM_W-1:0] term_reg;
  reg [       PAIRS-1:0] open_reg;

  genvar p;
  generate
    for (p = 0; p < PAIRS; p = p + 1) begin : g_pair
      // d = soft - 256 * (2 * index - 15)
      wire signed [SOFT_W-1:0] soft_value = slc_decision[p*`SEC_DEC_W+:SOFT_W];
      wire [IDX_W-1:0] index = slc_decision[p*`SEC_DEC_W+SOFT_W+:IDX_W];
      wire signed [DIFF_W-1:0] level_term = {{(DIFF_W - IDX_W - 9) {1'b0}}, index, 9'd0};
      wire signed [DIFF_W-1:0] diff = soft_value + LEVEL_BIAS - level_term;

      always @(posedge clk) begin
        if (slc_valid) begin
          diff_cur_reg[p*DIFF_W+:DIFF_W]  <= diff;
          diff_prev_reg[p*DIFF_W+:DIFF_W] <= diff_cur_reg[p*DIFF_W+:DIFF_W];
          level_cur_reg[p*DEC_W+:DEC_W]   <= level_reg[p*DEC_W+:DEC_W];
          level_prev_reg[p*DEC_W+:DEC_W]  <= level_cur_reg[p*DEC_W+:DEC_W];
        end
      end

      // Pair term
      wire signed [DIFF_W-1:0] diff_cur = diff_cur_reg[p*DIFF_W+:DIFF_W];
      wire signed [DIFF_W-1:0] diff_prev = diff_prev_reg[p*DIFF_W+:DIFF_W];
      wire signed [DEC_W-1:0] level_cur = level_cur_reg[p*DEC_W+:DEC_W];
      wire signed [DEC_W-1:0] level_prev = level_prev_reg[p*DEC_W+:DEC_W];
      wire signed [PROD_W-1:0] lead_product = diff_cur * level_prev;
      wire signed [PROD_W-1:0] lag_product = diff_prev * level_cur;
      wire signed [TERM_W-1:0] term = lead_product - lag_product;

      // Eye check on both beats of the term
      wire cur_open = (diff_cur > -GATE) && (diff_cur < GATE);
      wire prev_open = (diff_prev > -GATE) && (diff_prev < GATE);

      always @(posedge clk) begin
        term_reg[p*TERM_W+:TERM_W] <= cfg_timing_pairs[p] ? term : {TERM_W{1'b0}};
        open_reg[p] <= !cfg_timing_pairs[p] || (cur_open && prev_open);
      end
    end
  endgenerate

  // Detector sum, which fits Z_W bits for any input
  reg signed [Z_W-1:0] sum_all;
  reg        [Z_W-1:0] detector_reg;
  reg                  detector_open_reg;
  integer              pair;

  always @* begin
    sum_all = {Z_W{1'b0}};
    for (pair = 0; pair < PAIRS; pair = pair + 1) begin
      sum_all = sum_all + $signed(term_reg[pair*TERM_W+:TERM_W]);
    end
  end

  always @(posedge clk) begin
    detector_reg      <= sum_all;
    detector_open_reg <= &open_reg;
  end

  // Proportional term
  wire [INT_W-1:0] detector_wide = {{(INT_W - Z_W) {detector_reg[Z_W-1]}}, detector_reg};

  reg  [ACC_W-1:0] prop_reg;
  reg  [  Z_W-1:0] loop_input_reg;
  reg              loop_open_reg;

  always @(posedge clk) begin
    prop_reg       <= scale_round(detector_wide, cfg_kp_shift);
    loop_input_reg <= detector_reg;
    loop_open_reg  <= detector_open_reg;
  end

  // Beat valids along the pipeline
  reg diff_valid_reg;
  reg term_valid_reg;
  reg detector_valid_reg;
  reg loop_valid_reg;

  always @(posedge clk) begin
    if (reset) begin
      diff_valid_reg     <= 1'b0;
      term_valid_reg     <= 1'b0;
      detector_valid_reg <= 1'b0;
      loop_valid_reg     <= 1'b0;
    end else begin
      diff_valid_reg     <= slc_valid;
      term_valid_reg     <= diff_valid_reg;
      detector_valid_reg <= term_valid_reg;
      loop_valid_reg     <= detector_valid_reg;
    end
  end

  // Loop filter and phase
  reg [ACC_W-1:0] phase_reg;
  reg [ACC_W-1:0] phase_next;
  reg [ACC_W-1:0] integral_reg;
  reg [ACC_W-1:0] integral_next;
  reg [INT_W-1:0] integrator_reg;
  reg [INT_W-1:0] integrator_next;
  reg ovf_reg;
  reg ovf_next;
  reg signed [MOVE_W-1:0] move_reg;
  reg signed [MOVE_W-1:0] move_next;
  reg [LIMIT_W-1:0] tries_reg;
  reg [LIMIT_W-1:0] tries_next;
  reg [RETRIES_W-1:0] retries_reg;

  // The state of the slicing cycle, U - 6. A decision sliced on PAM16 before
  // EQUALIZE sits within a level of its decision, so its eye would pass as
  // open and start the loop on an FFE that has not begun to adapt.
  reg [EQ_DELAY-1:0] equalize_hist_reg;

  always @(posedge clk) begin
    if (reset) equalize_hist_reg <= {EQ_DELAY{1'b0}};
    else equalize_hist_reg <= {equalize_hist_reg[EQ_DELAY-2:0], train_state == ST_EQUALIZE};
  end

  // Only EQUALIZE checks the eye. While only the FFE main tap adapts, the eye
  // of a short cable can open with the first precursor still at INIT's zero,
  // so the gain gears keep it closed and the wait starts after them.
  // A slave whose EQUALIZE ends in a restart, whether its check failed or its
  // eye never opened, tries again half a symbol away, because the worst start
  // phase would otherwise close the eye on every attempt.
  // A TRACK ended by the lock count does the same, because a slave that
  // locked on PAM2 at a phase too poor for PAM16 would otherwise come back
  // to that phase on every retrain.
  wire restart_shift = (equalize_hist_reg[0] || lock_restart) &&
      (train_state == ST_INIT || train_state == ST_IDLE);

  wire eye_open = loop_open_reg && (train_state != ST_EQUALIZE || equalize_hist_reg[EQ_DELAY-1]);
  wire gain_gear = (train_state == ST_EQUALIZE) && (train_gear < cfg_gain_gears);
  wire eye_counted = eye_open && !gain_gear;
  wire judge = loop_valid_reg && run && (eye_counted || train_state == ST_TRACK);
  wire shut = loop_valid_reg && run && !eye_counted;

  // Closed eyes in a row before this one. A noisy line in TRACK puts an
  // occasional decision past the gate, which shuts the eye of that decision
  // and the next, so there a closed eye counts only from the CLOSED_RUN-th in
  // a row. A loop that sweeps the symbol without such a run fails on its MSE.
  reg [RUN_W-1:0] shut_run_reg;
  wire run_long = (shut_run_reg == CLOSED_RUN - 1'b1);
  wire closed = shut && (train_state != ST_TRACK || run_long);

  always @(posedge clk) begin
    if (reset || !run) shut_run_reg <= {RUN_W{1'b0}};
    else if (loop_valid_reg && eye_counted) shut_run_reg <= {RUN_W{1'b0}};
    else if (shut && !run_long) shut_run_reg <= shut_run_reg + 1'b1;
  end

  // Open eyes in a row. While the first precursor hold waits to take its
  // live value, EQUALIZE takes no proportional step until LOCK_WAIT of them
  // have passed, so the FFE converges with every tap free and the hold
  // anchors it before the phase is steered. A programmed hold needs no
  // wait, and a loop facing a frequency offset should not sit still.
  reg [COUNT_W-1:0] open_count_reg;
  reg settle_done_reg;
  wire open_full = (open_count_reg == LOCK_WAIT);
  wire take = judge && (train_state != ST_EQUALIZE || !cfg_hold_live || settle_done_reg || open_full);

  // While the phase waits, an open eye still turns the integrator and the
  // phase moves by the integral term alone. The free FFE lags a sliding phase,
  // which biases the detector, so the slave picks up the frequency before the
  // hold is taken and the eye can then stay open for the wait.
  wire acquire = judge && !take;

  always @(posedge clk) begin
    if (reset || !run || acq_retry) open_count_reg <= {COUNT_W{1'b0}};
    else if (closed) open_count_reg <= {COUNT_W{1'b0}};
    else if (loop_valid_reg && !open_full) open_count_reg <= open_count_reg + 1'b1;
  end

  wire [  INT_W:0] integrator_sum = {integrator_reg[INT_W-1], integrator_reg} +
      {{(INT_W + 1 - Z_W) {loop_input_reg[Z_W-1]}}, loop_input_reg};
  wire integrator_over = integrator_sum[INT_W] != integrator_sum[INT_W-1];
  wire [INT_W-1:0] integrator_limit = {
    integrator_sum[INT_W], {(INT_W - 1) {!integrator_sum[INT_W]}}
  };

  always @* begin
    phase_next = phase_reg;
    integral_next = integral_reg;
    integrator_next = integrator_reg;
    ovf_next = 1'b0;
    if (!run) begin
      integral_next   = {ACC_W{1'b0}};
      integrator_next = {INT_W{1'b0}};
    end else if (take || acquire) begin
      phase_next = phase_reg + (take ? prop_reg : {ACC_W{1'b0}}) + integral_reg;
      integral_next = scale_round(integrator_reg, cfg_ki_shift);
      integrator_next = integrator_over ? integrator_limit : integrator_sum[INT_W-1:0];
      ovf_next = integrator_over;
    end
    if (restart_shift) phase_next = phase_reg + HALF_SYMBOL;
    if (acq_retry) begin
      phase_next      = phase_reg - move_reg[ACC_W-1:0] + HALF_SYMBOL;
      integral_next   = {ACC_W{1'b0}};
      integrator_next = {INT_W{1'b0}};
      ovf_next        = 1'b0;
    end
    if (cfg_master) phase_next = {cfg_phase_master, {FRAC_W{1'b0}}};
  end

  // Acquisition attempt
  // The attempt keeps its decision count and the sum of its proportional
  // steps. The integral term is left out of the move, because a clock offset
  // turns the phase steadily and would otherwise retry every attempt.
  wire attempt = run && (train_state == ST_EQUALIZE);
  wire signed [ACC_W-1:0] prop_signed = prop_reg;
  wire signed [MOVE_W-1:0] move_sum = move_reg + {{(MOVE_W - ACC_W) {prop_signed[ACC_W-1]}}, prop_signed};

  always @* begin
    move_next  = move_reg;
    tries_next = tries_reg;
    if (!attempt || acq_retry) begin
      move_next  = {MOVE_W{1'b0}};
      tries_next = {LIMIT_W{1'b0}};
    end else begin
      if (take) begin
        if (move_sum > MOVE_MAX) move_next = MOVE_MAX;
        else if (move_sum < MOVE_MIN) move_next = MOVE_MIN;
        else move_next = move_sum;
      end
      if (loop_valid_reg && tries_reg != {LIMIT_W{1'b1}}) tries_next = tries_reg + 1'b1;
    end
  end

  wire moved_half = (move_reg >= MOVE_HALF) || (move_reg <= -MOVE_HALF);
  wire deadline = (cfg_acq_limit != {LIMIT_W{1'b0}}) && (tries_reg >= cfg_acq_limit) && !settle_done_reg;

  always @(posedge clk) begin
    if (reset) begin
      move_reg    <= {MOVE_W{1'b0}};
      tries_reg   <= {LIMIT_W{1'b0}};
      retries_reg <= {RETRIES_W{1'b0}};
    end else begin
      move_reg  <= move_next;
      tries_reg <= tries_next;
      if (train_state == ST_INIT) retries_reg <= {RETRIES_W{1'b0}};
      else if (acq_retry && retries_reg != {RETRIES_W{1'b1}}) retries_reg <= retries_reg + 1'b1;
    end
  end

  assign acq_retry_want = attempt && (moved_half || deadline);
  assign acq_retries = retries_reg;

  // Lock
  reg [AVG_W-1:0] average_reg;
  reg [AVG_W-1:0] average_next;
  reg [COUNT_W-1:0] count_reg;
  reg [COUNT_W-1:0] count_next;
  reg lock_reg;
  reg lost_reg;

  // The window doubles while locked, so noise at its edge does not toggle lock
  wire signed [Z_W-1:0] average_level = average_reg[AVG_W-1:LEAK];
  wire [WINDOW_W:0] window = lock_reg ? {cfg_lock_window, 1'b0} : {1'b0, cfg_lock_window};
  wire signed [Z_W-1:0] window_high = {{(Z_W - WINDOW_W - 1) {1'b0}}, window};
  wire in_window = (average_level < window_high) && (average_level > -window_high);

  // A phase that turns steadily can hold the average near zero, but its
  // integral term, the phase step per symbol, stays large
  wire signed [ACC_W-1:0] frequency = integral_reg;
  wire steady = (frequency < FREQ_LIMIT) && (frequency > -FREQ_LIMIT);

  // Error small on every selected pair. The folded error of a lost THP loop
  // stays within a level, so neither the eye nor the detector sees it.
  reg mse_small;
  integer mse_pair;

  always @* begin
    mse_small = 1'b1;
    for (mse_pair = 0; mse_pair < PAIRS; mse_pair = mse_pair + 1) begin
      if (cfg_timing_pairs[mse_pair] && mse[mse_pair*MSE_W+:MSE_W] >= cfg_lock_mse)
        mse_small = 1'b0;
    end
  end

  // Decisions taken in a row with the average inside the window
  wire waited = (count_reg == LOCK_WAIT);
  wire [AVG_W-1:0] average_leak = $signed(average_reg) >>> LEAK;

  always @* begin
    average_next = average_reg;
    count_next   = count_reg;
    if (!run || acq_retry) begin
      average_next = {AVG_W{1'b0}};
      count_next   = {COUNT_W{1'b0}};
    end else begin
      if (judge) begin
        average_next = average_reg + {{LEAK{loop_input_reg[Z_W-1]}}, loop_input_reg} - average_leak;
        if (!in_window) count_next = {COUNT_W{1'b0}};
        else if (!waited) count_next = count_reg + 1'b1;
      end

      // A closed eye restarts the wait in TRACK as well
      if (closed) count_next = {COUNT_W{1'b0}};

      // So does a large error. Clearing only lock would let a lost THP loop,
      // whose MSE hovers at the threshold, take lock back at once.
      if (!mse_small) count_next = {COUNT_W{1'b0}};
    end
  end

  wire lock_next = run && !acq_retry && waited && in_window && steady && mse_small;

  // Loop has taken a decision, or could have, since it last started. The
  // first precursor hold follows this. Lock counts only open eyes, so it can
  // never come before it.
  wire settle_done_next = run && !acq_retry && (settle_done_reg || take || open_full);

  always @(posedge clk) begin
    if (reset) begin
      phase_reg       <= {ACC_W{1'b0}};
      integral_reg    <= {ACC_W{1'b0}};
      integrator_reg  <= {INT_W{1'b0}};
      ovf_reg         <= 1'b0;
      average_reg     <= {AVG_W{1'b0}};
      count_reg       <= {COUNT_W{1'b0}};
      lock_reg        <= 1'b0;
      lost_reg        <= 1'b0;
      settle_done_reg <= 1'b0;
    end else begin
      phase_reg       <= phase_next;
      integral_reg    <= integral_next;
      integrator_reg  <= integrator_next;
      ovf_reg         <= ovf_next;
      average_reg     <= average_next;
      count_reg       <= count_next;
      lock_reg        <= lock_next;
      lost_reg        <= lock_reg && run && !acq_retry && !lock_next;
      settle_done_reg <= settle_done_next;
    end
  end

  assign phase_code = phase_reg[ACC_W-1:FRAC_W];
  assign timing_lock = lock_reg;
  assign lock_lost = lost_reg;
  assign timing_settled = settle_done_reg;
  assign ovf_timing = ovf_reg;

endmodule
