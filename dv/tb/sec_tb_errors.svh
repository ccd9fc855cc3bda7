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

// First beat of the state shown now, and the beats it has had
logic [`SEC_STATE_W-1:0] state_seen = '0;
longint unsigned state_first_beat = 0;
int state_beats = 0;

always @(posedge clk) begin
  int beats;
  beats = (reset || train_state !== state_seen) ? 0 : state_beats;
  if (!reset && s_sample_valid) begin
    if (beats == 0) state_first_beat <= cycle;
    beats++;
  end
  state_beats <= beats;
  state_seen  <= train_state;
end

// T0(L) of the next visit to a phase of the given length, from its first
// beat on a regular stream. We wait for INIT first, so that a phase still
// held by a waiting restart is not taken for the next one.
task automatic phase_last_beat(logic [`SEC_STATE_W-1:0] phase, int length,
                               output longint unsigned last);
  while (train_state !== `SEC_ST_INIT) @(posedge clk);
  do begin
    @(posedge clk);
    #0.1;
  end while (!(state_seen === phase && state_beats > 0));
  last = state_first_beat + longint'((half_rate ? 2 : 1) * (length - 1));
endtask

// Two single writes taken in cycles first and first + 1, with nothing ahead
// of them, so each is judged in the cycle it is taken
task automatic write_pair(longint unsigned first, logic [`SEC_MM_ADDR_W-1:0] address_0,
                          logic [31:0] data_0, logic [`SEC_MM_ADDR_W-1:0] address_1,
                          logic [31:0] data_1, output logic [1:0] response_0,
                          output logic [1:0] response_1);
  int id_0, id_1;
  response_0 = 2'bxx;
  response_1 = 2'bxx;
  wait (mm_jobs.size() == 0 && mm_jobs_done == mm_jobs_issued);
  u_mm.wait_idle();
  #0.1;
  if (cycle >= first) begin
    fail($sformatf("software still busy in cycle %0d, writes planned from %0d", cycle, first));
    return;
  end
  while (cycle < first) begin
    @(posedge clk);
    #0.1;
  end
  u_mm.issue_write(address_0, data_0, 4'hf, id_0);
  u_mm.issue_write(address_1, data_1, 4'hf, id_1);
  u_mm.wait_done(id_1);
  if (u_mm.taken_cycle[id_0] != first || u_mm.taken_cycle[id_1] != first + 1)
    fail($sformatf("writes taken in cycles %0d and %0d, planned for %0d and %0d", u_mm.taken_cycle[id_0],
                   u_mm.taken_cycle[id_1], first, first + 1));
  response_0 = u_mm.result_resp[id_0][0];
  response_1 = u_mm.result_resp[id_1][0];
endtask

// The restart of a failed check shows INIT from T0(L) + 1, after a phase of
// its full length, so the command in T0(L) met the cycle the rule names
task automatic restart_seen(logic [`SEC_STATE_W-1:0] phase, int length, longint unsigned last,
                            string what);
  int count = state_visits.size();
  if (count < 2 || state_visits[count-1].state !== `SEC_ST_INIT || state_visits[count-1].cycle != last + 1 ||
      state_visits[count-2].state !== phase || state_visits[count-2].beats != length)
    fail($sformatf("%s: INIT not shown from T0(L) + 1 = %0d after %0d beats of %s", what, last + 1, length,
                   state_name(phase)));
endtask

// Restarts of a failed CANCEL or EQUALIZE check, 400 MBd, master, with a
// receive set in the shadow windows. In each round a SWAP is taken in
// T0(L) + slot and a shadow FFE write in the cycle after it. A SWAP judged
// before T0(L) is taken, and the restart then waits for the swap. From
// T0(L) on the INIT that shows next counts as running, so the SWAP is
// refused and the write behind it lands.
localparam int RESTART_PHASE_BEATS = 300;
localparam int RESTART_FIRST_SLOT = -2;
localparam int RESTART_LAST_SLOT = 2;
// Beats after which a SWAP taken by mistake would have ended
localparam int RESTART_SWAP_BEATS = 200;
localparam logic [`SEC_MM_ADDR_W-1:0] RESTART_FFE_WORD = `SEC_SHADOW_BASE + `SEC_OFS_FFE + 3;

task automatic swap_restart_round(logic [`SEC_STATE_W-1:0] phase, int slot, int round);
  longint unsigned last;
  logic [1:0] swap_response, write_response, swap_expected, write_expected;
  logic [31:0] status;
  logic [31:0] written = coef_extend(32'h0_1111 * (round + 1));
  string what = $sformatf("%s check failing, SWAP in T0(L) %0d", state_name(phase), slot);

  phase_last_beat(phase, RESTART_PHASE_BEATS, last);
  mm_write(`SEC_REG_IRQ_STATUS, 32'd1 << `SEC_IRQ_SWAP_DONE);
  write_pair(last + longint'(slot), `SEC_REG_CMD, swap_command(`SEC_SWAP_RX), RESTART_FFE_WORD, written,
             swap_response, write_response);
  swap_expected  = slot < 0 ? `SEC_RESP_OKAY : `SEC_RESP_SLVERR;
  write_expected = slot < 0 ? `SEC_RESP_SLVERR : `SEC_RESP_OKAY;
  $display("%s: T0(L) %0d, SWAP answered %b, shadow write answered %b", what, last, swap_response,
           write_response);
  if (swap_response !== swap_expected)
    fail($sformatf("%s: SWAP answered %b, expected %b", what, swap_response, swap_expected));
  if (write_response !== write_expected)
    fail($sformatf("%s: shadow write in the next cycle answered %b, expected %b", what, write_response,
                   write_expected));
  if (slot < 0) begin
    swap_wait_done();
    return;
  end

  restart_seen(phase, RESTART_PHASE_BEATS, last, what);
  mm_check(RESTART_FFE_WORD, written);
  wait_beats(RESTART_SWAP_BEATS);
  mm_read(`SEC_REG_STATUS, status);
  if (status[`SEC_STAT_SWAP_PENDING]) fail($sformatf("%s: SWAP_PENDING high", what));
  mm_read(`SEC_REG_IRQ_STATUS, status);
  if (status[`SEC_IRQ_SWAP_DONE]) fail($sformatf("%s: SWAP_DONE set, a swap ran", what));
endtask

task automatic test_swap_restart_check(string name);
  logic [31:0] ctrl;
  int round = 0;
  test_begin({name, ".trace"});
  max_cycles = 30000;
  if (THP != 0) begin
    thp_line_setup("mid", 400);
    u_far.follow_state = 1'b1;
    u_pcs.follow_state = 1'b1;
  end else begin
    training_line("mid", 400);
  end
  training_short(RESTART_PHASE_BEATS);
  mm_write(`SEC_REG_CANCEL_CHECK, 32'd31);
  ctrl = ctrl_training(400, 1'b1, 1'b1);
  ctrl[`SEC_CTRL_AUTO_START] = 1'b1;
  ctrl[`SEC_CTRL_AUTO_RETRAIN] = 1'b1;
  ctrl_write(ctrl);
  stream_start();
  training_start();

  for (int slot = RESTART_FIRST_SLOT; slot <= RESTART_LAST_SLOT; slot++)
    swap_restart_round(`SEC_ST_CANCEL, slot, round++);

  // CANCEL passes on any progress from here on, and EQUALIZE fails
  mm_write(`SEC_REG_CANCEL_CHECK, 32'd0);
  mm_write(`SEC_REG_MSE_EQ, 32'd0);
  for (int slot = RESTART_FIRST_SLOT; slot <= RESTART_LAST_SLOT; slot++)
    swap_restart_round(`SEC_ST_EQUALIZE, slot, round++);
  check_counts();
  test_end(name);
endtask

// THP build: EXCHANGE ends without our arm in time, with PARTNER_ARMED set,
// and fails. An ARM judged in T0(L) is refused like a SWAP there, so a
// shadow precoder write in the next cycle lands. The last round arms in
// T0(L) - 1 and enters TRACK with the armed swap.
localparam int ARM_EXCHANGE_BEATS = 256;
localparam logic [`SEC_MM_ADDR_W-1:0] ARM_PRECODER_WORD = `SEC_SHADOW_BASE + `SEC_OFS_THP + 21;

task automatic test_arm_restart_exchange(string name);
  int slots[4] = '{2, 1, 0, -1};
  logic [31:0] ctrl;
  test_begin({name, ".trace"});
  max_cycles = 30000;
  thp_line_setup("mid", 400);
  u_far.follow_state = 1'b1;
  u_pcs.follow_state = 1'b1;
  training_short(RESTART_PHASE_BEATS);
  mm_write(`SEC_REG_EXCHANGE_LEN, ARM_EXCHANGE_BEATS);
  ctrl = ctrl_training(400, 1'b1, 1'b1);
  ctrl[`SEC_CTRL_AUTO_START] = 1'b1;
  ctrl[`SEC_CTRL_AUTO_RETRAIN] = 1'b1;
  ctrl_write(ctrl);
  stream_start();
  training_start();

  foreach (slots[round]) begin
    longint unsigned last;
    logic [1:0] arm_response, write_response, arm_expected, write_expected;
    logic [31:0] status;
    logic [31:0] written = coef_extend(32'h0_1111 * (round + 1));
    string what = $sformatf("EXCHANGE without our arm, ARM in T0(L) %0d", slots[round]);

    phase_last_beat(`SEC_ST_EXCHANGE, ARM_EXCHANGE_BEATS, last);
    mm_write(`SEC_REG_LINK, 32'h1);
    write_pair(last + longint'(slots[round]), `SEC_REG_CMD, 32'd1 << `SEC_CMD_ARM, ARM_PRECODER_WORD, written,
               arm_response, write_response);
    arm_expected   = slots[round] < 0 ? `SEC_RESP_OKAY : `SEC_RESP_SLVERR;
    write_expected = slots[round] < 0 ? `SEC_RESP_SLVERR : `SEC_RESP_OKAY;
    $display("%s: T0(L) %0d, ARM answered %b, shadow precoder write answered %b", what, last, arm_response,
             write_response);
    if (arm_response !== arm_expected)
      fail($sformatf("%s: ARM answered %b, expected %b", what, arm_response, arm_expected));
    if (write_response !== write_expected)
      fail($sformatf("%s: shadow precoder write in the next cycle answered %b, expected %b", what,
                     write_response, write_expected));
    if (slots[round] < 0) begin
      wait_state(`SEC_ST_TRACK, ARM_EXCHANGE_BEATS);
      if (state_visits[$].cycle != last + 1)
        fail($sformatf("%s: TRACK from cycle %0d, expected %0d", what, state_visits[$].cycle, last + 1));
      swap_wait_done();
    end else begin
      restart_seen(`SEC_ST_EXCHANGE, ARM_EXCHANGE_BEATS, last, what);
      mm_read(`SEC_REG_STATUS, status);
      if (status[`SEC_STAT_PRECODER_ARMED]) fail($sformatf("%s: PRECODER_ARMED set", what));
      mm_check(ARM_PRECODER_WORD, written);
    end
  end
  wait_beats(400);
  check_counts();
  test_end(name);
endtask

// THP build: a shadow precoder write taken in T0(L) - 2 and ARM in
// T0(L) - 1, L the last beat of an EXCHANGE with PARTNER_ARMED set. Both are
// in time, so TRACK follows and the written word must be in one bank after
// the armed swap: live with the swap taking it, or shadow with the write
// landing after the exchange.
localparam int LATE_EXCHANGE_BEATS = 256;
localparam logic [`SEC_WIN_OFS_W-1:0] LATE_OFFSET = `SEC_OFS_THP + 21;
localparam logic [31:0] LATE_VALUE = 32'h0001_f092;

task automatic test_write_before_late_arm(string name, int rate);
  longint unsigned last;
  logic [1:0] write_response, arm_response;
  logic [31:0] live, shadow, kept;
  mm_word_t full_set[$], live_set[$], shadow_set[$];
  int late_index = -1;
  bit swap_took;
  test_begin({name, ".trace"});
  max_cycles = 30000;
  thp_line_setup("mid", rate);
  u_far.follow_state = 1'b1;
  u_pcs.follow_state = 1'b1;
  training_short(RESTART_PHASE_BEATS);
  mm_write(`SEC_REG_EXCHANGE_LEN, LATE_EXCHANGE_BEATS);
  ctrl_write(ctrl_training(rate, 1'b1, 1'b1));
  full_set = coef_set;
  foreach (full_set[i])
    if (is_precoder_word(full_set[i].address)) begin
      if (full_set[i].address[`SEC_WIN_OFS_W-1:0] == LATE_OFFSET) late_index = live_set.size();
      live_set.push_back(full_set[i]);
      shadow_set.push_back('{full_set[i].address, 32'h0});
    end
  if (late_index < 0) fail("the precoder set has no word at the written offset");
  kept = live_set[late_index].data;
  stream_start();
  training_start();

  // Software in EXCHANGE: the partner has armed, our set waits in the shadow bank
  phase_last_beat(`SEC_ST_EXCHANGE, LATE_EXCHANGE_BEATS, last);
  mm_write(`SEC_REG_LINK, 32'h1);
  mm_check(`SEC_SHADOW_BASE | LATE_OFFSET, kept);
  mm_check(`SEC_LIVE_BASE | LATE_OFFSET, 32'h0);
  write_pair(last - 2, `SEC_SHADOW_BASE | LATE_OFFSET, LATE_VALUE, `SEC_REG_CMD, 32'd1 << `SEC_CMD_ARM,
             write_response, arm_response);
  $display("T0(L) %0d: shadow precoder write answered %b, ARM answered %b", last, write_response,
           arm_response);
  if (write_response !== `SEC_RESP_OKAY)
    fail($sformatf("shadow precoder write in T0(L) - 2 answered %b", write_response));
  if (arm_response !== `SEC_RESP_OKAY) fail($sformatf("ARM in T0(L) - 1 answered %b", arm_response));
  wait_state(`SEC_ST_TRACK, 2 * LATE_EXCHANGE_BEATS);
  if (exchange_last_cycle != last || state_visits[$].cycle != last + 1)
    fail($sformatf("last EXCHANGE beat in %0d and TRACK from %0d, expected T0(L) %0d", exchange_last_cycle,
                   state_visits[$].cycle, last));
  swap_wait_done();

  // Either bank may hold the word, and the rest of both banks must agree
  mm_read(`SEC_LIVE_BASE | LATE_OFFSET, live);
  mm_read(`SEC_SHADOW_BASE | LATE_OFFSET, shadow);
  swap_took = live === LATE_VALUE;
  $display("after the armed swap: live word %h, shadow word %h (written %h, shadow before %h), %s", live,
           shadow, LATE_VALUE, kept, swap_took ? "the swap took the write" : "the write kept for the shadow bank");
  if (swap_took) live_set[late_index].data = LATE_VALUE;
  else shadow_set[late_index].data = LATE_VALUE;
  if (live !== live_set[late_index].data || shadow !== shadow_set[late_index].data)
    fail($sformatf("written word %h in neither bank: live %h, shadow %h", LATE_VALUE, live, shadow));
  coef_set = live_set;
  coef_set_verify(`SEC_LIVE_BASE, "live precoder after the armed swap");
  coef_set = shadow_set;
  coef_set_verify(`SEC_SHADOW_BASE, "shadow precoder after the armed swap");
  coef_set = full_set;
  wait_beats(400);
  check_counts();
  test_end(name);
endtask

// One single write taken in the planned cycle, with nothing ahead of it, so
// it is judged there
task automatic write_in_cycle(longint unsigned planned, logic [`SEC_MM_ADDR_W-1:0] address,
                              logic [31:0] data, output logic [1:0] response);
  int id;
  response = 2'bxx;
  wait (mm_jobs.size() == 0 && mm_jobs_done == mm_jobs_issued);
  u_mm.wait_idle();
  #0.1;
  if (cycle >= planned) begin
    fail($sformatf("software still busy in cycle %0d, write planned for %0d", cycle, planned));
    return;
  end
  while (cycle < planned) begin
    @(posedge clk);
    #0.1;
  end
  u_mm.issue_write(address, data, 4'hf, id);
  u_mm.wait_done(id);
  if (u_mm.taken_cycle[id] != planned)
    fail($sformatf("write taken in cycle %0d, planned for %0d", u_mm.taken_cycle[id], planned));
  response = u_mm.result_resp[id][0];
endtask

// THP build, master at 400 MBd, with both arms set long before T0(L). The
// armed swap then runs from T0(L) + 1, and SWAP_PENDING falls in
// T0(S) + SEC_TXDAC_LAT with S = L + 1, that is T0(L) + 1 + SEC_TXDAC_LAT.
localparam int MEET_EXCHANGE_BEATS = 2048;

task automatic meet_exchange_start(string name);
  test_begin({name, ".trace"});
  max_cycles = 60000;
  thp_line_setup("mid", 400);
  u_far.follow_state = 1'b1;
  u_pcs.follow_state = 1'b1;
  training_short(PHASE_BEATS);
  mm_write(`SEC_REG_EXCHANGE_LEN, MEET_EXCHANGE_BEATS);
  ctrl_write(ctrl_training(400, 1'b1, 1'b1));
  stream_start();
  training_start();
endtask

// Software in EXCHANGE. SWAP_DONE is the only irq source left enabled, so
// the irq rise marks the cycle after the swap end.
task automatic meet_exchange_arm(output longint unsigned last);
  logic [31:0] status;
  wait_state(`SEC_ST_EXCHANGE, STARTUP_BEATS);
  while (exchange_beats_seen == 0) @(posedge clk);
  last = exchange_first_cycle + MEET_EXCHANGE_BEATS - 1;
  for (int p = 0; p < PAIRS; p++)
  for (int k = 0; k < `SEC_THP_TAPS; k++) begin
    logic [31:0] word;
    mm_read(`SEC_LIVE_BASE + `SEC_OFS_TRAINING + `SEC_THP_TAPS * p + k, word);
    u_far.precoder_taps[p][k] = int'($signed(word));
  end
  precoder_set_load();
  irq_clear_all();
  mm_write(`SEC_REG_IRQ_ENABLE, 32'd1 << `SEC_IRQ_SWAP_DONE);
  command_write(`SEC_CMD_ARM);
  mm_write(`SEC_REG_LINK, 32'h1);
  mm_read(`SEC_REG_STATUS, status);
  if (!status[`SEC_STAT_PRECODER_ARMED]) fail("PRECODER_ARMED low after the ARM");
endtask

// The irq rise that ends the armed swap, which must come in the cycle after
// SWAP_PENDING falls
task automatic meet_swap_end(longint unsigned last, longint unsigned swap_end);
  longint unsigned rise = 0;
  foreach (irq_rises[i]) if (rise == 0 && irq_rises[i] > last) rise = irq_rises[i];
  if (rise != swap_end + 1)
    fail($sformatf("irq rose in T0(L) + %0d, expected T0(L) + %0d after the armed swap",
                   longint'(rise) - longint'(last), swap_end + 1 - last));
endtask

// A START judged in T0(L) - 2 meets the armed swap in T0(L) + 1, so it acts
// in the cycle SWAP_PENDING falls and INIT shows in the cycle after
task automatic test_start_meets_armed_swap(string name);
  longint unsigned last, swap_end, init_cycle;
  logic [1:0] response;
  meet_exchange_start(name);
  meet_exchange_arm(last);
  swap_end = last + 1 + `SEC_TXDAC_LAT;
  write_in_cycle(last - 2, `SEC_REG_CMD, 32'd1 << `SEC_CMD_START, response);
  if (response !== `SEC_RESP_OKAY) fail($sformatf("START in T0(L) - 2 answered %b", response));

  while (cycle < swap_end + 8) @(posedge clk);
  init_cycle = 0;
  foreach (state_visits[i])
    if (init_cycle == 0 && state_visits[i].cycle > last - 2 && state_visits[i].state === `SEC_ST_INIT)
      init_cycle = state_visits[i].cycle;
  $display("T0(L) %0d: START in T0(L) - 2, INIT from T0(L) + %0d, swap end due in T0(L) + %0d", last,
           longint'(init_cycle) - longint'(last), swap_end - last);
  if (init_cycle == 0)
    fail("no INIT after the START");
  else if (init_cycle > last && init_cycle < swap_end)
    fail($sformatf("INIT shown in cycle %0d (T0(L) + %0d) while SWAP_PENDING is high", init_cycle,
                   init_cycle - last));
  else if (init_cycle != swap_end + 1)
    fail($sformatf("INIT from T0(L) + %0d, expected T0(L) + %0d", longint'(init_cycle) - longint'(last),
                   swap_end + 1 - last));
  foreach (state_visits[i])
    if (state_visits[i].cycle == last + 1 && state_visits[i].state !== `SEC_ST_TRACK)
      fail($sformatf("%s from T0(L) + 1, expected TRACK", state_name(state_visits[i].state)));
  meet_swap_end(last, swap_end);

  wait_state(`SEC_ST_CANCEL, 8 + FLUSH + 100);
  wait_beats(200);
  check_counts();
  test_end(name);
endtask

// A CTRL write that changes RATE, taken in T0(L) - 2, takes effect in
// T0(L) + 1 with SWAP_PENDING high. We check the response and CTRL here as
// well, because a model that judges the write the same wrong way passes the trace.
task automatic test_rate_meets_armed_swap(string name);
  longint unsigned last;
  logic [1:0] response;
  logic [31:0] kept, change, ctrl;
  meet_exchange_start(name);
  meet_exchange_arm(last);
  kept = ctrl_written;
  change = kept;
  change[`SEC_CTRL_RATE] = 1'b1;
  write_in_cycle(last - 2, `SEC_REG_CTRL, change, response);
  if (response !== `SEC_RESP_SLVERR)
    fail($sformatf("CTRL write changing RATE in T0(L) - 2 answered %b, expected SLAVEERROR", response));

  // A rate change the block took moves the line to 200 MBd at once, so the
  // rest of the trace still follows the model
  if (response === `SEC_RESP_OKAY) begin
    ctrl_written = change;
    set_rate(200);
    line_rate = 200;
    line_load(line_cable, 200);
    u_cable.truncate(ECHO_TAPS, NEXT_TAPS);
    for (int p = 0; p < PAIRS; p++)
      mm_write(`SEC_REG_DELAY0 + p, (echo_round_trip(200) - `SEC_ALIGN_OFFSET) << 8);
  end
  mm_read(`SEC_REG_CTRL, ctrl);
  $display("T0(L) %0d: CTRL write changing RATE in T0(L) - 2 answered %b, CTRL reads %h", last, response,
           ctrl);
  if (ctrl !== kept) fail($sformatf("CTRL reads %h after the rate change met the swap, expected %h", ctrl, kept));
  wait_cycles(40);
  meet_swap_end(last, last + 1 + `SEC_TXDAC_LAT);
  wait_beats(FLUSH + 300);
  test_end(name);
endtask

// A START taken right behind a SWAP in CANCEL waits for the swap, and a
// HALT acts in the cycle the START does, in which SWAP_PENDING falls. The
// state goes to IDLE. A SWAP judged in that cycle is refused for the START,
// and one judged in the next cycle finds nothing running and is taken.
localparam int HALTED_START_LEAD = 20;

task automatic test_swap_after_halted_start(string name);
  longint unsigned first, fall;
  logic [1:0] swap_response, start_response, fall_response, after_response;
  logic [31:0] status;
  int i0, decision_m, step, id_halt, id_fall, id_after;
  test_begin({name, ".trace"});
  max_cycles = 30000;
  if (THP != 0) begin
    thp_line_setup("mid", 400);
    u_far.follow_state = 1'b1;
    u_pcs.follow_state = 1'b1;
  end else begin
    training_line("mid", 400);
  end
  training_short(RESTART_PHASE_BEATS);
  ctrl_write(ctrl_training(400, 1'b1, 1'b1));
  stream_start();
  training_start();
  wait_state(`SEC_ST_CANCEL, 8 + FLUSH + 100);
  retrain_cycles.delete();

  first = cycle + HALTED_START_LEAD;
  write_pair(first, `SEC_REG_CMD, swap_command(`SEC_SWAP_RX), `SEC_REG_CMD, 32'd1 << `SEC_CMD_START,
             swap_response, start_response);
  if (swap_response !== `SEC_RESP_OKAY) fail($sformatf("SWAP in CANCEL answered %b", swap_response));
  if (start_response !== `SEC_RESP_OKAY)
    fail($sformatf("START behind the SWAP answered %b", start_response));

  // SWAP_PENDING falls as decision M leaves, M = i0 + SWAP_DRAIN + ECHO_TAPS + SWAP_LEAD
  step = half_rate ? 2 : 1;
  i0 = 0;
  while (i0 < sample_cycles.size() && sample_cycles[i0] < first + 2) i0++;
  decision_m = i0 + `SEC_SWAP_DRAIN + ECHO_TAPS + `SEC_SWAP_LEAD;
  fall = sample_cycles[i0] + longint'(step * (decision_m + FFE_PRE - i0)) + `SEC_LAT_CYCLES;
  if (train_state !== `SEC_ST_CANCEL) fail("CANCEL left while the START waits");

  while (cycle < fall - 3) begin
    @(posedge clk);
    #0.1;
  end
  u_mm.issue_write(`SEC_REG_CMD, 32'd1 << `SEC_CMD_HALT, 4'hf, id_halt);
  while (cycle < fall) begin
    @(posedge clk);
    #0.1;
  end
  u_mm.issue_write(`SEC_REG_CMD, swap_command(`SEC_SWAP_RX), 4'hf, id_fall);
  u_mm.issue_write(`SEC_REG_CMD, swap_command(`SEC_SWAP_RX), 4'hf, id_after);
  u_mm.wait_done(id_after);
  if (u_mm.taken_cycle[id_halt] != fall - 3 || u_mm.taken_cycle[id_fall] != fall ||
      u_mm.taken_cycle[id_after] != fall + 1)
    fail($sformatf("HALT and SWAPs taken in cycles %0d, %0d and %0d, planned for %0d, %0d and %0d",
                   u_mm.taken_cycle[id_halt], u_mm.taken_cycle[id_fall], u_mm.taken_cycle[id_after], fall - 3,
                   fall, fall + 1));
  fall_response  = u_mm.result_resp[id_fall][0];
  after_response = u_mm.result_resp[id_after][0];
  $display("SWAP and START taken in cycles %0d and %0d, SWAP_PENDING due to fall in %0d, SWAPs there answered %b and %b",
           first, first + 1, fall, fall_response, after_response);
  if (u_mm.result_resp[id_halt][0] !== `SEC_RESP_OKAY) fail("HALT answered SLAVEERROR");
  if (fall_response !== `SEC_RESP_SLVERR)
    fail($sformatf("SWAP in the cycle the waiting START acts answered %b, expected SLAVEERROR", fall_response));
  if (after_response !== `SEC_RESP_OKAY)
    fail($sformatf("SWAP in the cycle after the START and HALT acted answered %b, expected OKAY",
                   after_response));

  // The HALT replaced the START
  foreach (state_visits[i])
    if (state_visits[i].cycle > first && state_visits[i].state === `SEC_ST_INIT)
      fail($sformatf("INIT shown from cycle %0d after the START was replaced", state_visits[i].cycle));
  if (state_visits[$].state !== `SEC_ST_IDLE || state_visits[$].cycle != fall + 1)
    fail($sformatf("%s from cycle %0d, expected IDLE from %0d", state_name(state_visits[$].state),
                   state_visits[$].cycle, fall + 1));
  if (retrain_cycles.size() != 0) fail("retrain_req after the HALT");
  mm_read(`SEC_REG_STATUS, status);
  if (after_response === `SEC_RESP_OKAY && !status[`SEC_STAT_SWAP_PENDING])
    fail("SWAP_PENDING low after the SWAP was taken");

  // SWAP_DONE of the first swap is still set
  mm_write(`SEC_REG_IRQ_STATUS, 32'd1 << `SEC_IRQ_SWAP_DONE);
  swap_wait_done();
  wait_beats(200);
  check_counts();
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
    name == "top_swap_restart_check": test_swap_restart_check(name);
    name == "top_thp_swap_restart_check": test_swap_restart_check(name);
    name == "top_thp_arm_restart_exchange": test_arm_restart_exchange(name);
    name == "top_thp_start_meets_armed_swap": test_start_meets_armed_swap(name);
    name == "top_thp_rate_meets_armed_swap": test_rate_meets_armed_swap(name);
    name == "top_swap_after_halted_start": test_swap_after_halted_start(name);
    name == "top_thp_swap_after_halted_start": test_swap_after_halted_start(name);
    name == "top_thp_write_before_late_arm_400": test_write_before_late_arm(name, 400);
    name == "top_thp_write_before_late_arm_200": test_write_before_late_arm(name, 200);
    default: found = 1'b0;
  endcase
endtask
