// Diagnostics snapshot tests, included in sec_tb

// CANCEL outlasts every capture test, and the reflection test's CANCEL is
// long enough for the echo to settle from zero at the steps below. Both
// tests write their CANCEL steps, so a new step table leaves them alone.
localparam int DIAG_CANCEL_BEATS = 30000;
localparam int DIAG_CANCEL_SHIFT = 10;
localparam int REFLECT_CANCEL_BEATS = 65536;
localparam logic [31:0] REFLECT_CANCEL_STEPS = 32'h0E0D_0C0B;

typedef struct {
  int pair;
  int first;
  int count;
  int unsigned ready_pattern;
  int unsigned backpressure_percent;
} diag_case_t;

function automatic logic [31:0] diag_capture_cfg(int pair, int first, int count);
  return (32'(pair) << 28) | (32'(count) << 16) | 32'(first);
endfunction

// Header symbol 0 of the packet: COUNT 0 counts as 1 and past the span as
// the span, and FIRST past the span as 0
function automatic logic [31:0] diag_header(int pair, int first, int count);
  int used_count = (count == 0) ? 1 : ((count > ECHO_TAPS) ? ECHO_TAPS : count);
  int used_first = (first >= ECHO_TAPS) ? 0 : first;
  return diag_capture_cfg(pair, used_first, used_count);
endfunction

task automatic diag_capture_request(int pair, int first, int count);
  mm_write(`SEC_REG_CAPTURE_CFG, diag_capture_cfg(pair, first, count));
  u_diag_sink.expected_headers.push_back(diag_header(pair, first, count));
  u_diag_sink.packets_expected++;
  command_write(`SEC_CMD_CAPTURE);
endtask

// Waits for the packet, reading STATUS now and then so the model compares
// CAPTURE_BUSY while it runs, then checks and clears CAPTURE_DONE.
task automatic diag_capture_finish(int unsigned packets_before, string what, bit poll_status = 1'b1,
                              int max_beats = 4000);
  logic [31:0] status;
  longint unsigned limit = u_sample_source.beats + max_beats;
  while (u_diag_sink.packets == packets_before) begin
    if (u_sample_source.beats >= limit) begin
      fail($sformatf("%s: no packet within %0d beats", what, max_beats));
      return;
    end
    if (poll_status) begin
      mm_read(`SEC_REG_STATUS, status);
      wait_cycles(12);
    end else @(posedge clk);
  end
  if (u_diag_sink.packets != packets_before + 1)
    fail($sformatf("%s: %0d packets for one capture", what, u_diag_sink.packets - packets_before));

  // CAPTURE_DONE reads 1 from two cycles after the last beat
  wait_cycles(4);
  if (poll_status) begin
    mm_read(`SEC_REG_STATUS, status);
    if (status[`SEC_STAT_CAPTURE_BUSY]) fail($sformatf("%s: CAPTURE_BUSY after the packet", what));
  end
  mm_read(`SEC_REG_IRQ_STATUS, status);
  if (!status[`SEC_IRQ_CAPTURE_DONE]) fail($sformatf("%s: CAPTURE_DONE not set", what));
  mm_write(`SEC_REG_IRQ_STATUS, 32'd1 << `SEC_IRQ_CAPTURE_DONE);
endtask

task automatic diag_capture_run(diag_case_t c, string what);
  int unsigned sent_before = u_diag_sink.packets;
  u_diag_sink.ready_pattern = c.ready_pattern;
  u_diag_sink.backpressure_percent = c.backpressure_percent;
  diag_capture_request(c.pair, c.first, c.count);
  diag_capture_finish(sent_before, what);
endtask

// irq follows IRQ_STATUS & IRQ_ENABLE two to four cycles after a write
task automatic diag_irq_expect(bit level, string what);
  wait_cycles(5);
  if (irq !== level) fail($sformatf("%s: irq %b, expected %b", what, irq, level));
endtask

task automatic diag_done_cleared(string what);
  logic [31:0] status;
  mm_read(`SEC_REG_IRQ_STATUS, status);
  if (status[`SEC_IRQ_CAPTURE_DONE]) fail($sformatf("%s: CAPTURE_DONE still set after the clear", what));
  diag_irq_expect(1'b0, what);
endtask

task automatic diag_busy_wait(string what);
  logic [31:0] status = 0;
  for (int poll = 0; poll < 50 && !status[`SEC_STAT_CAPTURE_BUSY]; poll++)
    mm_read(`SEC_REG_STATUS, status);
  if (!status[`SEC_STAT_CAPTURE_BUSY]) fail($sformatf("%s: CAPTURE_BUSY never read 1", what));
endtask

function automatic logic [31:0] diag_swap_command(logic [1:0] swap_class);
  logic [31:0] command = 0;
  command[`SEC_CMD_SWAP] = 1'b1;
  command[`SEC_CMD_CLASS_LSB+:2] = swap_class;
  return command;
endfunction

// Payload of the last packet, tap order from symbol 0 of its second beat
task automatic diag_packet_words(output logic [31:0] words[$]);
  int length = int'(u_diag_sink.packet_length[$]);
  int last = u_diag_sink.packet_data.size() - 1;
  words.delete();
  for (int b = last - length + 2; b <= last; b++)
    for (int s = 0; s < 4; s++) words.push_back(u_diag_sink.packet_data[b][127-32*s-:32]);
endtask

// CMD.CAPTURE on a link adapting in CANCEL at gear 0, so the echo moves on
// every update and a snapshot that mixed two sets would differ from the model.
task automatic test_diag_capture(string name, int rate);
  diag_case_t cases[$] = '{
      '{0, 0, ECHO_TAPS, 0, 30},
      '{1, 5, 13, 1, 0},
      '{2, ECHO_TAPS - 4, 10, 2, 0},
      '{3, 33, 7, 0, 70},
      '{1, 0, 0, 0, 50},
      '{2, 500, 300, 0, 30},
      '{3, 17, 2, 1, 0},
      '{0, ECHO_TAPS - 1, ECHO_TAPS, 0, 90},
      '{1, 6, 31, 0, 0}
  };
  logic [31:0] status;
  int unsigned sent_before;
  test_begin({name, ".trace"});
  training_line("mid", rate);
  training_short(DIAG_CANCEL_BEATS);
  mm_write(`SEC_REG_GEAR_LEN_0, 32'h0);
  step_write(CLASS_ECHO, ROW_CANCEL, DIAG_CANCEL_SHIFT);
  step_write(CLASS_NEXT, ROW_CANCEL, DIAG_CANCEL_SHIFT);
  ctrl_write(ctrl_training(rate, 1'b1, 1'b1));
  mm_write(`SEC_REG_IRQ_ENABLE, (32'd1 << `SEC_IRQ_CAPTURE_DONE) | (32'd1 << `SEC_IRQ_SWAP_DONE));
  stream_start();
  training_start();
  wait_state(`SEC_ST_CANCEL, 8 + FLUSH + 100);
  wait_beats(500);

  // Pairs, first taps and counts, with every value of empty
  foreach (cases[i]) begin
    string what = $sformatf("capture %0d (pair %0d, first %0d, count %0d)", i, cases[i].pair,
                            cases[i].first, cases[i].count);
    diag_capture_run(cases[i], what);
    diag_done_cleared(what);
    wait_beats(40 + 13 * i);
  end

  // A second capture and a swap while a capture runs
  u_diag_sink.ready_pattern = 0;
  u_diag_sink.backpressure_percent = 95;
  sent_before = u_diag_sink.packets;
  diag_capture_request(2, 0, ECHO_TAPS);
  diag_busy_wait("long capture");
  mm_write(`SEC_REG_CAPTURE_CFG, diag_capture_cfg(3, 8, 16));
  command_write(`SEC_CMD_CAPTURE, `SEC_RESP_SLVERR);
  mm_write(`SEC_REG_CMD, diag_swap_command(`SEC_SWAP_RX), `SEC_RESP_SLVERR);
  mm_read(`SEC_REG_STATUS, status);
  if (status[`SEC_STAT_SWAP_PENDING]) fail("swap refused during a capture shows SWAP_PENDING");
  diag_capture_finish(sent_before, "long capture");
  diag_done_cleared("long capture");
  u_diag_sink.backpressure_percent = 30;
  wait_beats(100);

  // A capture while a swap runs
  swap_request(`SEC_SWAP_RX);
  mm_write(`SEC_REG_CMD, 32'd1 << `SEC_CMD_CAPTURE, `SEC_RESP_SLVERR);
  mm_read(`SEC_REG_STATUS, status);
  if (!status[`SEC_STAT_SWAP_PENDING]) fail("swap ended before the capture request was judged");
  if (status[`SEC_STAT_CAPTURE_BUSY]) fail("capture refused during a swap shows CAPTURE_BUSY");
  swap_wait_done();
  diag_irq_expect(1'b0, "after the swap");

  // Two commands in one word, and a capture with its lane disabled
  mm_write(`SEC_REG_CMD, diag_swap_command(`SEC_SWAP_RX) | (32'd1 << `SEC_CMD_CAPTURE), `SEC_RESP_SLVERR);
  mm_write(`SEC_REG_CMD, (32'd1 << `SEC_CMD_START) | (32'd1 << `SEC_CMD_CAPTURE), `SEC_RESP_SLVERR);
  mm_write(`SEC_REG_CMD, 32'd1 << `SEC_CMD_CAPTURE, `SEC_RESP_OKAY, 4'b1110);
  wait_beats(ECHO_TAPS + 100);
  mm_read(`SEC_REG_STATUS, status);
  if (status[`SEC_STAT_CAPTURE_BUSY] || u_diag_sink.packets != sent_before + 1)
    fail("a refused or lane-masked capture started");

  // The swapped set, adapting again
  diag_capture_run('{3, 11, ECHO_TAPS - 3, 0, 40}, "capture after the swap");
  diag_done_cleared("capture after the swap");

  // A capture that meets the INIT writes of a restart
  sent_before = u_diag_sink.packets;
  u_diag_sink.backpressure_percent = 60;
  diag_capture_request(1, 0, ECHO_TAPS);
  training_start();
  diag_capture_finish(sent_before, "capture across INIT");
  wait_beats(200);

  stream_stop();
  check_counts();
  test_end(name);
endtask

// Captures run next to the impulse runs, while the live window is read in
// bursts. An access can wait behind a whole burst (about 140 cycles), so a
// step starts only with that many cycles per access still left in the
// pattern, and no access is cut off by the reset that ends the run.
function automatic bit diag_time_left(int accesses);
  int beats_left = int'(pattern.size()) - int'(pattern_index);
  return !reset && stream_on && pattern_on && beats_left * (half_rate ? 2 : 1) > 140 * accesses + 100;
endfunction

int diag_impulse_captures_done = 0;

task automatic diag_impulse_config(inout int unsigned state, output int pair, output int first,
                                   output int count);
  state = $urandom(state);
  pair = int'(state % PAIRS);
  first = int'((state >> 4) % ECHO_TAPS);
  count = 1 + int'((state >> 12) % 24);
  mm_write(`SEC_REG_CAPTURE_CFG, diag_capture_cfg(pair, first, count));
endtask

// Every run but the last must have had a capture by the time the next
// starts, because test_impulse ends the simulation itself.
task automatic diag_impulse_captures();
  int unsigned state = 91;
  int runs = 0, done_before = 0;
  forever begin
    logic [31:0] status;
    int pair, first, count;
    while (!(stream_on && pattern_on && !reset)) @(posedge clk);
    if (runs > 0 && diag_impulse_captures_done == done_before)
      fail($sformatf("no capture ran next to impulse run %0d", runs - 1));
    done_before = diag_impulse_captures_done;
    runs++;

    // Configured while the run's swap is still pending
    diag_impulse_config(state, pair, first, count);
    status = 32'h1 << `SEC_STAT_SWAP_PENDING;
    while (status[`SEC_STAT_SWAP_PENDING] && diag_time_left(2)) begin
      wait_cycles(16);
      mm_read(`SEC_REG_STATUS, status);
    end

    while (diag_time_left(1)) begin
      int unsigned sent_before = u_diag_sink.packets;
      string what = $sformatf("impulse capture %0d", diag_impulse_captures_done);
      u_diag_sink.ready_pattern = (state >> 20) % 3;
      u_diag_sink.backpressure_percent = 20 + (state >> 24) % 70;
      u_diag_sink.expected_headers.push_back(diag_header(pair, first, count));
      u_diag_sink.packets_expected++;
      command_write(`SEC_CMD_CAPTURE);
      while (u_diag_sink.packets == sent_before && !reset) @(posedge clk);
      if (u_diag_sink.packets == sent_before) begin
        fail($sformatf("%s: no packet before the run ended", what));
        break;
      end
      diag_impulse_captures_done++;
      wait_cycles(4);
      if (!diag_time_left(2)) break;
      mm_read(`SEC_REG_IRQ_STATUS, status);
      if (!status[`SEC_IRQ_CAPTURE_DONE]) fail($sformatf("%s: CAPTURE_DONE not set", what));
      mm_write(`SEC_REG_IRQ_STATUS, 32'd1 << `SEC_IRQ_CAPTURE_DONE);
      if (!diag_time_left(2)) break;
      diag_impulse_config(state, pair, first, count);
    end
    $display("impulse run %0d: %0d captures so far", runs - 1, diag_impulse_captures_done);
    while (!reset) @(posedge clk);
  end
endtask

task automatic test_impulse_diag(string name, int rate);
  fork
    diag_impulse_captures();
  join_none
  test_impulse(name, rate, 5);
endtask

// Echo taps from our own CANCEL turn with the partner silent, captured for
// every pair once the turn ends. The model check compares the packets, and
// dv.model.reflections locates the reflections in them.
task automatic test_diag_reflections(string name, int rate);
  int beats = REFLECT_CANCEL_BEATS;
  logic [31:0] steps = REFLECT_CANCEL_STEPS;
  void'($value$plusargs("reflect_beats=%d", beats));
  void'($value$plusargs("reflect_steps=%h", steps));
  test_begin({name, ".trace"});
  training_line("mid", rate);
  training_short(beats);
  mm_write(`SEC_REG_STEP0 + 2 * (3 * CLASS_ECHO + ROW_CANCEL), steps);
  mm_write(`SEC_REG_STEP0 + 2 * (3 * CLASS_NEXT + ROW_CANCEL), steps);
  ctrl_write(ctrl_training(rate, 1'b1, 1'b1));
  mm_write(`SEC_REG_IRQ_ENABLE, 32'd1 << `SEC_IRQ_CAPTURE_DONE);
  stream_start();
  training_start();
  wait_state(`SEC_ST_QUIET, 8 + FLUSH + beats + 100);
  freeze_set(1'b1);

  // Frozen, so each snapshot must equal the live window as well
  for (int p = 0; p < PAIRS; p++) begin
    logic [31:0] words[$];
    int mismatches = 0;
    diag_capture_run('{p, 0, ECHO_TAPS, 0, 40}, $sformatf("snapshot of pair %0d", p));
    diag_packet_words(words);
    for (int first = 0; first < ECHO_TAPS; first += `SEC_MM_MAX_BURST) begin
      int count = (ECHO_TAPS - first < `SEC_MM_MAX_BURST) ? ECHO_TAPS - first : `SEC_MM_MAX_BURST;
      u_mm.read_burst(`SEC_LIVE_BASE | (`SEC_OFS_ECHO + `SEC_ECHO_TAPS * p + first), count);
      for (int k = 0; k < count; k++)
        if (words[first + k] !== u_mm.rdata[k]) mismatches++;
    end
    if (mismatches != 0)
      fail($sformatf("snapshot of pair %0d differs from the live window in %0d taps", p, mismatches));
  end

  stream_stop();
  check_counts();
  test_end(name);
endtask

// Two CMD beats taken exactly gap cycles apart, with CAPTURE_CFG rewritten
// unchanged in between. Nothing else may be queued, so each beat is judged
// in the cycle it is taken.
task automatic diag_command_pair(logic [31:0] first, logic [31:0] second, int gap, logic [31:0] capture_cfg,
                                 logic [1:0] second_response, string what);
  int first_id, second_id, filler_id;
  wait (mm_jobs.size() == 0 && mm_jobs_done == mm_jobs_issued);
  u_mm.wait_idle();
  u_mm.issue_write(`SEC_REG_CMD, first, 4'hf, first_id);
  for (int slot = 1; slot < gap; slot++) u_mm.issue_write(`SEC_REG_CAPTURE_CFG, capture_cfg, 4'hf, filler_id);
  u_mm.issue_write(`SEC_REG_CMD, second, 4'hf, second_id);
  u_mm.wait_done(second_id);
  if (u_mm.taken_cycle[second_id] - u_mm.taken_cycle[first_id] != longint'(gap))
    fail($sformatf("%s: commands taken in cycles %0d and %0d", what, u_mm.taken_cycle[first_id],
                   u_mm.taken_cycle[second_id]));
  if (u_mm.result_resp[first_id][0] !== `SEC_RESP_OKAY)
    fail($sformatf("%s: first command answered %b", what, u_mm.result_resp[first_id][0]));
  if (u_mm.result_resp[second_id][0] !== second_response)
    fail($sformatf("%s: second command answered %b, expected %b", what, u_mm.result_resp[second_id][0],
                   second_response));
endtask

// A second capture or swap judged while an accepted one has yet to act is
// refused, so exactly one packet or one swap comes of each pair.
task automatic test_capture_back_to_back(string name, int rate);
  logic [31:0] capture = 32'd1 << `SEC_CMD_CAPTURE;
  logic [31:0] swap = diag_swap_command(`SEC_SWAP_RX);
  logic [31:0] start = 32'd1 << `SEC_CMD_START;
  logic [31:0] status;
  int unsigned sent_before;
  test_begin({name, ".trace"});
  training_line("mid", rate);
  training_short(DIAG_CANCEL_BEATS);
  mm_write(`SEC_REG_GEAR_LEN_0, 32'h0);
  step_write(CLASS_ECHO, ROW_CANCEL, DIAG_CANCEL_SHIFT);
  step_write(CLASS_NEXT, ROW_CANCEL, DIAG_CANCEL_SHIFT);
  ctrl_write(ctrl_training(rate, 1'b1, 1'b1));
  mm_write(`SEC_REG_IRQ_ENABLE, (32'd1 << `SEC_IRQ_CAPTURE_DONE) | (32'd1 << `SEC_IRQ_SWAP_DONE));
  stream_start();
  training_start();
  wait_state(`SEC_ST_CANCEL, 8 + FLUSH + 100);
  wait_beats(500);
  u_diag_sink.ready_pattern = 0;
  u_diag_sink.backpressure_percent = 30;

  // CAPTURE after CAPTURE, one to three cycles apart
  for (int gap = 1; gap <= 3; gap++) begin
    int first = 7 * gap;
    int count = 5 + 6 * gap;
    string what = $sformatf("CAPTURE %0d cycles after a CAPTURE", gap);
    sent_before = u_diag_sink.packets;
    mm_write(`SEC_REG_CAPTURE_CFG, diag_capture_cfg(gap, first, count));
    u_diag_sink.expected_headers.push_back(diag_header(gap, first, count));
    u_diag_sink.packets_expected++;
    diag_command_pair(capture, capture, gap, diag_capture_cfg(gap, first, count), `SEC_RESP_SLVERR, what);
    diag_capture_finish(sent_before, what);
    diag_done_cleared(what);
    wait_beats(60);
  end

  // SWAP after CAPTURE, one and two cycles apart
  for (int gap = 1; gap <= 2; gap++) begin
    string what = $sformatf("SWAP %0d cycles after a CAPTURE", gap);
    sent_before = u_diag_sink.packets;
    mm_write(`SEC_REG_CAPTURE_CFG, diag_capture_cfg(0, 3, 40));
    u_diag_sink.expected_headers.push_back(diag_header(0, 3, 40));
    u_diag_sink.packets_expected++;
    diag_command_pair(capture, swap, gap, diag_capture_cfg(0, 3, 40), `SEC_RESP_SLVERR, what);
    mm_read(`SEC_REG_STATUS, status);
    if (status[`SEC_STAT_SWAP_PENDING]) fail($sformatf("%s: refused swap shows SWAP_PENDING", what));
    diag_capture_finish(sent_before, what);
    diag_done_cleared(what);
    wait_beats(60);
  end

  // CAPTURE and SWAP right after SWAP
  sent_before = u_diag_sink.packets;
  diag_command_pair(swap, capture, 1, diag_capture_cfg(0, 3, 40), `SEC_RESP_SLVERR, "CAPTURE right after a SWAP");
  swap_wait_done();
  diag_command_pair(swap, swap, 1, diag_capture_cfg(0, 3, 40), `SEC_RESP_SLVERR, "SWAP right after a SWAP");
  swap_wait_done();
  mm_read(`SEC_REG_STATUS, status);
  if (status[`SEC_STAT_SWAP_PENDING] || status[`SEC_STAT_CAPTURE_BUSY])
    fail("a refused command left SWAP_PENDING or CAPTURE_BUSY");
  if (u_diag_sink.packets != sent_before) fail("a capture refused during a swap sent a packet");
  wait_beats(60);

  // SWAP right after START, then START right after SWAP, which waits for the swap
  diag_command_pair(start, swap, 1, diag_capture_cfg(0, 3, 40), `SEC_RESP_SLVERR, "SWAP right after a START");
  wait (train_state !== `SEC_ST_CANCEL);
  wait_state(`SEC_ST_CANCEL, 8 + FLUSH + 100);
  wait_beats(200);
  diag_command_pair(swap, start, 1, diag_capture_cfg(0, 3, 40), `SEC_RESP_OKAY, "START right after a SWAP");
  mm_read(`SEC_REG_STATUS, status);
  if (!status[`SEC_STAT_SWAP_PENDING]) fail("swap ended before its START was checked");
  swap_wait_done();
  wait (train_state !== `SEC_ST_CANCEL);
  wait_state(`SEC_ST_CANCEL, 8 + FLUSH + 100);
  wait_beats(200);

  stream_stop();
  check_counts();
  test_end(name);
endtask

task automatic run_diag_test(string name, output bit found);
  found = 1'b1;
  case (1'b1)
    name == "top_diag_capture_400": test_diag_capture(name, 400);
    name == "top_diag_capture_200": test_diag_capture(name, 200);
    name == "top_diag_reflections_full": test_diag_reflections(name, 200);
    name == "top_impulse_diag_400": test_impulse_diag(name, 400);
    name == "top_impulse_diag_200": test_impulse_diag(name, 200);
    name == "top_capture_back_to_back": test_capture_back_to_back(name, 400);
    default: found = 1'b0;
  endcase
endtask
