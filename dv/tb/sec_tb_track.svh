// Timing recovery and tracking tests, included in sec_tb

localparam int PHASE_CODES = 1 << `SEC_PHASE_W;
localparam int LOCK_POLL = 128;
localparam int TRACK_SETTLE = 2048;

// Far-end sampling position in codes, slips included
function automatic int far_position();
  return far_slip * PHASE_CODES + int'(far_phase);
endfunction

// Sampling position over the beats since the last phase_watch_start
bit phase_watch_on = 1'b0;
int phase_low, phase_high, phase_beats;
longint phase_sum;

always @(posedge clk) begin
  if (phase_watch_on && beat_next) begin
    int position;
    position = far_position();
    if (position < phase_low) phase_low = position;
    if (position > phase_high) phase_high = position;
    phase_sum += position;
    phase_beats++;
  end
end

task automatic phase_watch_start();
  phase_low = far_position();
  phase_high = phase_low;
  phase_sum = 0;
  phase_beats = 0;
  phase_watch_on = 1'b1;
endtask

function automatic real phase_mean();
  return phase_beats == 0 ? real'(far_position()) : real'(phase_sum) / real'(phase_beats);
endfunction

// A loop that runs away moves the sampling position by symbols. We end the
// run before the cable model is asked for a sample past the newest far-end level.
localparam int GUARD_LATE = 64;
localparam int GUARD_EARLY = -3 * PHASE_CODES;

task automatic phase_guard(string name);
  fork
    forever begin
      @(posedge clk);
      if (far_position() > GUARD_LATE || far_position() < GUARD_EARLY) begin
        fail($sformatf("sampling position %0d codes in %s, the loop ran away", far_position(),
                       state_name(train_state)));
        test_end(name);
      end
    end
  join_none
endtask

task automatic phase_report(string what);
  $display("%s: sampling position %0.2f codes on average, %0d to %0d over %0d beats", what,
           phase_mean(), phase_low, phase_high, phase_beats);
endtask

// STATUS.LOCK and IRQ_STATUS.LOCK_LOST as read over MM
task automatic lock_read(output bit locked, output bit lost);
  logic [31:0] status, irq_status;
  mm_read(`SEC_REG_STATUS, status);
  mm_read(`SEC_REG_IRQ_STATUS, irq_status);
  locked = status[`SEC_STAT_LOCK];
  lost = irq_status[`SEC_IRQ_LOCK_LOST];
endtask

task automatic lock_lost_clear();
  mm_write(`SEC_REG_IRQ_STATUS, 32'd1 << `SEC_IRQ_LOCK_LOST);
endtask

// Polls lock for the given beats. Lock must be read within lock_limit beats
// and never drop after that. Returns the beats to the first locked read, or -1.
task automatic lock_hold(int beats, int lock_limit, string what, output int lock_beats);
  longint unsigned start = u_sample_source.beats;
  bit locked, lost, reported = 1'b0;
  lock_beats = -1;
  while (u_sample_source.beats < start + beats) begin
    int elapsed;
    wait_beats(LOCK_POLL);
    lock_read(locked, lost);
    elapsed = int'(u_sample_source.beats - start);
    if (locked && lock_beats < 0) lock_beats = elapsed;
    if (reported) continue;
    if (lost) begin
      fail($sformatf("%s: IRQ_STATUS.LOCK_LOST set %0d beats in", what, elapsed));
      reported = 1'b1;
    end else if (!locked && (lock_beats >= 0 || elapsed > lock_limit)) begin
      fail($sformatf("%s: STATUS.LOCK low %0d beats in%s", what, elapsed,
                     lock_beats >= 0 ? $sformatf(", after lock at %0d", lock_beats) : ""));
      reported = 1'b1;
    end
  end
  $display("%s: lock read %0d beats in", what, lock_beats);
endtask

// Lock regained after a disturbance, within limit beats; returns the beats taken.
// With held_beats nonzero, a lock never read low by then counts as held.
task automatic lock_wait(int limit, string what, output int lock_beats, input int held_beats = 0);
  longint unsigned start = u_sample_source.beats;
  bit locked, lost, dropped = 1'b0;
  lock_beats = -1;
  while (u_sample_source.beats < start + limit) begin
    wait_beats(LOCK_POLL / 4);
    lock_read(locked, lost);
    if (!locked) dropped = 1'b1;
    if (locked && dropped) begin
      lock_beats = int'(u_sample_source.beats - start);
      break;
    end
    if (!dropped && held_beats != 0 && u_sample_source.beats >= start + held_beats) break;
  end
  if (!dropped) begin
    lock_beats = 0;
    $display("%s: lock held", what);
  end else if (lock_beats < 0) fail($sformatf("%s: no lock within %0d beats", what, limit));
  else $display("%s: lock regained %0d beats after the step", what, lock_beats);
endtask

// Symbol errors in windows over the last beats, to show where they gather
task automatic error_profile(int beats, int window);
  string text = "";
  int last = u_decision_sink.beat_data.size();
  for (int first = last - beats; first < last; first += window) begin
    int count = 0;
    for (int b = first; b < first + window && b < last; b++) begin
      int n = b - FFE_PRE;
      if (n < FAR_DELAY || n - FAR_DELAY >= far_sent.size()) continue;
      for (int p = 0; p < PAIRS; p++) begin
        int index = int'(u_decision_sink.beat_data[b][`SEC_DEC_W*p+`SEC_SOFT_W+:`SEC_SYM_IDX_W]);
        if (2 * index - 15 != int'($signed(far_sent[n-FAR_DELAY][`SEC_LEVEL_W*p+:`SEC_LEVEL_W])))
          count++;
      end
    end
    text = {text, $sformatf(" %0d", count)};
  end
  $display("symbol errors per %0d beats:%s", window, text);
endtask

task automatic decisions_clean(int beats, string what);
  int symbol_errors;
  report_recent_errors(beats, what, symbol_errors);
  if (symbol_errors != 0) fail($sformatf("%s: %0d symbol errors", what, symbol_errors));
endtask

// The slave's loop from a converged set in TRACK. The frequency offset and
// the detector pairs start together, because the phase is held before that.
// With +master the same run is made in master mode, where the loop does not
// run, to tell the loop's share in a failure from that of adaptation.
// The cancellers keep their reset TRACK steps, because at a step of 14 the
// loaded set drifts away within a few thousand beats even at a fixed phase.
task automatic track_from_set(int ppm, int rate = 400, string cable = "mid");
  training_to_track(cable, rate, $test$plusargs("master"));
  set_swap_in();
  u_interp.offset_ppm = ppm;
  phase_watch_start();
endtask

// With fresh set the loop restarts once the offset is on, so the lock read
// is a new acquisition: with no detector pair selected before the swap the
// loop already claims lock, because every eye counts as open and z is 0.
// One cycle in master mode clears I, T, S, C and lock, and loads P with
// MASTER_CODE 0, where the pairs-off loop held it.
task automatic test_track_ppm(string name, int ppm, int track_beats, int rate = 400, bit fresh = 1'b0);
  int lock_beats;
  test_begin({name, ".trace"});
  max_cycles = (rate == 200 ? 4 : 2) * (STARTUP_BEATS + track_beats);
  track_from_set(ppm, rate);
  if (fresh) begin
    logic [31:0] value = ctrl_written;
    value[`SEC_CTRL_MASTER] = 1'b1;
    ctrl_write(value);
    value[`SEC_CTRL_MASTER] = 1'b0;
    ctrl_write(value);
  end
  phase_guard(name);
  lock_hold(track_beats, fresh ? `SEC_TIMING_LOCK_WAIT + TRACK_SETTLE : TRACK_SETTLE, $sformatf("%0d ppm", ppm),
            lock_beats);
  error_profile(track_beats, 2048);
  phase_report($sformatf("%0d ppm", ppm));
  if (phase_high - phase_low > 16)
    fail($sformatf("sampling position moved over %0d codes", phase_high - phase_low));
  decisions_clean(track_beats - TRACK_SETTLE, "TRACK after lock");
  adapt_finish("live window after tracking");
  test_end(name);
endtask

// Steps of the sampling phase once locked. The first precursor hold pins the
// equalizer, so the loop must bring the sampling position back to where it was.
localparam int STEP_SPAN = 4096;

task automatic phase_step_check(int codes, string what, int held_beats = 0);
  real settled;
  int lock_beats;
  phase_watch_start();
  wait_beats(STEP_SPAN / 4);
  settled = phase_mean();
  lock_lost_clear();
  u_interp.phase_step(codes);
  phase_watch_start();
  // A step that drops lock needs SEC_TIMING_LOCK_WAIT decisions in a row
  // inside the window once the average has settled. With held_beats the
  // hold below starts once lock has stayed up that long, so a later drop fails.
  lock_wait(2 * STEP_SPAN, what, lock_beats, held_beats);
  phase_report($sformatf("%s, until lock", what));
  lock_lost_clear();
  phase_watch_start();
  lock_hold(STEP_SPAN, 0, what, lock_beats);
  phase_report($sformatf("%s, after lock", what));
  if (phase_mean() > settled + 2.0 || phase_mean() < settled - 2.0)
    fail($sformatf("%s: sampling position %0.2f codes after lock, %0.2f before the step", what,
                   phase_mean(), settled));
  decisions_clean(STEP_SPAN / 2, {what, ", after lock"});
endtask

task automatic test_track_phase_step(string name);
  int steps[4] = '{8, -8, 20, -20};
  int lock_beats;
  test_begin({name, ".trace"});
  max_cycles = 2 * STARTUP_BEATS + 12 * STEP_SPAN * $size(steps);
  track_from_set(0);
  phase_guard(name);
  lock_hold(TRACK_SETTLE, TRACK_SETTLE, "before the steps", lock_beats);
  foreach (steps[i]) phase_step_check(steps[i], $sformatf("step of %0d codes", steps[i]));
  adapt_finish("live window after the steps");
  test_end(name);
endtask

// The slave's own start-up with the detector on every pair, and a step of the
// sampling phase in the first cycle of EQUALIZE, just after the cancellers
// converged. The set is swapped in once in TRACK so the decisions can be
// judged, and its phase is where the loop must end.
task automatic test_track_step_after_cancel(string name, int codes);
  int lock_beats;
  test_begin({name, ".trace"});
  max_cycles = 4 * STARTUP_BEATS;
  training_line("mid", 400);
  training_short(PHASE_BEATS);
  step_write(CLASS_FFE, ROW_TRACK, 24);
  ctrl_write(ctrl_training(400, 1'b0, 1'b1));
  ffe_hold_from_set();
  stream_start();
  training_start();
  phase_guard(name);
  wait_state(`SEC_ST_EQUALIZE, STARTUP_BEATS);
  u_interp.phase_step(codes);
  phase_watch_start();
  wait_state(`SEC_ST_TRACK, PHASE_BEATS + 16);
  phase_report("EQUALIZE after the step");
  swap_request(`SEC_SWAP_RX);
  swap_wait_done();
  // The eye gate lets few EQUALIZE decisions through, so lock may wait for
  // SEC_TIMING_LOCK_WAIT decisions in a row taken in TRACK. The wait counts
  // only once every MSE is below LOCK_MSE, and the MSE average still holds
  // the error of the unequalized EQUALIZE (30 level squared or more) when
  // the set comes in, so the lock window starts when it has fallen.
  mse_settle_wait();
  phase_watch_start();
  lock_hold(2 * STEP_SPAN, STEP_SPAN + TRACK_SETTLE, "TRACK", lock_beats);
  phase_report("TRACK");
  if (phase_mean() > 3.0 || phase_mean() < -3.0)
    fail($sformatf("sampling position %0.2f codes in TRACK, the set was made at 0", phase_mean()));
  decisions_clean(STEP_SPAN - TRACK_SETTLE, "TRACK after lock");
  adapt_finish("live window after tracking");
  test_end(name);
endtask

// Long TRACK run with raised noise and a frequency offset that changes
// partway. The live FFE is read at intervals: its largest tap must stay at
// FFE_PRE and the first precursor at FFE_HOLD.VALUE.
task automatic ffe_peak_check(string what);
  logic [31:0] values[int];
  logic [31:0] hold;
  mm_read(`SEC_REG_FFE_HOLD, hold);
  ffe_read(values);
  for (int p = 0; p < PAIRS; p++) begin
    int peak = 0;
    for (int k = 1; k < FFE_TAPS; k++) begin
      int magnitude = $signed(values[`SEC_FFE_TAPS*p+k]);
      int largest = $signed(values[`SEC_FFE_TAPS*p+peak]);
      if ((magnitude < 0 ? -magnitude : magnitude) > (largest < 0 ? -largest : largest)) peak = k;
    end
    if (peak != FFE_PRE)
      fail($sformatf("%s: FFE peak of pair %0d on tap %0d, expected %0d", what, p, peak, FFE_PRE));
    if (values[`SEC_FFE_TAPS*p+FFE_PRE-1] !== coef_extend(hold))
      fail($sformatf("%s: first precursor of pair %0d reads %h, FFE_HOLD.VALUE %h", what, p,
                     values[`SEC_FFE_TAPS*p+FFE_PRE-1], hold[`SEC_COEF_W-1:0]));
  end
endtask

// The raised noise makes a few symbol errors, held to 1 % on each pair.
task automatic test_track_drift_long(string name, int intervals, int interval_beats);
  int lock_beats;
  int ppm[2] = '{100, -50};
  test_begin({name, ".trace"});
  max_cycles = 2 * (STARTUP_BEATS + intervals * interval_beats);
  track_from_set(ppm[0]);
  phase_guard(name);
  u_adc.noise = 3;
  for (int interval = 0; interval < intervals; interval++) begin
    string what = $sformatf("interval %0d at %0d ppm", interval, u_interp.offset_ppm);
    lock_hold(interval_beats, interval == 0 ? TRACK_SETTLE : 0, what, lock_beats);
    phase_report(what);
    ffe_peak_check(what);
    pair_errors_check(interval_beats, what);
    if (interval == intervals / 2 - 1) u_interp.offset_ppm = ppm[1];
    // LOCK_LOST is sticky, so each interval must report only its own loss
    lock_lost_clear();
  end
  if (phase_high - phase_low > 16)
    fail($sformatf("sampling position moved over %0d codes", phase_high - phase_low));
  adapt_finish("live window after the long run");
  test_end(name);
endtask

// The same start-up with the hold left at its reset value, so the slave's
// first precursor adapts until its loop first locks and is held there. No
// set is swapped in, so nothing tells the slave where the phase was, and the
// loop must lock wherever the equalizers settled. Phase lengths and checks
// keep their reset values, because the cancellers of a short CANCEL leave
// too much echo for the eye to open, and every check must pass on the way.
localparam int RESET_STARTUP_BEATS = 8 + FLUSH + 2 * `SEC_CANCEL_LEN_RESET + 200;

task automatic test_track_step_unaided(string name, int codes);
  int lock_beats;
  test_begin({name, ".trace"});
  max_cycles = 2 * (RESET_STARTUP_BEATS + `SEC_EQUALIZE_LEN_RESET + 4 * STEP_SPAN);
  training_line("mid", 400);
  step_write(CLASS_FFE, ROW_TRACK, 24);
  ctrl_write(ctrl_training(400, 1'b0, 1'b1));
  stream_start();
  training_start();
  phase_guard(name);
  wait_state(`SEC_ST_EQUALIZE, RESET_STARTUP_BEATS);
  u_interp.phase_step(codes);
  phase_watch_start();
  wait_state(`SEC_ST_TRACK, `SEC_EQUALIZE_LEN_RESET + 16);
  phase_report("EQUALIZE after the step");
  phase_watch_start();
  lock_hold(2 * STEP_SPAN, STEP_SPAN + TRACK_SETTLE, "TRACK", lock_beats);
  phase_report("TRACK");
  if (phase_high - phase_low > 16)
    fail($sformatf("sampling position moved over %0d codes in TRACK", phase_high - phase_low));
  decisions_clean(STEP_SPAN - TRACK_SETTLE, "TRACK after lock");
  adapt_finish("live window after tracking");
  test_end(name);
endtask

// A far end faster than the loop can follow, from the loaded set in TRACK.
// STATUS.LOCK must never read 1, and the divergence checks, back at their
// reset values, must end TRACK. The MSE stays near 1/3 level squared on such
// a line, so it is the lock limit that ends it. The offset is negative, so
// the far end drifts early and stays inside the cable model's history.
localparam int FAST_BEATS = `SEC_LOCK_LIMIT_RESET + 8192;

// The loop may hold a lock from before the offset, taken with no detector
// pair selected, so LOCK_LOST is cleared once STATUS.LOCK has fallen.
task automatic test_track_fast(string name, int ppm, int rate);
  longint unsigned start;
  bit locked, lost;
  logic [31:0] status;
  test_begin({name, ".trace"});
  max_cycles = (rate == 200 ? 4 : 2) * (STARTUP_BEATS + FAST_BEATS);
  track_from_set(-ppm, rate);
  phase_watch_start();
  divergence_reset_values();
  start = u_sample_source.beats;
  do begin
    wait_beats(LOCK_POLL);
    lock_read(locked, lost);
  end while (locked && u_sample_source.beats < start + FAST_BEATS);
  lock_lost_clear();
  while (train_state === `SEC_ST_TRACK && u_sample_source.beats < start + FAST_BEATS) begin
    wait_beats(LOCK_POLL);
    lock_read(locked, lost);
    if (locked || lost) begin
      fail($sformatf("%s at %0d ppm, %0d beats in", locked ? "STATUS.LOCK read 1" : "LOCK_LOST set", ppm,
                     u_sample_source.beats - start));
      break;
    end
  end
  phase_report($sformatf("%0d ppm", ppm));
  for (int p = 0; p < PAIRS; p++) begin
    mm_read(`SEC_REG_MSE0 + p, status);
    $display("%0d ppm: MSE_%0d %0.4f", ppm, p, real'(status) / 65536.0);
  end
  $display("%0d ppm: TRACK left %0d beats after the offset began, train_state %s", ppm,
           u_sample_source.beats - start, state_name(train_state));
  if (train_state === `SEC_ST_TRACK) fail($sformatf("still in TRACK after %0d beats", FAST_BEATS));
  wait_cycles(8);
  mm_read(`SEC_REG_IRQ_STATUS, status);
  if (!status[`SEC_IRQ_DIVERGE]) fail($sformatf("TRACK left without DIVERGE (IRQ_STATUS %h)", status));
  if (train_state !== `SEC_ST_IDLE)
    fail($sformatf("train_state %s after divergence with AUTO_RETRAIN clear", state_name(train_state)));
  test_end(name);
endtask

// Decided indices and sent levels of the last beats, one decision beat a
// line, for the float twin that make runs on the trace
task automatic far_levels_write(string path, int beats);
  int fd = $fopen(path, "w");
  int first = u_decision_sink.beat_data.size() - beats;
  if (fd == 0) begin
    fail($sformatf("cannot write %s", path));
    return;
  end
  $fdisplay(fd, "# decided index on pairs 0 to 3, then the level sent on them");
  for (int b = first < FLUSH + FFE_PRE ? FLUSH + FFE_PRE : first; b < u_decision_sink.beat_data.size(); b++) begin
    int n = b - FFE_PRE;
    if (n < FAR_DELAY || n - FAR_DELAY >= far_sent.size()) continue;
    for (int p = 0; p < PAIRS; p++)
      $fwrite(fd, "%0d ", int'(u_decision_sink.beat_data[b][`SEC_DEC_W*p+`SEC_SOFT_W+:`SEC_SYM_IDX_W]));
    for (int p = 0; p < PAIRS; p++)
      $fwrite(fd, "%0d%s", int'($signed(far_sent[n-FAR_DELAY][`SEC_LEVEL_W*p+:`SEC_LEVEL_W])), p == PAIRS - 1 ? "\n" : " ");
  end
  $fclose(fd);
endtask

// The long cable at 400 MBd is the worst line, near 0.22 to 0.26 level
// squared in the THP build's TRACK. The slave runs from the loaded set at
// 100 ppm for twice the reset lock limit with DIV_COUNT and LOCK_LIMIT at
// reset. With thresholds nonzero both LOCK_MSE and MSE_DIV_THRESH are
// written to it, as software does for a long line, and otherwise they stay
// at reset. Its decisions are printed, not judged, because PAM16 makes
// errors at that SNR.
localparam logic [31:0] LONG_LINE_THRESH = 32'h0000_4c00;

task automatic test_track_long(string name, int rate, logic [31:0] thresholds = 0);
  longint unsigned start;
  int lock_beats = -1, drops = 0, errors_seen;
  bit locked, lost, locked_before = 1'b0;
  logic [31:0] irq_status, value;
  test_begin({name, ".trace"});
  max_cycles = (rate == 200 ? 4 : 2) * (STARTUP_BEATS + MSE_SETTLE + 2 * `SEC_LOCK_LIMIT_RESET + STEP_SPAN);
  if (thresholds != 0) mm_write(`SEC_REG_LOCK_MSE, thresholds);
  track_from_set(100, rate, "long");
  divergence_reset_values();
  if (thresholds != 0) mm_write(`SEC_REG_MSE_DIV, thresholds);
  phase_guard(name);
  start = u_sample_source.beats;
  while (train_state === `SEC_ST_TRACK && u_sample_source.beats < start + 2 * `SEC_LOCK_LIMIT_RESET) begin
    wait_beats(LOCK_POLL);
    lock_read(locked, lost);
    if (locked && lock_beats < 0) lock_beats = int'(u_sample_source.beats - start);
    if (locked_before && !locked) drops++;
    locked_before = locked;
  end
  $display("long cable at %0d MBd: lock read %0d beats in, %0d drops", rate, lock_beats, drops);
  phase_report("long cable");
  for (int p = 0; p < PAIRS; p++) begin
    mm_read(`SEC_REG_MSE0 + p, irq_status);
    mm_read(`SEC_REG_SNR0 + p, value);
    $display("long cable at %0d MBd: MSE_%0d %0.4f, SNR_%0d %0.2f dB", rate, p, real'(irq_status) / 65536.0, p,
             real'(value) / 256.0);
  end
  report_recent_errors(8192, $sformatf("long cable at %0d MBd, last 8192 beats", rate), errors_seen);
  if (thresholds != 0) far_levels_write({name, ".far"}, 2 * `SEC_LOCK_LIMIT_RESET);
  if (u_sample_source.beats < start + 2 * `SEC_LOCK_LIMIT_RESET)
    fail($sformatf("TRACK left %0d beats in, train_state %s", u_sample_source.beats - start,
                   state_name(train_state)));
  if (lock_beats < 0 || lock_beats > `SEC_TIMING_LOCK_WAIT + STEP_SPAN)
    fail($sformatf("lock read %0d beats in, expected within %0d", lock_beats,
                   `SEC_TIMING_LOCK_WAIT + STEP_SPAN));
  mm_read(`SEC_REG_IRQ_STATUS, irq_status);
  if (irq_status[`SEC_IRQ_DIVERGE]) fail($sformatf("DIVERGE set on the long cable (IRQ_STATUS %h)", irq_status));
  adapt_finish("live window on the long cable");
  test_end(name);
endtask

// The same line at reset thresholds must end TRACK by the MSE count with
// irq. Once the reset values are written, an average that starts below the
// threshold crosses it within 2^(LEAK + 1) decisions on any line above
// 0.148 / (1 - e^-2) = 0.171 level squared, and DIV_COUNT decisions in a row
// follow. The loaded set's MSE never falls below LOCK_MSE here, so the pairs
// are selected at once, and lock must fall and stay low.
localparam int LONG_RESET_BOUND = `SEC_DIV_COUNT_RESET + (2 << `SEC_MSE_CFG_RESET);

task automatic test_track_long_reset(string name);
  longint unsigned start;
  bit locked, lost, reported = 1'b0, errors_shown = 1'b0;
  int errors_seen;
  logic [31:0] status;
  test_begin({name, ".trace"});
  max_cycles = 2 * (STARTUP_BEATS + LONG_RESET_BOUND + STEP_SPAN);
  training_to_track("long", 400, 1'b0);
  if (THP != 0) begin
    swap_wait_done();
    thp_receive_set_load(line_cable, line_rate);
  end
  swap_request(`SEC_SWAP_RX);
  if (THP != 0) thp_partner_set_load(line_cable, line_rate);
  swap_wait_done();
  u_interp.offset_ppm = 100;
  phase_watch_start();
  phase_guard(name);
  timing_pairs(4'hf);
  wait_cycles(8);
  irq_clear_all();
  mm_write(`SEC_REG_IRQ_ENABLE, 32'd1 << `SEC_IRQ_DIVERGE);
  divergence_reset_values();
  start = u_sample_source.beats;

  while (train_state === `SEC_ST_TRACK && u_sample_source.beats < start + LONG_RESET_BOUND) begin
    wait_beats(LOCK_POLL / 4);
    lock_read(locked, lost);
    if (locked && train_state === `SEC_ST_TRACK && !reported) begin
      fail($sformatf("STATUS.LOCK read 1 %0d beats after the reset thresholds", u_sample_source.beats - start));
      reported = 1'b1;
    end
    if (!errors_shown && u_sample_source.beats >= start + 2048) begin
      report_recent_errors(2048, "TRACK at reset thresholds, first 2048 beats", errors_seen);
      errors_shown = 1'b1;
    end
  end
  $display("TRACK left %0d beats after the reset thresholds (bound %0d), train_state %s", u_sample_source.beats - start,
           LONG_RESET_BOUND, state_name(train_state));
  if (train_state === `SEC_ST_TRACK) fail($sformatf("still in TRACK %0d beats after the reset thresholds",
                                                    LONG_RESET_BOUND));
  for (int p = 0; p < PAIRS; p++) begin
    mm_read(`SEC_REG_MSE0 + p, status);
    $display("leaving TRACK: MSE_%0d %0.4f", p, real'(status) / 65536.0);
  end
  wait_cycles(8);
  if (irq !== 1'b1) fail("irq low after the divergence with DIVERGE enabled");
  mm_read(`SEC_REG_IRQ_STATUS, status);
  if (!status[`SEC_IRQ_DIVERGE]) fail($sformatf("TRACK left without DIVERGE (IRQ_STATUS %h)", status));
  if (train_state !== `SEC_ST_IDLE)
    fail($sformatf("train_state %s after divergence with AUTO_RETRAIN clear", state_name(train_state)));
  phase_report("long cable at reset thresholds");
  test_end(name);
endtask

// A line that PAM16 decisions can hold keeps TRACK at reset values. From the
// loaded set at 100 ppm the slave must lock within the settling time, keep
// lock at every read and never diverge for twice the reset lock limit.
localparam int HOLD_BEATS = 2 * `SEC_LOCK_LIMIT_RESET;
localparam int MSE_POLL = 4096;

task automatic mse_range_update(inout real low, inout real high);
  logic [31:0] mse;
  for (int p = 0; p < PAIRS; p++) begin
    mm_read(`SEC_REG_MSE0 + p, mse);
    if (real'(mse) / 65536.0 < low) low = real'(mse) / 65536.0;
    if (real'(mse) / 65536.0 > high) high = real'(mse) / 65536.0;
  end
endtask

task automatic test_track_hold(string name, string cable, int rate);
  int lock_beats;
  real mse_low = 1.0e9, mse_high = 0.0;
  logic [31:0] irq_status;
  string what = $sformatf("%s cable at %0d MBd", cable, rate);
  test_begin({name, ".trace"});
  max_cycles = (rate == 200 ? 4 : 2) * (STARTUP_BEATS + MSE_SETTLE + HOLD_BEATS + STEP_SPAN);
  track_from_set(100, rate, cable);
  divergence_reset_values();
  phase_guard(name);

  // The first stretch may settle, every later read must show lock
  for (int chunk = 0; chunk < HOLD_BEATS / MSE_POLL; chunk++) begin
    lock_hold(MSE_POLL, chunk == 0 ? TRACK_SETTLE : 0, $sformatf("%s, beats %0d to %0d", what, chunk * MSE_POLL,
              (chunk + 1) * MSE_POLL), lock_beats);
    if (chunk > 0) mse_range_update(mse_low, mse_high);
    if (train_state !== `SEC_ST_TRACK) begin
      fail($sformatf("%s: TRACK left %0d beats in, train_state %s", what, (chunk + 1) * MSE_POLL,
                     state_name(train_state)));
      break;
    end
  end
  $display("%s: MSE %0.4f to %0.4f level squared after the first %0d beats (LOCK_MSE %0.4f, MSE_DIV_THRESH %0.4f)",
           what, mse_low, mse_high, MSE_POLL, real'(lock_mse_reset()) / 65536.0,
           real'(mse_div_reset()) / 65536.0);
  phase_report(what);

  mm_read(`SEC_REG_IRQ_STATUS, irq_status);
  if (irq_status[`SEC_IRQ_DIVERGE]) fail($sformatf("%s: DIVERGE set (IRQ_STATUS %h)", what, irq_status));
  if (irq_status[`SEC_IRQ_LOCK_LOST]) fail($sformatf("%s: LOCK_LOST set (IRQ_STATUS %h)", what, irq_status));
  pair_errors_check(8192, what);
  adapt_finish($sformatf("live window on the %s cable", cable));
  test_end(name);
endtask

// Divergence checks back at the build's reset values
task automatic divergence_reset_values();
  mm_write(`SEC_REG_MSE_DIV, mse_div_reset());
  mm_write(`SEC_REG_DIV_COUNT, `SEC_DIV_COUNT_RESET);
  mm_write(`SEC_REG_LOCK_LIMIT, `SEC_LOCK_LIMIT_RESET);
endtask

// A slave that loses its line in TRACK. From the loaded set the loop locks,
// then the line moves away, by a step of the far end's phase or an offset
// faster than any loop follows. STATUS.LOCK must fall with LOCK_LOST within
// LOSS_WAIT beats and not return, and TRACK must end with DIVERGE, by the
// lock count or the MSE count at their reset values. AUTO_RETRAIN is set,
// so the slave trains again through every phase and back to TRACK, with the
// far end back on our frequency as a partner that retrains with us would be.
// The MSE count may end TRACK before the lock count, hence the bound of
// LOCK_LIMIT from the loss.
localparam int LOSS_WAIT = 4096;

task automatic test_track_lock_loss(string name, int step_codes, int ppm);
  longint unsigned loss_beat, end_beat;
  int first_visit, lock_beats;
  bit locked, lost, relocked = 1'b0;
  logic [31:0] irq_status;
  logic [`SEC_STATE_W-1:0] order[$];
  test_begin({name, ".trace"});
  max_cycles = 2 * (3 * STARTUP_BEATS + TRACK_SETTLE + `SEC_LOCK_LIMIT_RESET + LOSS_WAIT);
  track_from_set(0);
  lock_hold(TRACK_SETTLE, TRACK_SETTLE, "before the loss", lock_beats);
  divergence_reset_values();
  retrain_ctrl(1'b1);
  irq_clear_all();
  first_visit = state_visits.size() - 1;

  loss_beat = u_sample_source.beats;
  if (step_codes != 0) u_interp.phase_step(step_codes);
  u_interp.offset_ppm = ppm;
  do begin
    wait_beats(LOCK_POLL / 4);
    lock_read(locked, lost);
  end while (locked && u_sample_source.beats < loss_beat + LOSS_WAIT);
  $display("STATUS.LOCK read %b %0d beats after the loss, LOCK_LOST %b", locked, u_sample_source.beats - loss_beat,
           lost);
  if (locked) fail($sformatf("STATUS.LOCK still 1 %0d beats after the loss", LOSS_WAIT));
  else if (!lost) fail("STATUS.LOCK fell without IRQ_STATUS.LOCK_LOST");

  while (train_state === `SEC_ST_TRACK &&
         u_sample_source.beats < loss_beat + `SEC_LOCK_LIMIT_RESET + LOSS_WAIT) begin
    wait_beats(LOCK_POLL);
    lock_read(locked, lost);
    if (locked && train_state === `SEC_ST_TRACK && !relocked) begin
      fail($sformatf("STATUS.LOCK read 1 again %0d beats after the loss", u_sample_source.beats - loss_beat));
      relocked = 1'b1;
    end
  end
  end_beat = u_sample_source.beats;
  u_interp.offset_ppm = 0;
  phase_report("after the loss");
  $display("TRACK left %0d beats after the loss, train_state %s", end_beat - loss_beat, state_name(train_state));
  if (train_state === `SEC_ST_TRACK)
    fail($sformatf("still in TRACK %0d beats after the loss", end_beat - loss_beat));
  mm_read(`SEC_REG_IRQ_STATUS, irq_status);
  if (!irq_status[`SEC_IRQ_DIVERGE]) fail($sformatf("TRACK left without DIVERGE (IRQ_STATUS %h)", irq_status));
  if (irq_status[`SEC_IRQ_TRAIN_FAIL]) fail($sformatf("TRAIN_FAIL set (IRQ_STATUS %h)", irq_status));
  if (retrain_cycles.size() != 1)
    fail($sformatf("retrain_req high in %0d cycles, expected 1", retrain_cycles.size()));

  // The partner restarts with us and precodes again only with our new set
  if (THP != 0) begin
    u_far.precode = 1'b0;
    wait_state(`SEC_ST_EXCHANGE, STARTUP_BEATS);
    exchange_as_software(line_cable, line_rate);
  end
  wait_state(`SEC_ST_TRACK, STARTUP_BEATS);
  $display("retrained to TRACK %0d beats after the loss", u_sample_source.beats - loss_beat);
  order = '{`SEC_ST_TRACK, `SEC_ST_INIT, `SEC_ST_QUIET, `SEC_ST_CANCEL, `SEC_ST_EQUALIZE, `SEC_ST_TRACK};
  if (THP != 0) order.insert(5, `SEC_ST_EXCHANGE);
  wait_beats(FLUSH);
  states_expect(order, first_visit, "loss of lock");
  mm_read(`SEC_REG_IRQ_STATUS, irq_status);
  if (!irq_status[`SEC_IRQ_TRAIN_DONE]) fail($sformatf("TRAIN_DONE not set after the retrain (IRQ_STATUS %h)",
                                                        irq_status));
  stream_stop();
  check_counts();
  test_end(name);
endtask

// Slave at 400 MBd with the DFE step of EQUALIZE gear 0 at shift 22, where
// the updates are dithered, and an acquisition deadline of 400 beats, so
// the retries drop DFE updates. The live DFE window is read while it adapts
// and after FREEZE, and the model replays every read and decision.
localparam int RETRY_LIMIT = 400;
localparam int RETRY_DFE_SHIFT = 22;
localparam int RETRY_READ_BEATS = 48;

task automatic test_retry_dfe_dither(string name);
  logic [31:0] word, status;
  longint unsigned first_retry = 0;
  int retries = 0;
  test_begin({name, ".trace"});
  max_cycles = 60000;
  training_line("mid", 400);
  training_short(PHASE_BEATS);
  word = step_reset[2 * (3 * CLASS_DFE + ROW_EQUALIZE)];
  word[4:0] = 5'(RETRY_DFE_SHIFT);
  mm_write(`SEC_REG_STEP0 + 2 * (3 * CLASS_DFE + ROW_EQUALIZE), word);
  mm_write(`SEC_REG_ACQ_TRY, RETRY_LIMIT);
  ctrl_write(ctrl_training(400, 1'b0, 1'b1));
  stream_start();
  training_start();
  wait_state(`SEC_ST_EQUALIZE, STARTUP_BEATS);

  // DFE window reads through EQUALIZE
  while (train_state === `SEC_ST_EQUALIZE) begin
    wait_beats(RETRY_READ_BEATS);
    for (int p = 0; p < PAIRS; p++) u_mm.read_burst(`SEC_LIVE_BASE + `SEC_OFS_DFE + `SEC_DFE_TAPS * p, DFE_TAPS);
    mm_read(`SEC_REG_ACQ_TRY, status);
    retries = status[`SEC_ACQ_RETRIES_LSB+:`SEC_ACQ_RETRIES_W];
    if (retries != 0 && first_retry == 0) first_retry = cycle;
  end
  $display("EQUALIZE left in cycle %0d with ACQ_TRY.RETRIES %0d, first read nonzero in cycle %0d", cycle,
           retries, first_retry);
  if (retries == 0) fail("no acquisition retry taken in EQUALIZE");

  freeze_set(1'b1);
  wait_cycles(8);
  for (int p = 0; p < PAIRS; p++) u_mm.read_burst(`SEC_LIVE_BASE + `SEC_OFS_DFE + `SEC_DFE_TAPS * p, DFE_TAPS);
  test_end(name);
endtask

task automatic run_track_test(string name, output bit found);
  found = 1'b1;
  case (1'b1)
    name == "top_track_ppm": begin
      int ppm = 100, beats = 16384;
      void'($value$plusargs("ppm=%d", ppm));
      void'($value$plusargs("track_beats=%d", beats));
      test_track_ppm(name, ppm, beats);
    end
    name == "top_track_phase_step": test_track_phase_step(name);
    name == "top_track_step_after_cancel": test_track_step_after_cancel(name, 12);
    name == "top_track_step_unaided": test_track_step_unaided(name, 12);
    name == "top_track_ppm_200": test_track_ppm(name, 100, 16384, 200, 1'b1);
    name == "top_track_ppm_lock": test_track_ppm(name, 100, 16384, 400, 1'b1);
    name == "top_track_fast_2500_400": test_track_fast(name, 2500, 400);
    name == "top_track_fast_2500_200": test_track_fast(name, 2500, 200);
    name == "top_track_fast_5000_400": test_track_fast(name, 5000, 400);
    name == "top_track_fast_5000_200": test_track_fast(name, 5000, 200);
    name == "top_track_drift_long": test_track_drift_long(name, 8, 8192);
    name == "top_track_long_400": test_track_long(name, 400);
    name == "top_track_long_200": test_track_long(name, 200);
    name == "top_track_hold_long_200": test_track_hold(name, "long", 200);
    name == "top_track_hold_short_400": test_track_hold(name, "short", 400);
    name == "top_track_hold_mid_400": test_track_hold(name, "mid", 400);
    name == "top_retry_dfe_dither": test_retry_dfe_dither(name);
    name == "top_track_lock_loss": begin
      int step_codes = 0, ppm = -2500;
      void'($value$plusargs("step=%d", step_codes));
      void'($value$plusargs("ppm=%d", ppm));
      test_track_lock_loss(name, step_codes, ppm);
    end
    default: found = 1'b0;
  endcase
endtask
