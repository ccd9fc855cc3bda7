// Interrupt, counter and retrain tests, included in sec_tb

localparam logic [31:0] IRQ_ALL = (32'd1 << `SEC_IRQ_W) - 1;
localparam logic [31:0] IRQ_TIMED = (32'd1 << `SEC_IRQ_SWAP_DONE) | (32'd1 << `SEC_IRQ_TRAIN_FAIL) |
    (32'd1 << `SEC_IRQ_DIVERGE) | (32'd1 << `SEC_IRQ_TRAIN_DONE) | (32'd1 << `SEC_IRQ_LOCK_LOST) |
    (32'd1 << `SEC_IRQ_CAPTURE_DONE) | (32'd1 << `SEC_IRQ_OVF_TIMING);
localparam logic [31:0] IRQ_OVERFLOWS = (32'd1 << `SEC_IRQ_OVF_CANCEL) | (32'd1 << `SEC_IRQ_OVF_FEXT) |
    (32'd1 << `SEC_IRQ_OVF_FFE) | (32'd1 << `SEC_IRQ_OVF_SLICER);

// Cycles after a register write before irq is sampled, and how long a
// cleared cause must stay clear
localparam int IRQ_SETTLE = 8;
localparam int IRQ_QUIET_CYCLES = 2000;

string irq_names[`SEC_IRQ_W] = '{
    "SWAP_DONE", "CADENCE_ERR", "CLIP_0", "CLIP_1", "CLIP_2", "CLIP_3", "OVF_INGRESS",
    "OVF_CANCEL", "OVF_FEXT", "OVF_FFE", "OVF_SLICER", "OVF_THP", "TRAIN_FAIL", "DIVERGE",
    "TRAIN_DONE", "LOCK_LOST", "CAPTURE_DONE", "OVF_TIMING", "SET_READY"
};

string irq_results[$];

// Step table for start-ups with 4096-beat phases and a first gear of 1024
// beats: the reset table, except that a class the reset table stops at gear 0
// of EQUALIZE takes its gear 1 shift there too. The stopped gear only pays off
// with the reset phase lengths.
function automatic logic [31:0] short_step(int index);
  logic [31:0] word = step_reset[index];
  if ((index / 2) % 3 == ROW_EQUALIZE && index % 2 == 0 && word[4:0] == `SEC_STEP_STOP) word[4:0] = word[12:8];
  return word;
endfunction

task automatic short_steps_write();
  for (int c = 0; c < `SEC_STEP_REGS; c++) mm_write(`SEC_REG_STEP0 + c, short_step(c));
endtask

// Enables set beside the bit under check. Only causes with a fixed cycle
// go here, because enabling any other makes the trace check leave irq alone.
logic [31:0] irq_other_enables = 32'h0;

// Cycles in which retrain_req was high and in which irq rose, since the last reset
longint unsigned retrain_cycles[$];
longint unsigned irq_rises[$];
logic irq_before = 1'b0;

always @(posedge clk) begin
  if (reset) begin
    retrain_cycles.delete();
    irq_rises.delete();
  end else begin
    if (retrain_req) retrain_cycles.push_back(cycle);
    if (irq === 1'b1 && irq_before !== 1'b1) irq_rises.push_back(cycle);
  end
  irq_before <= irq;
end

task automatic irq_clear_all();
  mm_write(`SEC_REG_IRQ_STATUS, IRQ_ALL);
endtask

task automatic irq_expect(bit level, string what);
  wait_cycles(IRQ_SETTLE);
  if (irq !== level) fail($sformatf("%s: irq %b, expected %b", what, irq, level));
endtask

function automatic string irq_bits_text(logic [31:0] bits);
  string text = "";
  for (int index = 0; index < `SEC_IRQ_W; index++)
    if (bits[index]) text = {text, text == "" ? "" : " ", irq_names[index]};
  return text == "" ? "none" : text;
endfunction

// The cause must have stopped before this is called. The bit must read set,
// irq must follow its own enable, a W1C of every other bit must leave it,
// its own W1C must clear it and it must then stay clear.
task automatic irq_source_check(int index, string how);
  logic [31:0] status, own = 32'd1 << index;
  int errors_before = errors;
  mm_write(`SEC_REG_IRQ_ENABLE, 32'h0);
  mm_read(`SEC_REG_IRQ_STATUS, status);
  if (status[`SEC_IRQ_OVF_THP] && index != `SEC_IRQ_OVF_THP)
    fail(THP != 0 ? "OVF_THP set, a training feedback update saturated" : "OVF_THP set in the DFE build");
  if (!status[index]) begin
    fail($sformatf("%s not raised (IRQ_STATUS %h)", irq_names[index], status));
  end else begin
    if (status & ~own) $display("%s raised with %s", irq_names[index], irq_bits_text(status & ~own));
    irq_expect(1'b0, {irq_names[index], " set, nothing enabled"});
    mm_write(`SEC_REG_IRQ_ENABLE, own);
    irq_expect(1'b1, {irq_names[index], " enabled"});
    mm_write(`SEC_REG_IRQ_ENABLE, irq_other_enables & ~own);
    mm_write(`SEC_REG_IRQ_STATUS, IRQ_ALL & ~own);
    irq_expect(1'b0, {irq_names[index], " disabled, the others cleared"});
    mm_write(`SEC_REG_IRQ_ENABLE, own);
    irq_expect(1'b1, {irq_names[index], " enabled again"});
    mm_read(`SEC_REG_IRQ_STATUS, status);
    if (!status[index]) fail($sformatf("%s cleared by a W1C of the other bits", irq_names[index]));
    mm_write(`SEC_REG_IRQ_STATUS, own);
    irq_expect(1'b0, {irq_names[index], " cleared"});
    mm_read(`SEC_REG_IRQ_STATUS, status);
    if (status[index]) fail($sformatf("%s still set after its W1C", irq_names[index]));
    wait_cycles(IRQ_QUIET_CYCLES);
    mm_read(`SEC_REG_IRQ_STATUS, status);
    if (status[index]) fail($sformatf("%s set again after its W1C", irq_names[index]));
    if (irq !== 1'b0) fail($sformatf("irq high %0d cycles after %s was cleared", IRQ_QUIET_CYCLES,
                                     irq_names[index]));
  end
  mm_write(`SEC_REG_IRQ_ENABLE, 32'h0);
  irq_results.push_back($sformatf("%-12s %-4s %s", irq_names[index],
                                  errors == errors_before ? "pass" : "FAIL", how));
endtask

// A bit this build can never raise must read zero at every check
task automatic irq_never_check(int index, string why);
  logic [31:0] status;
  int errors_before = errors;
  mm_read(`SEC_REG_IRQ_STATUS, status);
  if (status[index]) fail($sformatf("%s set, %s", irq_names[index], why));
  irq_results.push_back($sformatf("%-12s %-4s stays zero, %s", irq_names[index],
                                  errors == errors_before ? "pass" : "FAIL", why));
endtask

task automatic irq_report();
  foreach (irq_results[i]) $display("IRQ %s", irq_results[i]);
endtask

task automatic status_wait(int bit_index, bit level, int max_polls, string what);
  logic [31:0] status;
  for (int poll = 0; poll < max_polls; poll++) begin
    mm_read(`SEC_REG_STATUS, status);
    if (status[bit_index] === level) return;
    wait_cycles(16);
  end
  fail($sformatf("%s: STATUS bit %0d not %b", what, bit_index, level));
endtask

task automatic irq_status_wait(int index, int max_polls, string what);
  logic [31:0] status;
  for (int poll = 0; poll < max_polls; poll++) begin
    mm_read(`SEC_REG_IRQ_STATUS, status);
    if (status[index]) return;
    wait_cycles(16);
  end
  fail($sformatf("%s: %s not raised", what, irq_names[index]));
endtask

task automatic state_wait_exact(logic [`SEC_STATE_W-1:0] state, int max_cycles_waited, string what);
  for (int count = 0; train_state !== state; count++) begin
    if (count == max_cycles_waited) begin
      fail($sformatf("%s: train_state %s, expected %s", what, state_name(train_state),
                     state_name(state)));
      return;
    end
    @(posedge clk);
  end
endtask

// Pattern words for the next beats, from a few beats ahead of the one now playing
task automatic pattern_put(int pair, logic [`SEC_SAMPLE_W-1:0] value, int count);
  int first = pattern_index + 8;
  while (pattern.size() < first + count + 8) pattern.push_back('0);
  for (int i = first; i < first + count; i++) pattern[i][`SEC_SAMPLE_W*pair+:`SEC_SAMPLE_W] = value;
  wait_beats(count + 24);
endtask

// The identity set swapped in with the pattern playing zeros
task automatic identity_pattern_start();
  coef_set_identity();
  coef_set_load(1'b1);
  pattern.delete();
  pattern_index = 0;
  pattern_on = 1'b1;
  swap_request(`SEC_SWAP_RX);
  if (!stream_on) stream_start();
  swap_wait_done();
  wait_beats(FLUSH);
endtask

function automatic bit states_match(logic [`SEC_STATE_W-1:0] expected[$], int first);
  if (state_visits.size() - first != expected.size()) return 1'b0;
  foreach (expected[i]) if (state_visits[first+i].state !== expected[i]) return 1'b0;
  return 1'b1;
endfunction

task automatic states_expect(logic [`SEC_STATE_W-1:0] expected[$], int first, string what);
  string seen = "", wanted = "";
  for (int i = first; i < state_visits.size(); i++)
    seen = {seen, " ", state_name(state_visits[i].state)};
  foreach (expected[i]) wanted = {wanted, " ", state_name(expected[i])};
  $display("%s: states%s", what, seen);
  if (!states_match(expected, first)) fail($sformatf("%s: states%s, expected%s", what, seen, wanted));
endtask

// Sources with a fixed cycle, so the trace check compares the irq pin as well.
// Slave at 400 MBd with the detector fed by no pair, which keeps z at 0 and
// lets lock come by the wait alone.
task automatic test_irq_events(string name);
  logic [31:0] status;
  test_begin({name, ".trace"});
  max_cycles = 120000;
  irq_other_enables = IRQ_TIMED;
  short_steps_write();
  training_to_track("mid", 400, 1'b0);
  wait_cycles(4);
  irq_source_check(`SEC_IRQ_TRAIN_DONE, "START with 4096-beat phases, EQUALIZE passes into TRACK");

  u_diag_sink.packets_expected++;
  command_write(`SEC_CMD_CAPTURE);
  irq_status_wait(`SEC_IRQ_CAPTURE_DONE, 400, "snapshot");
  wait_cycles(4);
  irq_source_check(`SEC_IRQ_CAPTURE_DONE, "CMD.CAPTURE in TRACK, packet taken by the sink");

  status_wait(`SEC_STAT_LOCK, 1'b1, 800, "lock");
  mm_write(`SEC_REG_LOCK_CFG, 32'h0);
  wait_cycles(8);
  mm_write(`SEC_REG_LOCK_CFG, 32'h100);
  irq_source_check(`SEC_IRQ_LOCK_LOST, "locked in TRACK, LOCK_CFG.WINDOW 0, then 256 again");

  swap_request(`SEC_SWAP_RX);
  irq_status_wait(`SEC_IRQ_SWAP_DONE, 400, "swap");
  wait_cycles(4);
  irq_source_check(`SEC_IRQ_SWAP_DONE, "receive swap of the cable set in TRACK");

  // Divergence with AUTO_RETRAIN off, so the restart shows IDLE
  mm_write(`SEC_REG_DIV_COUNT, 32'd1);
  mm_write(`SEC_REG_MSE_DIV, 32'h0);
  state_wait_exact(`SEC_ST_IDLE, 4000, "divergence");
  wait_cycles(4);
  mm_write(`SEC_REG_MSE_DIV, 32'h00ff_ffff);
  mm_write(`SEC_REG_DIV_COUNT, 32'h1000);
  if (retrain_cycles.size() != 1)
    fail($sformatf("retrain_req high in %0d cycles after divergence, expected 1", retrain_cycles.size()));
  wait_cycles(4);
  irq_source_check(`SEC_IRQ_DIVERGE, "MSE_DIV_THRESH 0 and DIV_COUNT 1 in TRACK");

  // CANCEL fails its check whenever a residual is left
  mm_write(`SEC_REG_CANCEL_LEN, 32'd512);
  mm_write(`SEC_REG_CANCEL_CHECK, 32'd31);
  training_start();
  state_wait_exact(`SEC_ST_CANCEL, 20 * (8 + FLUSH + 512), "slave QUIET turn");
  state_wait_exact(`SEC_ST_IDLE, 4 * 512, "failed CANCEL check");
  wait_cycles(4);
  if (retrain_cycles.size() != 2)
    fail($sformatf("retrain_req high in %0d cycles after the failed check, expected 2",
                   retrain_cycles.size()));
  wait_cycles(4);
  irq_source_check(`SEC_IRQ_TRAIN_FAIL, "CANCEL_CHECK.SHIFT 31 with 512-beat phases");

  irq_never_check(`SEC_IRQ_OVF_THP, THP != 0 ? "no training feedback update saturates" :
                                    "no precoder in the DFE build");
  irq_report();
  test_end(name);
endtask

// One adaptation run in CANCEL with only the given class stepping at shift 0.
// A class of -1 steps nothing and shows that the datapath alone raises no
// overflow. The trim of 1/8 keeps the soft values of the unity FFE in range.
task automatic overflow_run(int filter_class, int index, string how, mm_word_t good_set[$]);
  logic [31:0] status;
  for (int c = 0; c < CLASSES; c++) step_write(c, ROW_CANCEL, c == filter_class ? 0 : 31);
  for (int p = 0; p < PAIRS; p++) mm_write(`SEC_REG_TRIM0 + p, 32'd128 << 16);
  wait_beats(64);
  irq_clear_all();
  training_start();
  state_wait_exact(`SEC_ST_CANCEL, 4 * (8 + FLUSH), "INIT to CANCEL");
  wait_beats(1500);
  command_write(`SEC_CMD_HALT);
  state_wait_exact(`SEC_ST_IDLE, 16, "HALT");

  // Back to the cable set at unity trim, which saturates nothing
  mm_read(`SEC_REG_IRQ_STATUS, status);
  $display("class %0d in CANCEL: IRQ_STATUS %s", filter_class, irq_bits_text(status));
  for (int p = 0; p < PAIRS; p++) mm_write(`SEC_REG_TRIM0 + p, 32'h0400_0000);
  coef_set = good_set;
  coef_set_load(1'b1);
  swap_request(`SEC_SWAP_RX);
  swap_wait_done();
  wait_beats(FLUSH + 200);
  if (filter_class < 0) begin
    if (status & IRQ_OVERFLOWS)
      fail($sformatf("overflow without a stepping class: %s", irq_bits_text(status & IRQ_OVERFLOWS)));
  end else begin
    irq_source_check(index, how);
  end
endtask

// The THP build's DFE class steps the training feedback filter, in EQUALIZE
// only. Its run passes CANCEL and QUIET at 4,096 beats each, the cancellers
// at their reset CANCEL steps so the open check passes, and then steps only
// that filter, at shift 0.
task automatic feedback_overflow_run(mm_word_t good_set[$]);
  logic [31:0] status;
  for (int c = 0; c < CLASSES; c++) begin
    mm_write(`SEC_REG_STEP0 + 2 * (3 * c + ROW_CANCEL), step_reset[2*(3*c+ROW_CANCEL)]);
    mm_write(`SEC_REG_STEP0 + 2 * (3 * c + ROW_CANCEL) + 1, step_reset[2*(3*c+ROW_CANCEL)+1]);
    step_write(c, ROW_EQUALIZE, c == CLASS_DFE ? 0 : 31);
  end
  mm_write(`SEC_REG_CANCEL_LEN, PHASE_BEATS);
  mm_write(`SEC_REG_EQUALIZE_LEN, 32'h000f_ffff);
  training_checks_open();
  wait_beats(64);
  irq_clear_all();
  training_start();
  state_wait_exact(`SEC_ST_EQUALIZE, 4 * (8 + FLUSH + 2 * PHASE_BEATS), "INIT to EQUALIZE");
  wait_beats(1500);
  command_write(`SEC_CMD_HALT);
  state_wait_exact(`SEC_ST_IDLE, 16, "HALT");

  mm_read(`SEC_REG_IRQ_STATUS, status);
  $display("training feedback in EQUALIZE: IRQ_STATUS %s", irq_bits_text(status));
  coef_set = good_set;
  coef_set_load(1'b1);
  swap_request(`SEC_SWAP_RX);
  swap_wait_done();
  wait_beats(FLUSH + 200);
  irq_source_check(`SEC_IRQ_OVF_THP, "training feedback shift 0 in EQUALIZE");
endtask

// Sources whose cycle the specification leaves open. The trace check leaves
// irq alone once one of them is enabled, so the testbench follows it here.
task automatic test_irq_overflow(string name);
  mm_word_t good_set[$];
  test_begin({name, ".trace"});
  max_cycles = 150000;
  training_line("mid", 400);
  step_write(CLASS_FFE, ROW_TRACK, 24);
  ctrl_write(ctrl_training(400, 1'b1, 1'b1));
  mm_write(`SEC_REG_CANCEL_LEN, 32'h000f_ffff);
  good_set = coef_set;

  // Pattern line with the identity set
  identity_pattern_start();
  irq_clear_all();
  @(posedge clk);
  drop_txsym <= 1'b1;
  @(posedge clk);
  drop_txsym <= 1'b0;
  wait_cycles(16);
  irq_source_check(`SEC_IRQ_CADENCE, "one s_sample beat without its s_txsym beat");

  for (int p = 0; p < PAIRS; p++) begin
    logic [31:0] status;
    pattern_put(p, p % 2 ? 10'h200 : 10'h1ff, 3);
    mm_read(`SEC_REG_IRQ_STATUS, status);
    if (status[`SEC_IRQ_CLIP_LSB+:PAIRS] !== 4'(1 << p))
      fail($sformatf("CLIP bits %b after rail samples on pair %0d", status[`SEC_IRQ_CLIP_LSB+:PAIRS], p));
    irq_source_check(`SEC_IRQ_CLIP_LSB + p, $sformatf("three %s rail samples on pair %0d",
                                                      p % 2 ? "-512" : "+511", p));
  end

  // Offset -512 and the largest gain: zeros trim to 8190, and 100 saturates
  mm_write(`SEC_REG_TRIM0 + 2, 32'h0fff_0200);
  wait_beats(16);
  pattern_put(2, 10'd100, 1);
  mm_write(`SEC_REG_TRIM0 + 2, 32'h0400_0000);
  wait_beats(16);
  irq_source_check(`SEC_IRQ_OVF_INGRESS, "TRIM_2 gain 0xFFF offset -512, one sample of 100");

  // The fold takes off at most two periods of 32 levels, so a sample of 500
  // on the identity set leaves the folded value far past the soft value's range
  if (THP != 0) begin
    pattern_put(1, 10'd500, 1);
    irq_source_check(`SEC_IRQ_OVF_SLICER, "identity set, one sample of 500 on pair 1");
  end

  // Cable line, adaptation in CANCEL one class at a time
  pattern_on = 1'b0;
  overflow_run(-1, 0, "", good_set);
  overflow_run(CLASS_ECHO, `SEC_IRQ_OVF_CANCEL, "echo shift 0 in CANCEL", good_set);
  overflow_run(CLASS_NEXT, `SEC_IRQ_OVF_CANCEL, "NEXT shift 0 in CANCEL", good_set);
  overflow_run(CLASS_FEXT, `SEC_IRQ_OVF_FEXT, "FEXT shift 0 in CANCEL", good_set);
  overflow_run(CLASS_FFE, `SEC_IRQ_OVF_FFE, "FFE shift 0 in CANCEL", good_set);
  if (THP != 0) begin
    feedback_overflow_run(good_set);
  end else begin
    overflow_run(CLASS_DFE, `SEC_IRQ_OVF_SLICER, "DFE shift 0 in CANCEL", good_set);
    irq_never_check(`SEC_IRQ_OVF_THP, "no precoder in the DFE build");
  end
  irq_report();
  test_end(name);
endtask

// The integrator saturates when z keeps one sign. A slave in TRACK runs the
// identity set frozen on a pattern of 15, 120, -15 on every pair: 120 decides
// 15 with a soft value 105 levels high between neighbours of opposite sign,
// which adds about 3.2e6 to z every three decisions. Gains of 2^-31 hold the
// phase still while I fills.
task automatic test_irq_timing(string name);
  test_begin({name, ".trace"});
  max_cycles = 120000;
  short_steps_write();
  training_to_track("mid", 400, 1'b0);
  if (THP != 0) irq_source_check(`SEC_IRQ_SET_READY, "EQUALIZE passes into EXCHANGE");
  freeze_set(1'b1);
  mm_write(`SEC_REG_FFE_HOLD, 32'h8000_0000);
  coef_set_identity();
  coef_set_load(1'b1);
  pattern.delete();
  for (int i = 0; i < 12000; i++) begin
    logic [`SEC_SAMPLE_W-1:0] value = (i % 3 == 0) ? 10'd15 : (i % 3 == 1) ? 10'd120 : -10'sd15;
    pattern.push_back({PAIRS{value}});
  end
  pattern_index = 0;
  pattern_on = 1'b1;
  swap_request(`SEC_SWAP_RX);
  swap_wait_done();
  irq_clear_all();
  mm_write(`SEC_REG_TIMING_CFG, 32'h001f_1f0f);
  irq_status_wait(`SEC_IRQ_OVF_TIMING, 600, "integrator");
  mm_write(`SEC_REG_TIMING_CFG, 32'h001f_1f00);
  wait_cycles(64);
  irq_source_check(`SEC_IRQ_OVF_TIMING, "slave in TRACK, frozen identity set, pattern 15 120 -15");
  irq_report();
  test_end(name);
endtask

// Power-up values in the chains must raise no overflow. Every cause is
// enabled before the first beat, and the set cannot saturate anything: zero
// cancellers, DFE and precoder with an FFE main tap of 1/4, which maps the
// ADC range onto the soft value range. In the THP build the far end precodes
// with the cable's partner set. Its modulo slicer folds a y of at most 128
// levels to a soft value of at most 64, because k stops at 2.
task automatic test_random_init_irq(string name);
  logic [31:0] status;
  test_begin({name, ".trace"});

  // Reset values over the power-up contents
  mm_check(`SEC_REG_IRQ_STATUS, 32'h0);
  mm_check(`SEC_REG_IRQ_ENABLE, 32'h0);
  if (irq !== 1'b0) fail("irq not low after reset");

  set_rate(400);
  line_load("mid", 400);
  u_far.mode = u_far.FAR_PAM16;
  if (THP != 0) begin
    u_far.load_precoder($sformatf("%s/partner_thp_mid_400.txt", cases_dir));
    u_far.precode = 1'b1;
  end
  mm_write(`SEC_REG_CTRL, ctrl_value(400));

  coef_set_identity();
  foreach (coef_set[i])
    if (coef_set[i].data != 0) coef_set[i].data = 32'd1 << (`SEC_FFE_COEF_FRAC - 2);
  coef_set_load();

  mm_write(`SEC_REG_IRQ_ENABLE, IRQ_ALL);
  mm_check(`SEC_REG_IRQ_ENABLE, IRQ_ALL);

  // Both classes in the THP build, so no beat sees a power-up precoder tap
  swap_request(THP != 0 ? `SEC_SWAP_BOTH : `SEC_SWAP_RX);
  stream_start();
  swap_wait_done();
  coef_set_verify(`SEC_LIVE_BASE, "live window after the swap");

  // Through the flush and well past it
  for (int reading = 0; reading < 12; reading++) begin
    wait_beats(128);
    mm_read(`SEC_REG_IRQ_STATUS, status);
    if (status != 0)
      fail($sformatf("IRQ_STATUS %s without a saturation, %0d beats in", irq_bits_text(status),
                     u_sample_source.beats));
  end

  if (irq !== 1'b0) fail("irq high after SWAP_DONE was cleared");
  if (irq_rises.size() != 1)
    fail($sformatf("irq rose %0d times, expected once for SWAP_DONE", irq_rises.size()));
  check_counts();
  test_end(name);
endtask

// Slicer SNR from MSE as the specification gives it
function automatic int snr_expected(int unsigned mse);
  int lead, fraction, log_value, snr;
  if (mse == 0) return 65535;
  lead = $clog2(mse + 1) - 1;
  fraction = lead >= 5 ? int'((mse >> (lead - 5)) & 31) : int'((mse << (5 - lead)) & 31);
  log_value = 256 * (lead - 16) + int'($floor(256.0 * $ln(1.0 + real'(fraction) / 32.0) / $ln(2.0) + 0.5));
  snr = 4939 - ((771 * log_value) >>> 8);
  if (snr > 65535) return 65535;
  if (snr < 0) return 0;
  return snr;
endfunction

// Monitors read with the line idle, each SNR checked against its MSE
task automatic monitors_settled(string what, output int unsigned mse[PAIRS]);
  logic [31:0] data;
  for (int p = 0; p < PAIRS; p++) begin
    mm_read(`SEC_REG_MSE0 + p, data);
    mse[p] = data;
    mm_read(`SEC_REG_SNR0 + p, data);
    $display("%s: pair %0d MSE %h SNR %h", what, p, mse[p], data);
    if (data !== 32'(snr_expected(mse[p])))
      fail($sformatf("%s: SNR_%0d %h for MSE %h, expected %h", what, p, data, mse[p],
                     snr_expected(mse[p])));
  end
endtask

task automatic clip_counts_expect(int unsigned expected[PAIRS], string what);
  for (int p = 0; p < PAIRS; p++) mm_check(`SEC_REG_CLIP_COUNT0 + p, expected[p]);
endtask

task automatic monitor_leak(int leak);
  stream_stop();
  mm_write(`SEC_REG_MSE_CFG, leak);
  stream_start();
endtask

// SNR and MSE registers (the trace check compares every read with the model)
// and the clip counters, which the testbench counts itself
task automatic test_counters(string name);
  int unsigned mse[PAIRS], counts[PAIRS];
  test_begin({name, ".trace"});
  max_cycles = 160000;

  // After reset
  monitors_settled("after reset", mse);
  foreach (mse[p]) if (mse[p] != 0) fail($sformatf("MSE_%0d %h after reset", p, mse[p]));

  // Cable set in IDLE, where the average takes every decision. Decisions
  // before SEC_FLUSH are open, so the line starts in INIT and CANCEL, which
  // the average skips, and the set is swapped in from IDLE.
  training_line("mid", 400);
  begin
    logic [31:0] value = ctrl_value(400);
    value[`SEC_CTRL_MASTER] = 1'b1;
    mm_write(`SEC_REG_CTRL, value);
  end
  stream_start();
  training_start();
  state_wait_exact(`SEC_ST_CANCEL, 4 * (8 + FLUSH), "INIT to CANCEL");
  wait_beats(100);
  command_write(`SEC_CMD_HALT);
  if (THP != 0) begin
    thp_receive_set_load("mid", 400);
    thp_partner_set_load("mid", 400);
  end

  // A leak of 3 forgets the decisions made before the swap within a few
  // hundred beats, then the reset leak takes over from a settled value. The
  // leak is changed with the line idle, so no update lands near the write.
  monitor_leak(3);
  swap_request(`SEC_SWAP_RX);
  swap_wait_done();
  wait_beats(FLUSH + 500);
  monitor_leak(10);
  for (int reading = 0; reading < 6; reading++) begin
    logic [31:0] data;
    wait_beats(500);
    for (int p = 0; p < PAIRS; p++) begin
      mm_read(`SEC_REG_MSE0 + p, data);
      mm_read(`SEC_REG_SNR0 + p, data);
    end
  end
  stream_stop();
  monitors_settled("cable set, line idle", mse);
  foreach (mse[p]) if (mse[p] == 0 || mse[p] >= 32'h4000) fail($sformatf("MSE_%0d %h on the cable set", p, mse[p]));

  // Samples far off every level saturate MSE and pull SNR to 0. The modulo
  // slicer folds z by up to two periods first, so the THP build takes the
  // identity set, on which a sample of 300 is z = 300 and its error saturates.
  if (THP != 0) begin
    identity_pattern_start();
    stream_stop();
  end
  pattern.delete();
  pattern_index = 0;
  for (int i = 0; i < 400; i++) pattern.push_back({PAIRS{i % 2 ? -10'sd300 : 10'sd300}});
  pattern_on = 1'b1;
  stream_start();
  wait_beats(400);
  stream_stop();
  monitors_settled("samples of 300", mse);
  foreach (mse[p]) if (mse[p] != 32'h00ff_ffff) fail($sformatf("MSE_%0d %h, expected saturated", p, mse[p]));

  // INIT clears the averages
  stream_start();
  training_start();
  stream_stop();
  monitors_settled("in INIT", mse);
  foreach (mse[p]) if (mse[p] != 0) fail($sformatf("MSE_%0d %h in INIT", p, mse[p]));
  command_write(`SEC_CMD_HALT);

  // Clip counts from rail samples, one more on each pair
  stream_start();
  pattern.delete();
  pattern_index = 0;
  for (int p = 0; p < PAIRS; p++) begin
    mm_write(`SEC_REG_CLIP_COUNT0 + p, 32'h0);
    counts[p] = 0;
  end
  wait_beats(32);
  clip_counts_expect(counts, "after clearing");
  for (int p = 0; p < PAIRS; p++) begin
    for (int k = 0; k <= p; k++) pattern_put(p, k % 2 ? 10'h200 : 10'h1ff, 1);
    counts[p] = p + 1;
  end
  clip_counts_expect(counts, "rail samples");

  // A write without lanes keeps the count, one lane clears it
  mm_write(`SEC_REG_CLIP_COUNT0 + 3, 32'h0, `SEC_RESP_OKAY, 4'h0);
  clip_counts_expect(counts, "write without lanes");
  mm_write(`SEC_REG_CLIP_COUNT0 + 3, 32'hffff_ffff, `SEC_RESP_OKAY, 4'b1000);
  counts[3] = 0;
  clip_counts_expect(counts, "lane 3 write");
  for (int p = 0; p < 3; p++) begin
    mm_write(`SEC_REG_CLIP_COUNT0 + p, 32'h0);
    counts[p] = 0;
  end

  // Level 0 flags every sample, so every counter saturates
  mm_write(`SEC_REG_CLIP_CFG, 32'h0100_0000);
  wait_beats(32'h1_0000 + 64);
  mm_write(`SEC_REG_CLIP_CFG, 32'h0100_01ff);
  wait_beats(64);
  foreach (counts[p]) counts[p] = 32'hffff;
  clip_counts_expect(counts, "saturated");
  wait_beats(200);
  clip_counts_expect(counts, "saturated, level back at 511");
  for (int p = 0; p < PAIRS; p++) begin
    mm_write(`SEC_REG_CLIP_COUNT0 + p, 32'h0);
    counts[p] = 0;
  end
  wait_beats(200);
  clip_counts_expect(counts, "cleared after saturation");
  irq_clear_all();
  test_end(name);
endtask

// The cable set with the FFE main tap and every echo tap negated
task automatic coef_set_bad();
  foreach (coef_set[i]) begin
    int offset = int'(coef_set[i].address[`SEC_WIN_OFS_W-1:0]);
    if (coef_set[i].address < `SEC_LIVE_BASE) continue;
    if (class_of(offset) == CLASS_ECHO ||
        (class_of(offset) == CLASS_FFE && (offset - `SEC_OFS_FFE) % `SEC_FFE_TAPS == FFE_PRE))
      coef_set[i].data = coef_extend(-coef_set[i].data);
  end
endtask

task automatic retrain_ctrl(bit auto_retrain);
  logic [31:0] value = ctrl_written;
  value[`SEC_CTRL_AUTO_RETRAIN] = auto_retrain;
  ctrl_write(value);
endtask

// Start-up registers back at their reset values, as software leaves them
task automatic training_reset_values();
  for (int c = 0; c < `SEC_STEP_REGS; c++) mm_write(`SEC_REG_STEP0 + c, step_reset[c]);
  mm_write(`SEC_REG_CANCEL_LEN, `SEC_CANCEL_LEN_RESET);
  mm_write(`SEC_REG_EQUALIZE_LEN, `SEC_EQUALIZE_LEN_RESET);
  mm_write(`SEC_REG_GEAR_LEN_0, `SEC_GEAR_LEN_0_RESET);
  mm_write(`SEC_REG_GEAR_LEN_1, gear_len_1_word(`SEC_GEAR_LEN_1_RESET));
  mm_write(`SEC_REG_GEAR_LEN_2, `SEC_GEAR_LEN_2_RESET);
  mm_write(`SEC_REG_CANCEL_CHECK, `SEC_CANCEL_CHECK_RESET);
  mm_write(`SEC_REG_MSE_EQ, `SEC_MSE_EQ_RESET);
  mm_write(`SEC_REG_MSE_DIV, mse_div_reset());
  mm_write(`SEC_REG_DIV_COUNT, `SEC_DIV_COUNT_RESET);
endtask

// Upper bounds on the MSE monitor after a retrain, in level squared, from
// the float twin on the same schedule (python3 -m dv.model.retrain_bound):
// the worst pair over three seeds with the 0.5 dB the model may stand from
// the twin on top. The twin has no clipping, so it sits at or above the
// design. After the short rate-change retrains the monitor still holds the
// wide PAM2 errors of an EQUALIZE that never opens its eye (twin 10.91 to
// 13.24 at 400 MBd and 6.24 to 9.14 at 200 MBd, 1,000 beats into TRACK). The
// bad-set retrain at reset values reads 0.039 to 0.052 in the twin, 8,192
// beats into TRACK. The THP build's bound comes from the same script and
// is given in dv/tb/thp.mk.
localparam real RETRAIN_MSE_SHORT_400 = 14.86;
localparam real RETRAIN_MSE_SHORT_200 = 10.26;
localparam real RETRAIN_MSE_RESET = 0.0583;

// A good set in TRACK, then a bad one swapped in. The first start-up is
// short and only brings the line to TRACK for the good set. Before the good
// set is checked every start-up register goes back to reset, so the MSE
// monitor and the retrain run unaided and must finish within the start-up
// bound, in the THP build too, where the reset MSE_DIV_THRESH sits below
// the 1/3 level squared of a folded wrong set. After the retrain the line
// must stay in TRACK for twice DIV_COUNT.
task automatic test_bad_set_retrain(string name);
  localparam int RETRAIN_BOUND = 400000;
  longint unsigned swap_beat, track_beat;
  logic [31:0] status;
  int first_visit;
  logic [`SEC_STATE_W-1:0] order[$];
  test_begin({name, ".trace"});
  max_cycles = 60000 + RETRAIN_BOUND;
  short_steps_write();
  training_to_track("mid", 400, 1'b1);
  set_swap_in();
  wait_beats(2000);
  training_reset_values();
  retrain_ctrl(1'b1);
  irq_clear_all();
  mm_write(`SEC_REG_IRQ_ENABLE, (32'd1 << `SEC_IRQ_DIVERGE) | (32'd1 << `SEC_IRQ_TRAIN_DONE));
  wait_beats(6000);
  if (train_state !== `SEC_ST_TRACK) fail($sformatf("left TRACK on the good set (%s)", state_name(train_state)));
  if (irq !== 1'b0) fail("irq high on the good set");
  for (int p = 0; p < PAIRS; p++) begin
    mm_read(`SEC_REG_MSE0 + p, status);
    $display("good set: MSE_%0d %0.4f", p, real'(status) / 65536.0);
  end

  coef_set_bad();
  coef_set_load(1'b1);
  first_visit = state_visits.size() - 1;
  swap_request(`SEC_SWAP_RX);
  swap_beat = u_sample_source.beats;
  swap_wait_done();
  while (irq !== 1'b1 && u_sample_source.beats < swap_beat + 20000) @(posedge clk);
  if (irq !== 1'b1) fail("no irq within 20000 beats of the bad set");
  $display("irq %0d beats after the bad set, train_state %s", u_sample_source.beats - swap_beat,
           state_name(train_state));
  mm_read(`SEC_REG_IRQ_STATUS, status);
  if (!status[`SEC_IRQ_DIVERGE]) fail($sformatf("irq without DIVERGE (IRQ_STATUS %h)", status));
  mm_write(`SEC_REG_IRQ_STATUS, 32'd1 << `SEC_IRQ_DIVERGE);

  // The partner restarts with us and precodes again only with our new set
  if (THP != 0) begin
    u_far.precode = 1'b0;
    wait_state(`SEC_ST_EXCHANGE, RETRAIN_BOUND);
    exchange_as_software(line_cable, line_rate);
  end
  wait_state(`SEC_ST_TRACK, RETRAIN_BOUND);
  track_beat = u_sample_source.beats;
  $display("retrained to TRACK %0d beats after the bad set", track_beat - swap_beat);
  if (track_beat - swap_beat > RETRAIN_BOUND) fail("retrain took longer than 400,000 symbols");
  wait_cycles(4);
  if (irq !== 1'b1) fail("irq low with TRAIN_DONE enabled after the retrain");
  mm_read(`SEC_REG_IRQ_STATUS, status);
  if (!status[`SEC_IRQ_TRAIN_DONE]) fail("TRAIN_DONE not set after the retrain");
  for (int p = 0; p < PAIRS; p++) begin
    mm_read(`SEC_REG_MSE0 + p, status);
    $display("entering TRACK: MSE_%0d %0.4f", p, real'(status) / 65536.0);
  end
  wait_beats(2 * `SEC_DIV_COUNT_RESET);
  order = '{`SEC_ST_TRACK, `SEC_ST_INIT, `SEC_ST_CANCEL, `SEC_ST_QUIET, `SEC_ST_EQUALIZE, `SEC_ST_TRACK};
  if (THP != 0) order.insert(5, `SEC_ST_EXCHANGE);
  states_expect(order, first_visit, "bad set");
  if (retrain_cycles.size() != 1)
    fail($sformatf("retrain_req high in %0d cycles, expected 1", retrain_cycles.size()));
  // The THP build's bound comes from its own twin through EXCHANGE, and make
  // passes it in (+retrain_mse), so a run without it fails
  if (THP == 0) retrain_mse_check("after the retrain", RETRAIN_MSE_RESET);
  else begin
    real bound;
    if ($value$plusargs("retrain_mse=%f", bound)) retrain_mse_check("after the retrain", bound);
    else fail("no +retrain_mse bound for the THP build");
  end
  test_end(name);
endtask

// The MSE of every pair after a retrain, read over MM so the model compares it
task automatic retrain_mse_check(string what, real bound);
  logic [31:0] mse;
  for (int p = 0; p < PAIRS; p++) begin
    mm_read(`SEC_REG_MSE0 + p, mse);
    $display("%s: MSE_%0d %0.4f (bound %0.4f)", what, p, real'(mse) / 65536.0, bound);
    if (real'(mse) / 65536.0 > bound)
      fail($sformatf("%s: MSE_%0d %0.4f above %0.4f", what, p, real'(mse) / 65536.0, bound));
  end
endtask

// Name, or name with _seed<n>, where make picks the seed from the suffix
function automatic bit name_or_seed(string name, string base);
  int length = base.len();
  if (name == base) return 1'b1;
  return name.len() > length + 5 && name.substr(0, length + 4) == {base, "_seed"};
endfunction

// One call site for both builds and every seed, because each call is inlined
function automatic bit random_init_irq_name(string name);
  return name_or_seed(name, "top_random_init_irq") || name_or_seed(name, "top_thp_random_init_irq");
endfunction

task automatic run_irq_test(string name, output bit found);
  found = 1'b1;
  case (1'b1)
    name == "top_irq_events": test_irq_events(name);
    name == "top_irq_overflow": test_irq_overflow(name);
    name == "top_irq_timing": test_irq_timing(name);
    random_init_irq_name(name): test_random_init_irq(name);
    name == "top_counters": test_counters(name);
    name == "top_bad_set_retrain": test_bad_set_retrain(name);
    default: found = 1'b0;
  endcase
endtask
