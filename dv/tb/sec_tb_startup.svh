// Start-up acceptance tests, included in sec_tb

// Slave start-up from reset at 400 MBd with every start-up register at its
// reset value. Only the alignment depths are written, during INIT. The phases
// keep their reset lengths, as the partner's do on a real link, because the
// reset step table is geared for them. With phases of 8,192 beats EQUALIZE
// ends in gear 2, the eye never opens, the slave holds its phase to TRACK and
// most TRACK decisions are wrong. The trace check compares the whole run.
localparam int STARTUP_RESET_BEATS = 8 + FLUSH + 2 * `SEC_CANCEL_LEN_RESET +
    `SEC_EQUALIZE_LEN_RESET;

task automatic startup_from_reset(string cable, int track_beats);
  logic [`SEC_STATE_W-1:0] order[$];
  logic [31:0] status, irq_status;
  int symbol_errors;
  int length;

  max_cycles = 2 * (STARTUP_RESET_BEATS + track_beats) + 20000;
  training_line(cable, 400);
  apply_reset(16, 1'b0);
  u_decision_sink.clear();
  u_txdac_sink.clear();
  if (train_state !== `SEC_ST_IDLE)
    fail($sformatf("train_state %s in the first cycle after reset", state_name(train_state)));
  @(posedge clk);
  #0.1;
  if (train_state !== `SEC_ST_INIT)
    fail($sformatf("train_state %s after reset, expected INIT", state_name(train_state)));

  // Alignment, written while INIT runs
  for (int p = 0; p < PAIRS; p++)
    mm_write(`SEC_REG_DELAY0 + p, (echo_round_trip(400) - `SEC_ALIGN_OFFSET) << 8);
  ctrl_written = `SEC_CTRL_RESET;
  stream_start();
  phase_guard("top_startup_mid_400");
  wait_state(`SEC_ST_TRACK, STARTUP_RESET_BEATS + 200);

  // A closed PAM2 eye in EQUALIZE may drop a lock, so only TRACK's count
  mm_write(`SEC_REG_IRQ_STATUS, 32'd1 << `SEC_IRQ_LOCK_LOST);
  wait_beats(track_beats);

  // At most 1 % symbol errors over the last half of TRACK, as on a link
  report_recent_errors(track_beats / 2, "TRACK", symbol_errors);
  if (symbol_errors * 100 > track_beats / 2 * PAIRS)
    fail($sformatf("%0d symbol errors in the last %0d TRACK decisions, above 1 %%", symbol_errors,
                   track_beats / 2 * PAIRS));

  // Slave order, each phase its length in beats
  order = '{`SEC_ST_IDLE, `SEC_ST_INIT, `SEC_ST_QUIET, `SEC_ST_CANCEL, `SEC_ST_EQUALIZE,
            `SEC_ST_TRACK};
  if (state_visits.size() != order.size())
    fail($sformatf("%0d states visited, expected %0d", state_visits.size(), order.size()));
  foreach (state_visits[i]) begin
    $display("%s from cycle %0d, %0d beats", state_name(state_visits[i].state),
             state_visits[i].cycle, state_visits[i].beats);
    if (i >= order.size()) continue;
    if (state_visits[i].state !== order[i])
      fail($sformatf("state %0d is %s, expected %s", i, state_name(state_visits[i].state),
                     state_name(order[i])));
    case (order[i])
      `SEC_ST_INIT:     length = 8 + FLUSH;
      `SEC_ST_EQUALIZE: length = `SEC_EQUALIZE_LEN_RESET;
      default:          length = `SEC_CANCEL_LEN_RESET;
    endcase
    if (order[i] != `SEC_ST_IDLE && order[i] != `SEC_ST_TRACK && state_visits[i].beats != length)
      fail($sformatf("%s lasted %0d beats, expected %0d", state_name(order[i]),
                     state_visits[i].beats, length));
  end
  if (retrain_requests != 0) fail($sformatf("retrain_req raised %0d times", retrain_requests));
  $display("sampling position %0d codes at the end of TRACK", far_position());

  // Read back with adaptation frozen
  freeze_set(1'b1);
  stream_stop();
  check_counts();
  window_read(`SEC_LIVE_BASE);
  monitors_read(status);
  if (!status[`SEC_STAT_LOCK]) fail("STATUS.LOCK clear at the end of TRACK");
  mm_read(`SEC_REG_IRQ_STATUS, irq_status);
  if (!irq_status[`SEC_IRQ_TRAIN_DONE]) fail("IRQ_STATUS.TRAIN_DONE not set in TRACK");
  if (irq_status[`SEC_IRQ_TRAIN_FAIL] || irq_status[`SEC_IRQ_DIVERGE] ||
      irq_status[`SEC_IRQ_LOCK_LOST])
    fail($sformatf("IRQ_STATUS %h shows a failed start-up or a lost lock", irq_status));
endtask

task automatic run_startup_test(string name, output bit found);
  found = 1'b1;
  case (1'b1)
    name == "top_startup_mid_400": begin
      test_begin({name, ".trace"});
      startup_from_reset("mid", 4000);
      test_end(name);
    end
    default: found = 1'b0;
  endcase
endtask
