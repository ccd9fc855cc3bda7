// Tests of the management port, selected with +TEST=<name>

  localparam int REG_CTRL = 'h004;
  localparam int REG_CMD = 'h005;
  localparam int REG_STATUS = 'h006;
  localparam int REG_IRQ_STATUS = 'h008;
  localparam int REG_IRQ_ENABLE = 'h009;
  localparam int LIVE = 'h1000;
  localparam int SHADOW = 'h2000;
  localparam logic [31:0] CMD_START = 32'h01;
  localparam logic [31:0] CMD_HALT = 32'h02;
  localparam logic [31:0] CMD_SWAP = 32'h04;
  localparam logic [31:0] CMD_CAPTURE = 32'h40;

  int unsigned seed = 1;
  string test_name = "csr_random";

  function automatic int unsigned pick(int unsigned range);
    return $urandom() % range;
  endfunction

  task automatic wait_cycles(int count);
    repeat (count) @(posedge clk);
  endtask

  // Reset changes right after an edge, like a registered reset
  task automatic apply_reset(int count);
    @(posedge clk);
    reset <= 1'b1;
    repeat (count) @(posedge clk);
    reset <= 1'b0;
    ref_reset_registers();
  endtask

  // ---------------------------------------------------------------------
  // Checked accesses
  // ---------------------------------------------------------------------

  task automatic expect_read(int address, string what = "");
    logic [31:0] data;
    logic [31:0] want;
    logic [1:0] resp;
    logic [1:0] want_resp;
    ref_read(address, want, want_resp);
    u_bfm.read(ADDR_W'(address), data, resp);
    if (data !== want || resp !== want_resp)
      fail($sformatf("%s read %h: got %h/%b, expected %h/%b", what, address, data, resp, want, want_resp));
  endtask

  task automatic expect_write(int address, logic [31:0] data, logic [3:0] be = 4'hF, string what = "");
    logic [1:0] resp;
    logic [1:0] want;
    want = ref_write(address, data, be);
    u_bfm.write(ADDR_W'(address), data, be, resp);
    if (resp !== want) fail($sformatf("%s write %h: got %b, expected %b", what, address, resp, want));
  endtask

  task automatic expect_response(int id, logic [1:0] want, string what);
    u_bfm.wait_done(id);
    if (u_bfm.is_lost(id)) fail($sformatf("%s: command lost", what));
    else if (u_bfm.result_resp[id][0] !== want)
      fail($sformatf("%s: response %b, expected %b", what, u_bfm.result_resp[id][0], want));
  endtask

  task automatic write_raw(int address, logic [31:0] data, output logic [1:0] resp);
    u_bfm.write(ADDR_W'(address), data, 4'hF, resp);
  endtask

  task automatic read_raw(int address, output logic [31:0] data, output logic [1:0] resp);
    u_bfm.read(ADDR_W'(address), data, resp);
  endtask

  // Busy flags as the training and diagnostics units raise them
  bit model_init = 1'b1;
  int init_cycles = 0;

  always @(posedge clk) begin
    if (reset) init_cycles <= 0;
    else if (model_init && cmd_start) init_cycles <= 40;
    else if (init_cycles != 0) init_cycles <= init_cycles - 1;
  end

  logic force_init_busy = 1'b0;

  assign init_busy = (init_cycles != 0) || force_init_busy;

  // ---------------------------------------------------------------------
  // Scoreboard for queued traffic
  // ---------------------------------------------------------------------

  typedef struct {
    int id;
    bit is_read;
    int address;
    int count;
    logic [31:0] data[$];
    logic [1:0] resp[$];
  } expected_t;

  expected_t scoreboard[$];

  function automatic bit overlaps(int first_a, int count_a, int first_b, int count_b);
    for (int beat = 0; beat < count_a; beat++) begin
      int word = (first_a + beat) % (1 << ADDR_W);
      int distance = (word - first_b + (1 << ADDR_W)) % (1 << ADDR_W);
      if (distance < count_b) return 1'b1;
    end
    return 1'b0;
  endfunction

  // A write waits for earlier reads of the same words, so each read has one
  // expected value whatever the slave's internal order.
  task automatic wait_reads_clear(int address, int count);
    bit busy = 1'b1;
    while (busy) begin
      busy = 1'b0;
      foreach (scoreboard[index])
      if (scoreboard[index].is_read && !u_bfm.is_done(scoreboard[index].id) &&
          overlaps(address, count, scoreboard[index].address, scoreboard[index].count))
        busy = 1'b1;
      if (busy) @(posedge clk);
    end
  endtask

  task automatic queue_read(int address, int count);
    expected_t entry;
    logic [31:0] data;
    logic [1:0] resp;
    u_bfm.issue_read(ADDR_W'(address), count, entry.id);
    entry.is_read = 1'b1;
    entry.address = address;
    entry.count = count;
    for (int beat = 0; beat < count; beat++) begin
      ref_read((address + beat) % (1 << ADDR_W), data, resp);
      entry.data.push_back(data);
      entry.resp.push_back(resp);
    end
    scoreboard.push_back(entry);
  endtask

  task automatic queue_write(int address, int count);
    expected_t entry;
    logic [1:0] resp = OKAY;
    wait_reads_clear(address, count);
    for (int beat = 0; beat < count; beat++) begin
      if (ref_write((address + beat) % (1 << ADDR_W), u_bfm.wdata[beat], u_bfm.wbe[beat]) != OKAY)
        resp = SLVERR;
    end
    u_bfm.issue_write_burst(ADDR_W'(address), count, entry.id);
    entry.is_read = 1'b0;
    entry.address = address;
    entry.count = count;
    entry.resp.push_back(resp);
    scoreboard.push_back(entry);
  endtask

  task automatic check_scoreboard();
    u_bfm.wait_idle();
    foreach (scoreboard[index]) begin
      int id = scoreboard[index].id;
      if (u_bfm.is_lost(id)) begin
        fail($sformatf("command %0d lost", id));
        continue;
      end
      for (int beat = 0; beat < scoreboard[index].resp.size(); beat++) begin
        if (u_bfm.result_resp[id][beat] !== scoreboard[index].resp[beat])
          fail($sformatf("command %0d at %h beat %0d: response %b, expected %b", id,
                         scoreboard[index].address, beat, u_bfm.result_resp[id][beat],
                         scoreboard[index].resp[beat]));
        if (scoreboard[index].is_read && u_bfm.result_data[id][beat] !== scoreboard[index].data[beat])
          fail($sformatf("read %0d at %h beat %0d: %h, expected %h", id, scoreboard[index].address,
                         beat, u_bfm.result_data[id][beat], scoreboard[index].data[beat]));
      end
    end
    scoreboard.delete();
  endtask

  // Random addresses: registers, both windows, the holes and window edges
  function automatic int random_address();
    int choice = pick(100);
    if (choice < 30) return pick(128);
    if (choice < 55) return SHADOW + pick('hD80);
    if (choice < 70) return LIVE + pick('hD80);
    if (choice < 80) return SHADOW + 'hC70 + pick('h80);
    if (choice < 90) return 'h3000 + pick('h1000);
    return 'h100 + pick('hF00);
  endfunction

  function automatic int random_count(int address);
    int choice = pick(100);
    if (choice < 55) return 1;
    if (choice < 85) return 1 + pick(8);
    if (address < 'h100) return 1 + pick(16);
    return 1 + pick(128);
  endfunction

  // CMD bits that act in random traffic: START and HALT pulse, nothing else
  function automatic logic [31:0] random_word(int address);
    logic [31:0] word = $urandom();
    if (address == REG_CMD) word = word & (CMD_START | CMD_HALT);
    return word;
  endfunction

  // INIT is not modelled here, because a START in the traffic would make the STATUS
  // value a read returns depend on its timing.
  task automatic random_traffic(int commands, int read_percent);
    bit model_then = model_init;
    model_init = 1'b0;
    for (int command = 0; command < commands; command++) begin
      int address = random_address();
      int count = random_count(address);
      if (pick(100) < read_percent) queue_read(address, count);
      else begin
        for (int beat = 0; beat < count; beat++) begin
          u_bfm.wdata[beat] = random_word((address + beat) % (1 << ADDR_W));
          u_bfm.wbe[beat] = (pick(4) == 0) ? 4'(pick(16)) : 4'hF;
        end
        queue_write(address, count);
      end
      while (u_bfm.in_flight() > 12) @(posedge clk);
    end
    check_scoreboard();
    model_init = model_then;
    for (int beat = 0; beat < 128; beat++) u_bfm.wbe[beat] = 4'hF;
  endtask

  // ---------------------------------------------------------------------
  // Set-up shared by the tests
  // ---------------------------------------------------------------------

  task automatic init_storage();
    for (int offset = 0; offset < WINDOW; offset++) begin
      live_bank[offset] = 18'($urandom());
      shadow_bank[offset] = 18'($urandom());
      ref_live[offset] = live_bank[offset];
      ref_shadow[offset] = shadow_bank[offset];
    end
  endtask

  // The reference exchanges its banks once the swap is over
  function automatic void ref_swap(logic [1:0] swap_class_now);
    logic [17:0] word;
    for (int offset = 0; offset < WINDOW; offset++) begin
      bit precoder = (offset >= 'hD00 && offset < 'hD60);
      bit training = (offset >= 'hD80 && offset < 'hDE0);
      if ((precoder && swap_class_now[1]) || (!precoder && !training && swap_class_now[0])) begin
        word = ref_live[offset];
        ref_live[offset] = ref_shadow[offset];
        ref_shadow[offset] = word;
      end
    end
  endfunction

  // Event records
  longint unsigned mark_cycles[$];
  longint unsigned pending_rise[$];
  longint unsigned pending_fall[$];
  longint unsigned irq_rise[$];
  longint unsigned start_cycles[$];
  longint unsigned capture_cycles[$];
  longint unsigned halt_cycles[$];
  logic pending_seen = 1'b0;
  logic irq_seen = 1'b0;

  always @(posedge clk) begin
    if (!reset) begin
      if (swap_mark) mark_cycles.push_back(cycle);
      if (swap_pending && !pending_seen) pending_rise.push_back(cycle);
      if (!swap_pending && pending_seen) pending_fall.push_back(cycle);
      if (irq && !irq_seen) irq_rise.push_back(cycle);
      if (cmd_start) start_cycles.push_back(cycle);
      if (cmd_capture) capture_cycles.push_back(cycle);
      if (cmd_halt) halt_cycles.push_back(cycle);
    end
    pending_seen <= swap_pending && !reset;
    irq_seen <= irq && !reset;
  end

  function automatic void clear_records();
    mark_cycles.delete();
    pending_rise.delete();
    pending_fall.delete();
    irq_rise.delete();
    start_cycles.delete();
    capture_cycles.delete();
    halt_cycles.delete();
  endfunction

  // Cycle of beat i0 + offset for a command taken in cycle w
  function automatic longint unsigned beat_after(longint unsigned w, int offset);
    int first = -1;
    foreach (beat_cycle[index]) begin
      if (beat_cycle[index] >= w + 2) begin
        first = index;
        break;
      end
    end
    if (first < 0 || first + offset >= beat_cycle.size()) return 0;
    return beat_cycle[first+offset];
  endfunction

  task automatic pulse_event(int bit_index);
    @(posedge clk);
    event_bits[bit_index] <= 1'b1;
    @(posedge clk);
    event_bits[bit_index] <= 1'b0;
  endtask

  `include "csr_cases.svh"
  `include "csr_order.svh"
  `include "csr_traffic.svh"
  `include "csr_status.svh"
  `include "csr_back_to_back.svh"
  `include "csr_capture_cycles.svh"

  // ---------------------------------------------------------------------
  // Run
  // ---------------------------------------------------------------------

  initial begin
    void'($value$plusargs("TEST=%s", test_name));
    void'($value$plusargs("SEED=%d", seed));
    void'($urandom(seed));
    snr = {16'h1234, 16'h0A0B, 16'h00FF, 16'h7001};
    mse = {24'h123456, 24'h00ABCD, 24'h000100, 24'h7FFFFF};
    phase_now = 7'h55;
    train_state = `SEC_ST_IDLE;
    init_storage();
    ref_reset_registers();
    watchdog = 400000;
    apply_reset(6);
    wait_cycles(2);
    run_case(test_name);
    wait_cycles(20);
    if (u_monitor.outstanding() != 0) fail("commands left unanswered at the end");
    errors += u_bfm.errors + u_monitor.errors;
    if (errors != 0) $fatal(1, "%s: FAIL with %0d errors", test_name, errors);
    $display("%s: PASS", test_name);
    $finish;
  end
