// Unit test of sec_txhist against the transmit and replica alignment rules

`timescale 1ns / 1ps
`include "sec_defs.vh"

module tb_sec_txhist #(
    parameter int ECHO_TAPS  = `SEC_ECHO_TAPS,
    parameter int NEXT_TAPS  = `SEC_NEXT_TAPS,
    parameter int ALIGN_BITS = `SEC_ALIGN_W,
    parameter int LAG_BITS   = 6
);

  localparam int PAIRS = `SEC_PAIRS;
  localparam int PATHS = `SEC_PATHS;
  localparam int SYM_W = `SEC_LEVEL_W;
  localparam int IDX_W = `SEC_SYM_IDX_W;
  localparam int WORD_W = `SEC_TXDAC_W;
  localparam int ALIGN_W = `SEC_ALIGN_W;
  localparam int GROUPS = `SEC_UPDATE_GROUPS;
  localparam int ECHO_GROUP = ECHO_TAPS / GROUPS;
  localparam int NEXT_GROUP = NEXT_TAPS / GROUPS;
  localparam int LATENCY = `SEC_TXDAC_LAT;
  localparam int LEAD = `SEC_CANCEL_IN_LEAD;
  localparam int ALIGN_MAX = (1 << ALIGN_BITS) - 1;
  localparam int LAG_MAX = (1 << LAG_BITS) - 1;
  localparam int MAX_BEATS = 1 << 16;
  localparam int MAX_CYCLES = 1 << 17;
  localparam int WATCHDOG = 120000;

  logic                              clk = 1'b0;
  logic                              reset = 1'b1;
  logic                              s_txsym_valid = 1'b0;
  logic [           PAIRS*IDX_W-1:0] s_txsym_data = '0;
  logic                              cfg_rate = 1'b0;
  logic                              cfg_quiet = 1'b0;
  logic [         PAIRS*ALIGN_W-1:0] cfg_align = '0;
  logic [                       2:0] rgr_group = '0;
  logic [                       5:0] rgr_lag = '0;
  logic [           `SEC_COEF_W-1:0] coef_rd_data;
  logic                              m_txdac_valid;
  logic [          PAIRS*WORD_W-1:0] m_txdac_data;
  logic                              txh_valid;
  logic [           PAIRS*SYM_W-1:0] txh_echo_sym;
  logic [           PATHS*SYM_W-1:0] txh_next_sym;
  logic [PAIRS*ECHO_GROUP*SYM_W-1:0] rgr_echo;
  logic [PATHS*NEXT_GROUP*SYM_W-1:0] rgr_next;

  always #1.25 clk = ~clk;

  sec_txhist #(
      .THP       (0),
      .ECHO_TAPS (ECHO_TAPS),
      .NEXT_TAPS (NEXT_TAPS),
      .SYM_W     (SYM_W),
      .ALIGN_BITS(ALIGN_BITS),
      .LAG_BITS  (LAG_BITS)
  ) dut (
      .clk          (clk),
      .reset        (reset),
      .s_txsym_valid(s_txsym_valid),
      .s_txsym_data (s_txsym_data),
      .cfg_rate     (cfg_rate),
      .cfg_quiet    (cfg_quiet),
      .cfg_align    (cfg_align),
      .swap_mark    (1'b0),
      .swap_class   (2'd0),
      .coef_wr_valid(1'b0),
      .coef_wr_addr ('0),
      .coef_wr_data ('0),
      .coef_wr_mask (3'd0),
      .coef_rd_valid(1'b0),
      .coef_rd_bank (1'b0),
      .coef_rd_addr ('0),
      .thp_init     (1'b0),
      .coef_rd_data (coef_rd_data),
      .ovf_thp      (),
      .m_txdac_valid(m_txdac_valid),
      .m_txdac_data (m_txdac_data),
      .txh_valid    (txh_valid),
      .txh_echo_sym (txh_echo_sym),
      .txh_next_sym (txh_next_sym),
      .rgr_group    (rgr_group),
      .rgr_lag      (rgr_lag),
      .rgr_echo     (rgr_echo),
      .rgr_next     (rgr_next)
  );

  // Random numbers
  int unsigned rng_state;

  function automatic int unsigned next_random();
    rng_state = rng_state ^ (rng_state << 13);
    rng_state = rng_state ^ (rng_state >> 17);
    rng_state = rng_state ^ (rng_state << 5);
    return rng_state;
  endfunction

  function automatic int pick(int low, int high);
    return low + int'(next_random() % unsigned'(high - low + 1));
  endfunction

  // Reference: level of pair q in beat m since reset, zero before beat 0
  int beat_count = 0;
  int beat_cycle[MAX_BEATS];
  int level[PAIRS][MAX_BEATS];
  int align[PAIRS];

  function automatic int level_at(int pair, int beat);
    return beat >= 0 ? level[pair][beat] : 0;
  endfunction

  function automatic int aggressor(int victim, int slot);
    return slot < victim ? slot : slot + 1;
  endfunction

  // Per-cycle record
  bit cycle_beat[MAX_CYCLES];
  bit cycle_reset[MAX_CYCLES];
  bit cycle_txh_valid[MAX_CYCLES];
  logic [PAIRS*SYM_W-1:0] cycle_echo[MAX_CYCLES];
  logic [PATHS*SYM_W-1:0] cycle_next[MAX_CYCLES];
  int cycle_beats_so_far[MAX_CYCLES];
  int cycle_group[MAX_CYCLES];
  int cycle_lag[MAX_CYCLES];

  int cycle = 0;
  int dac_count = 0;
  int errors = 0;
  int dac_checked = 0;
  int txh_checked = 0;
  int rgr_checked = 0;
  int rgr_half_late = 0;
  int quiet_checked = 0;

  task automatic fail(string what);
    errors++;
    if (errors <= 20) $display("ERROR cycle %0d: %s", cycle, what);
  endtask

  function automatic int symbol_value(logic [SYM_W-1:0] value);
    return int'($signed(value));
  endfunction

  // Cadence around cycle c is regular over the last span cycles, with no reset
  function automatic bit regular(int c, int span);
    if (c - span < 0) return 1'b0;
    for (int k = c - span; k <= c; k++) if (cycle_reset[k]) return 1'b0;
    for (int k = c - span + 1; k <= c; k++) begin
      if (!cfg_rate && cycle_beat[k] != cycle_beat[k-1]) return 1'b0;
      if (cfg_rate && cycle_beat[k] == cycle_beat[k-1]) return 1'b0;
    end
    return 1'b1;
  endfunction

  always @(posedge clk) begin
    bit beat;
    beat = s_txsym_valid && !reset;

    cycle_beat[cycle] = beat;
    cycle_reset[cycle] = reset;
    cycle_txh_valid[cycle] = txh_valid;
    cycle_echo[cycle] = txh_echo_sym;
    cycle_next[cycle] = txh_next_sym;
    cycle_group[cycle] = int'(rgr_group);
    cycle_lag[cycle] = int'(rgr_lag);

    if (reset) begin
      // Valid is registered and shows reset from the cycle after it is sampled
      if (cycle > 0 && cycle_reset[cycle-1] && m_txdac_valid) fail("m_txdac_valid during reset");
      beat_count = 0;
      dac_count  = 0;
    end else begin
      bit expect_valid;

      // Line-driver words
      expect_valid = dac_count < beat_count && beat_cycle[dac_count] + LATENCY == cycle;
      if (m_txdac_valid !== expect_valid) begin
        fail($sformatf("m_txdac_valid %b, expected %b", m_txdac_valid, expect_valid));
      end else if (m_txdac_valid) begin
        for (int p = 0; p < PAIRS; p++) begin
          int seen;
          int expected;
          seen = int'($signed(m_txdac_data[p*WORD_W+:WORD_W]));
          expected = level[p][dac_count] * (1 << `SEC_TXDAC_FRAC);
          if (seen != expected)
            fail($sformatf(
                 "beat %0d pair %0d: m_txdac %0d, expected %0d", dac_count, p, seen, expected));
          if (expected == 0) quiet_checked++;
        end
        dac_count++;
        dac_checked++;
      end

      if (beat) begin
        beat_cycle[beat_count] = cycle;
        for (int p = 0; p < PAIRS; p++) begin
          int index;
          index = int'(s_txsym_data[p*IDX_W+:IDX_W]);
          level[p][beat_count] = cfg_quiet ? 0 : 2 * index - 15;
        end
        beat_count++;
      end
    end
    cycle_beats_so_far[cycle] = beat_count;

    // Chain inputs: txh in cycle T0(j)-2 carries a(j - 8 - A_p)
    if (cycle >= LEAD && regular(cycle, cfg_rate ? 4 : 3)) begin
      if (cycle_txh_valid[cycle-LEAD] != beat) begin
        fail($sformatf("txh_valid %b two cycles before beat %b", cycle_txh_valid[cycle-LEAD], beat
             ));
      end else if (beat) begin
        int j;
        j = beat_count - 1;
        for (int p = 0; p < PAIRS; p++) begin
          int source;
          source = j - `SEC_ALIGN_OFFSET - align[p];
          if (symbol_value(cycle_echo[cycle-LEAD][p*SYM_W+:SYM_W]) != level_at(p, source))
            fail($sformatf(
                 "index %0d echo %0d: %0d, expected %0d",
                 j,
                 p,
                 symbol_value(
                     cycle_echo[cycle-LEAD][p*SYM_W+:SYM_W]
                 ),
                 level_at(
                     p, source
                 )
                 ));
          for (int s = 0; s < PAIRS - 1; s++) begin
            int path;
            path = (PAIRS - 1) * p + s;
            if (symbol_value(
                    cycle_next[cycle-LEAD][path*SYM_W+:SYM_W]
                ) != level_at(
                    aggressor(p, s), source
                ))
              fail($sformatf(
                   "index %0d next path %0d: %0d, expected %0d",
                   j,
                   path,
                   symbol_value(
                       cycle_next[cycle-LEAD][path*SYM_W+:SYM_W]
                   ),
                   level_at(
                       aggressor(p, s), source
                   )
                   ));
          end
        end
        txh_checked++;
      end
    end

    // Regressor reads requested in the previous cycle
    if (cycle >= 1 && !reset && regular(cycle - 1, 2) && (cfg_rate || cycle_beat[cycle-1])) begin
      int request;
      int current;
      int group;
      int lag;
      request = cycle - 1;
      group = cycle_group[request];
      lag = cycle_lag[request];
      current = cfg_rate ? cycle_beats_so_far[request] : cycle_beats_so_far[request] + 1;
      if (cfg_rate && !cycle_beat[request]) rgr_half_late++;
      for (int p = 0; p < PAIRS; p++) begin
        for (int i = 0; i < ECHO_GROUP; i++) begin
          int source;
          int seen;
          source = current - lag - (GROUPS * i + group) - `SEC_ALIGN_OFFSET - align[p];
          seen   = symbol_value(rgr_echo[(p*ECHO_GROUP+i)*SYM_W+:SYM_W]);
          if (seen != level_at(p, source))
            fail($sformatf(
                 "rgr_echo pair %0d entry %0d (group %0d lag %0d): %0d, expected %0d",
                 p,
                 i,
                 group,
                 lag,
                 seen,
                 level_at(
                     p, source
                 )
                 ));
        end
        for (int s = 0; s < PAIRS - 1; s++) begin
          for (int i = 0; i < NEXT_GROUP; i++) begin
            int source;
            int seen;
            int path;
            path   = (PAIRS - 1) * p + s;
            source = current - lag - (GROUPS * i + group) - `SEC_ALIGN_OFFSET - align[p];
            seen   = symbol_value(rgr_next[(path*NEXT_GROUP+i)*SYM_W+:SYM_W]);
            if (seen != level_at(aggressor(p, s), source))
              fail($sformatf(
                   "rgr_next path %0d entry %0d (group %0d lag %0d): %0d, expected %0d",
                   path,
                   i,
                   group,
                   lag,
                   seen,
                   level_at(
                       aggressor(p, s), source
                   )
                   ));
          end
        end
      end
      rgr_checked++;
    end

    if (!reset && coef_rd_data != '0) fail("coef_rd_data not zero");

    cycle++;
    if (cycle > WATCHDOG) $fatal(1, "watchdog: %0d cycles", cycle);
  end

  // Stimulus
  task automatic next_cycle();
    @(negedge clk);
  endtask

  task automatic drive_request();
    rgr_group = 3'(pick(0, GROUPS - 1));
    case (pick(
        0, 4
    ))
      0: rgr_lag = 6'd0;
      1: rgr_lag = 6'(LAG_MAX);
      default: rgr_lag = 6'(pick(0, LAG_MAX));
    endcase
  endtask

  task automatic drive_symbols();
    for (int p = 0; p < PAIRS; p++) s_txsym_data[p*IDX_W+:IDX_W] = IDX_W'(pick(0, 15));
    drive_request();
  endtask

  task automatic idle(int cycles);
    s_txsym_valid = 1'b0;
    repeat (cycles) begin
      drive_request();
      next_cycle();
    end
  endtask

  task automatic do_reset(int cycles);
    reset = 1'b1;
    for (int c = 0; c < cycles; c++) begin
      s_txsym_valid = !cfg_rate || c % 2 == 0;
      drive_symbols();
      next_cycle();
    end
    reset = 1'b0;
  endtask

  task automatic random_align();
    for (int p = 0; p < PAIRS; p++) begin
      case (pick(
          0, 4
      ))
        0: align[p] = 0;
        1: align[p] = ALIGN_MAX;
        default: align[p] = pick(0, ALIGN_MAX);
      endcase
      cfg_align[p*ALIGN_W+:ALIGN_W] = ALIGN_W'(align[p]);
    end
  endtask

  // Regular stream, quiet toggled now and then
  task automatic stream(int beats, bit toggle_quiet, bit drain = 1'b1);
    int sent;
    sent = 0;
    while (sent < beats) begin
      bit valid;
      valid = cfg_rate ? (cycle % 2 == 0) : 1'b1;
      s_txsym_valid = valid;
      drive_symbols();
      if (toggle_quiet && pick(0, 40) == 0) cfg_quiet = !cfg_quiet;
      if (valid) sent++;
      next_cycle();
    end
    if (drain) idle(2 * LATENCY);
  endtask

  initial begin
    int seed;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    rng_state = unsigned'(seed) * 32'h9E37_79B9 + 32'h1234_5677;
    if (rng_state == 0) rng_state = 1;

    for (int p = 0; p < PAIRS; p++) align[p] = 0;
    do_reset(3);

    // Zero alignment first
    stream(300, 1'b0);

    // Random alignments at both rates, changed while idle
    for (int segment = 0; segment < 16; segment++) begin
      cfg_rate = segment % 2 == 1;
      random_align();
      idle(4);
      if (segment % 4 == 2) do_reset(pick(1, 3));
      stream(pick(600, 1400), segment % 3 == 0);
    end

    // Reset in mid-traffic, then a beat in the first cycle after it
    for (int segment = 0; segment < 4; segment++) begin
      cfg_rate = segment % 2 == 1;
      random_align();
      idle(4);
      stream(pick(100, 300), 1'b1, 1'b0);
      do_reset(pick(1, 3));
      stream(pick(200, 400), 1'b0);
    end

    cfg_quiet = 1'b0;
    idle(10);
    $display(
        "checked %0d txdac words (%0d quiet), %0d chain inputs, %0d regressor reads (%0d late)",
        dac_checked, quiet_checked, txh_checked, rgr_checked, rgr_half_late);
    if (dac_checked < 10000 || quiet_checked < 1000 || txh_checked < 10000 || rgr_checked < 10000 ||
        rgr_half_late < 1000)
      fail("coverage too thin");
    if (errors != 0) $fatal(1, "FAIL: %0d errors", errors);
    $display("PASS");
    $finish;
  end

endmodule
