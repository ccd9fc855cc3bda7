// Shared testbench tasks, included in sec_tb

int errors = 0;
string cases_dir = "dv/tests/cases";

// Test failures are counted and reported at the end, the first few in full
task automatic fail(string what);
  errors++;
  if (errors <= 20) $display("ERROR cycle %0d: %s", cycle, what);
endtask

task automatic wait_cycles(int count);
  repeat (count) @(posedge clk);
endtask

// Returns just after the edge that ends reset, or after the halt. The master
// drops every queued command at an edge where it still sees reset, so
// nothing may be queued at that edge itself.
task automatic apply_reset(int length, bit halt = 1'b1);
  @(posedge clk);
  reset <= 1'b1;
  repeat (length) @(posedge clk);
  reset <= 1'b0;
  #0.1;
  if (halt) training_halt();
endtask

// Single MM accesses go through one server process, so the master's
// blocking tasks are expanded once rather than at every call site.
typedef struct {
  bit is_read;
  logic [`SEC_MM_ADDR_W-1:0] address;
  logic [31:0] data;
  logic [3:0] lanes;
} mm_job_t;

mm_job_t mm_jobs[$];
logic [31:0] mm_job_data[int];
logic [1:0] mm_job_response[int];
int mm_jobs_issued = 0;
int mm_jobs_done = 0;
event mm_job_queued;
event mm_job_finished;

initial begin
  forever begin
    mm_job_t job;
    logic [31:0] data;
    logic [1:0] response;
    if (mm_jobs.size() == 0) @(mm_job_queued);
    job = mm_jobs.pop_front();
    data = '0;
    if (job.is_read) u_mm.read(job.address, data, response);
    else u_mm.write(job.address, job.data, job.lanes, response);
    mm_job_data[mm_jobs_done] = data;
    mm_job_response[mm_jobs_done] = response;
    mm_jobs_done++;
    ->mm_job_finished;
  end
end

task automatic mm_access(bit is_read, logic [`SEC_MM_ADDR_W-1:0] address, logic [31:0] data,
                         logic [3:0] lanes, output logic [31:0] read_data,
                         output logic [1:0] response);
  int ticket = mm_jobs_issued++;
  mm_jobs.push_back('{is_read, address, data, lanes});
  ->mm_job_queued;
  while (mm_jobs_done <= ticket) @(mm_job_finished);
  read_data = mm_job_data[ticket];
  response = mm_job_response[ticket];
endtask

task automatic mm_write(logic [`SEC_MM_ADDR_W-1:0] address, logic [31:0] data,
                        logic [1:0] expected = `SEC_RESP_OKAY, logic [3:0] lanes = 4'hf);
  logic [31:0] unused;
  logic [1:0] response;
  mm_access(1'b0, address, data, lanes, unused, response);
  if (response !== expected)
    fail($sformatf("write %h = %h answered %b, expected %b", address, data, response, expected));
endtask

task automatic mm_read(logic [`SEC_MM_ADDR_W-1:0] address, output logic [31:0] data,
                       input logic [1:0] expected = `SEC_RESP_OKAY);
  logic [1:0] response;
  mm_access(1'b1, address, 32'h0, 4'hf, data, response);
  if (response !== expected)
    fail($sformatf("read %h answered %b, expected %b", address, response, expected));
endtask

task automatic mm_check(logic [`SEC_MM_ADDR_W-1:0] address, logic [31:0] expected,
                        logic [1:0] expected_response = `SEC_RESP_OKAY);
  logic [31:0] data;
  mm_read(address, data, expected_response);
  if (data !== expected) fail($sformatf("read %h = %h, expected %h", address, data, expected));
endtask

// Coefficient windows
function automatic bit window_mapped(int offset);
  int index;
  if (offset < `SEC_OFS_NEXT) return (offset % `SEC_ECHO_TAPS) < ECHO_TAPS;
  if (offset < `SEC_OFS_FEXT) return ((offset - `SEC_OFS_NEXT) % `SEC_NEXT_TAPS) < NEXT_TAPS;
  if (offset < `SEC_OFS_FEXT + `SEC_PATHS * `SEC_FEXT_TAPS)
    return ((offset - `SEC_OFS_FEXT) % `SEC_FEXT_TAPS) < FEXT_TAPS;
  if (offset < `SEC_OFS_FFE) return 1'b0;
  if (offset < `SEC_OFS_FFE + `SEC_PAIRS * `SEC_FFE_TAPS)
    return ((offset - `SEC_OFS_FFE) % `SEC_FFE_TAPS) < FFE_TAPS;
  if (offset >= `SEC_OFS_DFE && offset < `SEC_OFS_DFE + `SEC_PAIRS * `SEC_DFE_TAPS)
    return THP == 0 && ((offset - `SEC_OFS_DFE) % `SEC_DFE_TAPS) < DFE_TAPS;
  if (offset >= `SEC_OFS_THP && offset < `SEC_OFS_THP + `SEC_PAIRS * `SEC_THP_TAPS)
    return THP != 0 && ((offset - `SEC_OFS_THP) % `SEC_THP_TAPS) < DFE_TAPS;
  return 1'b0;
endfunction

// A coefficient set is a list of MM writes; window words are kept per offset
// so the windows can be read back against it.
typedef struct {
  logic [`SEC_MM_ADDR_W-1:0] address;
  logic [31:0] data;
} mm_word_t;

mm_word_t coef_set[$];

function automatic logic [31:0] coef_extend(logic [31:0] data);
  return {{(32 - `SEC_COEF_W) {data[`SEC_COEF_W-1]}}, data[`SEC_COEF_W-1:0]};
endfunction

task automatic coef_set_read(string path);
  int fd, line_number;
  string line;
  logic [31:0] address, data;
  coef_set.delete();
  fd = $fopen(path, "r");
  if (fd == 0) begin
    fail($sformatf("cannot open coefficient set %s", path));
    return;
  end
  line_number = 0;
  while ($fgets(line, fd) != 0) begin
    line_number++;
    if (line.len() < 2 || line[0] == "#") continue;
    if ($sscanf(line, "%h %h", address, data) != 2) begin
      fail($sformatf("%s line %0d not understood", path, line_number));
      continue;
    end
    if (address < `SEC_LIVE_BASE)
      coef_set.push_back('{address[`SEC_MM_ADDR_W-1:0], data});
    else if (window_mapped(int'(address[`SEC_WIN_OFS_W-1:0])))
      coef_set.push_back('{`SEC_SHADOW_BASE | address[`SEC_WIN_OFS_W-1:0], coef_extend(data)});
  end
  $fclose(fd);
  if (coef_set.size() == 0) fail($sformatf("coefficient set %s is empty", path));
endtask

// Unity at the main FFE tap and zero everywhere else
task automatic coef_set_identity();
  coef_set.delete();
  for (int offset = 0; offset < (1 << `SEC_WIN_OFS_W); offset++) begin
    logic [31:0] data;
    if (!window_mapped(offset)) continue;
    data = 0;
    if (offset >= `SEC_OFS_FFE && offset < `SEC_OFS_FFE + `SEC_PAIRS * `SEC_FFE_TAPS &&
        (offset - `SEC_OFS_FFE) % `SEC_FFE_TAPS == FFE_PRE)
      data = 32'd1 << `SEC_FFE_COEF_FRAC;
    coef_set.push_back('{`SEC_SHADOW_BASE | offset[`SEC_WIN_OFS_W-1:0], data});
  end
endtask

// Small changes on every window word, so a decision made from a mix of
// two sets differs from the model in its soft value.
task automatic coef_set_perturb(int unsigned seed);
  int unsigned state = seed;
  foreach (coef_set[i]) begin
    int delta;
    if (coef_set[i].address < `SEC_SHADOW_BASE) continue;
    state ^= state << 13;
    state ^= state >> 17;
    state ^= state << 5;
    delta = int'(state % 7) - 3;
    coef_set[i].data = coef_extend(coef_set[i].data + 32'(delta));
  end
endtask

// Registers one at a time, window words in bursts of consecutive addresses
task automatic coef_set_load(bit windows_only = 1'b0);
  int i = 0;
  while (i < coef_set.size()) begin
    if (coef_set[i].address < `SEC_LIVE_BASE) begin
      if (!windows_only) mm_write(coef_set[i].address, coef_set[i].data);
      i++;
    end else begin
      int count = 0;
      logic [1:0] response;
      while (i + count < coef_set.size() && count < `SEC_MM_MAX_BURST &&
             coef_set[i+count].address == coef_set[i].address + count) begin
        u_mm.wdata[count] = coef_set[i+count].data;
        count++;
      end
      u_mm.write_burst(coef_set[i].address, count, response);
      if (response !== `SEC_RESP_OKAY)
        fail($sformatf("burst of %0d at %h answered %b", count, coef_set[i].address, response));
      i += count;
    end
  end
endtask

// Reads a window back in bursts against the set; base picks live or shadow.
task automatic coef_set_verify(logic [`SEC_MM_ADDR_W-1:0] base, string what);
  int i = 0, mismatches = 0;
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
      if (u_mm.rresp[k] !== `SEC_RESP_OKAY || u_mm.rdata[k] !== coef_set[i+k].data) begin
        if (mismatches < 8)
          fail($sformatf("%s word %h reads %h (%b), expected %h", what,
                         base | coef_set[i+k].address[`SEC_WIN_OFS_W-1:0], u_mm.rdata[k],
                         u_mm.rresp[k], coef_set[i+k].data));
        mismatches++;
      end
    end
    i += count;
  end
  if (mismatches > 8) fail($sformatf("%s: %0d mismatching words in all", what, mismatches));
endtask

// Line setup
task automatic line_load(string cable, int rate);
  string path;
  path = $sformatf("%s/cable_%s_%0d.txt", cases_dir, cable, rate);
  u_cable.load(path);
  u_cable.clear_history();
  u_adc.scale_shift = u_cable.shift + `SEC_TXDAC_FRAC;
  u_adc.noise = 1;
endtask

// Beats from an s_txsym beat to the s_sample beat with the echo of tap 0:
// the m_txdac latency rounded up to whole beats, the cable, its output
// register and the ADC.
function automatic int echo_round_trip(int rate);
  int cycles_per_beat = (rate == 200) ? 2 : 1;
  return (`SEC_TXDAC_LAT + cycles_per_beat) / cycles_per_beat + u_cable.round_trip + 1 +
      u_adc.LATENCY;
endfunction

task automatic set_rate(int rate);
  half_rate = (rate == 200);
endtask

// CTRL as the tests run it: the reset value with the rate set and no
// automatic start
function automatic logic [31:0] ctrl_value(int rate);
  logic [31:0] value = `SEC_CTRL_RESET;
  value[`SEC_CTRL_RATE] = (rate == 200);
  value[`SEC_CTRL_AUTO_START] = 1'b0;
  return value;
endfunction

task automatic command_write(int field, logic [1:0] expected = `SEC_RESP_OKAY);
  mm_write(`SEC_REG_CMD, 32'd1 << field, expected);
endtask

// The sequencer leaves every reset for INIT by itself, which zeroes the live
// banks and then adapts, so tests that run a loaded set stop it at once.
task automatic training_halt();
  command_write(`SEC_CMD_HALT);
  mm_write(`SEC_REG_CTRL, ctrl_value(half_rate ? 200 : 400));
endtask

task automatic stream_start();
  @(posedge clk);
  stream_on <= 1'b1;
endtask

// Stops the line in the same edge that raises reset. A gap in the stream
// outside reset trips the sec_fext checker, so runs end this way or with
// the line still running.
task automatic stream_stop_in_reset();
  @(posedge clk);
  stream_on <= 1'b0;
  reset <= 1'b1;
endtask

task automatic wait_beats(int count);
  longint unsigned target = u_sample_source.beats + count;
  while (u_sample_source.beats < target) @(posedge clk);
endtask

// Swap request; the caller keeps the stream running until it ends
task automatic swap_request(logic [1:0] swap_class);
  logic [31:0] command = 0;
  command[`SEC_CMD_SWAP] = 1'b1;
  command[`SEC_CMD_CLASS_LSB+:2] = swap_class;
  mm_write(`SEC_REG_CMD, command);
endtask

task automatic swap_wait_done(int max_polls = 400);
  logic [31:0] status;
  for (int poll = 0; poll < max_polls; poll++) begin
    mm_read(`SEC_REG_IRQ_STATUS, status);
    if (status[`SEC_IRQ_SWAP_DONE]) begin
      mm_read(`SEC_REG_STATUS, status);
      if (status[`SEC_STAT_SWAP_PENDING]) fail("SWAP_PENDING still high after SWAP_DONE");
      mm_write(`SEC_REG_IRQ_STATUS, 32'd1 << `SEC_IRQ_SWAP_DONE);
      return;
    end
    wait_cycles(8);
  end
  fail("swap did not end");
endtask

// Prologue of every test: trace, reset, decision and latency records cleared
// GEAR_LEN_1 carries GAIN_GEARS, so a write of the gear length keeps it at
// its reset value, or at +gain_gears=<n> when the run gives one
localparam logic [31:0] GAIN_GEARS_MASK = 32'h7 << `SEC_GAIN_GEARS_LSB;
int gain_gears_arg = -1;

initial if (!$value$plusargs("gain_gears=%d", gain_gears_arg)) gain_gears_arg = -1;

function automatic logic [31:0] gear_len_1_word(logic [31:0] len);
  logic [31:0] gain = `SEC_GEAR_LEN_1_RESET & GAIN_GEARS_MASK;
  if (gain_gears_arg >= 0) gain = (32'(gain_gears_arg) << `SEC_GAIN_GEARS_LSB) & GAIN_GEARS_MASK;
  return (len & ~GAIN_GEARS_MASK) | gain;
endfunction

task automatic test_begin(string trace_path);
  if (trace_path != "") trace_open(trace_path);
  apply_reset(16);
  if (gain_gears_arg >= 0) mm_write(`SEC_REG_GEAR_LEN_1, gear_len_1_word(`SEC_GEAR_LEN_1_RESET));
  u_decision_sink.clear();
  u_txdac_sink.clear();
  // +step_rule runs the test with the canceller step rule on
  if ($test$plusargs("step_rule")) mm_write(`SEC_REG_STEP_RULE, 32'h1);
endtask

task automatic test_end(string name);
  if (u_diag_sink.errors != 0) fail($sformatf("m_diag sink found %0d errors", u_diag_sink.errors));
  if (u_mm_monitor.errors != 0) fail($sformatf("MM monitor found %0d errors", u_mm_monitor.errors));
  if (u_mm.errors != 0) fail($sformatf("MM master found %0d errors", u_mm.errors));
  trace_close();
  if (errors == 0) begin
    $display("PASS %s", name);
    $finish;
  end else begin
    $display("FAIL %s: %0d errors", name, errors);
    $fatal(1, "%s failed", name);
  end
endtask

// Every sample beat is followed by a decision beat and every s_txsym beat
// by an m_txdac beat; beats still in the pipeline are not counted.
task automatic check_counts();
  longint unsigned samples = 0, symbols = 0, now;
  @(posedge clk);
  #0.1;
  now = cycle - 1;
  foreach (sample_cycles[i]) if (sample_cycles[i] + `SEC_LAT_CYCLES <= now) samples++;
  foreach (txsym_cycles[i]) if (txsym_cycles[i] + `SEC_TXDAC_LAT <= now) symbols++;
  if (u_decision_sink.beats != samples)
    fail($sformatf("%0d decision beats for %0d sample beats", u_decision_sink.beats, samples));
  if (u_txdac_sink.beats != symbols)
    fail($sformatf("%0d m_txdac beats for %0d s_txsym beats", u_txdac_sink.beats, symbols));
endtask
