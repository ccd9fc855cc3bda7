// FFE_INIT, FILT_CFG and monitor resolution tests, included in sec_tb

localparam logic [31:0] COEF_MASK = (32'd1 << `SEC_COEF_W) - 1;
localparam logic [31:0] FILT_SHIFT_MASK = (32'd1 << `SEC_FILT_SHIFT_W) - 1;

// Every mapped window word zero except the FFE main taps
task automatic coef_set_after_init(logic [31:0] main_value);
  coef_set.delete();
  for (int offset = 0; offset < (1 << `SEC_WIN_OFS_W); offset++) begin
    logic [31:0] data = 0;
    if (!window_mapped(offset)) continue;
    if (offset >= `SEC_OFS_FFE && offset < `SEC_OFS_FFE + `SEC_PAIRS * `SEC_FFE_TAPS &&
        (offset - `SEC_OFS_FFE) % `SEC_FFE_TAPS == FFE_PRE)
      data = coef_extend(main_value);
    coef_set.push_back('{`SEC_SHADOW_BASE | offset[`SEC_WIN_OFS_W-1:0], data});
  end
endtask

task automatic ffe_window_expect(logic [31:0] main_value, string what);
  for (int p = 0; p < PAIRS; p++) begin
    u_mm.read_burst(`SEC_LIVE_BASE | (`SEC_OFS_FFE + `SEC_FFE_TAPS * p), FFE_TAPS);
    for (int k = 0; k < FFE_TAPS; k++) begin
      logic [31:0] expected = (k == FFE_PRE) ? coef_extend(main_value) : 32'h0;
      if (u_mm.rresp[k] !== `SEC_RESP_OKAY || u_mm.rdata[k] !== expected)
        fail($sformatf("%s: FFE pair %0d tap %0d reads %h (%b), expected %h", what, p, k,
                       u_mm.rdata[k], u_mm.rresp[k], expected));
    end
  end
endtask

// START followed by fillers and a new FFE_INIT, issued back to back so the
// new value is taken a few cycles either side of I + 4. Fillers rewrite the
// old value, so only the last write changes the register.
task automatic init_race(logic [31:0] old_value, logic [31:0] new_value, int fillers,
                         output bit new_used);
  int start_id, last_id, filler_id;
  longint unsigned start_taken, new_taken, init_first, init_write;
  logic [31:0] expected;

  command_write(`SEC_CMD_HALT);
  mm_write(`SEC_REG_FFE_INIT, old_value);
  wait_cycles(16);

  u_mm.issue_write(`SEC_REG_CMD, 32'd1 << `SEC_CMD_START, 4'hf, start_id);
  for (int i = 0; i < fillers; i++) u_mm.issue_write(`SEC_REG_FFE_INIT, old_value, 4'hf, filler_id);
  u_mm.issue_write(`SEC_REG_FFE_INIT, new_value, 4'hf, last_id);
  while (train_state !== `SEC_ST_INIT) @(posedge clk);
  init_first = cycle;
  u_mm.wait_done(last_id);
  start_taken = u_mm.taken_cycle[start_id];
  new_taken = u_mm.taken_cycle[last_id];

  // START acts three cycles after it is taken and INIT shows from the next
  if (init_first != start_taken + 4)
    fail($sformatf("START taken in cycle %0d, INIT from cycle %0d, expected %0d", start_taken,
                   init_first, start_taken + 4));
  init_write = init_first + `SEC_INIT_WRITE;
  new_used = new_taken + 3 <= init_write;
  expected = new_used ? new_value : old_value;
  $display("FFE_INIT taken in cycle %0d, in effect from %0d, INIT writes the FFE in %0d: %s value",
           new_taken, new_taken + 3, init_write, new_used ? "new" : "old");
  wait_cycles(16);
  ffe_window_expect(expected, $sformatf("%0d fillers", fillers));
  mm_check(`SEC_REG_FFE_INIT, new_value & COEF_MASK);
endtask

task automatic test_ffe_init(string name);
  logic [31:0] value;
  int new_seen = 0, old_seen = 0;
  test_begin({name, ".trace"});

  // Reset values and field widths
  mm_check(`SEC_REG_FFE_INIT, `SEC_FFE_INIT_RESET);
  mm_check(`SEC_REG_FILT_CFG, `SEC_FILT_CFG_RESET);
  mm_write(`SEC_REG_FFE_INIT, 32'hffff_ffff);
  mm_write(`SEC_REG_FILT_CFG, 32'hffff_ffff);
  mm_check(`SEC_REG_FFE_INIT, COEF_MASK);
  mm_check(`SEC_REG_FILT_CFG, FILT_SHIFT_MASK);
  mm_write(`SEC_REG_FFE_INIT, 32'h0);
  mm_write(`SEC_REG_FILT_CFG, 32'h0);
  mm_check(`SEC_REG_FFE_INIT, 32'h0);
  mm_check(`SEC_REG_FILT_CFG, 32'h0);
  mm_write(`SEC_REG_FILT_CFG, `SEC_FILT_CFG_RESET);

  // Cable set live, then INIT with a negative main tap. Adaptation stays
  // frozen, so the windows keep what INIT wrote while we read them.
  line_setup("mid", 400);
  first_swap();
  coef_set_verify(`SEC_LIVE_BASE, "live window before INIT");
  ctrl_written = ctrl_value(400);
  ctrl_written[`SEC_CTRL_MASTER] = 1'b1;
  ctrl_written[`SEC_CTRL_AUTO_RETRAIN] = 1'b0;
  freeze_set(1'b1);
  value = 32'h0002_9a3c;
  mm_write(`SEC_REG_FFE_INIT, value);
  training_start();

  // A write taken well after I + 4, still in INIT, leaves the FFE alone
  wait_cycles(24);
  mm_write(`SEC_REG_FFE_INIT, 32'h0000_0800);
  if (train_state !== `SEC_ST_INIT) fail("INIT over before the second FFE_INIT write");
  coef_set_after_init(value);
  coef_set_verify(`SEC_LIVE_BASE, "live window after INIT");
  mm_check(`SEC_REG_FFE_INIT, 32'h0000_0800);

  // Writes around I + 4
  for (int fillers = 0; fillers < 8; fillers++) begin
    bit new_used;
    init_race(32'h0000_1a00 + 32'(fillers), 32'h0003_e400 - 32'(fillers), fillers, new_used);
    if (new_used) new_seen++;
    else old_seen++;
  end
  if (new_seen == 0 || old_seen == 0)
    fail($sformatf("writes around I + 4 fell %0d before and %0d after, both sides needed",
                   new_seen, old_seen));

  command_write(`SEC_CMD_HALT);
  wait_beats(200);
  check_counts();
  test_end(name);
endtask

// The mid set for trim gain 1/8: cancellers divided by 8 with the echo
// started FS_ECHO_OFFSET LSB off with alternating sign, FFE multiplied by 8.
// At FILT_CFG.SHIFT 7 the main tap saturates Fq, and taps 12 to 14 stand at
// 11.5, 11.25 and -11.5 Fq steps, which round to 12, 11 and -11.
localparam int FS_GAIN = 128;
localparam int FS_ECHO_OFFSET = 12;
localparam int FS_BEATS = 3000;
localparam int FS_SHIFTS = 3;

int fs_shift[FS_SHIFTS] = '{4, 7, 10};
int fs_extra_tap[3] = '{12, 13, 14};
int fs_extra_value[3] = '{1472, 1440, -1472};

task automatic filt_shift_set();
  foreach (coef_set[i]) begin
    int offset, value, tap;
    if (coef_set[i].address < `SEC_LIVE_BASE) continue;
    offset = int'(coef_set[i].address[`SEC_WIN_OFS_W-1:0]);
    value = int'($signed(coef_set[i].data));
    case (class_of(offset))
      CLASS_ECHO: begin
        tap = (offset - `SEC_OFS_ECHO) % `SEC_ECHO_TAPS;
        value = ((value + 4) >>> 3) + ((tap % 2 == 0) ? FS_ECHO_OFFSET : -FS_ECHO_OFFSET);
      end
      CLASS_NEXT: value = (value + 4) >>> 3;
      CLASS_FFE: begin
        tap = (offset - `SEC_OFS_FFE) % `SEC_FFE_TAPS;
        value = value * 8;
        foreach (fs_extra_tap[e]) if (tap == fs_extra_tap[e]) value = fs_extra_value[e];
      end
      default: ;
    endcase
    coef_set[i].data = coef_extend(32'(value));
  end
endtask

task automatic echo_words(output logic [31:0] words[int]);
  words.delete();
  foreach (window_values[offset])
    if (class_of(offset) == CLASS_ECHO) words[offset] = window_values[offset];
endtask

task automatic window_against_set(int filter_class, output int moved);
  moved = 0;
  foreach (coef_set[i]) begin
    int offset = int'(coef_set[i].address[`SEC_WIN_OFS_W-1:0]);
    if (coef_set[i].address < `SEC_LIVE_BASE || class_of(offset) != filter_class) continue;
    if (window_values[offset] !== coef_set[i].data) moved++;
  end
endtask

task automatic test_filt_shift(string name);
  logic [31:0] echo_after[FS_SHIFTS][int];
  test_begin({name, ".trace"});
  step_write(CLASS_ECHO, ROW_TRACK, 16);
  training_to_track("mid", 400, 1'b1);

  // FFE, FEXT and DFE fixed from here, echo and NEXT track
  freeze_set(1'b1);
  step_write(CLASS_FFE, ROW_TRACK, 31);
  step_write(CLASS_FEXT, ROW_TRACK, 31);
  step_write(CLASS_DFE, ROW_TRACK, 31);
  for (int p = 0; p < PAIRS; p++) mm_write(`SEC_REG_TRIM0 + p, 32'(FS_GAIN) << 16);
  filt_shift_set();

  foreach (fs_shift[run]) begin
    int moved;
    string what = $sformatf("FILT_CFG.SHIFT %0d", fs_shift[run]);
    mm_write(`SEC_REG_FILT_CFG, fs_shift[run]);
    coef_set_load(1'b1);
    swap_request(`SEC_SWAP_RX);
    swap_wait_done();
    coef_set_verify(`SEC_LIVE_BASE, {what, ", start"});

    freeze_set(1'b0);
    wait_beats(FS_BEATS);
    freeze_set(1'b1);
    mm_check(`SEC_REG_FILT_CFG, fs_shift[run]);
    window_read(`SEC_LIVE_BASE);
    echo_words(echo_after[run]);
    window_against_set(CLASS_ECHO, moved);
    $display("%s: %0d echo words moved", what, moved);
    if (moved == 0) fail($sformatf("%s: no echo coefficient moved", what));
    window_against_set(CLASS_FFE, moved);
    if (moved != 0) fail($sformatf("%s: %0d FFE words moved at shift 31", what, moved));
  end

  // A shift that is not applied leaves two runs alike
  for (int first = 0; first < FS_SHIFTS; first++)
  for (int second = first + 1; second < FS_SHIFTS; second++)
  if (ffe_words_equal(echo_after[first], echo_after[second]))
    fail($sformatf("echo windows after SHIFT %0d and %0d are identical", fs_shift[first],
                   fs_shift[second]));

  stream_stop();
  check_counts();
  test_end(name);
endtask

// A short cable cut to the taps the build cancels, with its set swapped in
// early in CANCEL and the cancellers held. The residual is then ADC noise and
// rounding, near 48 of Q26.6, below the 2^10 floor the averages had without
// fraction bits, and the raw power is near 2^15. Without fraction bits Ares
// decays to 0 and CANCEL passes at any shift. With them Araw is about 2^9.5
// times Ares, so the check fails at MF_CHECK_SHIFT.
localparam int MF_PHASE_BEATS = 8192;
localparam int MF_CHECK_SHIFT = 12;

task automatic test_monitor_floor(string name);
  logic [31:0] irq_status;
  test_begin({name, ".trace"});
  training_line("short", 400);
  u_cable.use_far = 1'b0;
  u_cable.use_fext = 1'b0;
  step_write(CLASS_ECHO, ROW_CANCEL, 31);
  step_write(CLASS_NEXT, ROW_CANCEL, 31);
  mm_write(`SEC_REG_CANCEL_LEN, MF_PHASE_BEATS);
  mm_write(`SEC_REG_CANCEL_CHECK, MF_CHECK_SHIFT);
  mm_write(`SEC_REG_MSE_CFG, 32'd10);
  ctrl_write(ctrl_training(400, 1'b1, 1'b1));
  mm_write(`SEC_REG_IRQ_STATUS, 32'hffff_ffff);
  stream_start();
  training_start();
  state_wait_exact(`SEC_ST_CANCEL, 2 * (8 + FLUSH), "INIT to CANCEL");
  swap_request(`SEC_SWAP_RX);
  swap_wait_done();

  // AUTO_RETRAIN is off, so the failed check shows IDLE
  state_wait_exact(`SEC_ST_IDLE, 2 * MF_PHASE_BEATS, "end of CANCEL");
  wait_cycles(4);
  mm_read(`SEC_REG_IRQ_STATUS, irq_status);
  if (!irq_status[`SEC_IRQ_TRAIN_FAIL]) fail("IRQ_STATUS.TRAIN_FAIL clear after CANCEL");
  if (retrain_requests != 1)
    fail($sformatf("retrain_req raised %0d times, expected once", retrain_requests));

  wait_beats(100);
  check_counts();
  test_end(name);
endtask

// MSE and SNR in TRACK. With the identity set and samples of +-1 the slicer
// sees exactly +-1 at unity trim, so e is 0, and +-1.5 at trim 1.5, so e is
// 0.5 and e^2 is 0x4000 in Q8.16. Rising from 0 at MSE_CFG.LEAK 6 the
// average settles less than 2^6 below 0x4000 * 2^8, so MSE_p reads 0x4000
// or 0x3FFF.
localparam logic [31:0] MR_HALF_SQUARED = 32'h0000_4000;

task automatic monitors_idle(string what, output int unsigned mse[PAIRS]);
  int unsigned again[PAIRS];
  stream_stop();
  monitors_settled(what, mse);
  monitors_settled({what, ", read again"}, again);
  foreach (mse[p])
  if (again[p] != mse[p])
    fail($sformatf("%s: MSE_%0d moved from %h to %h with the line idle", what, p, mse[p],
                   again[p]));
endtask

task automatic test_mse_read(string name);
  int unsigned mse[PAIRS];
  test_begin({name, ".trace"});
  training_to_track("mid", 400, 1'b1);
  set_swap_in();
  wait_beats(2000);
  monitors_idle("TRACK on the cable set", mse);
  foreach (mse[p])
  if (mse[p] == 0 || mse[p] >= 32'h00ff_ffff)
    fail($sformatf("MSE_%0d %h on the cable set", p, mse[p]));

  // Identity set, samples on the levels
  freeze_set(1'b1);
  mm_write(`SEC_REG_MSE_CFG, 32'd4);
  for (int p = 0; p < PAIRS; p++) mm_write(`SEC_REG_TRIM0 + p, 32'd1024 << 16);
  pattern.delete();
  pattern_index = 0;
  for (int i = 0; i < 4 * FLUSH + 4000; i++) pattern.push_back({PAIRS{(i % 2) ? -10'sd1 : 10'sd1}});
  pattern_on = 1'b1;
  coef_set_identity();
  coef_set_load(1'b1);
  stream_start();
  swap_request(`SEC_SWAP_RX);
  swap_wait_done();
  wait_beats(FLUSH + 600);
  monitors_idle("samples on the levels", mse);
  foreach (mse[p]) if (mse[p] != 0) fail($sformatf("MSE_%0d %h, expected 0", p, mse[p]));

  // Half a level off
  mm_write(`SEC_REG_MSE_CFG, 32'd6);
  for (int p = 0; p < PAIRS; p++) mm_write(`SEC_REG_TRIM0 + p, 32'd1536 << 16);
  stream_start();
  wait_beats(1500);
  monitors_idle("samples half a level off", mse);
  foreach (mse[p])
  if (mse[p] != MR_HALF_SQUARED && mse[p] != MR_HALF_SQUARED - 1)
    fail($sformatf("MSE_%0d %h, expected %h or one less", p, mse[p], MR_HALF_SQUARED));
  test_end(name);
endtask

task automatic run_adaptcfg_test(string name, output bit found);
  found = 1'b1;
  case (1'b1)
    name == "top_ffe_init": test_ffe_init(name);
    name == "top_filt_shift": test_filt_shift(name);
    name == "top_monitor_floor": test_monitor_floor(name);
    name == "top_mse_read": test_mse_read(name);
    default: found = 1'b0;
  endcase
endtask
