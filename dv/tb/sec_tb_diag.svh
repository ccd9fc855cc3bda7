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

// Snapshot timing around a stretch without beats. The group read of sample j
// is presented in T0(j + 31) + 16, and j0 is the first sample of the tap's
// group whose read comes in e + 4 or later, counting from j = -31.
localparam int DIAG_READ_LAG = 31;
localparam int DIAG_READ_DELAY = 16;
localparam int DIAG_SETTLE = 4;
localparam int DIAG_NO_SAMPLE = -(1 << 30);

function automatic int diag_rule_j0(int first, longint unsigned act);
  int used_first = (first >= ECHO_TAPS) ? 0 : first;
  for (int m = 0; m < sample_cycles.size(); m++) begin
    int j = m - DIAG_READ_LAG;
    if (((j - used_first) % 8 + 8) % 8 == 0 && sample_cycles[m] + DIAG_READ_DELAY >= act + DIAG_SETTLE)
      return j;
  end
  return DIAG_NO_SAMPLE;
endfunction

// Header symbol 1 of the last packet
function automatic int diag_packet_j0();
  int length = int'(u_diag_sink.packet_length[$]);
  int last = u_diag_sink.packet_data.size() - 1;
  return int'(u_diag_sink.packet_data[last-length+1][95:64]);
endfunction

// Planned MM writes and stream edges of one case, as cycle offsets from the
// edge the plan starts on. A write issued after edge k is taken in k + 1
// and acts in k + 4, and stream_on changed after edge k moves the first
// beat it touches to k + 2.
typedef struct {
  int offset;
  int kind;
  logic [`SEC_MM_ADDR_W-1:0] address;
  logic [31:0] data;
} diag_step_t;

localparam int DIAG_STEP_WRITE = 0;
localparam int DIAG_STEP_STREAM_OFF = 1;
localparam int DIAG_STEP_STREAM_ON = 2;

// Runs the plan and returns the cycle each write was taken in
task automatic diag_plan_run(diag_step_t steps[$], output longint unsigned taken[$]);
  int ids[$];
  int last = 0;
  foreach (steps[i]) if (steps[i].offset > last) last = steps[i].offset;
  taken.delete();
  for (int offset = 0; offset <= last; offset++) begin
    if (offset > 0) begin
      @(posedge clk);
      #0.1;
    end
    foreach (steps[i]) begin
      if (steps[i].offset != offset) continue;
      case (steps[i].kind)
        DIAG_STEP_STREAM_OFF: stream_on = 1'b0;
        DIAG_STEP_STREAM_ON: stream_on = 1'b1;
        default: begin
          int id;
          u_mm.issue_write(steps[i].address, steps[i].data, 4'hf, id);
          ids.push_back(id);
        end
      endcase
    end
  end
  foreach (ids[i]) begin
    u_mm.wait_done(ids[i]);
    taken.push_back(u_mm.taken_cycle[ids[i]]);
  end
endtask

// Starts the plan on an edge with no MM command queued or outstanding
task automatic diag_plan_align();
  wait (mm_jobs.size() == 0 && mm_jobs_done == mm_jobs_issued);
  u_mm.wait_idle();
  @(posedge clk);
  #0.1;
endtask

function automatic diag_step_t diag_write_step(int offset, logic [`SEC_MM_ADDR_W-1:0] address, logic [31:0] data);
  return '{offset, DIAG_STEP_WRITE, address, data};
endfunction

function automatic diag_step_t diag_stream_step(int offset, bit on);
  return '{offset, on ? DIAG_STEP_STREAM_ON : DIAG_STEP_STREAM_OFF, '0, '0};
endfunction

// Checks the packet header against the rule and returns the rule's j0
task automatic diag_j0_check(int first, longint unsigned act, string what, output int expected);
  int seen = diag_packet_j0();
  expected = diag_rule_j0(first, act);
  if (expected == DIAG_NO_SAMPLE) fail($sformatf("%s: no sample qualifies for j0", what));
  else if (seen != expected)
    fail($sformatf("%s: header j0 %0d, expected %0d (capture acts in %0d, first beat in %0d)", what, seen,
                   expected, act, sample_cycles.size() ? sample_cycles[0] : 0));
endtask

// Captures that act while the line is quiet after a one-cycle reset, or in
// its first beats. Each case gives FIRST and the cycles from the capture's
// action to the first beat.
typedef struct {
  int first;
  int lead;
} diag_reset_case_t;

task automatic test_capture_after_reset(string name);
  diag_reset_case_t cases[12] = '{
      '{59, 6}, '{57, 6}, '{58, 6}, '{60, 6}, '{56, 6}, '{61, 6}, '{63, 6}, '{57, 30},
      '{58, -12}, '{57, -13}, '{60, -15}, '{59, -20}
  };
  test_begin({name, ".trace"});
  set_rate(400);
  line_load("mid", 400);
  u_diag_sink.ready_pattern = 0;
  u_diag_sink.backpressure_percent = 30;

  foreach (cases[n]) begin
    int first = cases[n].first;
    int lead = cases[n].lead;
    int count = 9 - n % 3;
    int pair = 1 + n % 3;
    int expected;
    int unsigned sent_before = u_diag_sink.packets;
    longint unsigned taken[$];
    diag_step_t steps[$];
    string what = $sformatf("capture %0d after reset (FIRST %0d, first beat %0d cycles after it acts)", n,
                            first, lead);

    // One reset cycle, with the stream stopped at the edge that raises it
    @(posedge clk);
    stream_on <= 1'b0;
    reset <= 1'b1;
    @(posedge clk);
    reset <= 1'b0;
    #0.1;
    u_decision_sink.clear();
    u_txdac_sink.clear();
    mm_write(`SEC_REG_CAPTURE_CFG, diag_capture_cfg(pair, first, count));
    u_diag_sink.expected_headers.push_back(diag_header(pair, first, count));
    u_diag_sink.packets_expected++;

    diag_plan_align();
    steps.push_back(diag_write_step(lead >= -2 ? 0 : -2 - lead, `SEC_REG_CMD, 32'd1 << `SEC_CMD_CAPTURE));
    steps.push_back(diag_stream_step(lead >= -2 ? 2 + lead : 0, 1'b1));
    diag_plan_run(steps, taken);
    diag_capture_finish(sent_before, what, 1'b1, 400);
    if (sample_cycles.size() == 0 || longint'(sample_cycles[0]) - longint'(taken[0] + 3) != longint'(lead))
      fail($sformatf("%s: first beat not where planned", what));
    diag_j0_check(first, taken[0] + 3, what, expected);
    $display("%s: j0 %0d by the rule, %0d in the header", what, expected, diag_packet_j0());
  end

  // Past the flush, so the model check has decisions to compare
  wait_beats(FLUSH + 200);
  stream_stop();
  check_counts();
  test_end(name);
endtask

// Captures around a gap in both streams at 400 MBd, on a line adapting in
// CANCEL. Gap g leaves beat i - 1 in cycle k + 1 and beat i in k + g + 2, and
// the capture acts d cycles after beat i - 1. The target t picks FIRST so
// that the rule's j0 is sample i + t - 31, the read t after the gap.
typedef struct {
  int gap;
  int delay;
  int target;
} diag_gap_case_t;

// Position of the first read after beat i - 1 that a capture acting d
// cycles after it may take
function automatic int diag_gap_first_read(int gap, int delay);
  if (delay <= DIAG_READ_DELAY - DIAG_SETTLE) return delay - (DIAG_READ_DELAY - DIAG_SETTLE + 1);
  return (delay - gap - (DIAG_READ_DELAY - DIAG_SETTLE + 1) > 0) ?
      delay - gap - (DIAG_READ_DELAY - DIAG_SETTLE + 1) : 0;
endfunction

// Every gap gets a capture in its first cycle, one in its last and one 13
// to 15 cycles after beat i - 1. Targets cycle through the first four reads
// after the gap where the rule allows them.
function automatic void diag_gap_cases(ref diag_gap_case_t cases[$]);
  int gaps[10] = '{2, 3, 5, 6, 7, 9, 12, 13, 17, 21};
  int turn = 0;
  cases.delete();
  foreach (gaps[n]) begin
    int g = gaps[n];
    int delays[3] = '{1, g, 13 + g % 3};
    foreach (delays[m]) begin
      int low = diag_gap_first_read(g, delays[m]);
      int high = low + 7;
      int target;
      if (low <= 3 && high >= 0) begin
        int from = low > 0 ? low : 0;
        int to = high < 3 ? high : 3;
        target = from + turn % (to - from + 1);
        turn++;
      end else begin
        target = high;
      end
      cases.push_back('{g, delays[m], target});
    end
  end
endfunction

// Live echo of one pair in bursts; the model check compares the words.
task automatic diag_live_pair_read(int pair);
  for (int first = 0; first < ECHO_TAPS; first += `SEC_MM_MAX_BURST) begin
    int count = (ECHO_TAPS - first < `SEC_MM_MAX_BURST) ? ECHO_TAPS - first : `SEC_MM_MAX_BURST;
    u_mm.read_burst(`SEC_LIVE_BASE | (`SEC_OFS_ECHO + `SEC_ECHO_TAPS * pair + first), count);
  end
endtask

// After each capture the line is frozen a few updates after the hold ends
// and the captured pair's live echo is read. Every update decided from the
// gap's first cycle on is undefined, so the model compares only the words
// that no such update touched. A restart then clears the undefined state
// before the next case.
task automatic test_capture_gap(string name);
  int counts[7] = '{9, 4, 6, 1, 5, 2, 3};
  diag_gap_case_t cases[$];
  int hits[8] = '{default: 0};
  int outside = 0;
  logic [31:0] frozen_ctrl;
  test_begin({name, ".trace"});
  training_line("mid", 400);
  training_short(DIAG_CANCEL_BEATS);
  mm_write(`SEC_REG_GEAR_LEN_0, 32'h0);
  step_write(CLASS_ECHO, ROW_CANCEL, DIAG_CANCEL_SHIFT);
  step_write(CLASS_NEXT, ROW_CANCEL, DIAG_CANCEL_SHIFT);
  ctrl_write(ctrl_training(400, 1'b1, 1'b1));
  frozen_ctrl = ctrl_written;
  frozen_ctrl[`SEC_CTRL_FREEZE] = 1'b1;
  stream_start();
  u_diag_sink.ready_pattern = 0;
  u_diag_sink.backpressure_percent = 20;

  diag_gap_cases(cases);
  foreach (cases[n]) begin
    int g = cases[n].gap;
    int d = cases[n].delay;
    int t = cases[n].target;
    int pair = n % PAIRS;
    int count = counts[n % 7];
    int beats_before, beat_i, first, last_read, freeze_at, expected;
    longint unsigned taken[$];
    diag_step_t steps[$];
    int unsigned sent_before;
    string what;

    training_start();
    wait_state(`SEC_ST_CANCEL, 8 + FLUSH + 100);
    wait_beats(150);

    // The hold and a few updates after it end before the decision cycle of
    // beat i + 18, whose residual is the first one the gap leaves undefined.
    if (t + count > 13) count = 13 - t;
    diag_plan_align();
    beats_before = sample_cycles.size();
    beat_i = beats_before + 4;
    first = 8 * ((3 * n) % 6) + ((beat_i + t - DIAG_READ_LAG) % 8 + 8) % 8;
    what = $sformatf("capture %0d (gap %0d, acting %0d cycles after the last beat before it, FIRST %0d, COUNT %0d)",
                     n, g, d, first, count);
    last_read = t + count - 1;
    freeze_at = (last_read >= 0 ? g + 2 + last_read : 2 + last_read) + DIAG_READ_DELAY - 1 + 5;
    sent_before = u_diag_sink.packets;
    u_diag_sink.expected_headers.push_back(diag_header(pair, first, count));
    u_diag_sink.packets_expected++;
    steps.push_back(diag_stream_step(3, 1'b0));
    steps.push_back(diag_stream_step(3 + g, 1'b1));
    steps.push_back(diag_write_step(d - 1, `SEC_REG_CAPTURE_CFG, diag_capture_cfg(pair, first, count)));
    steps.push_back(diag_write_step(d, `SEC_REG_CMD, 32'd1 << `SEC_CMD_CAPTURE));
    steps.push_back(diag_write_step(3 + freeze_at - 4, `SEC_REG_CTRL, frozen_ctrl));
    diag_plan_run(steps, taken);
    diag_capture_finish(sent_before, what, 1'b0, 400);
    if (sample_cycles.size() < beat_i + 1 || sample_cycles[beat_i-1] != taken[1] + 3 - d ||
        sample_cycles[beat_i] != sample_cycles[beat_i-1] + g + 1)
      fail($sformatf("%s: gap or capture not where planned", what));
    diag_j0_check(first, taken[1] + 3, what, expected);
    if (expected != DIAG_NO_SAMPLE) begin
      int read = expected + DIAG_READ_LAG - beat_i;
      if (read >= 0 && read < 8) hits[read]++;
      else outside++;
      $display("%s: j0 %0d by the rule (read %0d after the gap), %0d in the header", what, expected, read,
               diag_packet_j0());
    end
    diag_live_pair_read(pair);
    ctrl_write(ctrl_written);
  end

  // The sweep must reach each of the first four reads after the gap
  for (int read = 0; read < 4; read++)
    if (hits[read] == 0) fail($sformatf("no case put j0 on read %0d after the gap", read));
  if (outside == 0) fail("no case put j0 before the gap");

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
    name == "top_diag_capture_reset": test_capture_after_reset(name);
    name == "top_diag_capture_gap": test_capture_gap(name);
    default: found = 1'b0;
  endcase
endtask
