// Adaptation and start-up tests, included in sec_tb

localparam int CLASS_ECHO = 0;
localparam int CLASS_NEXT = 1;
localparam int CLASS_FEXT = 2;
localparam int CLASS_FFE = 3;
localparam int CLASS_DFE = 4;
localparam int CLASSES = 5;
localparam int ROW_CANCEL = 0;
localparam int ROW_EQUALIZE = 1;
localparam int ROW_TRACK = 2;

string class_name[CLASSES] = '{"echo", "NEXT", "FEXT", "FFE", "DFE"};

// Beats in each of CANCEL, QUIET and EQUALIZE, and the most a start-up may take
localparam int PHASE_BEATS = 4096;
localparam int STARTUP_BEATS = 8 + FLUSH + 3 * PHASE_BEATS + 200;

// CTRL as last written, so FREEZE and FILTERED_ERROR can be flipped alone
logic [31:0] ctrl_written;

task automatic ctrl_write(logic [31:0] value);
  ctrl_written = value;
  mm_write(`SEC_REG_CTRL, value);
endtask

// A failed check goes to IDLE rather than round again, so it shows at once
function automatic logic [31:0] ctrl_training(int rate, bit master, bit filtered);
  logic [31:0] value = ctrl_value(rate);
  value[`SEC_CTRL_MASTER] = master;
  value[`SEC_CTRL_AUTO_RETRAIN] = 1'b0;
  value[`SEC_CTRL_FILTERED] = filtered;
  return value;
endfunction

task automatic freeze_set(bit frozen);
  logic [31:0] value = ctrl_written;
  value[`SEC_CTRL_FREEZE] = frozen;
  ctrl_write(value);
endtask

task automatic filtered_set(bit filtered);
  logic [31:0] value = ctrl_written;
  value[`SEC_CTRL_FILTERED] = filtered;
  ctrl_write(value);
endtask

// One shift for all eight gears of a class in one phase row
task automatic step_write(int filter_class, int row, int shift);
  logic [31:0] word = 0;
  for (int gear = 0; gear < 4; gear++) word[8*gear+:5] = 5'(shift);
  mm_write(`SEC_REG_STEP0 + 2 * (3 * filter_class + row), word);
  mm_write(`SEC_REG_STEP0 + 2 * (3 * filter_class + row) + 1, word);
endtask

// Short phases and checks that pass on any progress. Phases of 4,096 beats
// are about the shortest in which the cancellers gain enough at the reset
// steps for CANCEL to pass reliably.
task automatic training_short(int phase_beats);
  mm_write(`SEC_REG_CANCEL_LEN, phase_beats);
  mm_write(`SEC_REG_EQUALIZE_LEN, phase_beats);
  mm_write(`SEC_REG_GEAR_LEN_0, phase_beats / 4);
  mm_write(`SEC_REG_GEAR_LEN_1, gear_len_1_word(phase_beats / 4));
  mm_write(`SEC_REG_GEAR_LEN_2, phase_beats / 4);
  training_checks_open();
endtask

// Checks that pass on any progress: CANCEL needs some cancellation, EQUALIZE
// an MSE below saturation, and TRACK never declares divergence
task automatic training_checks_open();
  mm_write(`SEC_REG_CANCEL_CHECK, 32'h0);
  mm_write(`SEC_REG_MSE_EQ, 32'h00ff_ffff);
  mm_write(`SEC_REG_MSE_DIV, 32'h00ff_ffff);
endtask

// The reduced build gets a line it can cancel completely, and the partner
// follows our train_state from here on.
string line_cable = "mid";
int line_rate = 400;

task automatic training_line(string cable, int rate);
  line_cable = cable;
  line_rate  = rate;
  line_setup(cable, rate);
  u_cable.truncate(ECHO_TAPS, NEXT_TAPS);
  u_far.follow_state = 1'b1;
  u_pcs.follow_state = 1'b1;
endtask

// train_state by the beats it lasted, from the first cycle after reset
typedef struct {
  logic [`SEC_STATE_W-1:0] state;
  longint unsigned cycle;
  int beats;
} state_visit_t;

state_visit_t state_visits[$];
int retrain_requests = 0;

always @(posedge clk) begin
  if (reset) begin
    state_visits.delete();
    retrain_requests <= 0;
  end else begin
    if (state_visits.size() == 0 || state_visits[$].state != train_state)
      state_visits.push_back('{train_state, cycle, 0});
    if (s_sample_valid) state_visits[$].beats++;
    if (retrain_req) retrain_requests <= retrain_requests + 1;
  end
end

function automatic string state_name(logic [`SEC_STATE_W-1:0] state);
  case (state)
    `SEC_ST_IDLE:     return "IDLE";
    `SEC_ST_INIT:     return "INIT";
    `SEC_ST_CANCEL:   return "CANCEL";
    `SEC_ST_QUIET:    return "QUIET";
    `SEC_ST_EQUALIZE: return "EQUALIZE";
    `SEC_ST_TRACK:    return "TRACK";
    `SEC_ST_EXCHANGE: return "EXCHANGE";
    default:          return $sformatf("state %0d", state);
  endcase
endfunction

// START, then INIT within the few cycles a command takes to act
task automatic training_start();
  command_write(`SEC_CMD_START);
  for (int wait_count = 0; train_state !== `SEC_ST_INIT; wait_count++) begin
    if (wait_count == 16) begin
      fail($sformatf("START left train_state at %s", state_name(train_state)));
      return;
    end
    @(posedge clk);
  end
endtask

// Waits for a state, failing if training drops to IDLE or takes too long
task automatic wait_state(logic [`SEC_STATE_W-1:0] state, int max_beats);
  longint unsigned limit = u_sample_source.beats + max_beats;
  while (train_state !== state) begin
    if (train_state === `SEC_ST_IDLE) begin
      fail($sformatf("training fell back to IDLE while waiting for %s", state_name(state)));
      return;
    end
    if (u_sample_source.beats >= limit) begin
      fail($sformatf("no %s within %0d beats, train_state %s", state_name(state), max_beats,
                     state_name(train_state)));
      return;
    end
    @(posedge clk);
  end
endtask

// Stops the line without reset and lets the last decisions leave
task automatic stream_stop();
  @(posedge clk);
  stream_on <= 1'b0;
  wait_cycles(2 * `SEC_LAT_CYCLES);
endtask

// Every mapped word of the set's addresses, read from the live or shadow window
logic [31:0] window_values[int];

task automatic window_read(logic [`SEC_MM_ADDR_W-1:0] base);
  int i = 0;
  window_values.delete();
  while (i < coef_set.size()) begin
    int count = 0;
    if (coef_set[i].address < `SEC_LIVE_BASE) begin
      i++;
      continue;
    end
    while (i + count < coef_set.size() && count < `SEC_MM_MAX_BURST &&
           coef_set[i+count].address == coef_set[i].address + count)
      count++;
    u_mm.read_burst(base | coef_set[i].address[`SEC_WIN_OFS_W-1:0], count);
    for (int k = 0; k < count; k++) begin
      if (u_mm.rresp[k] !== `SEC_RESP_OKAY)
        fail($sformatf("window word %h answered %b", base | coef_set[i+k].address[`SEC_WIN_OFS_W-1:0],
                       u_mm.rresp[k]));
      window_values[int'(coef_set[i+k].address[`SEC_WIN_OFS_W-1:0])] = u_mm.rdata[k];
    end
    i += count;
  end
endtask

function automatic int class_of(int offset);
  if (offset < `SEC_OFS_NEXT) return CLASS_ECHO;
  if (offset < `SEC_OFS_FEXT) return CLASS_NEXT;
  if (offset < `SEC_OFS_FFE) return CLASS_FEXT;
  if (offset < `SEC_OFS_DFE) return CLASS_FFE;
  return CLASS_DFE;
endfunction

// Every filter must have words that differ from the set after adaptation
task automatic window_moved(string what);
  int moved[CLASSES];
  string text = "";
  foreach (moved[c]) moved[c] = 0;
  foreach (coef_set[i]) begin
    int offset = int'(coef_set[i].address[`SEC_WIN_OFS_W-1:0]);
    if (coef_set[i].address < `SEC_LIVE_BASE || !window_values.exists(offset)) continue;
    if (window_values[offset] !== coef_set[i].data) moved[class_of(offset)]++;
  end
  foreach (moved[c]) begin
    text = {text, $sformatf(" %s %0d", class_name[c], moved[c])};
    if (moved[c] == 0 && (c != CLASS_DFE || THP == 0))
      fail($sformatf("%s: no %s coefficient moved", what, class_name[c]));
  end
  $display("%s, words moved:%s", what, text);
endtask

// Monitors and status, read with the line idle
task automatic monitors_read(output logic [31:0] status);
  logic [31:0] mse, snr, irq_status;
  for (int p = 0; p < PAIRS; p++) begin
    mm_read(`SEC_REG_MSE0 + p, mse);
    mm_read(`SEC_REG_SNR0 + p, snr);
    $display("pair %0d: MSE %0.5f, SNR %0.2f dB", p, real'(mse) / 65536.0, real'(snr) / 256.0);
  end
  mm_read(`SEC_REG_STATUS, status);
  mm_read(`SEC_REG_IRQ_STATUS, irq_status);
  $display("STATUS %h, IRQ_STATUS %h", status, irq_status);
endtask

// Decisions against the far-end levels over the last beats taken
task automatic recent_pair_errors(int beats, output int errors[PAIRS], output int compared);
  int first = u_decision_sink.beat_data.size() - beats;
  compared = 0;
  for (int p = 0; p < PAIRS; p++) errors[p] = 0;
  if (first < FLUSH + FFE_PRE) first = FLUSH + FFE_PRE;
  for (int b = first; b < u_decision_sink.beat_data.size(); b++) begin
    int n = b - FFE_PRE;
    if (n < FAR_DELAY || n - FAR_DELAY >= far_sent.size()) continue;
    compared++;
    for (int p = 0; p < PAIRS; p++) begin
      int index = int'(u_decision_sink.beat_data[b][`SEC_DEC_W*p+`SEC_SOFT_W+:`SEC_SYM_IDX_W]);
      int sent = int'($signed(far_sent[n-FAR_DELAY][`SEC_LEVEL_W*p+:`SEC_LEVEL_W]));
      if (2 * index - 15 != sent) errors[p]++;
    end
  end
endtask

task automatic report_recent_errors(int beats, string what, output int errors_seen);
  int errors[PAIRS];
  int compared;
  recent_pair_errors(beats, errors, compared);
  errors_seen = 0;
  for (int p = 0; p < PAIRS; p++) errors_seen += errors[p];
  $display("%s: %0d symbol errors in %0d", what, errors_seen, compared * PAIRS);
endtask

// At most 1 % symbol errors on each pair, as on a link
task automatic pair_errors_check(int beats, string what);
  int errors[PAIRS];
  int compared;
  recent_pair_errors(beats, errors, compared);
  if (compared == 0) fail($sformatf("%s: no decisions to compare", what));
  for (int p = 0; p < PAIRS; p++) begin
    $display("%s: pair %0d %0d symbol errors in %0d", what, p, errors[p], compared);
    if (errors[p] * 100 > compared)
      fail($sformatf("%s: %0d symbol errors on pair %0d in %0d, above 1 %%", what, errors[p], p,
                     compared));
  end
endtask

// The slave holds the first precursor tap in EQUALIZE and TRACK. We hold it
// at the mean of the set's four values, so the swapped set stays close.
task automatic ffe_hold_from_set();
  longint total = 0;
  int count = 0;
  foreach (coef_set[i]) begin
    int offset = int'(coef_set[i].address[`SEC_WIN_OFS_W-1:0]);
    if (coef_set[i].address < `SEC_LIVE_BASE || class_of(offset) != CLASS_FFE) continue;
    if ((offset - `SEC_OFS_FFE) % `SEC_FFE_TAPS != FFE_PRE - 1) continue;
    total += longint'($signed(coef_set[i].data));
    count++;
  end
  if (count == 0) return;
  mm_write(`SEC_REG_FFE_HOLD, (32'd1 << 31) | (32'(total / count) & ((32'd1 << `SEC_COEF_W) - 1)));
endtask

// TIMING_CFG at its reset gains with the given pairs feeding the detector.
// With no pair the detector output is 0 and a slave holds its phase. We
// start slaves that way because these short start-ups do not bring the
// slicer error inside the detector's gate, so the loop cannot acquire
// during them.
task automatic timing_pairs(logic [3:0] pairs);
  mm_write(`SEC_REG_TIMING_CFG, 32'h0010_0800 | 32'(pairs));
endtask

// From IDLE to TRACK on a cable, with the set of that cable in the shadow bank.
// The FFE tracks at shift 24 on every gear, because shift 20 walked away
// from the mid-cable set within a few thousand symbols.
task automatic training_to_track(string cable, int rate, bit master);
  training_line(cable, rate);
  training_short(PHASE_BEATS);
  step_write(CLASS_FFE, ROW_TRACK, 24);
  ctrl_write(ctrl_training(rate, master, 1'b1));
  if (!master) begin
    ffe_hold_from_set();
    timing_pairs(4'h0);
  end
  stream_start();
  training_start();
  if (THP != 0) begin
    wait_state(`SEC_ST_EXCHANGE, STARTUP_BEATS);
    exchange_as_software(cable, rate);
  end
  wait_state(`SEC_ST_TRACK, STARTUP_BEATS);
endtask

// The set swapped in during TRACK. A slave's timing loop starts from there.
// In the THP build the armed precoder swap of TRACK entry must end first,
// because the shadow bank refuses writes while it runs. The partner's
// precoder then takes the cable's partner set, which is the only one the
// loaded receive set fits.
task automatic set_swap_in();
  if (THP != 0) begin
    swap_wait_done();
    thp_receive_set_load(line_cable, line_rate);
  end
  swap_request(`SEC_SWAP_RX);
  if (THP != 0) thp_partner_set_load(line_cable, line_rate);
  swap_wait_done();
  if (!ctrl_written[`SEC_CTRL_MASTER]) begin
    mse_settle_wait();
    timing_pairs(4'hf);
  end
endtask

// Lock needs every selected pair's MSE below LOCK_MSE, and the MSE average
// still holds the short start-up's error when the set comes in (several
// level squared in the THP build). We select the detector pairs once it has
// fallen below, and fail the test if it has not within MSE_SETTLE beats.
localparam int MSE_SETTLE = 8192;

task automatic mse_settle_wait();
  longint unsigned start = u_sample_source.beats;
  logic [31:0] threshold, mse;
  bit above;
  mm_read(`SEC_REG_LOCK_MSE, threshold);
  forever begin
    above = 1'b0;
    for (int p = 0; p < PAIRS; p++) begin
      mm_read(`SEC_REG_MSE0 + p, mse);
      if (mse >= threshold) above = 1'b1;
    end
    if (!above || u_sample_source.beats >= start + MSE_SETTLE) break;
    wait_beats(128);
  end
  $display("MSE %s LOCK_MSE %0d beats after the swap", above ? "still above" : "below",
           u_sample_source.beats - start);
  if (above) fail($sformatf("MSE not below LOCK_MSE %h within %0d beats of the swap", threshold, MSE_SETTLE));
endtask

// Freeze, stop the line and read back the live window, the monitors and status
task automatic adapt_finish(string what);
  logic [31:0] status;
  freeze_set(1'b1);
  stream_stop();
  check_counts();
  window_read(`SEC_LIVE_BASE);
  window_moved(what);
  monitors_read(status);
  if (status[`SEC_STAT_STATE_LSB+:`SEC_STATE_W] !== `SEC_ST_TRACK)
    fail($sformatf("STATUS.TRAIN_STATE %0d at the end, expected TRACK",
                   status[`SEC_STAT_STATE_LSB+:`SEC_STATE_W]));
  if (!status[`SEC_STAT_FROZEN]) fail("STATUS.FROZEN low with CTRL.FREEZE set");
  if (status[`SEC_STAT_SWAP_PENDING]) fail("STATUS.SWAP_PENDING high at the end");
endtask

// Adaptation from the mid-cable set, swapped in during TRACK
task automatic test_adapt(string name, int rate, bit master, int track_beats, int canceller_shift);
  int symbol_errors;
  test_begin({name, ".trace"});
  if (canceller_shift != 0) begin
    step_write(CLASS_ECHO, ROW_TRACK, canceller_shift);
    step_write(CLASS_NEXT, ROW_TRACK, canceller_shift);
  end
  training_to_track("mid", rate, master);
  set_swap_in();
  wait_beats(track_beats);
  report_recent_errors(track_beats / 4, "TRACK after the swap", symbol_errors);
  if (symbol_errors * 100 > track_beats / 4 * PAIRS)
    fail("more than 1 % symbol errors while tracking from the mid-cable set");
  adapt_finish("live window after adaptation");
  test_end(name);
endtask

// Receive swaps to perturbed copies of the set while adaptation runs
task automatic test_swap_adapt(string name, int rate, bit master);
  test_begin({name, ".trace"});
  step_write(CLASS_ECHO, ROW_TRACK, 14);
  step_write(CLASS_NEXT, ROW_TRACK, 14);
  training_to_track("mid", rate, master);
  set_swap_in();
  for (int round = 0; round < 3; round++) begin
    logic [31:0] status;
    wait_beats(FLUSH + 300);
    coef_set_perturb(41 + round);
    coef_set_load(1'b1);
    swap_request(`SEC_SWAP_RX);
    swap_wait_done();
    mm_read(`SEC_REG_STATUS, status);
    if (status[`SEC_STAT_FROZEN]) fail($sformatf("adaptation still frozen after swap %0d", round));
  end
  wait_beats(FFE_TAPS + DFE_TAPS + 500);
  adapt_finish("live window after the swaps");
  test_end(name);
endtask

// Clip burst on the pairs in pairs_mask, as the ADC delivers it
task automatic clip_burst(logic [`SEC_PAIRS-1:0] pairs_mask, int beats);
  @(posedge clk);
  u_adc.burst_pairs = pairs_mask;
  u_adc.burst_beats = beats;
endtask

// Rail samples the ADC has sent per pair, up to the last clearing of the
// counters. The line itself may clip now and then, so the burst is not all.
longint unsigned rails_cleared[PAIRS] = '{default: 0};

task automatic clip_check(logic [`SEC_PAIRS-1:0] pairs_mask, string what);
  logic [31:0] data;
  logic [`SEC_PAIRS-1:0] flagged = '0;
  for (int p = 0; p < PAIRS; p++) begin
    longint unsigned expected = u_adc.rail_samples[p] - rails_cleared[p];
    if (pairs_mask[p] && expected == 0) fail($sformatf("%s: no burst on pair %0d", what, p));
    flagged[p] = expected != 0;
    mm_read(`SEC_REG_CLIP_COUNT0 + p, data);
    if (data !== 32'(expected))
      fail($sformatf("%s: CLIP_COUNT_%0d reads %0d, expected %0d", what, p, data, expected));
    mm_write(`SEC_REG_CLIP_COUNT0 + p, 32'h0);
    rails_cleared[p] = u_adc.rail_samples[p];
  end
  mm_read(`SEC_REG_IRQ_STATUS, data);
  if (data[`SEC_IRQ_CLIP_LSB+:`SEC_PAIRS] !== flagged)
    fail($sformatf("%s: CLIP bits %b, expected %b", what, data[`SEC_IRQ_CLIP_LSB+:`SEC_PAIRS],
                   flagged));
  mm_write(`SEC_REG_IRQ_STATUS, 32'((1 << `SEC_PAIRS) - 1) << `SEC_IRQ_CLIP_LSB);
endtask

function automatic bit ffe_words_equal(logic [31:0] first[int], logic [31:0] second[int]);
  foreach (first[offset]) if (!second.exists(offset) || second[offset] !== first[offset]) return 1'b0;
  return 1'b1;
endfunction

// The live FFE, which moves every symbol while adaptation runs
task automatic ffe_read(output logic [31:0] values[int]);
  values.delete();
  for (int p = 0; p < PAIRS; p++) begin
    u_mm.read_burst(`SEC_LIVE_BASE | (`SEC_OFS_FFE + `SEC_FFE_TAPS * p), FFE_TAPS);
    for (int k = 0; k < FFE_TAPS; k++) values[`SEC_FFE_TAPS*p+k] = u_mm.rdata[k];
  end
endtask

task automatic frozen_expect(bit expected, string what);
  logic [31:0] status;
  mm_read(`SEC_REG_STATUS, status);
  if (status[`SEC_STAT_FROZEN] !== expected)
    fail($sformatf("%s: STATUS.FROZEN %b, expected %b", what, status[`SEC_STAT_FROZEN], expected));
endtask

// A clip burst in TRACK freezes adaptation for CLIP_CFG.HOLDOFF symbols
task automatic test_clip_adapt(string name, int rate);
  localparam int HOLDOFF = 1024;
  localparam int BURST = 12;
  logic [31:0] held_first[int], held_later[int], resumed[int];
  test_begin({name, ".trace"});
  mm_write(`SEC_REG_CLIP_CFG, (32'(HOLDOFF) << 16) | 32'h1ff);
  training_to_track("mid", rate, 1'b1);
  set_swap_in();
  wait_beats(1000);

  clip_burst(4'b0101, BURST);
  wait_beats(BURST + 16);
  frozen_expect(1'b1, "in the hold-off");
  ffe_read(held_first);
  wait_beats(100);
  ffe_read(held_later);
  if (!ffe_words_equal(held_first, held_later)) fail("live FFE moved in the hold-off");
  clip_check(4'b0101, "after the burst");

  wait_beats(HOLDOFF);
  frozen_expect(1'b0, "after the hold-off");
  wait_beats(200);
  ffe_read(resumed);
  if (ffe_words_equal(held_later, resumed)) fail("live FFE did not move after the hold-off");
  wait_beats(1000);
  adapt_finish("live window after the clip");
  test_end(name);
endtask

// Clip bursts during receive swaps: one hold-off ends before the swap, one after
task automatic test_clip_swap(string name, int rate);
  localparam int BURST = 6;
  int holdoff[2] = '{32, 2048};
  test_begin({name, ".trace"});
  training_to_track("mid", rate, 1'b1);
  set_swap_in();
  wait_beats(500);

  foreach (holdoff[round]) begin
    logic [`SEC_PAIRS-1:0] pairs_mask = 4'b0010 << (2 * round);
    mm_write(`SEC_REG_CLIP_CFG, (32'(holdoff[round]) << 16) | 32'h1ff);
    coef_set_perturb(7 + round);
    coef_set_load(1'b1);
    swap_request(`SEC_SWAP_RX);
    clip_burst(pairs_mask, BURST);
    swap_wait_done();
    frozen_expect(round != 0, $sformatf("swap %0d just ended", round));
    clip_check(pairs_mask, $sformatf("swap %0d", round));
    wait_beats(holdoff[round]);
    frozen_expect(1'b0, $sformatf("after hold-off %0d", round));
    wait_beats(500);
  end
  adapt_finish("live window after the swaps");
  test_end(name);
endtask

// Start-up from reset with AUTO_START, registers written during INIT. Every
// phase must last its length in beats, in the order of the role.
task automatic train_startup(int rate, bit master, int track_beats);
  logic [`SEC_STATE_W-1:0] order[$];
  int symbol_errors;
  logic [31:0] status, irq_status;
  int length;
  apply_reset(16, 1'b0);
  u_decision_sink.clear();
  u_txdac_sink.clear();
  if (train_state !== `SEC_ST_IDLE)
    fail($sformatf("train_state %s in the first cycle after reset", state_name(train_state)));
  @(posedge clk);
  #0.1;
  if (train_state !== `SEC_ST_INIT)
    fail($sformatf("train_state %s after reset with AUTO_START, expected INIT",
                   state_name(train_state)));
  restore_registers(rate);
  training_short(PHASE_BEATS);
  begin
    logic [31:0] value = ctrl_training(rate, master, 1'b1);
    value[`SEC_CTRL_AUTO_RETRAIN] = 1'b1;
    ctrl_write(value);
  end
  if (!master) timing_pairs(4'h0);
  stream_start();
  wait_state(`SEC_ST_TRACK, STARTUP_BEATS);
  wait_beats(track_beats);
  report_recent_errors(track_beats / 2, $sformatf("%s TRACK", master ? "master" : "slave"),
                       symbol_errors);
  $display("phase_code %0d, far-end sampling phase %0d with %0d symbols slipped", phase_code,
           far_phase, far_slip);

  // Phase order and lengths
  order = master ? '{`SEC_ST_IDLE, `SEC_ST_INIT, `SEC_ST_CANCEL, `SEC_ST_QUIET,
                     `SEC_ST_EQUALIZE, `SEC_ST_TRACK}
                 : '{`SEC_ST_IDLE, `SEC_ST_INIT, `SEC_ST_QUIET, `SEC_ST_CANCEL,
                     `SEC_ST_EQUALIZE, `SEC_ST_TRACK};
  if (state_visits.size() != order.size())
    fail($sformatf("%0d states visited, expected %0d", state_visits.size(), order.size()));
  foreach (state_visits[i]) begin
    $display("%s from cycle %0d, %0d beats", state_name(state_visits[i].state),
             state_visits[i].cycle, state_visits[i].beats);
    if (i >= order.size()) continue;
    if (state_visits[i].state !== order[i])
      fail($sformatf("state %0d is %s, expected %s", i, state_name(state_visits[i].state),
                     state_name(order[i])));
    length = (order[i] == `SEC_ST_INIT) ? 8 + FLUSH : PHASE_BEATS;
    if (order[i] != `SEC_ST_IDLE && order[i] != `SEC_ST_TRACK && state_visits[i].beats != length)
      fail($sformatf("%s lasted %0d beats, expected %0d", state_name(order[i]),
                     state_visits[i].beats, length));
  end
  if (retrain_requests != 0) fail($sformatf("retrain_req raised %0d times", retrain_requests));

  freeze_set(1'b1);
  stream_stop();
  check_counts();
  window_read(`SEC_LIVE_BASE);
  monitors_read(status);
  mm_read(`SEC_REG_IRQ_STATUS, irq_status);
  if (!irq_status[`SEC_IRQ_TRAIN_DONE]) fail("IRQ_STATUS.TRAIN_DONE not set in TRACK");
  if (irq_status[`SEC_IRQ_TRAIN_FAIL] || irq_status[`SEC_IRQ_DIVERGE])
    fail($sformatf("IRQ_STATUS %h shows a failed start-up", irq_status));
endtask

task automatic test_train_short(string name, int rate);
  test_begin({name, ".trace"});
  training_line("mid", rate);
  train_startup(rate, 1'b1, 2000);
  train_startup(rate, 1'b0, 2000);
  test_end(name);
endtask

// Filtered against plain slicer error for echo and NEXT, with the FFE fixed at
// 0.6, 1, 0.6 around the main tap. The far end is one tap at 1 / 0.6 level
// units and we decide on its first arrival, so the DFE takes the other two
// cursors and decisions stay right. Trim gain 1/8 keeps the ADC noise well
// below a level unit at the slicer. The echo starts FE_ECHO_OFFSET LSB off
// its true taps with alternating sign, and NEXT starts on its true taps and
// adapts at the reset step.
localparam int FE_GAIN = 128;
localparam int FE_ECHO_OFFSET = 16;
localparam int FE_READINGS = 4;
localparam int FE_INTERVAL = 4000;
localparam int FE_SHIFT = 16;

int fe_true[int];

function automatic int cable_coef(int response, int fraction);
  longint scaled = longint'(response) * FE_GAIN * (longint'(1) << fraction) >>> `SEC_GAIN_FRAC;
  return int'((scaled + (longint'(1) << (u_cable.shift - 1))) >>> u_cable.shift);
endfunction

function automatic int aggressor(int victim, int slot);
  return slot < victim ? slot : slot + 1;
endfunction

task automatic filtered_error_set();
  int index[int];
  coef_set_identity();
  foreach (coef_set[i]) index[int'(coef_set[i].address[`SEC_WIN_OFS_W-1:0])] = i;
  fe_true.delete();
  for (int p = 0; p < PAIRS; p++) begin
    for (int k = 0; k < ECHO_TAPS; k++) begin
      int offset = `SEC_OFS_ECHO + `SEC_ECHO_TAPS * p + k;
      fe_true[offset] = cable_coef(u_cable.echo[u_cable.echo_index(p, k)], `SEC_CANCEL_FRAC);
      coef_set[index[offset]].data =
          coef_extend(32'(fe_true[offset] + ((k % 2 == 0) ? FE_ECHO_OFFSET : -FE_ECHO_OFFSET)));
    end
    for (int s = 0; s < 3; s++)
    for (int k = 0; k < NEXT_TAPS; k++) begin
      int offset = `SEC_OFS_NEXT + `SEC_NEXT_TAPS * (3 * p + s) + k;
      int q = aggressor(p, s);
      coef_set[index[offset]].data =
          coef_extend(32'(cable_coef(u_cable.next[u_cable.next_index(q, p, k)], `SEC_CANCEL_FRAC)));
    end
    coef_set[index[`SEC_OFS_FFE+`SEC_FFE_TAPS*p+FFE_PRE-1]].data = 32'd19661;
    coef_set[index[`SEC_OFS_FFE+`SEC_FFE_TAPS*p+FFE_PRE+1]].data = 32'd19661;
    coef_set[index[`SEC_OFS_DFE+`SEC_DFE_TAPS*p]].data = 32'd27307;
    coef_set[index[`SEC_OFS_DFE+`SEC_DFE_TAPS*p+1]].data = 32'd16384;
  end
endtask

// Mean over pairs of the alternating part and the rms of the live echo
// error, in LSB of the 18-bit coefficient
task automatic echo_error(output real alternating, output real rms);
  alternating = 0.0;
  rms = 0.0;
  for (int p = 0; p < PAIRS; p++) begin
    for (int first = 0; first < ECHO_TAPS; first += `SEC_MM_MAX_BURST) begin
      int count = ECHO_TAPS - first < `SEC_MM_MAX_BURST ? ECHO_TAPS - first : `SEC_MM_MAX_BURST;
      int base = `SEC_OFS_ECHO + `SEC_ECHO_TAPS * p + first;
      u_mm.read_burst(`SEC_LIVE_BASE | base, count);
      for (int k = 0; k < count; k++) begin
        real error = real'($signed(u_mm.rdata[k]) - fe_true[base+k]);
        alternating += ((first + k) % 2 == 0) ? error : -error;
        rms += error * error;
      end
    end
  end
  alternating /= real'(PAIRS * ECHO_TAPS);
  rms = $sqrt(rms / real'(PAIRS * ECHO_TAPS));
endtask

task automatic filtered_error_run(bit filtered, output real first, output real last);
  real alternating, rms;
  string mode = filtered ? "filtered" : "plain";
  freeze_set(1'b1);
  filtered_set(filtered);
  coef_set_load(1'b1);
  swap_request(`SEC_SWAP_RX);
  swap_wait_done();
  echo_error(alternating, rms);
  $display("%s error, start: alternating %0.2f LSB, rms %0.2f LSB", mode, alternating, rms);
  if (alternating != real'(FE_ECHO_OFFSET) || rms != real'(FE_ECHO_OFFSET))
    fail($sformatf("%s: live echo after the swap is not the loaded set", mode));
  first = alternating;
  for (int reading = 1; reading <= FE_READINGS; reading++) begin
    freeze_set(1'b0);
    wait_beats(FE_INTERVAL);
    freeze_set(1'b1);
    echo_error(alternating, rms);
    $display("%s error after %0d symbols: alternating %0.2f LSB, rms %0.2f LSB", mode,
             reading * FE_INTERVAL, alternating, rms);
  end
  last = alternating;
endtask

task automatic test_filtered_error(string name);
  real filtered_first, filtered_last, plain_first, plain_last;
  test_begin({name, ".trace"});
  training_line("short", 400);
  u_cable.use_fext = 1'b0;
  u_cable.far_single_tap(3, int'($floor(real'(longint'(1) << u_cable.shift) *
                                        real'(1 << `SEC_GAIN_FRAC) / (0.6 * FE_GAIN) + 0.5)));
  training_short(PHASE_BEATS);
  // FFE taps of 0.6 and 1 fit the 8-bit copy of the filter only at shift 10
  mm_write(`SEC_REG_FILT_CFG, 32'd10);
  step_write(CLASS_ECHO, ROW_TRACK, FE_SHIFT);
  step_write(CLASS_FEXT, ROW_TRACK, 31);
  step_write(CLASS_FFE, ROW_TRACK, 31);
  step_write(CLASS_DFE, ROW_TRACK, 31);
  ctrl_write(ctrl_training(400, 1'b1, 1'b1));
  filtered_error_set();
  stream_start();
  training_start();
  wait_state(`SEC_ST_TRACK, STARTUP_BEATS);

  // Training runs at unity gain like every other test, and the trim the
  // case needs is set once adaptation is frozen
  freeze_set(1'b1);
  for (int p = 0; p < PAIRS; p++) mm_write(`SEC_REG_TRIM0 + p, 32'(FE_GAIN) << 16);
  filtered_error_run(1'b1, filtered_first, filtered_last);
  filtered_error_run(1'b0, plain_first, plain_last);
  $display("alternating echo error: filtered %0.2f to %0.2f LSB, plain %0.2f to %0.2f LSB",
           filtered_first, filtered_last, plain_first, plain_last);
  if (filtered_last >= filtered_first) fail("echo tap error did not shrink with the filtered error");
  if (plain_last <= plain_first) fail("echo tap error did not grow with the plain error");
  stream_stop();
  check_counts();
  test_end(name);
endtask
