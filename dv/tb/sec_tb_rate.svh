// Rate-change tests, included in sec_tb

// Line, alignment and cadence for a new rate. With gap_cycles the stream
// stops that long before CTRL.RATE is written and starts again at the new
// rate after the line is set up. Without it the rate is written while the
// stream runs and the cadence follows once the write is answered. The far
// end changes rate with us, as a partner taken along by its PCS would.
task automatic rate_switch(int rate, int gap_cycles);
  logic [31:0] value = ctrl_written;
  value[`SEC_CTRL_RATE] = (rate == 200);
  if (gap_cycles > 0) begin
    @(posedge clk);
    stream_on <= 1'b0;
    wait_cycles(gap_cycles);
  end
  ctrl_write(value);
  set_rate(rate);
  line_rate = rate;
  line_load(line_cable, rate);
  u_cable.truncate(ECHO_TAPS, NEXT_TAPS);
  for (int p = 0; p < PAIRS; p++)
    mm_write(`SEC_REG_DELAY0 + p, (echo_round_trip(rate) - `SEC_ALIGN_OFFSET) << 8);
  if (gap_cycles > 0) stream_start();
endtask

// Short phases: a rate change during a swap is refused whole and training
// runs on. After the swap the change is taken and training restarts at once,
// to 200 MBd and back to 400 MBd, with the MSE checked after each retrain.
// top_rate_change_short stops the stream around each rate write, and
// top_rate_change_short_abrupt writes CTRL.RATE into the running stream.
task automatic test_rate_change_short(string name, int gap_cycles);
  int first_visit;
  logic [31:0] status, refused;
  logic [`SEC_STATE_W-1:0] order[$];
  test_begin({name, ".trace"});
  max_cycles = 200000;
  short_steps_write();
  training_to_track("mid", 400, 1'b1);
  set_swap_in();
  wait_beats(1000);
  retrain_ctrl(1'b1);
  irq_clear_all();
  mm_write(`SEC_REG_IRQ_ENABLE, 32'd1 << `SEC_IRQ_SWAP_DONE);
  first_visit = state_visits.size() - 1;

  coef_set_load(1'b1);
  swap_request(`SEC_SWAP_RX);
  refused = ctrl_written;
  refused[`SEC_CTRL_RATE] = 1'b1;
  mm_write(`SEC_REG_CTRL, refused, `SEC_RESP_SLVERR);
  mm_check(`SEC_REG_CTRL, ctrl_written);
  mm_read(`SEC_REG_STATUS, status);
  if (!status[`SEC_STAT_SWAP_PENDING]) fail("swap not pending when the rate change was judged");
  swap_wait_done();
  wait_beats(200);
  if (train_state !== `SEC_ST_TRACK) fail($sformatf("refused rate change left TRACK (%s)", state_name(train_state)));
  if (retrain_cycles.size() != 0) fail("retrain_req after a refused rate change");

  // 200 MBd with nothing running: the restart follows at once
  rate_switch(200, gap_cycles);
  state_wait_exact(`SEC_ST_INIT, 16, "rate change to 200 MBd in TRACK");
  if (retrain_cycles.size() != 1) fail($sformatf("retrain_req in %0d cycles, expected 1", retrain_cycles.size()));
  wait_state(`SEC_ST_TRACK, 2 * STARTUP_BEATS);
  wait_beats(1000);
  retrain_mse_check("after the retrain at 200 MBd", RETRAIN_MSE_SHORT_200);

  // Back to 400 MBd
  rate_switch(400, gap_cycles);
  state_wait_exact(`SEC_ST_INIT, 16, "rate change to 400 MBd in TRACK");
  if (retrain_cycles.size() != 2) fail($sformatf("retrain_req in %0d cycles, expected 2", retrain_cycles.size()));
  wait_state(`SEC_ST_TRACK, 2 * STARTUP_BEATS);
  wait_beats(1000);
  retrain_mse_check("after the retrain at 400 MBd", RETRAIN_MSE_SHORT_400);
  order = '{`SEC_ST_TRACK, `SEC_ST_INIT, `SEC_ST_CANCEL, `SEC_ST_QUIET, `SEC_ST_EQUALIZE, `SEC_ST_TRACK,
            `SEC_ST_INIT, `SEC_ST_CANCEL, `SEC_ST_QUIET, `SEC_ST_EQUALIZE, `SEC_ST_TRACK};
  states_expect(order, first_visit, "rate changes");
  test_end(name);
endtask

// Rate changes at reset turn lengths
localparam int RATE_RETRAIN_BOUND = 400000;
localparam int RATE_ERROR_BEATS = 2048;
localparam int RATE_LOCK_POLL = 128;
localparam int RATE_START_BEATS = 8 + FLUSH + 2 * `SEC_CANCEL_LEN_RESET + `SEC_EQUALIZE_LEN_RESET +
    (THP != 0 ? `SEC_EXCHANGE_LEN_RESET : 0);

function automatic int cycles_per_beat(int rate);
  return rate == 200 ? 2 : 1;
endfunction

// Slave phases in order from the INIT at first, each at its reset length
task automatic rate_phases_check(int first, string what);
  logic [`SEC_STATE_W-1:0] order[$];
  int length;
  order = '{`SEC_ST_INIT, `SEC_ST_QUIET, `SEC_ST_CANCEL, `SEC_ST_EQUALIZE, `SEC_ST_TRACK};
  if (THP != 0) order.insert(4, `SEC_ST_EXCHANGE);
  if (state_visits.size() - first != order.size()) begin
    fail($sformatf("%s: %0d states visited, expected %0d", what, state_visits.size() - first, order.size()));
    return;
  end
  foreach (order[i]) begin
    state_visit_t visit = state_visits[first+i];
    $display("%s: %s from cycle %0d, %0d beats", what, state_name(visit.state), visit.cycle, visit.beats);
    if (visit.state !== order[i]) begin
      fail($sformatf("%s: state %0d is %s, expected %s", what, i, state_name(visit.state), state_name(order[i])));
      continue;
    end
    case (order[i])
      `SEC_ST_INIT:     length = 8 + FLUSH;
      `SEC_ST_EQUALIZE: length = `SEC_EQUALIZE_LEN_RESET;
      `SEC_ST_EXCHANGE: length = `SEC_EXCHANGE_LEN_RESET;
      `SEC_ST_TRACK:    length = -1;
      default:          length = `SEC_CANCEL_LEN_RESET;
    endcase
    if (length >= 0 && visit.beats != length)
      fail($sformatf("%s: %s lasted %0d beats, expected %0d", what, state_name(order[i]), visit.beats, length));
  end
endtask

// From EQUALIZE to TRACK. In the THP build the testbench carries the sets
// across EXCHANGE as software and waits out the armed swap of TRACK entry,
// which would refuse a rate change.
task automatic rate_track_wait(longint unsigned start_beat, string what);
  longint unsigned limit = start_beat + RATE_RETRAIN_BOUND;
  if (THP != 0) begin
    wait_state(`SEC_ST_EXCHANGE, int'(limit - u_sample_source.beats));
    if (train_state !== `SEC_ST_EXCHANGE) return;
    exchange_as_software(line_cable, line_rate);
  end else begin
    wait_state(`SEC_ST_TRACK, int'(limit - u_sample_source.beats));
  end
  if (train_state !== `SEC_ST_TRACK) return;
  $display("%s: TRACK %0d beats after the start", what, u_sample_source.beats - start_beat);
  if (u_sample_source.beats - start_beat > RATE_RETRAIN_BOUND)
    fail($sformatf("%s: TRACK %0d beats after the start, above %0d", what, u_sample_source.beats - start_beat,
                   RATE_RETRAIN_BOUND));
  if (THP != 0) swap_wait_done();
endtask

// STATUS.LOCK polled from TRACK entry, failing past the retrain bound. A
// closed PAM2 eye in EQUALIZE may drop a lock, so LOCK_LOST counts from
// TRACK entry only.
task automatic rate_lock_wait(longint unsigned start_beat, string what);
  longint unsigned track_beat = u_sample_source.beats;
  bit locked, lost;
  lock_lost_clear();
  forever begin
    lock_read(locked, lost);
    if (locked) break;
    if (u_sample_source.beats - start_beat > RATE_RETRAIN_BOUND) begin
      fail($sformatf("%s: no lock within %0d beats of the start", what, RATE_RETRAIN_BOUND));
      return;
    end
    wait_beats(RATE_LOCK_POLL);
  end
  $display("%s: locked %0d beats into TRACK, %0d beats after the start", what, u_sample_source.beats - track_beat,
           u_sample_source.beats - start_beat);
  if (u_sample_source.beats - start_beat > RATE_RETRAIN_BOUND)
    fail($sformatf("%s: lock %0d beats after the start, above %0d", what, u_sample_source.beats - start_beat,
                   RATE_RETRAIN_BOUND));
endtask

// Lock kept and at most 1 % symbol errors per pair over the last beats
task automatic rate_track_check(string what);
  logic [31:0] mse;
  bit locked, lost;
  wait_beats(RATE_ERROR_BEATS);
  pair_errors_check(RATE_ERROR_BEATS, what);
  lock_read(locked, lost);
  if (!locked || lost) fail($sformatf("%s: STATUS.LOCK %b, LOCK_LOST %b after %0d beats", what, locked, lost,
                                      RATE_ERROR_BEATS));
  for (int p = 0; p < PAIRS; p++) begin
    mm_read(`SEC_REG_MSE0 + p, mse);
    $display("%s: MSE_%0d %0.4f", what, p, real'(mse) / 65536.0);
  end
  $display("%s: sampling position %0d codes", what, far_position());
endtask

// A slave on the mid cable starts up from reset at first_rate with only the
// alignment written, locks in TRACK, and then has CTRL.RATE changed with the
// stream stopped around the write. The retrain runs at reset values and must
// reach TRACK at the new rate, locked, within 400,000 symbols of the change.
task automatic test_rate_change_reset(string name, int first_rate, int second_rate);
  longint unsigned start_beat;
  logic [31:0] irq_status;
  int first_visit;
  test_begin({name, ".trace"});
  max_cycles = cycles_per_beat(first_rate) * (RATE_START_BEATS + `SEC_LOCK_LIMIT_RESET + 4 * RATE_ERROR_BEATS) +
      cycles_per_beat(second_rate) * (RATE_RETRAIN_BOUND + 4 * RATE_ERROR_BEATS) + 50000;
  training_line("mid", first_rate);
  apply_reset(16, 1'b0);
  u_decision_sink.clear();
  u_txdac_sink.clear();
  @(posedge clk);
  #0.1;
  if (train_state !== `SEC_ST_INIT)
    fail($sformatf("train_state %s after reset, expected INIT", state_name(train_state)));

  // Alignment, written while INIT runs
  for (int p = 0; p < PAIRS; p++)
    mm_write(`SEC_REG_DELAY0 + p, (echo_round_trip(first_rate) - `SEC_ALIGN_OFFSET) << 8);
  ctrl_written = `SEC_CTRL_RESET;
  ctrl_written[`SEC_CTRL_RATE] = (first_rate == 200);
  if (first_rate == 200) ctrl_write(ctrl_written);
  stream_start();
  phase_guard(name);
  first_visit = 1;
  start_beat = u_sample_source.beats;
  rate_track_wait(start_beat, $sformatf("start-up at %0d MBd", first_rate));
  rate_lock_wait(start_beat, $sformatf("start-up at %0d MBd", first_rate));
  rate_track_check($sformatf("TRACK at %0d MBd", first_rate));
  rate_phases_check(first_visit, $sformatf("start-up at %0d MBd", first_rate));

  // The change, with the partner precoding nothing until it has our new set
  irq_clear_all();
  first_visit = state_visits.size();
  rate_switch(second_rate, 64);
  if (THP != 0) u_far.precode = 1'b0;
  start_beat = u_sample_source.beats;
  state_wait_exact(`SEC_ST_INIT, 16, $sformatf("rate change to %0d MBd", second_rate));
  rate_track_wait(start_beat, $sformatf("retrain at %0d MBd", second_rate));
  rate_lock_wait(start_beat, $sformatf("retrain at %0d MBd", second_rate));
  rate_track_check($sformatf("TRACK at %0d MBd", second_rate));
  rate_phases_check(first_visit, $sformatf("retrain at %0d MBd", second_rate));

  if (retrain_cycles.size() != 1)
    fail($sformatf("retrain_req high in %0d cycles, expected 1", retrain_cycles.size()));
  mm_read(`SEC_REG_IRQ_STATUS, irq_status);
  if (!irq_status[`SEC_IRQ_TRAIN_DONE]) fail("TRAIN_DONE not set after the retrain");
  if (irq_status[`SEC_IRQ_TRAIN_FAIL] || irq_status[`SEC_IRQ_DIVERGE])
    fail($sformatf("IRQ_STATUS %h shows a failed check or a divergence in the retrain", irq_status));
  check_counts();
  overflow_check("after the retrain");
  test_end(name);
endtask

task automatic run_rate_test(string name, output bit found);
  found = 1'b1;
  if (THP == 0 && name.substr(0, 7) == "top_thp_") begin
    found = 1'b0;
    return;
  end
  case (1'b1)
    name == "top_rate_change_short": test_rate_change_short(name, 64);
    name == "top_rate_change_short_abrupt": test_rate_change_short(name, 0);
    name == "top_rate_change_retrain": test_rate_change_reset(name, 400, 200);
    name == "top_thp_rate_change_retrain": test_rate_change_reset(name, 400, 200);
    default: found = 1'b0;
  endcase
endtask
