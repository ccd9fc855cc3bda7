// Top-level tests, chosen with +test=<name>

// Cable, coefficient set and line at one rate, stream not yet started
task automatic line_setup(string cable, int rate);
  set_rate(rate);
  line_load(cable, rate);
  u_far.mode = u_far.FAR_PAM16;
  coef_set_read($sformatf("%s/coef_%s_%0d.txt", cases_dir, cable, rate));
  for (int p = 0; p < PAIRS; p++)
    coef_set.push_front('{`SEC_REG_DELAY0 + p, (echo_round_trip(rate) - `SEC_ALIGN_OFFSET) << 8});
  coef_set.push_front('{`SEC_REG_CTRL, ctrl_value(rate)});
  coef_set_load();
endtask

// The first swap is made before the first beat, so decision M and the
// FFE and DFE spans after it lie below SEC_FLUSH and the whole run is compared.
task automatic first_swap();
  swap_request(`SEC_SWAP_RX);
  stream_start();
  swap_wait_done();
endtask

task automatic test_frozen(string name, string cable, int rate, int beats);
  longint unsigned txsym_start;
  test_begin({name, ".trace"});
  line_setup(cable, rate);
  first_swap();
  coef_set_verify(`SEC_LIVE_BASE, "live window after the swap");
  wait_beats(beats);
  check_counts();
  report_symbol_errors();
  test_end(name);
endtask

// Decision n carries the far-end level sent FAR_DELAY beats before sample
// beat n: the cable cursor, its output register and the ADC. The count is
// printed only, because the exact check is the model's.
localparam int FAR_DELAY = 5;

task automatic report_symbol_errors();
  int errors_seen = 0, compared = 0;
  for (int b = FLUSH + FFE_PRE; b < u_decision_sink.beat_data.size(); b++) begin
    int n = b - FFE_PRE;
    if (n < FAR_DELAY || n - FAR_DELAY >= far_sent.size()) continue;
    for (int p = 0; p < PAIRS; p++) begin
      int index = int'(u_decision_sink.beat_data[b][`SEC_DEC_W*p+`SEC_SOFT_W+:`SEC_SYM_IDX_W]);
      int sent = int'($signed(far_sent[n-FAR_DELAY][`SEC_LEVEL_W*p+:`SEC_LEVEL_W]));
      compared++;
      if (2 * index - 15 != sent) errors_seen++;
    end
  end
  $display("symbol errors: %0d of %0d", errors_seen, compared);
endtask

function automatic int smallest_pair(int bulk[PAIRS]);
  int pick = 0;
  for (int p = 1; p < PAIRS; p++) if (bulk[p] < bulk[pick]) pick = p;
  return pick;
endfunction

// Impulse through an identity set: zero cancellers, unity FFE main tap.
// Returns the cycles from the deskewed sample beat to the decision that shows it.
task automatic impulse_run(int rate, int unsigned seed, bit skew, output int latency);
  int bulk[PAIRS], smallest, spacing, impulses;
  longint unsigned first_beat;
  int measured[$];
  logic [SAMPLE_W-1:0] word;

  apply_reset(8 + seed % 5);
  pattern_on = 1'b0;
  u_decision_sink.clear();
  u_txdac_sink.clear();
  set_rate(rate);
  mm_write(`SEC_REG_CTRL, ctrl_value(rate));

  // Bulk delays, the latest pair (smallest setting) placed on pair seed mod 4
  smallest = 31;
  for (int p = 0; p < PAIRS; p++) begin
    bulk[p] = skew ? int'(($urandom(seed + p) % 32)) : 0;
  end
  begin
    int latest = smallest_pair(bulk), target = int'(seed % PAIRS), held;
    held = bulk[target];
    bulk[target] = bulk[latest];
    bulk[latest] = held;

    // The latest pair is the only one at its setting
    if (skew) begin
      if (bulk[target] == 31) bulk[target] = 30;
      for (int p = 0; p < PAIRS; p++) if (p != target && bulk[p] == bulk[target]) bulk[p]++;
    end
  end
  for (int p = 0; p < PAIRS; p++) begin
    if (bulk[p] < smallest) smallest = bulk[p];
    mm_write(`SEC_REG_DELAY0 + p, bulk[p]);
  end

  coef_set_identity();
  coef_set_load();

  // Impulse at aligned index j lands on raw beat j - b_p of pair p
  pattern.delete();
  pattern_index = 0;
  spacing = 37;
  impulses = 12;
  first_beat = FLUSH;
  for (int i = 0; i < first_beat + spacing * (impulses + 1) + 32; i++) pattern.push_back('0);
  for (int n = 0; n < impulses; n++) begin
    longint unsigned j = first_beat + n * spacing;
    for (int p = 0; p < PAIRS; p++) begin
      word = pattern[j-(bulk[p]-smallest)];
      word[`SEC_SAMPLE_W*p+:`SEC_SAMPLE_W] = `SEC_SAMPLE_W'(6 + 2 * p);
      pattern[j-(bulk[p]-smallest)] = word;
    end
  end
  pattern_on = 1'b1;

  swap_request(`SEC_SWAP_RX);
  stream_start();
  swap_wait_done();

  // Live window bursts and shadow writes while the impulses pass
  fork
    begin
      while (pattern_index < pattern.size()) begin
        logic [1:0] response;
        coef_set_verify(`SEC_LIVE_BASE, "live window under traffic");
        for (int k = 0; k < `SEC_MM_MAX_BURST; k++) u_mm.wdata[k] = $urandom;
        u_mm.write_burst(`SEC_SHADOW_BASE | `SEC_OFS_ECHO, ECHO_TAPS < 128 ? ECHO_TAPS : 128,
                         response);
        if (response !== `SEC_RESP_OKAY) fail("shadow burst under traffic answered an error");
      end
    end
    begin
      while (pattern_index < pattern.size()) @(posedge clk);
    end
  join
  check_counts();
  stream_stop_in_reset();

  // Output beat b carries decision b - FFE_PRE; pair p shows the impulse as index 11 + p
  for (int b = FFE_PRE; b < u_decision_sink.beat_data.size(); b++) begin
    logic [DECISION_W-1:0] data = u_decision_sink.beat_data[b];
    int n = b - FFE_PRE;
    int shown = 0, other = 0;
    if (n < first_beat - spacing / 2) continue;
    for (int p = 0; p < PAIRS; p++) begin
      int index = int'(data[`SEC_DEC_W*p+`SEC_SOFT_W+:`SEC_SYM_IDX_W]);
      if (index == 11 + p) shown++;
      else if (index != 8) other++;
    end
    if (shown == 0 && other == 0) continue;
    if (shown != PAIRS || other != 0) begin
      fail($sformatf("decision %0d is neither baseline nor a whole impulse (%h)", n, data));
      continue;
    end
    if (measured.size() < impulses) begin
      longint unsigned j = first_beat + measured.size() * spacing;
      if (n != j) fail($sformatf("impulse at aligned index %0d shows in decision %0d", j, n));
      measured.push_back(int'(u_decision_sink.beat_cycle[b] - sample_cycles[j]));
    end else fail($sformatf("decision %0d shows an impulse that was not sent", n));
  end
  if (measured.size() != impulses) begin
    fail($sformatf("found %0d of %0d impulses", measured.size(), impulses));
    latency = -1;
    return;
  end
  latency = measured[0];
  foreach (measured[k])
    if (measured[k] != latency)
      fail($sformatf("impulse %0d took %0d cycles, impulse 0 took %0d", k, measured[k], latency));
  $display("run seed %0d rate %0d bulk %0d %0d %0d %0d: %0d cycles", seed, rate, bulk[0], bulk[1],
           bulk[2], bulk[3], latency);
endtask

// Cycles at both rates split the latency into c cycles plus s symbols,
// since it is c + s at 400 MBd and c + 2 s at 200 MBd.
task automatic test_impulse(string name, int rate, int runs);
  int latency, reference, other, cycles, symbols;
  test_begin({name, ".trace"});
  u_diag_sink.backpressure_percent = 50;
  reference = -1;
  for (int run = 0; run < runs; run++) begin
    impulse_run(rate, 16 + 31 * run, run != 0, latency);
    if (run == 0) reference = latency;
    else if (latency != reference)
      fail($sformatf("run %0d: latency %0d cycles, run 0: %0d", run, latency, reference));
  end
  impulse_run(rate == 400 ? 200 : 400, 5, 1'b1, other);
  if (rate == 400) begin
    symbols = other - reference;
    cycles  = reference - symbols;
  end else begin
    symbols = reference - other;
    cycles  = other - symbols;
  end
  $display("latency: %0d cycles + %0d symbols", cycles, symbols);
  if (cycles != `SEC_LAT_CYCLES || symbols != FFE_PRE)
    fail($sformatf("latency %0d cycles + %0d symbols, expected %0d + %0d", cycles, symbols,
                   `SEC_LAT_CYCLES, FFE_PRE));
  test_end(name);
endtask

// Receive swap in mid-traffic to a perturbed copy of the set
task automatic test_swap(string name, string cable, int rate);
  mm_word_t first_set[$];
  test_begin({name, ".trace"});
  line_setup(cable, rate);
  first_swap();
  first_set = coef_set;
  wait_beats(FLUSH);

  coef_set_perturb(99);
  coef_set_load();
  swap_request(`SEC_SWAP_RX);
  swap_wait_done();
  wait_beats(FFE_TAPS + DFE_TAPS + 200);
  check_counts();
  coef_set_verify(`SEC_LIVE_BASE, "live window after the second swap");
  begin
    mm_word_t second_set[$] = coef_set;
    coef_set = first_set;
    coef_set_verify(`SEC_SHADOW_BASE, "shadow window after the second swap");
    coef_set = second_set;
  end
  test_end(name);
endtask

// Reset alone while the line keeps running, then a write in the first cycle after it
task automatic test_reset_mid(string name, string cable, int rate);
  longint unsigned release_cycle, command_cycle;
  logic [31:0] enable_value = 32'h0001_5a5a & ((1 << `SEC_IRQ_W) - 1);
  test_begin({name, ".trace"});
  line_setup(cable, rate);
  first_swap();
  coef_set_load(1'b1);
  wait_beats(FLUSH / 2);

  @(posedge clk);
  reset <= 1'b1;
  wait_cycles(20);
  u_decision_sink.clear();
  u_txdac_sink.clear();
  reset <= 1'b0;
  #0.1;
  release_cycle = cycle;
  command_cycle = 0;
  fork
    command_write(`SEC_CMD_HALT);
    begin
      @(posedge clk);
      while (!s_mm_write) @(posedge clk);
      command_cycle = cycle;
    end
  join
  if (command_cycle != release_cycle)
    fail($sformatf("first command after reset in cycle %0d, reset ended before cycle %0d",
                   command_cycle, release_cycle));
  mm_write(`SEC_REG_IRQ_ENABLE, enable_value);
  mm_check(`SEC_REG_IRQ_ENABLE, enable_value);
  mm_check(`SEC_REG_CTRL, `SEC_CTRL_RESET);
  mm_check(`SEC_REG_STATUS, 32'h0);

  // Registers are back at reset and the shadow bank kept its set. INIT has
  // rewritten the live bank, so the set is swapped in again.
  restore_registers(rate);
  coef_set_verify(`SEC_SHADOW_BASE, "shadow window after reset");
  swap_request(`SEC_SWAP_RX);
  swap_wait_done();
  coef_set_verify(`SEC_LIVE_BASE, "live window after the swap");
  wait_beats(FLUSH + 500);
  check_counts();
  test_end(name);
endtask

// Expected MM answer of a window word that was written with a burst
function automatic logic [1:0] window_response(logic [`SEC_MM_ADDR_W-1:0] address);
  return window_mapped(int'(address[`SEC_WIN_OFS_W-1:0])) ? `SEC_RESP_OKAY : `SEC_RESP_SLVERR;
endfunction

task automatic check_window_words(logic [`SEC_MM_ADDR_W-1:0] base,
                                  logic [31:0] words[`SEC_MM_MAX_BURST], int count, string what);
  u_mm.read_burst(base, count);
  check_read_words(base, words, count, what);
endtask

task automatic check_read_words(logic [`SEC_MM_ADDR_W-1:0] base,
                                logic [31:0] words[`SEC_MM_MAX_BURST], int count, string what);
  for (int k = 0; k < count; k++) begin
    logic [1:0] expected_response = window_response(base + k);
    logic [31:0] expected = (expected_response == `SEC_RESP_OKAY) ? words[k] : 32'd0;
    if (u_mm.rdata[k] !== expected || u_mm.rresp[k] !== expected_response)
      fail($sformatf("%s: word %0d reads %h (%b), expected %h (%b)", what, k, u_mm.rdata[k],
                     u_mm.rresp[k], expected, expected_response));
  end
endtask

task automatic reset_after_lead();
  repeat (`SEC_RESET_REQ_LEAD) @(posedge clk);
  reset <= 1'b1;
  wait_cycles(8);
  u_decision_sink.clear();
  u_txdac_sink.clear();
  reset <= 1'b0;
  reset_req <= 1'b0;
  #0.1;
  training_halt();
endtask

task automatic restore_registers(int rate);
  foreach (coef_set[i])
    if (coef_set[i].address < `SEC_LIVE_BASE) mm_write(coef_set[i].address, coef_set[i].data);
  mm_write(`SEC_REG_CTRL, ctrl_value(rate));
endtask

// reset_req in a write burst, in a read burst and with a new command, each
// followed by reset after the lead; storage keeps what was written.
task automatic test_reset_req(string name, string cable, int rate);
  logic [31:0] words[`SEC_MM_MAX_BURST];
  logic [`SEC_MM_ADDR_W-1:0] base = `SEC_SHADOW_BASE | `SEC_OFS_ECHO;
  logic [1:0] response, expected_response;
  int taken;
  test_begin({name, ".trace"});
  line_setup(cable, rate);
  first_swap();
  wait_beats(200);

  // Write burst, reset_req after 40 beats
  expected_response = `SEC_RESP_OKAY;
  for (int k = 0; k < `SEC_MM_MAX_BURST; k++) begin
    words[k] = coef_extend($urandom);
    u_mm.wdata[k] = words[k];
    if (window_response(base + k) != `SEC_RESP_OKAY) expected_response = `SEC_RESP_SLVERR;
  end
  taken = 0;
  fork
    u_mm.write_burst(base, `SEC_MM_MAX_BURST, response);
    begin
      while (taken < 40) begin
        @(posedge clk);
        if (s_mm_write && !s_mm_waitrequest) taken++;
      end
      reset_req <= 1'b1;
    end
  join
  if (response !== expected_response)
    fail($sformatf("burst open at reset_req answered %b, expected %b", response, expected_response));
  reset_after_lead();
  check_window_words(base, words, `SEC_MM_MAX_BURST, "write burst across reset_req");

  // Read burst of the same words, reset_req after 30 beats
  restore_registers(rate);
  wait_beats(100);
  taken = 0;
  fork
    u_mm.read_burst(base, `SEC_MM_MAX_BURST);
    begin
      while (taken < 30) begin
        @(posedge clk);
        if (s_mm_readdatavalid) taken++;
      end
      reset_req <= 1'b1;
    end
  join
  check_read_words(base, words, `SEC_MM_MAX_BURST, "read burst across reset_req");
  reset_after_lead();

  // reset_req rises in the cycle a new write is presented
  restore_registers(rate);
  wait_beats(100);
  fork
    mm_write(base, words[0] ^ 32'h0000_1234, `SEC_RESP_SLVERR);
    begin
      @(posedge s_mm_write);
      reset_req = 1'b1;
    end
  join
  reset_after_lead();
  check_window_words(base, words, 1, "write refused under reset_req");

  // Traffic after reset, compared from SEC_FLUSH
  restore_registers(rate);
  wait_beats(FLUSH + 500);
  check_counts();
  test_end(name);
endtask

// A gap of a few cycles in both streams at 400 MBd, which is no error
task automatic test_gap(string name, string cable, int rate);
  test_begin({name, ".trace"});
  line_setup(cable, rate);
  first_swap();
  wait_beats(FLUSH + 100);
  @(posedge clk);
  stream_on <= 1'b0;
  wait_cycles(6);
  stream_on <= 1'b1;
  wait_beats(FLUSH + 300);
  check_counts();
  test_end(name);
endtask

// We run every group of tests in a process of its own. Verilator inlines each
// task at every call, and a single process for all tests became one C++
// function that took g++ most of the build. A group that does not know the
// test counts itself out, and when all have, the name is unknown.
localparam int TEST_GROUPS = 11;
string test_name;
bit test_chosen = 1'b0;
int test_groups_declined = 0;

`define SEC_TB_TEST_GROUP(run_group) \
  initial begin \
    bit found; \
    wait (test_chosen); \
    run_group(test_name, found); \
    if (!found) test_groups_declined++; \
  end

initial begin
  if (!$value$plusargs("test=%s", test_name)) $fatal(1, "no +test=<name>");
  void'($value$plusargs("cases=%s", cases_dir));
  void'($value$plusargs("max_cycles=%d", max_cycles));
  test_chosen = 1'b1;
  wait (test_groups_declined == TEST_GROUPS);
  $fatal(1, "unknown test %s", test_name);
end

task automatic run_line_test(string name, output bit found);
  found = 1'b1;
  case (1'b1)
    name == "top_frozen_short_400": test_frozen(name, "short", 400, 3000);
    name == "top_frozen_short_200": test_frozen(name, "short", 200, 3000);
    name == "top_frozen_mid_400": test_frozen(name, "mid", 400, 3000);
    name == "top_frozen_mid_200": test_frozen(name, "mid", 200, 3000);
    name == "top_frozen_long_400": test_frozen(name, "long", 400, 3000);
    name == "top_frozen_long_200": test_frozen(name, "long", 200, 3000);
    name == "top_frozen_mid_400_full": test_frozen(name, "mid", 400, 3000);
    name == "top_impulse_400": test_impulse(name, 400, 5);
    name == "top_impulse_200": test_impulse(name, 200, 5);
    name == "top_impulse_400_full": test_impulse(name, 400, 2);
    name == "top_swap_400": test_swap(name, "mid", 400);
    name == "top_swap_200": test_swap(name, "mid", 200);
    name == "top_reset_mid": test_reset_mid(name, "mid", 400);
    name == "top_reset_req": test_reset_req(name, "mid", 400);
    name == "top_random_init": test_frozen(name, "mid", 400, 2000);
    name == "top_regs": test_regs(name);
    name == "top_cadence_irq": test_cadence_irq(name);
    name == "top_gap_400": test_gap(name, "mid", 400);
    name == "top_pending_writes": test_pending_writes(name);
    default: found = 1'b0;
  endcase
endtask

task automatic run_train_test(string name, output bit found);
  found = 1'b1;
  case (1'b1)
    name == "top_adapt_400": test_adapt(name, 400, 1'b1, 4000, 14);
    name == "top_adapt_200": test_adapt(name, 200, 1'b0, 4000, 0);
    name == "top_adapt_400_full": test_adapt(name, 400, 1'b1, 8000, 16);
    name == "top_filtered_error": test_filtered_error(name);
    name == "top_clip_adapt": test_clip_adapt(name, 400);
    name == "top_clip_swap": test_clip_swap(name, 400);
    name == "top_swap_adapt_400": test_swap_adapt(name, 400, 1'b1);
    name == "top_swap_adapt_200": test_swap_adapt(name, 200, 1'b0);
    name == "top_train_short": test_train_short(name, 400);
    default: found = 1'b0;
  endcase
endtask

// One line per group, and TEST_GROUPS counts them
`SEC_TB_TEST_GROUP(run_line_test)
`SEC_TB_TEST_GROUP(run_train_test)
`SEC_TB_TEST_GROUP(run_startup_test)
`SEC_TB_TEST_GROUP(run_track_test)
`SEC_TB_TEST_GROUP(run_irq_test)
`SEC_TB_TEST_GROUP(run_diag_test)
`SEC_TB_TEST_GROUP(run_thp_test)
`SEC_TB_TEST_GROUP(run_adaptcfg_test)
`SEC_TB_TEST_GROUP(run_error_test)
`SEC_TB_TEST_GROUP(run_rate_test)
`SEC_TB_TEST_GROUP(run_armsweep_test)
