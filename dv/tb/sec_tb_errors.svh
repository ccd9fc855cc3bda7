// Error cases and refused commands, included in sec_tb

function automatic logic [31:0] swap_command(logic [1:0] swap_class);
  logic [31:0] command = 0;
  command[`SEC_CMD_SWAP] = 1'b1;
  command[`SEC_CMD_CLASS_LSB+:2] = swap_class;
  return command;
endfunction

// Decisions checked after each off-cadence fault. The wait before them covers
// the SEC_FLUSH symbols in which alignment is undefined and, with the margin,
// the sample-to-decision latency.
localparam int CADENCE_WINDOW = 1200;
localparam int CADENCE_MARGIN = 64;

// One write through the master without the job queue, so the caller knows
// the cycle it was taken in. Returns the response.
task automatic write_timed(logic [`SEC_MM_ADDR_W-1:0] address, logic [31:0] data,
                           output logic [1:0] response, output longint unsigned taken);
  int id;
  u_mm.issue_write(address, data, 4'hf, id);
  u_mm.wait_done(id);
  response = u_mm.is_lost(id) ? 2'bxx : u_mm.result_resp[id][0];
  taken = u_mm.taken_cycle[id];
endtask

// Beats off the cadence on a trained line. At 200 MBd the stream sends in two
// cycles in a row, and at both rates one symbol beat is left out beside its
// sample beat. CADENCE_ERR and irq follow. Alignment is undefined only until
// the cadence has been regular for SEC_FLUSH symbols, so from then on the
// decisions match the model and are as clean as before the fault.
task automatic cadence_errors_check(string what);
  int symbol_errors;
  report_recent_errors(CADENCE_WINDOW, what, symbol_errors);
  if (symbol_errors * 100 > CADENCE_WINDOW * PAIRS)
    fail($sformatf("%s: more than 1 %% symbol errors", what));
endtask

task automatic test_cadence_steady(string name, int rate);
  logic [31:0] data;
  test_begin({name, ".trace"});
  step_write(CLASS_ECHO, ROW_TRACK, 14);
  step_write(CLASS_NEXT, ROW_TRACK, 14);
  training_to_track("mid", rate, 1'b1);
  set_swap_in();
  wait_beats(FLUSH + CADENCE_WINDOW);
  cadence_errors_check("TRACK before the beats off the cadence");
  mm_write(`SEC_REG_IRQ_ENABLE, 32'd1 << `SEC_IRQ_CADENCE);
  if (irq !== 1'b0) fail("irq high with nothing pending");

  if (rate == 200) begin
    @(posedge clk);
    extra_beat <= 1'b1;
    wait_cycles(2);
    extra_beat <= 1'b0;
    wait_cycles(16);
    mm_read(`SEC_REG_IRQ_STATUS, data);
    if (!data[`SEC_IRQ_CADENCE]) fail($sformatf("no CADENCE_ERR after beats in two cycles in a row (%h)", data));
    if (irq !== 1'b1) fail("irq low with CADENCE_ERR enabled after beats in two cycles in a row");
    mm_write(`SEC_REG_IRQ_STATUS, 32'd1 << `SEC_IRQ_CADENCE);
    wait_cycles(4);
    if (irq !== 1'b0) fail("irq still high after CADENCE_ERR was cleared");
    wait_beats(FLUSH + CADENCE_MARGIN + CADENCE_WINDOW);
    cadence_errors_check("regular cadence after beats in two cycles in a row");
  end

  // A symbol beat left out: held over two cycles so that it meets a beat at 200 MBd
  @(posedge clk);
  drop_txsym <= 1'b1;
  wait_cycles(rate == 200 ? 2 : 1);
  drop_txsym <= 1'b0;
  wait_cycles(16);
  mm_read(`SEC_REG_IRQ_STATUS, data);
  if (!data[`SEC_IRQ_CADENCE]) fail($sformatf("no CADENCE_ERR after a lone sample beat (%h)", data));
  if (irq !== 1'b1) fail("irq low with CADENCE_ERR enabled after a lone sample beat");
  mm_write(`SEC_REG_IRQ_STATUS, 32'd1 << `SEC_IRQ_CADENCE);
  wait_cycles(4);
  if (irq !== 1'b0) fail("irq still high after CADENCE_ERR was cleared");

  wait_beats(FLUSH + CADENCE_MARGIN + CADENCE_WINDOW);
  check_counts();
  cadence_errors_check("regular cadence after a lone sample beat");
  mm_read(`SEC_REG_IRQ_STATUS, data);
  if (data[`SEC_IRQ_CADENCE]) fail("CADENCE_ERR set again on a regular cadence");
  test_end(name);
endtask

// A CAPTURE judged while a snapshot is being sent is refused, and only the
// running snapshot leaves on m_diag.
task automatic test_capture_busy(string name);
  int unsigned sent_before;
  logic [31:0] status;
  test_begin({name, ".trace"});
  line_setup("mid", 400);
  first_swap();
  wait_beats(FLUSH);
  u_diag_sink.ready_pattern = 0;
  u_diag_sink.backpressure_percent = 70;
  sent_before = u_diag_sink.packets;
  diag_capture_request(2, 0, ECHO_TAPS);
  diag_busy_wait("first snapshot");
  command_write(`SEC_CMD_CAPTURE, `SEC_RESP_SLVERR);
  mm_read(`SEC_REG_STATUS, status);
  if (!status[`SEC_STAT_CAPTURE_BUSY]) fail("CAPTURE_BUSY low right after the refused CAPTURE");
  diag_capture_finish(sent_before, "snapshot with a CAPTURE refused under it");
  wait_beats(400);
  if (u_diag_sink.packets != sent_before + 1)
    fail($sformatf("%0d packets after one accepted CAPTURE", u_diag_sink.packets - sent_before));

  // Once the packet is out a CAPTURE is taken again
  u_diag_sink.backpressure_percent = 0;
  sent_before = u_diag_sink.packets;
  diag_capture_request(1, 8, 24);
  diag_capture_finish(sent_before, "snapshot after the refused one");
  test_end(name);
endtask

// A CTRL write that changes RATE while a swap runs is refused whole, and a
// CTRL write that keeps RATE is taken. A rate change followed at once by a
// SWAP is judged a cycle later than the SWAP, so the SWAP wins. At full size
// the swap spans SEC_ECHO_TAPS beats, so a rate change under it would meet
// every tap of the wavefront.
task automatic test_swap_rate(string name);
  logic [31:0] keep = ctrl_value(400);
  logic [31:0] change = ctrl_value(200);
  logic [31:0] status;
  logic [1:0] response_ctrl, response_swap;
  int id_ctrl, id_swap;
  test_begin({name, ".trace"});
  max_cycles = 80000;
  line_setup("mid", 400);
  first_swap();
  wait_beats(FLUSH);

  // Rate change while the swap runs, with another field changed beside it
  coef_set_perturb(17);
  coef_set_load(1'b1);
  swap_request(`SEC_SWAP_RX);
  change[`SEC_CTRL_FILTERED] = !keep[`SEC_CTRL_FILTERED];
  mm_write(`SEC_REG_CTRL, change, `SEC_RESP_SLVERR);
  mm_check(`SEC_REG_CTRL, keep);
  mm_read(`SEC_REG_STATUS, status);
  if (!status[`SEC_STAT_SWAP_PENDING]) fail("swap ended before the rate change was judged");

  // A write that keeps RATE is taken during the swap
  keep[`SEC_CTRL_FILTERED] = !keep[`SEC_CTRL_FILTERED];
  mm_write(`SEC_REG_CTRL, keep);
  mm_check(`SEC_REG_CTRL, keep);
  swap_wait_done();
  mm_check(`SEC_REG_CTRL, keep);
  wait_beats(400);

  // Rate change and SWAP back to back: the SWAP is taken, the rate change refused
  coef_set_perturb(23);
  coef_set_load(1'b1);
  change = keep;
  change[`SEC_CTRL_RATE] = 1'b1;
  u_mm.issue_write(`SEC_REG_CTRL, change, 4'hf, id_ctrl);
  u_mm.issue_write(`SEC_REG_CMD, swap_command(`SEC_SWAP_RX), 4'hf, id_swap);
  u_mm.wait_done(id_swap);
  response_ctrl = u_mm.result_resp[id_ctrl][0];
  response_swap = u_mm.result_resp[id_swap][0];
  $display("rate change taken in cycle %0d, SWAP in cycle %0d", u_mm.taken_cycle[id_ctrl],
           u_mm.taken_cycle[id_swap]);
  if (response_ctrl !== `SEC_RESP_SLVERR)
    fail($sformatf("rate change right before a SWAP answered %b, expected SLAVEERROR", response_ctrl));
  if (response_swap !== `SEC_RESP_OKAY)
    fail($sformatf("SWAP right after a rate change answered %b, expected OKAY", response_swap));
  mm_check(`SEC_REG_CTRL, keep);
  swap_wait_done();
  wait_beats(FFE_TAPS + DFE_TAPS + 400);
  check_counts();
  coef_set_verify(`SEC_LIVE_BASE, "live window after the swaps");
  report_symbol_errors();
  test_end(name);
endtask

// SWAP taken in the first cycle after reset, with CTRL.AUTO_START at its
// reset value 1. The INIT that shows from the next cycle counts as running.
task automatic test_swap_after_reset(string name);
  longint unsigned release_cycle, taken;
  logic [1:0] response;
  logic [31:0] status;
  trace_open({name, ".trace"});
  @(posedge clk);
  reset <= 1'b1;
  wait_cycles(16);
  reset <= 1'b0;
  #0.1;
  release_cycle = cycle;
  write_timed(`SEC_REG_CMD, swap_command(`SEC_SWAP_RX), response, taken);
  if (taken != release_cycle)
    fail($sformatf("SWAP taken in cycle %0d, reset ended before cycle %0d", taken, release_cycle));
  if (response !== `SEC_RESP_SLVERR)
    fail($sformatf("SWAP in the first cycle after reset answered %b, expected SLAVEERROR", response));
  mm_read(`SEC_REG_STATUS, status);
  if (status[`SEC_STAT_SWAP_PENDING]) fail("refused SWAP shows SWAP_PENDING");
  if (status[`SEC_STAT_STATE_LSB+:`SEC_STATE_W] !== `SEC_ST_INIT)
    fail($sformatf("TRAIN_STATE %0d after reset with AUTO_START, expected INIT",
                   status[`SEC_STAT_STATE_LSB+:`SEC_STATE_W]));
  training_halt();

  // The line and a loaded set, so the decisions after it are compared too
  u_decision_sink.clear();
  u_txdac_sink.clear();
  line_setup("mid", 400);
  first_swap();
  wait_beats(FLUSH + 500);
  check_counts();
  test_end(name);
endtask

// A failed CANCEL check while a swap runs waits for the swap, and the restart
// fires in the cycle SWAP_PENDING falls. A SWAP taken in that very cycle is
// refused, because the INIT that shows next counts as running.
localparam int FIRE_CANCEL_BEATS = 1200;
localparam int FIRE_SWAP_LEAD = 40;

task automatic test_swap_restart_fire(string name);
  longint unsigned first_taken, second_taken, fire;
  logic [1:0] response;
  logic [31:0] status, ctrl;
  int i0, decision_m, step;
  test_begin({name, ".trace"});
  max_cycles = 60000;
  training_line("mid", 400);
  first_swap();
  coef_set_load(1'b1);
  mm_write(`SEC_REG_CANCEL_LEN, FIRE_CANCEL_BEATS);
  mm_write(`SEC_REG_CANCEL_CHECK, 32'd31);
  ctrl = ctrl_training(400, 1'b1, 1'b1);
  ctrl[`SEC_CTRL_AUTO_RETRAIN] = 1'b1;
  ctrl_write(ctrl);
  training_start();
  wait_state(`SEC_ST_CANCEL, 8 + FLUSH + 100);
  wait_beats(FIRE_CANCEL_BEATS - FIRE_SWAP_LEAD);
  retrain_cycles.delete();

  // The swap spans the last beat of CANCEL
  write_timed(`SEC_REG_CMD, swap_command(`SEC_SWAP_RX), response, first_taken);
  if (response !== `SEC_RESP_OKAY) fail($sformatf("swap in CANCEL answered %b", response));

  // SWAP_PENDING falls as decision M leaves, M = i0 + SWAP_DRAIN + ECHO_TAPS + SWAP_LEAD
  step = half_rate ? 2 : 1;
  i0 = 0;
  while (i0 < sample_cycles.size() && sample_cycles[i0] < first_taken + 2) i0++;
  decision_m = i0 + `SEC_SWAP_DRAIN + ECHO_TAPS + `SEC_SWAP_LEAD;
  fire = sample_cycles[i0] + longint'(step * (decision_m + FFE_PRE - i0)) + `SEC_LAT_CYCLES;
  if (train_state !== `SEC_ST_CANCEL) fail("CANCEL ended before the swap was taken");
  while (cycle < fire) begin
    @(posedge clk);
    #0.1;
  end
  write_timed(`SEC_REG_CMD, swap_command(`SEC_SWAP_RX), response, second_taken);
  $display("first SWAP taken in cycle %0d, SWAP_PENDING due to fall in cycle %0d, second SWAP taken in %0d",
           first_taken, fire, second_taken);
  if (second_taken != fire)
    fail($sformatf("second SWAP taken in cycle %0d, expected %0d", second_taken, fire));
  if (response !== `SEC_RESP_SLVERR)
    fail($sformatf("SWAP in the cycle the restart fires answered %b, expected SLAVEERROR", response));
  if (retrain_cycles.size() != 1 || retrain_cycles[0] != fire + 1)
    fail($sformatf("retrain_req in %0d cycles, first %0d, expected once in cycle %0d", retrain_cycles.size(),
                   retrain_cycles.size() != 0 ? retrain_cycles[0] : 0, fire + 1));
  mm_read(`SEC_REG_IRQ_STATUS, status);
  if (!status[`SEC_IRQ_TRAIN_FAIL]) fail("TRAIN_FAIL not set after the failed check");
  mm_read(`SEC_REG_STATUS, status);
  if (status[`SEC_STAT_SWAP_PENDING]) fail("refused SWAP shows SWAP_PENDING");
  wait_state(`SEC_ST_CANCEL, 8 + FLUSH + 100);
  wait_beats(200);
  test_end(name);
endtask

// MSE_EQ_THRESH above MSE_DIV_THRESH breaks the register rule: every pair
// enters TRACK above the divergence threshold and diverges after DIV_COUNT
// decisions. With the rule kept (MSE_EQ_THRESH at reset, MSE_DIV_THRESH at
// one level squared, above it) the line must stay in TRACK. The short
// start-up never brings the MSE below the reset MSE_EQ_THRESH of 0.75, so
// the second start-up runs every other start-up register at reset.
localparam int RULE_DIV_COUNT = 64;
localparam int RULE_STARTUP_BOUND = 400000;
localparam logic [31:0] RULE_MSE_EQ = 32'h0000_c000;
localparam logic [31:0] RULE_MSE_DIV = 32'h0001_0000;

task automatic test_mse_rule(string name);
  logic [31:0] status;
  int track_visit, track_beats;
  test_begin({name, ".trace"});
  max_cycles = 6 * STARTUP_BEATS + RULE_STARTUP_BOUND;
  training_line("mid", 400);
  training_short(PHASE_BEATS);
  mm_write(`SEC_REG_MSE_DIV, 32'h0);
  mm_write(`SEC_REG_DIV_COUNT, RULE_DIV_COUNT);
  ctrl_write(ctrl_training(400, 1'b1, 1'b1));
  stream_start();
  training_start();
  wait_state(`SEC_ST_TRACK, STARTUP_BEATS);
  state_wait_exact(`SEC_ST_IDLE, 8 * RULE_DIV_COUNT, "divergence with MSE_EQ_THRESH above MSE_DIV_THRESH");
  @(posedge clk);
  track_visit = state_visits.size() - 2;
  if (state_visits[track_visit].state !== `SEC_ST_TRACK) fail("IDLE did not follow TRACK");
  track_beats = state_visits[track_visit].beats;
  $display("TRACK lasted %0d beats with DIV_COUNT %0d", track_beats, RULE_DIV_COUNT);
  if (track_beats < RULE_DIV_COUNT)
    fail($sformatf("left TRACK after %0d beats, before DIV_COUNT decisions", track_beats));
  wait_cycles(4);
  mm_read(`SEC_REG_IRQ_STATUS, status);
  if (!status[`SEC_IRQ_TRAIN_DONE] || !status[`SEC_IRQ_DIVERGE])
    fail($sformatf("IRQ_STATUS %h, expected TRAIN_DONE and DIVERGE", status));
  irq_clear_all();

  // Rule kept
  training_reset_values();
  mm_write(`SEC_REG_MSE_EQ, RULE_MSE_EQ);
  mm_write(`SEC_REG_MSE_DIV, RULE_MSE_DIV);
  training_start();
  wait_state(`SEC_ST_TRACK, RULE_STARTUP_BOUND);
  // Twice DIV_COUNT, so that a count running from TRACK entry would have ended it
  wait_beats(2 * `SEC_DIV_COUNT_RESET);
  if (train_state !== `SEC_ST_TRACK)
    fail($sformatf("left TRACK with the rule kept (%s)", state_name(train_state)));
  mm_read(`SEC_REG_IRQ_STATUS, status);
  if (status[`SEC_IRQ_DIVERGE]) fail("DIVERGE with MSE_EQ_THRESH below MSE_DIV_THRESH");
  for (int p = 0; p < PAIRS; p++) begin
    mm_read(`SEC_REG_MSE0 + p, status);
    $display("TRACK with the rule kept: MSE_%0d %0.4f (MSE_DIV_THRESH %0.4f)", p, real'(status) / 65536.0,
             real'(RULE_MSE_DIV) / 65536.0);
    if (status > RULE_MSE_DIV)
      fail($sformatf("TRACK with the rule kept: MSE_%0d %0.4f above MSE_DIV_THRESH", p,
                     real'(status) / 65536.0));
  end
  test_end(name);
endtask

task automatic run_error_test(string name, output bit found);
  found = 1'b1;
  case (1'b1)
    name == "top_cadence_steady_400": test_cadence_steady(name, 400);
    name == "top_cadence_steady_200": test_cadence_steady(name, 200);
    name == "top_capture_busy": test_capture_busy(name);
    name == "top_swap_rate_full": test_swap_rate(name);
    name == "top_swap_after_reset": test_swap_after_reset(name);
    name == "top_swap_restart_fire": test_swap_restart_fire(name);
    name == "top_mse_rule": test_mse_rule(name);
    default: found = 1'b0;
  endcase
endtask
