// sec_fext unit testbench with its own reference of the tail, tables, group port and swap
//
// In the THP build the inputs are the rebuilt operands o (Q7.5) one cycle
// after the decision, every product on o is rounded to 14 fraction bits, lag 4
// leaves as product registers and the tail lands one cycle after y.
`timescale 1ns / 1ps
`include "sec_defs.vh"

module tb_fext #(
    parameter int THP  = 0,
    parameter int TAPS = `SEC_FEXT_TAPS,
    parameter int PRE  = `SEC_FFE_PRE
);

  localparam int SWAP_SPAN = `SEC_ECHO_TAPS + `SEC_SWAP_LEAD;
  localparam int PAIRS = `SEC_PAIRS;
  localparam int PATHS = `SEC_PATHS;
  localparam int NB = 2400;
  localparam int BASE = 24;
  localparam int GUARD = `SEC_GUARD_W;
  localparam int LAG0 = `SEC_FEXT_FIRST_LAG;
  localparam int CHAIN0 = `SEC_FEXT_CHAIN_LAG - `SEC_FEXT_FIRST_LAG;
  localparam int PW = `SEC_FB_PROD_W;
  localparam int LW = (THP != 0) ? `SEC_FEXT_OPERAND_W : `SEC_LEVEL_W;
  localparam int TW = (THP != 0) ? `SEC_THP_SLICE_W : `SEC_SLICE_W;
  localparam int LATE = (THP != 0) ? 1 : 0;
  localparam int P4W = `SEC_THP_FEXT_PROD_W;
  localparam int FRAC = `SEC_THP_FRAC;
  localparam int OPERAND_MAX = 79 << `SEC_THP_FRAC;

  int rate;
  int step;
  int group;
  int watchdog;
  string name;

  logic clk = 1'b0;
  logic reset;
  logic dec_valid;
  logic [PAIRS*LW-1:0] dec_level;
  logic ffe_valid;
  logic swap_mark;
  logic [1:0] swap_class;
  logic coef_wr_valid;
  logic [11:0] coef_wr_addr;
  logic [17:0] coef_wr_data;
  logic [2:0] coef_wr_mask;
  logic coef_rd_valid;
  logic coef_rd_bank;
  logic [11:0] coef_rd_addr;
  logic [2:0] grp_index;
  logic [PATHS-1:0] grp_wr_en;
  logic [2:0] grp_wr_index;
  logic [PATHS*2*24-1:0] grp_wr_data;
  logic [17:0] coef_rd_data;
  logic [PATHS*2*24-1:0] grp_rd_data;
  logic [PAIRS*TW-1:0] fext_tail;
  logic [PATHS*3*8*PW-1:0] fext_table;
  logic [PATHS*P4W-1:0] fext_lag4;
  logic ovf_fext;

  sec_fext #(
      .THP      (THP),
      .TAPS     (TAPS),
      .PRE      (PRE),
      .SWAP_SPAN(SWAP_SPAN)
  ) dut (
      .clk          (clk),
      .reset        (reset),
      .cfg_rate     (rate[0]),
      .dec_valid    (dec_valid),
      .dec_level    (dec_level),
      .ffe_valid    (ffe_valid),
      .swap_mark    (swap_mark),
      .swap_class   (swap_class),
      .coef_wr_valid(coef_wr_valid),
      .coef_wr_addr (coef_wr_addr),
      .coef_wr_data (coef_wr_data),
      .coef_wr_mask (coef_wr_mask),
      .coef_rd_valid(coef_rd_valid),
      .coef_rd_bank (coef_rd_bank),
      .coef_rd_addr (coef_rd_addr),
      .grp_index    (grp_index),
      .grp_wr_en    (grp_wr_en),
      .grp_wr_index (grp_wr_index),
      .grp_wr_data  (grp_wr_data),
      .coef_rd_data (coef_rd_data),
      .grp_rd_data  (grp_rd_data),
      .fext_tail    (fext_tail),
      .fext_table   (fext_table),
      .fext_lag4    (fext_lag4),
      .ovf_fext     (ovf_fext)
  );

  always #1 clk = ~clk;

  // Decisions per symbol, operands o in the THP build
  longint level_in[PAIRS][NB];

  // Lag 4 coefficient used by decision n (THP build)
  longint lag4_used[PATHS][NB];
  bit lag4_known[PATHS][NB];
  int lag4_checks;

  // Reference banks per path and tap (tap k is lag k + 2)
  longint live_ref[PATHS][TAPS];
  bit live_known[PATHS][TAPS];
  longint shadow_ref[PATHS][TAPS];
  bit shadow_known[PATHS][TAPS];
  longint coef_used[PATHS][TAPS][NB];
  bit used_known[PATHS][TAPS][NB];

  // Table coefficients per cycle, lags 2 to 4
  longint table_coef[int][PATHS][3];
  bit table_known[int][PATHS][3];

  int swap_beat[$];
  int swap_cls[$];
  int wave_m[$];

  int rd_due[$];
  longint rd_expect[$];
  bit rd_known[$];

  int grp_read_cycle;
  longint grp_expect[PATHS][2];
  bit grp_known[PATHS][2];

  int errors;
  int checks;
  int table_checks;
  int cyc;
  int check_from_beat;
  int table_from_cycle;

  function automatic int beat_at(int c);
    if (c < BASE) return -1;
    if ((c - BASE) % step != 0) return -1;
    if ((c - BASE) / step >= NB) return -1;
    return (c - BASE) / step;
  endfunction

  function automatic int t0(int j);
    return BASE + j * step;
  endfunction

  function automatic longint sext(longint v, int w);
    longint m;
    m = (64'sd1 <<< w) - 1;
    v = v & m;
    if (v[w-1]) v = v - (64'sd1 <<< w);
    return v;
  endfunction

  function automatic longint rnd_signed(int w);
    longint v;
    v = {$urandom(), $urandom()};
    return sext(v, w);
  endfunction

  // Aggressor pair of victim p in slot s
  function automatic int aggressor(int p, int s);
    return (s < p) ? s : s + 1;
  endfunction

  task automatic fail(string what);
    errors++;
    if (errors <= 20) $display("ERROR cycle %0d: %s", cyc, what);
  endtask

  // One product, rounded from 19 to 14 fraction bits on o
  function automatic longint product(longint coef, longint value);
    if (THP != 0) return (coef * value + (64'sd1 <<< (FRAC - 1))) >>> FRAC;
    return coef * value;
  endfunction

  // Tail per spec: lags 5 and up of fext_p(n)
  function automatic longint tail_ref(int p, int n, output bit known);
    longint acc;
    acc   = 0;
    known = 1;
    for (int s = 0; s < 3; s++) begin
      for (int k = CHAIN0; k < TAPS; k++) begin
        int m;
        m = n - (k + LAG0);
        if (m < 0 || !used_known[3*p+s][k][m]) known = 0;
        else acc += product(coef_used[3*p+s][k][m], level_in[aggressor(p, s)][m]);
      end
    end
    return acc;
  endfunction

  // Stimulus
  task automatic make_stimulus();
    for (int j = 0; j < NB; j++) begin
      for (int p = 0; p < PAIRS; p++) begin
        level_in[p][j] = 2 * $urandom_range(0, 15) - 15;
        if (THP != 0) begin
          case ($urandom_range(0, 3))
            0: level_in[p][j] = (level_in[p][j] + 32 * (int'($urandom_range(0, 4)) - 2)) <<< FRAC;
            1: level_in[p][j] = int'($urandom_range(0, 1023)) - 512;
            2: level_in[p][j] = $urandom_range(0, 1) ? OPERAND_MAX : -OPERAND_MAX;
            default: level_in[p][j] = int'($urandom_range(0, 2 * OPERAND_MAX)) - OPERAND_MAX;
          endcase
        end
        if ($urandom_range(0, 31) == 0) level_in[p][j] = 0;
      end
    end
  endtask

  int wr_cycle[$];
  int wr_addr[$];
  longint wr_data[$];
  int wr_mask[$];

  task automatic plan_load(int start);
    int c;
    c = start;
    for (int path = 0; path < PATHS; path++) begin
      for (int k = 0; k < TAPS; k++) begin
        wr_cycle.push_back(c++);
        wr_addr.push_back(`SEC_OFS_FEXT + 16 * path + k);
        wr_data.push_back(rnd_signed(18));
        wr_mask.push_back(7);
        if ($urandom_range(0, 7) == 0) begin
          wr_cycle.push_back(c++);
          wr_addr.push_back(`SEC_OFS_FEXT + 16 * path + k);
          wr_data.push_back(rnd_signed(18));
          wr_mask.push_back($urandom_range(0, 7));
        end
      end
    end
    for (int i = 0; i < 8; i++) begin
      wr_cycle.push_back(c++);
      wr_addr.push_back(i < 4 ? `SEC_OFS_FEXT - 1 - i : `SEC_OFS_FEXT + 16 * PATHS + i);
      wr_data.push_back(rnd_signed(18));
      wr_mask.push_back(7);
    end
  endtask

  int rq_cycle[$];
  int rq_addr [$];
  int rq_bank [$];

  task automatic plan_reads(int start, int count);
    int c;
    c = start;
    for (int i = 0; i < count; i++) begin
      rq_cycle.push_back(c);
      c += $urandom_range(1, 3);
      if ($urandom_range(0, 9) == 0) rq_addr.push_back($urandom_range(0, 4095));
      else rq_addr.push_back(`SEC_OFS_FEXT + $urandom_range(0, 16 * PATHS + 7));
      rq_bank.push_back($urandom_range(0, 1));
    end
  endtask

  task automatic plan_full_read(int start);
    for (int b = 0; b < 2; b++) begin
      for (int a = 0; a < 16 * PATHS; a++) begin
        rq_cycle.push_back(start + b * 16 * PATHS + a);
        rq_addr.push_back(`SEC_OFS_FEXT + a);
        rq_bank.push_back(b);
      end
    end
  endtask

  // Group writes allowed between these cycles
  int grp_first;
  int grp_last;

  task automatic drive(int c);
    int j;

    // y(n) at T0(n + 8) + 8 and decision n at T0(n + 8) + 11, its operand
    // one cycle later
    j = beat_at(c - 8);
    ffe_valid = (j >= 0);
    j = beat_at(c - 11 - LATE);
    dec_valid = (j >= 0);
    for (int p = 0; p < PAIRS; p++)
      dec_level[LW*p+:LW] = (j >= PRE) ? level_in[p][j-PRE][LW-1:0] : LW'($urandom());

    swap_mark = 1'b0;
    foreach (swap_beat[i]) begin
      if (c == t0(swap_beat[i]) + 1) begin
        swap_mark  = 1'b1;
        swap_class = swap_cls[i][1:0];
      end
    end

    coef_wr_valid = 1'b0;
    coef_wr_addr  = $urandom();
    coef_wr_data  = $urandom();
    coef_wr_mask  = $urandom();
    if (wr_cycle.size() > 0 && wr_cycle[0] == c) begin
      coef_wr_valid = 1'b1;
      coef_wr_addr  = wr_addr[0][11:0];
      coef_wr_data  = wr_data[0][17:0];
      coef_wr_mask  = wr_mask[0][2:0];
    end

    coef_rd_valid = 1'b0;
    coef_rd_bank  = $urandom();
    coef_rd_addr  = $urandom();
    if (rq_cycle.size() > 0 && rq_cycle[0] == c) begin
      coef_rd_valid = 1'b1;
      coef_rd_bank  = rq_bank[0][0];
      coef_rd_addr  = rq_addr[0][11:0];
    end

    grp_index = $urandom();
    grp_wr_en = '0;
    grp_wr_index = $urandom();
    for (int i = 0; i < PATHS * 2; i++)
      grp_wr_data[24*i+:24] = rnd_signed(24) >>> $urandom_range(0, 8);
    if (c >= grp_first && c < grp_last && $urandom_range(0, 1) == 0) grp_wr_en = $urandom();
  endtask

  // Table entry per spec: odd multiple of the coefficient, new two cycles after a write lands
  task automatic check_tables(int c);
    if (c < table_from_cycle || !table_coef.exists(c - 1)) return;
    for (int path = 0; path < PATHS; path++) begin
      for (int lag = 0; lag < 3; lag++) begin
        if (!table_known[c-1][path][lag]) begin
          fail($sformatf("table reference unknown path %0d lag %0d", path, lag + LAG0));
          continue;
        end
        for (int i = 0; i < 8; i++) begin
          longint got;
          got = sext(fext_table[PW*((path*3+lag)*8+i)+:PW], PW);
          table_checks++;
          // The THP build has no lag 4 table
          if (THP != 0 && lag == 2) begin
            if (got != 0) fail($sformatf("lag 4 table path %0d m %0d not zero", path, 2 * i + 1));
          end else if (got != table_coef[c-1][path][lag] * (2 * i + 1))
            fail($sformatf(
                 "table path %0d lag %0d m %0d: got %0d expected %0d",
                 path,
                 lag + LAG0,
                 2 * i + 1,
                 got,
                 table_coef[c-1][path][lag] * (2 * i + 1)
                 ));
        end
      end
    end
  endtask

  function automatic bit in_wave(int c);
    foreach (wave_m[w]) begin
      if (wave_m[w] > 0 && c > t0(wave_m[w] - SWAP_SPAN) && c <= t0(wave_m[w] + PRE) + 8) return 1;
    end
    return 0;
  endfunction

  int reset_from;
  int reset_to;

  task automatic check(int c);
    int j;
    int n;
    bit known;
    longint t;

    j = beat_at(c - 8 - LATE);
    n = j - PRE;
    if (j >= 0 && n >= check_from_beat && (reset_from < 0 || c < reset_from)) begin
      for (int p = 0; p < PAIRS; p++) begin
        t = tail_ref(p, n, known);
        if (!known) begin
          fail($sformatf("tail reference unknown pair %0d n %0d", p, n));
        end else begin
          checks++;
          if (sext(fext_tail[TW*p+:TW], TW) != t)
            fail($sformatf(
                 "tail pair %0d n %0d: got %0d expected %0d", p, n, sext(fext_tail[TW*p+:TW], TW), t
                 ));
        end
      end
    end

    // Lag 4 products of decision n in its S2 cycle, T0(n + 8) + 9
    j = beat_at(c - 9);
    n = j - PRE;
    if (THP != 0 && j >= 0 && n >= check_from_beat && (reset_from < 0 || c < reset_from)) begin
      for (int path = 0; path < PATHS; path++) begin
        longint want;
        want = product(lag4_used[path][n], level_in[aggressor(path / 3, path % 3)][n-4]);
        if (!lag4_known[path][n]) begin
          fail($sformatf("lag 4 reference unknown path %0d n %0d", path, n));
        end else begin
          lag4_checks++;
          if (sext(fext_lag4[P4W*path+:P4W], P4W) != want)
            fail($sformatf(
                 "lag 4 path %0d n %0d: got %0d expected %0d",
                 path,
                 n,
                 sext(fext_lag4[P4W*path+:P4W], P4W),
                 want
                 ));
        end
      end
    end else if (THP == 0 && fext_lag4 !== '0) begin
      fail("lag 4 products in the DFE build");
    end

    check_tables(c);

    // Group read one cycle after the index, outside a wavefront where either bank may show
    if (grp_read_cycle == c - 1 && !in_wave(c - 1)) begin
      for (int path = 0; path < PATHS; path++) begin
        for (int e = 0; e < 2; e++) begin
          if (grp_known[path][e]) begin
            checks++;
            if (sext(grp_rd_data[24*(path*2+e)+:24], 24) != grp_expect[path][e])
              fail($sformatf(
                   "group read path %0d entry %0d: got %0d expected %0d",
                   path,
                   e,
                   sext(
                       grp_rd_data[24*(path*2+e)+:24], 24
                   ),
                   grp_expect[path][e]
                   ));
          end
        end
      end
    end

    if (rd_due.size() > 0 && rd_due[0] == c) begin
      checks++;
      if (rd_known[0] && sext(coef_rd_data, 18) != rd_expect[0])
        fail($sformatf("read-back got %0d expected %0d", sext(coef_rd_data, 18), rd_expect[0]));
      void'(rd_due.pop_front());
      void'(rd_expect.pop_front());
      void'(rd_known.pop_front());
    end else if (c > BASE && coef_rd_data !== '0) begin
      fail("read-back data without a read");
    end

    if (ovf_fext !== 1'b0) fail("ovf_fext set");
  endtask

  task automatic exchange(int path, int k);
    longint old_live;
    bit old_known;
    old_live = live_ref[path][k];
    old_known = live_known[path][k];
    live_ref[path][k] = shadow_ref[path][k] <<< GUARD;
    live_known[path][k] = shadow_known[path][k];
    shadow_ref[path][k] = old_live >>> GUARD;
    shadow_known[path][k] = old_known;
  endtask

  task automatic advance(int c);
    int m;

    // Group read of this cycle
    grp_read_cycle = c;
    for (int path = 0; path < PATHS; path++) begin
      for (int e = 0; e < 2; e++) begin
        int k;
        k = 8 * e + grp_index;
        grp_known[path][e] = (k < TAPS) ? live_known[path][k] : 1;
        grp_expect[path][e] = (k < TAPS) ? live_ref[path][k] : 0;
      end
    end


    // Table coefficients as they are in this cycle, so a write landing at the
    // end of cycle c is seen in the table of cycle c + 2
    for (int path = 0; path < PATHS; path++) begin
      for (int lag = 0; lag < 3; lag++) begin
        table_coef[c][path][lag]  = live_ref[path][lag] >>> GUARD;
        table_known[c][path][lag] = live_known[path][lag];
      end
    end
    if (table_coef.exists(c - 4)) begin
      table_coef.delete(c - 4);
      table_known.delete(c - 4);
    end

    // Lag 4 coefficient of decision n as it stands in T0(n + 8) + 8
    m = beat_at(c - 8) - PRE;
    if (THP != 0 && beat_at(c - 8) >= 0 && m >= 0) begin
      for (int path = 0; path < PATHS; path++) begin
        lag4_used[path][m]  = live_ref[path][2] >>> GUARD;
        lag4_known[path][m] = live_known[path][2];
      end
    end

    // Chain products with decision m in cycle T0(m + PRE + 5) + 6 (one cycle
    // later in the THP build), exchanging first
    m = beat_at(c - 6 - LATE) - PRE - 5;
    if (beat_at(c - 6 - LATE) >= 0 && m >= 0) begin
      foreach (wave_m[w]) begin
        for (int k = CHAIN0; k < TAPS; k++) begin
          if (m == wave_m[w] - (k + LAG0)) begin
            for (int path = 0; path < PATHS; path++) exchange(path, k);
          end
        end
      end
      for (int path = 0; path < PATHS; path++) begin
        for (int k = CHAIN0; k < TAPS; k++) begin
          coef_used[path][k][m]  = live_ref[path][k] >>> GUARD;
          used_known[path][k][m] = live_known[path][k];
        end
      end
    end

    // Table lags switch so lags 3 and 4 are new from T0(M + PRE) + 8 and lag 2 one cycle later.
    // In the THP build lag 3 switches with chain lag 5 and lags 2 and 4 after
    // decision M - 1 formed its lag 4 product in T0(M + PRE) + 7.
    foreach (wave_m[w]) begin
      if (THP != 0) begin
        if (c == t0(wave_m[w] + PRE - 1) + 7) begin
          for (int path = 0; path < PATHS; path++) exchange(path, 1);
        end
        if (c == t0(wave_m[w] + PRE) + 7) begin
          for (int path = 0; path < PATHS; path++) begin
            exchange(path, 0);
            exchange(path, 2);
          end
        end
      end else if (c == t0(wave_m[w] + PRE) + 6) begin
        for (int path = 0; path < PATHS; path++) begin
          exchange(path, 1);
          exchange(path, 2);
        end
      end
      if (THP == 0 && c == t0(wave_m[w] + PRE) + 7) begin
        for (int path = 0; path < PATHS; path++) exchange(path, 0);
      end
    end

    // Group writes land at the end of the cycle
    for (int path = 0; path < PATHS; path++) begin
      if (grp_wr_en[path]) begin
        for (int e = 0; e < 2; e++) begin
          int k;
          k = 8 * e + grp_wr_index;
          if (k < TAPS) begin
            live_ref[path][k]   = sext(grp_wr_data[24*(path*2+e)+:24], 24);
            live_known[path][k] = 1;
          end
        end
      end
    end

    if (coef_wr_valid) begin
      int a;
      a = coef_wr_addr - `SEC_OFS_FEXT;
      if (coef_wr_addr >= `SEC_OFS_FEXT && a < 16 * PATHS && (a % 16) < TAPS) begin
        longint v;
        longint d;
        v = shadow_ref[a/16][a%16] & 18'h3ffff;
        d = coef_wr_data;
        if (coef_wr_mask[0]) v = (v & ~64'hff) | (d & 64'hff);
        if (coef_wr_mask[1]) v = (v & ~64'hff00) | (d & 64'hff00);
        if (coef_wr_mask[2]) v = (v & ~64'h30000) | (d & 64'h30000);
        if (coef_wr_mask != 0 && coef_wr_mask != 7 && !shadow_known[a/16][a%16])
          $fatal(1, "testbench wrote part of an unknown word");
        shadow_ref[a/16][a%16] = sext(v, 18);
        if (coef_wr_mask == 7) shadow_known[a/16][a%16] = 1;
      end
      void'(wr_cycle.pop_front());
      void'(wr_addr.pop_front());
      void'(wr_data.pop_front());
      void'(wr_mask.pop_front());
    end

    // A read sees the writes that land in the cycle it is presented
    if (coef_rd_valid) begin
      int a;
      a = coef_rd_addr - `SEC_OFS_FEXT;
      rd_due.push_back(c + 3);
      if (coef_rd_addr >= `SEC_OFS_FEXT && a < 16 * PATHS && (a % 16) < TAPS) begin
        rd_known.push_back(coef_rd_bank ? shadow_known[a/16][a%16] : live_known[a/16][a%16]);
        rd_expect.push_back(
            coef_rd_bank ? shadow_ref[a/16][a%16] : (live_ref[a/16][a%16] >>> GUARD));
      end else begin
        rd_known.push_back(1);
        rd_expect.push_back(0);
      end
      void'(rq_cycle.pop_front());
      void'(rq_addr.pop_front());
      void'(rq_bank.pop_front());
    end
  endtask

  initial begin
    int seed;
    int last_cycle;
    int s1;
    int s2;

    if (!$value$plusargs("rate=%d", rate)) rate = 0;
    if (!$value$plusargs("group=%d", group)) group = 0;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    name = $sformatf("fext rate=%0d group=%0d seed=%0d", rate, group, seed);
    step = rate ? 2 : 1;
    void'($urandom(seed));

    foreach (live_known[path, k]) begin
      live_known[path][k]   = 0;
      shadow_known[path][k] = 0;
      live_ref[path][k]     = 0;
      shadow_ref[path][k]   = 0;
    end
    grp_read_cycle = -10;
    grp_first = 0;
    grp_last = 0;

    reset_from = -1;
    reset_to = -1;
    make_stimulus();

    plan_load(BASE + 4);
    s1 = 300 + $urandom_range(0, 15);
    swap_beat.push_back(s1);
    swap_cls.push_back($urandom_range(0, 1) ? `SEC_SWAP_RX : `SEC_SWAP_BOTH);
    wave_m.push_back(s1 + SWAP_SPAN);
    check_from_beat  = s1 + SWAP_SPAN;
    table_from_cycle = t0(s1 + SWAP_SPAN + 8) + 9;

    swap_beat.push_back(s1 + SWAP_SPAN + 20);
    swap_cls.push_back(`SEC_SWAP_TX);
    wave_m.push_back(-1000000);

    if (group) begin
      // Group writes after the first swap, stopped before the second
      grp_first = t0(s1 + SWAP_SPAN + 30);
      grp_last  = grp_first + 250;
    end

    plan_reads(t0(s1 + SWAP_SPAN + 30), 60);
    plan_load(t0(s1 + SWAP_SPAN + 30) + 270);
    s2 = s1 + SWAP_SPAN + 30 + (800 / step) + $urandom_range(0, 15);
    swap_beat.push_back(s2);
    swap_cls.push_back(`SEC_SWAP_RX);
    wave_m.push_back(s2 + SWAP_SPAN);
    // Reset in mid-traffic, then read both banks from the first cycle after it
    reset_from = t0(s2 + SWAP_SPAN + 30) - 6;
    reset_to   = t0(s2 + SWAP_SPAN + 30);
    plan_full_read(reset_to);
    last_cycle = t0(s2 + SWAP_SPAN + 30) + 16 * PATHS * 2 + 20;
    if (last_cycle > t0(NB - 1)) $fatal(1, "plan runs past the stimulus");

    watchdog = last_cycle + 100;
    errors = 0;
    checks = 0;
    table_checks = 0;
    lag4_checks = 0;

    reset = 1'b1;
    swap_mark = 1'b0;
    swap_class = '0;
    for (cyc = 0; cyc < last_cycle; cyc++) begin
      @(negedge clk);
      reset = (cyc < 10) || (cyc >= reset_from && cyc < reset_to);
      drive(cyc);
      #0.1;
      if (!reset) check(cyc);
      else if ((cyc >= 1 && cyc < 10 || cyc > reset_from && reset_from > 0) && coef_rd_data != '0)
        fail("read-back data in reset");
      advance(cyc);
    end

    if (checks < 1000 || table_checks < 10000 || (THP != 0 && lag4_checks < 1000))
      fail($sformatf(
           "only %0d checks, %0d table checks and %0d lag 4 checks ran",
           checks,
           table_checks,
           lag4_checks
           ));
    if (errors == 0) begin
      $display("PASS %s: %0d checks, %0d table checks", name, checks, table_checks);
      $finish;
    end else begin
      $display("FAIL %s: %0d errors in %0d checks", name, errors, checks);
      $fatal(1);
    end
  end

  // Cycle watchdog
  initial begin
    #1;
    repeat (1000000) begin
      @(posedge clk);
      if (watchdog > 0 && cyc > watchdog) $fatal(1, "watchdog expired");
    end
    $fatal(1, "watchdog expired");
  end

endmodule
