// sec_diag unit testbench: adapter read stream, echo store and packet reference
`timescale 1ns / 1ps
`include "sec_defs.vh"

module tb_diag #(
    parameter int ECHO_TAPS = `SEC_ECHO_TAPS
);

  localparam int PAIRS = `SEC_PAIRS;
  localparam int GROUPS = `SEC_UPDATE_GROUPS;
  localparam int GROUP = ECHO_TAPS / GROUPS;
  localparam int LIVE_W = `SEC_LIVE_W;
  localparam int GUARD_W = `SEC_GUARD_W;
  localparam int DATA_W = `SEC_DIAG_DATA_W;
  localparam int SETTLE = `SEC_CAPTURE_SETTLE;
  localparam int LAND = `SEC_GROUP_LAND;
  localparam int UPDATE_PERCENT = 75;
  localparam int CAPTURE_CYCLES = 40000;

  // The first decision after reset is that of sample -31, 15 cycles after
  // the first beat and so at least 15 cycles after reset
  localparam int FIRST_SAMPLE = -`SEC_FFE_PRE - `SEC_EF_LEAD;
  localparam int RESET_QUIET = 15;

  // Run settings
  string test_name;
  int seed;
  int rate;
  int period;
  int phase;
  longint unsigned cycle;
  int errors;

  // DUT ports
  logic clk = 1'b0;
  logic reset;
  logic [8:0] cfg_capture_first;
  logic [8:0] cfg_capture_count;
  logic [1:0] cfg_capture_pair;
  logic cmd_capture;
  logic cap_ahead;
  logic cap_valid;
  logic [31:0] cap_index;
  logic [PAIRS*GROUP*LIVE_W-1:0] echo_grp_rd_data;
  wire [PAIRS-1:0] diag_hold;
  wire capture_busy;
  wire capture_done;
  wire [DATA_W-1:0] m_diag_data;
  wire m_diag_valid;
  wire m_diag_ready;
  wire m_diag_startofpacket;
  wire m_diag_endofpacket;
  wire [1:0] m_diag_empty;

  always #1.25 clk = !clk;

  sec_diag #(
      .ECHO_TAPS(ECHO_TAPS)
  ) dut (
      .clk                 (clk),
      .reset               (reset),
      .cfg_capture_first   (cfg_capture_first),
      .cfg_capture_count   (cfg_capture_count),
      .cfg_capture_pair    (cfg_capture_pair),
      .cmd_capture         (cmd_capture),
      .cap_ahead           (cap_ahead),
      .cap_valid           (cap_valid),
      .cap_index           (cap_index),
      .echo_grp_rd_data    (echo_grp_rd_data),
      .diag_hold           (diag_hold),
      .capture_busy        (capture_busy),
      .capture_done        (capture_done),
      .m_diag_data         (m_diag_data),
      .m_diag_valid        (m_diag_valid),
      .m_diag_ready        (m_diag_ready),
      .m_diag_startofpacket(m_diag_startofpacket),
      .m_diag_endofpacket  (m_diag_endofpacket),
      .m_diag_empty        (m_diag_empty)
  );

  sec_avst_ready_sink #(
      .DATA_W (DATA_W),
      .EMPTY_W(2),
      .SEED   (91)
  ) u_sink (
      .clk          (clk),
      .reset        (reset),
      .data         (m_diag_data),
      .valid        (m_diag_valid),
      .ready        (m_diag_ready),
      .startofpacket(m_diag_startofpacket),
      .endofpacket  (m_diag_endofpacket),
      .empty        (m_diag_empty)
  );

  task automatic fail(string what);
    errors++;
    $display("ERROR cycle %0d: %s", cycle, what);
  endtask

  // Echo store and adapter
  // Live values of every pair and tap, with the adapter's updates landing
  // LAND cycles after their decision cycle unless diag_hold drops them.
  logic [LIVE_W-1:0] store[PAIRS][ECHO_TAPS];
  longint land_cycle[LAND+1];
  int land_group[LAND+1];
  bit land_pair[LAND+1][PAIRS];
  logic [LIVE_W-1:0] land_value[LAND+1][PAIRS][GROUP];

  // Sample stream
  // Decision cycles are planned two cycles ahead, because the DUT is told of
  // each one in the cycle before it. No decision falls in [gap_start,
  // gap_end), and at 200 MBd the cadence takes the phase of gap_end.
  int unsigned next_sample;
  bit read_due;
  longint read_cycle;
  int unsigned read_sample;
  bit planned[4];
  longint gap_start;
  longint gap_end;
  int gap_per_mille;
  int reset_quiet;
  longint last_decision;
  int decisions_in_run;

  // Reference of the running capture, from the command to the end of its packet
  bit ref_active;
  longint ref_command;
  int ref_first;
  int ref_count;
  int ref_pair;
  bit ref_start_known;
  int unsigned ref_start;
  bit ref_hold_over;
  bit ref_snapshot_taken;
  logic [LIVE_W-1:0] ref_snapshot[ECHO_TAPS];
  int ref_beat;
  bit expect_busy;
  bit last_beat_seen;
  bit beat_open;
  bit [1:0] ready_history;
  int packets_checked;
  int hold_checks;
  int captures_issued;

  // Cases reached
  int seen_empty[4];
  int seen_wrap;
  int seen_first_past;
  int seen_count_zero;
  int seen_count_above;
  int seen_back_to_back;
  int seen_reset_in_hold;
  int seen_reset_in_packet;
  int seen_reset_at_last;
  int seen_after_reset;
  int seen_early_start;
  int unsigned last_start;
  int seen_gap_in_hold;
  bit reset_last;

  function automatic logic [31:0] coef_symbol(logic [LIVE_W-1:0] live);
    return {{(32 - LIVE_W + GUARD_W) {live[LIVE_W-1]}}, live[LIVE_W-1:GUARD_W]};
  endfunction

  function automatic int packet_beats(int count);
    return 1 + (count + 3) / 4;
  endfunction

  // Expected beat b of the running capture's packet, written from the packet
  // layout: header, then four taps per beat from symbol 0, unused symbols zero.
  function automatic logic [DATA_W-1:0] expected_data(int beat);
    logic [DATA_W-1:0] data;
    data = '0;
    if (beat == 0) begin
      data[127:96] = (32'(ref_pair) << 28) | (32'(ref_count) << 16) | 32'(ref_first);
      data[95:64]  = ref_start;
    end else begin
      for (int symbol = 0; symbol < 4; symbol++) begin
        int c;
        c = 4 * (beat - 1) + symbol;
        if (c < ref_count)
          data[127-32*symbol-:32] = coef_symbol(ref_snapshot[(ref_first+c)%ECHO_TAPS]);
      end
    end
    return data;
  endfunction

  // Plan cycle at, with random gaps when gap_per_mille is set
  function automatic bit decision_cycle(longint at);
    if (at == gap_end) phase = int'(at % 2);
    if (at >= gap_end && gap_per_mille > 0 && $urandom % 1000 < gap_per_mille) begin
      gap_start = at;
      gap_end   = at + 1 + ((($urandom % 4) == 0) ? $urandom % 80 : $urandom % 21);
    end
    if (at >= gap_start && at < gap_end) return 1'b0;
    return (period == 1) || (int'(at % 2) == phase);
  endfunction

  // Cycle model
  always @(posedge clk) begin
    bit decide;
    logic [PAIRS-1:0] hold_expected;

    // Beats on the port
    if (!reset && m_diag_valid) begin
      if (!ref_active || !ref_start_known || !ref_snapshot_taken) begin
        fail("beat without a capture to send");
      end else begin
        int last;
        last = packet_beats(ref_count) - 1;
        if (m_diag_startofpacket !== (ref_beat == 0))
          fail($sformatf("beat %0d startofpacket %b", ref_beat, m_diag_startofpacket));
        if (m_diag_endofpacket !== (ref_beat == last))
          fail($sformatf("beat %0d endofpacket %b", ref_beat, m_diag_endofpacket));
        if (m_diag_empty !== ((ref_beat == last) ? 2'((4 - ref_count % 4) % 4) : 2'd0))
          fail($sformatf("beat %0d empty %0d with COUNT %0d", ref_beat, m_diag_empty, ref_count));
        if (m_diag_data !== expected_data(ref_beat))
          fail($sformatf(
               "beat %0d data %h, expected %h", ref_beat, m_diag_data, expected_data(ref_beat)));
        if (ref_beat == last) begin
          packets_checked++;
          last_start = ref_start;
          seen_empty[m_diag_empty]++;
        end
        ref_beat++;
      end
    end

    // Once a packet has started, the source keeps one beat per cycle while
    // the sink's ready holds
    if (!reset && beat_open && ready_history == 2'b11 && !m_diag_valid)
      fail("no beat although ready was high in the two cycles before");
    beat_open = !reset && m_diag_valid && !m_diag_endofpacket;
    ready_history = {ready_history[0], m_diag_ready};

    // Busy and done
    if (!reset) begin
      if (capture_busy !== expect_busy)
        fail($sformatf("capture_busy %b, expected %b", capture_busy, expect_busy));
      if (capture_done !== last_beat_seen)
        fail($sformatf("capture_done %b, expected %b", capture_done, last_beat_seen));
    end
    last_beat_seen = !reset && m_diag_valid && m_diag_endofpacket;
    if (last_beat_seen) begin
      expect_busy = 1'b0;
      ref_active  = 1'b0;
    end

    // Read presented in this cycle, returned on cap_* in the next
    if (read_due && read_cycle == longint'(cycle) && !reset) begin
      int group;
      group = read_sample % GROUPS;
      cap_valid <= 1'b1;
      cap_index <= read_sample;
      for (int p = 0; p < PAIRS; p++)
      for (int i = 0; i < GROUP; i++)
      echo_grp_rd_data[(p*GROUP+i)*LIVE_W+:LIVE_W] <= store[p][GROUPS*i+group];

      // The taps of a snapshot must not move while they are read
      if (ref_active && ref_start_known && ref_snapshot_taken &&
          (read_sample - ref_start) < ref_count) begin
        int tap;
        tap = (ref_first + int'(read_sample - ref_start)) % ECHO_TAPS;
        if (store[ref_pair][tap] !== ref_snapshot[tap])
          fail($sformatf("tap %0d of pair %0d changed under the hold before its read", tap, ref_pair
               ));
      end
      read_due = 1'b0;
    end else begin
      cap_valid <= 1'b0;
      cap_index <= $urandom;
      for (int w = 0; w < PAIRS * GROUP * LIVE_W; w += 32) echo_grp_rd_data[w+:32] <= $urandom;
    end

    // Command
    if (!reset && cmd_capture) begin
      if (ref_active) fail("capture command while a capture runs");
      if (cfg_capture_first >= ECHO_TAPS) seen_first_past++;
      if (cfg_capture_count == 0) seen_count_zero++;
      if (cfg_capture_count > ECHO_TAPS) seen_count_above++;
      if (capture_done) seen_back_to_back++;
      if (reset_last) seen_after_reset++;
      ref_active = 1'b1;
      ref_command = longint'(cycle);
      ref_first = (cfg_capture_first >= ECHO_TAPS) ? 0 : int'(cfg_capture_first);
      ref_count = (cfg_capture_count == 0) ? 1 :
          (cfg_capture_count > ECHO_TAPS) ? ECHO_TAPS : int'(cfg_capture_count);
      ref_pair = int'(cfg_capture_pair);
      ref_start_known = 1'b0;
      ref_hold_over = 1'b0;
      ref_snapshot_taken = 1'b0;
      ref_beat = 0;
      expect_busy = 1'b1;
      if (ref_first + ref_count > ECHO_TAPS) seen_wrap++;
    end

    // Stream plan, cleared by reset
    if (reset) begin
      planned = '{default: 1'b0};
      gap_start = 0;
      gap_end = longint'(cycle) + 1 + reset_quiet;
      next_sample = FIRST_SAMPLE;
      read_due = 1'b0;
      decisions_in_run = 0;
    end else begin
      planned[(cycle+2)%4] = decision_cycle(longint'(cycle) + 2);
    end
    cap_ahead <= !reset && planned[(cycle+2)%4];

    // Decision cycle of the next sample
    decide = !reset && planned[cycle%4];
    if (decide) begin
      int unsigned sample;
      int group;
      sample = next_sample;
      next_sample++;
      group = sample % GROUPS;
      if (longint'(cycle) - last_decision > period) decisions_in_run = 0;
      last_decision = longint'(cycle);
      decisions_in_run++;

      // Expected hold, from the first sample whose read comes SETTLE cycles
      // after the command to the last captured sample
      hold_expected = '0;
      if (ref_active && !ref_hold_over && longint'(cycle) >= ref_command + 1) begin
        if (!ref_start_known && longint'(cycle) + 1 >= ref_command + SETTLE &&
            sample % GROUPS == ref_first % GROUPS) begin
          ref_start_known = 1'b1;
          ref_start = sample;
          if (decisions_in_run <= 4) seen_early_start++;
        end
        if (ref_start_known && (sample - ref_start) >= ref_count) ref_hold_over = 1'b1;
        else hold_expected[ref_pair] = 1'b1;
        if (ref_start_known && !ref_hold_over && sample != ref_start && decisions_in_run == 1)
          seen_gap_in_hold++;
      end
      if (!reset) begin
        hold_checks++;
        if (diag_hold !== hold_expected)
          fail($sformatf(
               "diag_hold %b for sample %0d, expected %b", diag_hold, sample, hold_expected));
      end

      // Updates of this sample's group, unless held
      land_cycle[(cycle+LAND)%(LAND+1)] = longint'(cycle) + LAND;
      land_group[(cycle+LAND)%(LAND+1)] = group;
      for (int p = 0; p < PAIRS; p++) begin
        land_pair[(cycle+LAND)%(LAND+1)][p] = !diag_hold[p] && ($urandom % 100 < UPDATE_PERCENT);
        for (int i = 0; i < GROUP; i++) land_value[(cycle+LAND)%(LAND+1)][p][i] = LIVE_W'($urandom);
      end

      read_due = 1'b1;
      read_cycle = longint'(cycle) + 1;
      read_sample = sample;
    end else if (!reset && ref_active) begin
      if (diag_hold != '0 && diag_hold != (4'd1 << ref_pair))
        fail($sformatf("diag_hold %b outside a decision cycle", diag_hold));
    end else if (!reset && diag_hold != '0) begin
      fail($sformatf("diag_hold %b with no capture", diag_hold));
    end

    // Updates landing at the end of this cycle
    if (land_cycle[cycle%(LAND+1)] == longint'(cycle)) begin
      for (int p = 0; p < PAIRS; p++)
      if (land_pair[cycle%(LAND+1)][p])
        for (int i = 0; i < GROUP; i++)
        store[p][GROUPS*i+land_group[cycle%(LAND+1)]] = land_value[cycle%(LAND+1)][p][i];
    end

    // Every update decided up to the command has landed now
    if (ref_active && !ref_snapshot_taken && longint'(cycle) == ref_command + LAND) begin
      ref_snapshot = store[ref_pair];
      ref_snapshot_taken = 1'b1;
    end

    // Reset cancels the capture
    if (reset && ref_active) begin
      if (!ref_hold_over) seen_reset_in_hold++;
      if (ref_beat > 0) seen_reset_in_packet++;
      if (dut.m_diag_endofpacket && ref_beat == packet_beats(ref_count) - 1) seen_reset_at_last++;
    end
    reset_last = reset;
    if (reset) begin
      ref_active  = 1'b0;
      expect_busy = 1'b0;
    end

    cycle <= cycle + 1;
  end

  // Settings seen outside the command cycle are noise
  always @(negedge clk) begin
    if (!cmd_capture) begin
      cfg_capture_first = 9'($urandom);
      cfg_capture_count = 9'($urandom);
      cfg_capture_pair  = 2'($urandom);
    end
  end

  // Stimulus
  task automatic set_ready(int pattern, int percent);
    u_sink.ready_pattern = pattern;
    u_sink.backpressure_percent = percent;
  endtask

  task automatic wait_idle();
    int waited;
    waited = 0;
    while (capture_busy || ref_active || cmd_capture) begin
      @(negedge clk);
      waited++;
      if (waited > CAPTURE_CYCLES) $fatal(1, "capture did not finish in %0d cycles", waited);
    end
  endtask

  // Issue a capture after gap idle cycles, in the first cycle busy is low
  // when gap is 0
  task automatic capture(int first, int count, int pair, int gap = 0);
    wait_idle();
    repeat (gap) @(negedge clk);
    cfg_capture_first = 9'(first);
    cfg_capture_count = 9'(count);
    cfg_capture_pair = 2'(pair);
    cmd_capture = 1'b1;
    u_sink.packets_expected++;
    captures_issued++;
    @(negedge clk);
    cmd_capture = 1'b0;
  endtask

  task automatic start_capture(int first, int count, int pair);
    cfg_capture_first = 9'(first);
    cfg_capture_count = 9'(count);
    cfg_capture_pair = 2'(pair);
    cmd_capture = 1'b1;
    u_sink.packets_expected++;
    captures_issued++;
    @(negedge clk);
    cmd_capture = 1'b0;
  endtask

  // The first decision after reset comes quiet cycles after it, at random
  // when quiet is negative
  task automatic pulse_reset(int length, int quiet = -1);
    reset_quiet = (quiet < 0) ? RESET_QUIET + int'($urandom % 40) : quiet;
    reset = 1'b1;
    u_sink.packets_expected = 0;
    repeat (length) @(negedge clk);
    reset = 1'b0;
  endtask

  // A one-cycle reset, the command delay cycles after it and the first
  // decision quiet cycles after it, so that j0 can be the first sample
  task automatic capture_after_reset(int first, int count, int pair, int delay, int quiet);
    wait_idle();
    pulse_reset(1, quiet);
    repeat (delay) @(negedge clk);
    start_capture(first, count, pair);
    wait_idle();
  endtask

  // A gap of length cycles from lead + 2 cycles on, with the command acting
  // offset cycles after the gap starts (offset from -2 - lead)
  task automatic capture_in_gap(int first, int count, int pair, int lead, int length, int offset);
    wait_idle();
    gap_start = longint'(cycle) + 2 + lead;
    gap_end   = gap_start + length;
    repeat (int'(gap_start + offset - longint'(cycle))) @(negedge clk);
    start_capture(first, count, pair);
    wait_idle();
  endtask

  // Stream gaps and silence after reset around the command, then captures
  // over random gaps
  task automatic gap_cases();
    // FIRST mod 8 = 3, first decision 21 cycles after the command, j0 = -29
    set_ready(0, 30);
    capture_after_reset(251 % ECHO_TAPS, 9, 1, 3, 24);
    if (last_start != FIRST_SAMPLE + 2)
      fail($sformatf("j0 after reset %0d, expected %0d", int'(last_start), FIRST_SAMPLE + 2));

    for (int group = 0; group < GROUPS; group++) begin
      for (int lead = 0; lead < 12; lead += 2) begin
        int delay;
        delay = (lead < RESET_QUIET) ? RESET_QUIET - lead + int'($urandom % 4) : 0;
        random_ready();
        capture_after_reset(GROUPS * int'($urandom % (ECHO_TAPS / GROUPS)) + group,
                            1 + int'($urandom % 24), $urandom % 4, delay, delay + lead);
      end
    end

    for (int i = 0; i < 120; i++) begin
      int lead;
      int length;
      lead   = $urandom % 8;
      length = ($urandom % 4 == 0) ? 22 + int'($urandom % 59) : 2 + int'($urandom % 20);
      random_ready();
      capture_in_gap(random_first(), 1 + int'($urandom % 24), $urandom % 4, lead, length,
                     int'($urandom % (2 + lead + length)) - 2 - lead);
    end

    gap_per_mille = 20;
    random_cases(40);
    gap_per_mille = 0;
  endtask

  function automatic int random_first();
    case ($urandom % 8)
      0: return ECHO_TAPS + int'($urandom % (512 - ECHO_TAPS));
      1: return ECHO_TAPS - 1 - int'($urandom % 8);
      default: return int'($urandom % ECHO_TAPS);
    endcase
  endfunction

  function automatic int random_count();
    case ($urandom % 8)
      0: return int'($urandom % 512);
      1: return ECHO_TAPS - int'($urandom % 4);
      2: return int'($urandom % 3);
      default: return 1 + int'($urandom % 24);
    endcase
  endfunction

  task automatic random_ready();
    case ($urandom % 6)
      0: set_ready(0, 0);
      1: set_ready(0, 95);
      2: set_ready(1, 0);
      3: set_ready(2, 0);
      default: set_ready(0, $urandom % 100);
    endcase
  endtask

  // Every COUNT mod 4, wrap, limits, back-to-back and each ready pattern
  task automatic directed_cases();
    set_ready(0, 30);
    for (int count = 1; count <= 8; count++) capture($urandom % ECHO_TAPS, count, count % 4, 3);
    capture(ECHO_TAPS - 3, 9, 1);
    capture(ECHO_TAPS - 1, ECHO_TAPS, 2);
    capture(5, 0, 3);
    capture(7, ECHO_TAPS + 1, 0);
    capture(0, 511, 1);
    capture(ECHO_TAPS, 6, 2);
    capture(511, 7, 3);
    capture(ECHO_TAPS - 8, 8, 0);

    set_ready(0, 0);
    for (int i = 0; i < 6; i++) capture(random_first(), 1 + i, i % 4);
    set_ready(0, 95);
    capture(3, ECHO_TAPS, 1);
    capture(ECHO_TAPS - 2, 13, 2);
    set_ready(1, 0);
    capture(17, 22, 3);
    capture(ECHO_TAPS - 5, ECHO_TAPS, 0);
    set_ready(2, 0);
    capture(1, 31, 1);
    set_ready(0, 30);
  endtask

  task automatic random_cases(int number);
    for (int i = 0; i < number; i++) begin
      random_ready();
      capture(random_first(), random_count(), $urandom % 4,
              ($urandom % 3 == 0) ? 0 : $urandom % 40);
    end
  endtask

  // Reset in every phase of a capture, each followed by a capture in the
  // first cycle after reset
  task automatic reset_cases();
    for (int length = 1; length <= 3; length++) begin
      for (int point = 0; point < 9; point++) begin
        random_ready();
        wait_idle();
        repeat ($urandom % 4) @(negedge clk);
        start_capture(random_first(), 9 + int'($urandom % 36), $urandom % 4);
        case (point)
          0: ;
          1: @(negedge clk);
          2: repeat (2) @(negedge clk);
          3: while (!ref_start_known) @(negedge clk);
          4: repeat (period * (SETTLE + 12)) @(negedge clk);
          5: while (ref_beat < 1) @(negedge clk);
          6: while (ref_beat < 3) @(negedge clk);
          7: while (!(m_diag_valid && m_diag_endofpacket)) @(negedge clk);
          default: begin
            wait_idle();
            @(negedge clk);
          end
        endcase
        pulse_reset(length);
        start_capture(random_first(), random_count(), $urandom % 4);
      end
    end
    wait_idle();
  endtask

  initial begin
    if (!$value$plusargs("test=%s", test_name)) test_name = "unit";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("rate=%d", rate)) rate = 0;
    void'($urandom(seed));
    period = (rate != 0) ? 2 : 1;
    phase = $urandom % 2;
    next_sample = FIRST_SAMPLE;
    planned = '{default: 1'b0};
    gap_start = 0;
    gap_end = 0;
    gap_per_mille = 0;
    reset_quiet = RESET_QUIET;
    last_decision = -100;
    decisions_in_run = 0;
    cap_ahead = 1'b0;
    cycle = 0;
    errors = 0;
    packets_checked = 0;
    hold_checks = 0;
    captures_issued = 0;
    read_due = 1'b0;
    ref_active = 1'b0;
    expect_busy = 1'b0;
    last_beat_seen = 1'b0;
    beat_open = 1'b0;
    ready_history = 2'b00;
    reset_last = 1'b0;
    seen_empty = '{default: 0};
    seen_wrap = 0;
    seen_first_past = 0;
    seen_count_zero = 0;
    seen_count_above = 0;
    seen_back_to_back = 0;
    seen_reset_in_hold = 0;
    seen_reset_in_packet = 0;
    seen_reset_at_last = 0;
    seen_after_reset = 0;
    seen_early_start = 0;
    seen_gap_in_hold = 0;
    for (int slot = 0; slot <= LAND; slot++) land_cycle[slot] = -1;
    for (int p = 0; p < PAIRS; p++)
    for (int k = 0; k < ECHO_TAPS; k++) store[p][k] = LIVE_W'($urandom);
    cmd_capture = 1'b0;
    reset = 1'b1;
    repeat (4) @(negedge clk);
    reset = 1'b0;

    case (test_name)
      "unit": begin
        directed_cases();
        random_cases(40);
      end
      "reset": begin
        capture(0, 9, 0);
        reset_cases();
        capture(ECHO_TAPS - 2, 6, 3);
      end
      "full": begin
        directed_cases();
        random_cases(10);
      end
      "gap":   gap_cases();
      default: $fatal(1, "unknown test %s", test_name);
    endcase
    wait_idle();
    repeat (10) @(negedge clk);

    if (u_sink.errors != 0) fail($sformatf("the ready sink found %0d errors", u_sink.errors));
    if (test_name != "reset" && packets_checked != captures_issued)
      fail($sformatf("%0d packets checked for %0d captures", packets_checked, captures_issued));
    if (test_name == "gap") begin
      if (seen_early_start < 20 || seen_gap_in_hold < 5)
        fail($sformatf(
             "gap cases missed: %0d starts among the first four, %0d gaps in a hold",
             seen_early_start,
             seen_gap_in_hold
             ));
    end else if (test_name == "reset") begin
      if (seen_reset_in_hold == 0 || seen_reset_in_packet == 0 || seen_reset_at_last == 0 ||
          seen_after_reset < 20)
        fail($sformatf(
             "reset cases missed: %0d in hold, %0d in packet, %0d at the last beat, %0d after",
             seen_reset_in_hold,
             seen_reset_in_packet,
             seen_reset_at_last,
             seen_after_reset
             ));
    end else begin
      for (int value = 0; value < 4; value++)
      if (seen_empty[value] == 0) fail($sformatf("no packet ended with empty %0d", value));
      if (seen_wrap == 0 || seen_first_past == 0 || seen_count_zero == 0 || seen_count_above == 0 ||
          seen_back_to_back == 0)
        fail($sformatf(
             "cases missed: %0d wrap, %0d FIRST past, %0d COUNT 0, %0d COUNT above, %0d back to back",
             seen_wrap,
             seen_first_past,
             seen_count_zero,
             seen_count_above,
             seen_back_to_back
             ));
    end
    if (packets_checked < 20 || hold_checks < 1000)
      fail($sformatf("only %0d packets and %0d hold checks ran", packets_checked, hold_checks));
    if (errors == 0) begin
      $display(
          "diag_%s: %0d packets, %0d hold checks, empty 0 to 3 ended %0d, %0d, %0d, %0d packets",
          test_name, packets_checked, hold_checks, seen_empty[0], seen_empty[1], seen_empty[2],
          seen_empty[3]);
      if (test_name == "gap")
        $display(
            "diag_gap: j0 among the first four of a run %0d times, %0d gaps in a hold",
            seen_early_start,
            seen_gap_in_hold
        );
      $display("PASS");
      $finish;
    end else begin
      $display("FAIL diag_%s: %0d errors", test_name, errors);
      $fatal(1);
    end
  end

endmodule
