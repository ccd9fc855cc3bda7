// Canceller chain testbench, run through sec_replica as the echo (UNIT 0) or
// NEXT (UNIT 1) replica

`include "sec_defs.vh"

module tb_cancel_chain;

  parameter UNIT = 0;
  parameter TAPS = 24;
  parameter SYM_W = `SEC_LEVEL_W;
  parameter SUM_W = `SEC_ECHO_SUM_W;
  parameter SWAP_SPAN = 32;
  parameter PRODUCT_REG = 0;

  localparam CHAINS = (UNIT == 0) ? `SEC_PAIRS : `SEC_PATHS;
  localparam STRIDE = (UNIT == 0) ? `SEC_ECHO_TAPS : `SEC_NEXT_TAPS;
  localparam int BASE = (UNIT == 0) ? int'(`SEC_OFS_ECHO) : int'(`SEC_OFS_NEXT);
  localparam int OTHER_BASE = (UNIT == 0) ? int'(`SEC_OFS_NEXT) : int'(`SEC_OFS_ECHO);
  localparam COEF_W = `SEC_COEF_W;
  localparam LIVE_W = `SEC_LIVE_W;
  localparam GUARD_W = `SEC_GUARD_W;
  localparam GROUPS = `SEC_UPDATE_GROUPS;
  localparam GROUP_TAPS = TAPS / GROUPS;
  localparam GROUP_W = GROUP_TAPS * LIVE_W;
  localparam MAX_BEATS = 16384;
  localparam int NEVER = 32'h7fff_ffff;
  localparam int WATCHDOG_CYCLES = 2_000_000;

  // DUT ports
  logic                      clk = 1'b0;
  logic                      reset;
  logic                      cfg_rate;
  logic                      txh_valid;
  logic [  CHAINS*SYM_W-1:0] txh_sym;
  logic                      swap_mark;
  logic [               1:0] swap_class;
  logic                      coef_wr_valid;
  logic [`SEC_WIN_OFS_W-1:0] coef_wr_addr;
  logic [        COEF_W-1:0] coef_wr_data;
  logic [               2:0] coef_wr_mask;
  logic                      coef_rd_valid;
  logic                      coef_rd_bank;
  logic [`SEC_WIN_OFS_W-1:0] coef_rd_addr;
  wire  [        COEF_W-1:0] coef_rd_data;
  logic [               2:0] grp_index;
  wire  [CHAINS*GROUP_W-1:0] grp_rd_data;
  logic [        CHAINS-1:0] grp_wr_en;
  logic [               2:0] grp_wr_index;
  logic [CHAINS*GROUP_W-1:0] grp_wr_data;
  wire                       out_valid;
  wire  [  CHAINS*SUM_W-1:0] out_replica;

  always #1.25 clk = !clk;

  sec_replica #(
      .CHAINS     (CHAINS),
      .TAPS       (TAPS),
      .SYM_W      (SYM_W),
      .SUM_W      (SUM_W),
      .SWAP_SPAN  (SWAP_SPAN),
      .WIN_BASE   (BASE),
      .WIN_STRIDE (STRIDE),
      .PRODUCT_REG(PRODUCT_REG)
  ) dut (
      .clk          (clk),
      .reset        (reset),
      .cfg_rate     (cfg_rate),
      .txh_valid    (txh_valid),
      .txh_sym      (txh_sym),
      .swap_mark    (swap_mark),
      .swap_class   (swap_class),
      .coef_wr_valid(coef_wr_valid),
      .coef_wr_addr (coef_wr_addr),
      .coef_wr_data (coef_wr_data),
      .coef_wr_mask (coef_wr_mask),
      .coef_rd_valid(coef_rd_valid),
      .coef_rd_bank (coef_rd_bank),
      .coef_rd_addr (coef_rd_addr),
      .coef_rd_data (coef_rd_data),
      .grp_index    (grp_index),
      .grp_rd_data  (grp_rd_data),
      .grp_wr_en    (grp_wr_en),
      .grp_wr_index (grp_wr_index),
      .grp_wr_data  (grp_wr_data),
      .replica_valid(out_valid),
      .replica      (out_replica)
  );

  // Reference state
  logic   [LIVE_W-1:0] live_ref            [   CHAINS] [     TAPS];
  logic   [COEF_W-1:0] shadow_ref          [   CHAINS] [     TAPS];
  int                  coef_now            [   CHAINS] [     TAPS];
  int                  coef_new            [   CHAINS] [     TAPS];
  int                  swap_index = NEVER;
  int                  last_switch = NEVER;
  int                  sym_hist            [   CHAINS] [MAX_BEATS];
  longint              beat_cycle          [MAX_BEATS];
  int                  beats;
  int                  dirty_first         [        $];
  int                  dirty_last          [        $];
  longint              cyc = 0;
  bit                  wave_open;

  // Expected chain outputs and read-back words
  typedef struct {
    int     beat;
    longint cycle;
    longint value[CHAINS];
  } out_item_t;

  typedef struct {
    longint            cycle;
    logic [COEF_W-1:0] value;
    logic [COEF_W-1:0] other;
  } rd_item_t;

  out_item_t out_queue                    [$];
  rd_item_t  rd_queue                     [$];

  int        errors = 0;
  int        outputs_checked = 0;
  int        outputs_switched = 0;
  int        reads_checked = 0;
  int        groups_checked = 0;

  // Stimulus controls
  bit        streaming = 1'b0;
  bit        rate_phase = 1'b0;
  int        sym_mode = 0;
  int        sym_fixed = 0;
  longint    mark_cycle = longint'(NEVER);
  int        mark_beat = -1;

  function automatic int coef_of(logic [LIVE_W-1:0] live);
    return int'($signed(live[LIVE_W-1:GUARD_W]));
  endfunction

  function automatic int random_symbol();
    int level;
    if (sym_mode == 1) return sym_fixed;
    if (SYM_W != `SEC_LEVEL_W)
      return int'($urandom_range(0, (1 << SYM_W) - 1)) - (1 << (SYM_W - 1));
    if ($urandom_range(0, 15) == 0) return 0;
    level = 2 * int'($urandom_range(0, 15)) - 15;
    return level;
  endfunction

  // A beat issued up to three beats before a live write, or within a chain
  // length after it, mixes two values of a tap and is not compared.
  function automatic void mark_dirty();
    dirty_first.push_back(beats - 3);
    dirty_last.push_back(beats + TAPS + 2);
  endfunction

  function automatic bit comparable(int beat);
    for (int n = 0; n < dirty_first.size(); n++)
    if (beat >= dirty_first[n] && beat <= dirty_last[n]) return 1'b0;
    return 1'b1;
  endfunction

  function automatic void error(string what);
    errors++;
    if (errors <= 20) $display("ERROR cycle %0d: %s", cyc, what);
  endfunction

  // Transmit symbols, one beat a cycle at 400 MBd and every other at 200 MBd
  always @(negedge clk) begin
    txh_valid <= 1'b0;
    swap_mark <= (cyc == mark_cycle);
    if (streaming && !reset) begin
      rate_phase <= !rate_phase;
      if (!cfg_rate || rate_phase) begin
        out_item_t item;
        txh_valid <= 1'b1;
        for (int c = 0; c < CHAINS; c++) begin
          int s;
          s = random_symbol();
          sym_hist[c][beats] = s;
          txh_sym[c*SYM_W+:SYM_W] <= s[SYM_W-1:0];
        end
        beat_cycle[beats] = cyc;
        item.beat = beats;
        item.cycle = cyc;
        for (int c = 0; c < CHAINS; c++) begin
          longint sum;
          sum = 0;
          for (int k = 0; k < TAPS && k <= beats; k++)
          sum += ((beats >= swap_index) ? longint'(coef_new[c][k]) : longint'(coef_now[c][k])) *
                longint'(sym_hist[c][beats-k]);
          item.value[c] = sum;
        end
        out_queue.push_back(item);
        if (beats == mark_beat) mark_cycle = cyc + `SEC_CANCEL_IN_LEAD + 1;
        beats++;
      end
    end
  end

  // Chain outputs and read-back, sampled at the end of each cycle
  always @(posedge clk) begin
    cyc <= cyc + 1;
    if (!reset) begin
      if (out_valid) begin
        if (out_queue.size() == 0) error("chain output without a symbol beat");
        else begin
          out_item_t item;
          item = out_queue.pop_front();
          if (cyc != item.cycle + `SEC_CANCEL_LAT)
            error($sformatf(
                  "output for beat %0d in cycle %0d, symbol in %0d", item.beat, cyc, item.cycle));
          if (comparable(item.beat)) begin
            outputs_checked++;
            if (item.beat >= last_switch - TAPS && item.beat < last_switch + TAPS)
              outputs_switched++;
            for (int c = 0; c < CHAINS; c++) begin
              longint seen;
              seen = longint'($signed(out_replica[c*SUM_W+:SUM_W]));
              if (seen != item.value[c])
                error($sformatf(
                      "beat %0d chain %0d: replica %0d, expected %0d",
                      item.beat,
                      c,
                      seen,
                      item.value[c]
                      ));
            end
          end
        end
      end else if (out_queue.size() != 0 && out_queue[0].cycle + `SEC_CANCEL_LAT <= cyc) begin
        error($sformatf("no output for beat %0d", out_queue[0].beat));
        void'(out_queue.pop_front());
      end

      if (rd_queue.size() != 0 && rd_queue[0].cycle + `SEC_COEF_RD_LAT == cyc) begin
        rd_item_t item;
        item = rd_queue.pop_front();
        reads_checked++;
        if (coef_rd_data !== item.value && coef_rd_data !== item.other)
          error($sformatf(
                "read from cycle %0d returned %05x, expected %05x",
                item.cycle,
                coef_rd_data,
                item.value
                ));
      end else if (coef_rd_data !== '0)
        error($sformatf("read data %05x with no read", coef_rd_data));
    end
  end

  // Watchdog
  initial begin
    repeat (WATCHDOG_CYCLES) @(posedge clk);
    $fatal(1, "watchdog: no finish after %0d cycles", WATCHDOG_CYCLES);
  end

  // Bus tasks, driven on the falling edge
  task automatic idle_buses();
    coef_wr_valid = 1'b0;
    coef_wr_addr  = '0;
    coef_wr_data  = '0;
    coef_wr_mask  = '0;
    coef_rd_valid = 1'b0;
    coef_rd_bank  = 1'b0;
    coef_rd_addr  = '0;
    grp_wr_en     = '0;
    grp_wr_index  = '0;
    grp_wr_data   = '0;
  endtask

  task automatic next_cycle();
    @(negedge clk);
    idle_buses();
  endtask

  function automatic logic [`SEC_WIN_OFS_W-1:0] word_address(int chain, int tap);
    return `SEC_WIN_OFS_W'(BASE + STRIDE * chain + tap);
  endfunction

  function automatic logic [`SEC_WIN_OFS_W-1:0] foreign_address();
    case ($urandom_range(
        0, 3
    ))
      0: return `SEC_WIN_OFS_W'(OTHER_BASE + $urandom_range(0, 255));
      1: return `SEC_WIN_OFS_W'(`SEC_OFS_FEXT + $urandom_range(0, 511));
      2:
      if (TAPS < STRIDE)
        return `SEC_WIN_OFS_W'(BASE + STRIDE * $urandom_range(
            0, CHAINS - 1
        ) + $urandom_range(
            TAPS, STRIDE - 1
        ));
      else return `SEC_WIN_OFS_W'(BASE + STRIDE * CHAINS + $urandom_range(0, 15));
      default: return `SEC_WIN_OFS_W'(BASE + STRIDE * CHAINS + $urandom_range(0, 63));
    endcase
  endfunction

  // Shadow write of one word, in the current cycle
  task automatic shadow_write(logic [`SEC_WIN_OFS_W-1:0] address, logic [COEF_W-1:0] data,
                              logic [2:0] mask);
    int offset;
    coef_wr_valid = 1'b1;
    coef_wr_addr = address;
    coef_wr_data = data;
    coef_wr_mask = mask;
    offset = int'(address) - BASE;
    if (offset >= 0 && offset < STRIDE * CHAINS && offset % STRIDE < TAPS) begin
      int chain = offset / STRIDE;
      int tap = offset % STRIDE;
      if (mask[0]) shadow_ref[chain][tap][7:0] = data[7:0];
      if (mask[1]) shadow_ref[chain][tap][15:8] = data[15:8];
      if (mask[2]) shadow_ref[chain][tap][COEF_W-1:16] = data[COEF_W-1:16];
    end
  endtask

  // Read-back of one word, in the current cycle; during a wavefront either
  // bank value is accepted.
  task automatic read_word(logic bank, logic [`SEC_WIN_OFS_W-1:0] address);
    rd_item_t item;
    int offset;
    coef_rd_valid = 1'b1;
    coef_rd_bank  = bank;
    coef_rd_addr  = address;
    item.cycle    = cyc;
    item.value    = '0;
    item.other    = '0;
    offset        = int'(address) - BASE;
    if (offset >= 0 && offset < STRIDE * CHAINS && offset % STRIDE < TAPS) begin
      int chain = offset / STRIDE;
      int tap = offset % STRIDE;
      logic [COEF_W-1:0] live_word = live_ref[chain][tap][LIVE_W-1:GUARD_W];
      item.value = bank ? shadow_ref[chain][tap] : live_word;
      item.other = wave_open ? (bank ? live_word : shadow_ref[chain][tap]) : item.value;
    end
    rd_queue.push_back(item);
  endtask

  // Group write of group g to the chains in enable, in the current cycle.
  // Outputs that mix the old and new value of a tap are not compared.
  task automatic group_write(int group, logic [CHAINS-1:0] enable);
    grp_wr_en    = enable;
    grp_wr_index = group[2:0];
    for (int c = 0; c < CHAINS; c++)
      for (int i = 0; i < GROUP_TAPS; i++) begin
        logic [LIVE_W-1:0] value = LIVE_W'($urandom);
        if ($urandom_range(0, 7) == 0) value = {1'b1, {(LIVE_W - 1) {1'b0}}};
        grp_wr_data[(c*GROUP_TAPS+i)*LIVE_W+:LIVE_W] = value;
        if (enable[c]) begin
          live_ref[c][GROUPS*i+group] = value;
          coef_now[c][GROUPS*i+group] = coef_of(value);
        end
      end
    mark_dirty();
  endtask

  task automatic refresh_coefficients();
    for (int c = 0; c < CHAINS; c++)
      for (int k = 0; k < TAPS; k++) coef_now[c][k] = coef_of(live_ref[c][k]);
  endtask

  // Group read of group g presented now and checked in the next cycle. A
  // group write in the same cycle (write_enable) is not yet seen.
  task automatic group_read_check(int group, logic [CHAINS-1:0] write_enable);
    logic [LIVE_W-1:0] expect_value[CHAINS][GROUP_TAPS];
    logic [LIVE_W-1:0] other_value [CHAINS][GROUP_TAPS];
    grp_index = group[2:0];
    for (int c = 0; c < CHAINS; c++)
      for (int i = 0; i < GROUP_TAPS; i++) begin
        expect_value[c][i] = live_ref[c][GROUPS*i+group];
        other_value[c][i]  = wave_open ? {shadow_ref[c][GROUPS*i+group], {GUARD_W{1'b0}}} :
            expect_value[c][i];
      end
    if (write_enable != 0) group_write(group, write_enable);
    @(posedge clk);
    #0.1;
    for (int c = 0; c < CHAINS; c++)
      for (int i = 0; i < GROUP_TAPS; i++) begin
        logic [LIVE_W-1:0] seen = grp_rd_data[(c*GROUP_TAPS+i)*LIVE_W+:LIVE_W];
        groups_checked++;
        if (seen !== expect_value[c][i] && seen !== other_value[c][i])
          error($sformatf(
                "group %0d chain %0d entry %0d: %06x, expected %06x",
                group,
                c,
                i,
                seen,
                expect_value[c][i]
                ));
      end
  endtask

  // Phases
  task automatic apply_reset();
    streaming = 1'b0;
    repeat (8) next_cycle();
    reset = 1'b1;
    repeat (4) next_cycle();
    reset = 1'b0;
    out_queue.delete();
    beats = 0;
    dirty_first.delete();
    dirty_last.delete();
    dirty_first.push_back(0);
    dirty_last.push_back(TAPS - 2);
    swap_index  = NEVER;
    mark_beat   = -1;
    mark_cycle  = longint'(NEVER);
    last_switch = NEVER;
    wave_open   = 1'b0;
  endtask

  task automatic load_all();
    for (int g = 0; g < GROUPS; g++) begin
      next_cycle();
      group_write(g, {CHAINS{1'b1}});
    end
    for (int c = 0; c < CHAINS; c++)
      for (int k = 0; k < TAPS; k++) begin
        next_cycle();
        shadow_write(word_address(c, k), COEF_W'($urandom), 3'b111);
      end
    refresh_coefficients();
    next_cycle();
  endtask

  task automatic read_all();
    for (int c = 0; c < CHAINS; c++)
      for (int k = 0; k < TAPS; k++) begin
        next_cycle();
        read_word(1'b0, word_address(c, k));
        next_cycle();
        read_word(1'b1, word_address(c, k));
      end
    repeat (4) next_cycle();
  endtask

  task automatic masked_traffic(int count);
    for (int n = 0; n < count; n++) begin
      int chain = $urandom_range(0, CHAINS - 1);
      int tap = $urandom_range(0, TAPS - 1);
      next_cycle();
      case ($urandom_range(
          0, 5
      ))
        0: shadow_write(foreign_address(), COEF_W'($urandom), 3'($urandom));
        1: read_word(1'($urandom), foreign_address());
        2, 3: begin
          shadow_write(word_address(chain, tap), COEF_W'($urandom), 3'($urandom));
          next_cycle();
          read_word(1'b1, word_address(chain, tap));
        end
        default: read_word(1'($urandom), word_address(chain, tap));
      endcase
    end
    repeat (4) next_cycle();
  endtask

  task automatic group_traffic();
    for (int g = 0; g < GROUPS; g++) begin
      next_cycle();
      group_read_check(g, '0);
    end
    for (int n = 0; n < 8; n++) begin
      int g = $urandom_range(0, GROUPS - 1);
      next_cycle();
      group_read_check(g, CHAINS'($urandom) | 1);
      next_cycle();
      group_read_check(g, '0);
    end
  endtask

  task automatic stream(int count);
    int target = beats + count;
    streaming = 1'b1;
    while (beats < target) next_cycle();
  endtask

  task automatic drain();
    streaming = 1'b0;
    repeat (8) next_cycle();
    if (out_queue.size() != 0) error("chain outputs missing after drain");
  endtask

  // Live changes while symbols flow mix two sets for one chain length.
  task automatic live_change_in_flight();
    int g = $urandom_range(0, GROUPS - 1);
    next_cycle();
    group_write(g, {CHAINS{1'b1}});
  endtask

  task automatic extremes();
    for (int g = 0; g < GROUPS; g++) begin
      next_cycle();
      mark_dirty();
      grp_wr_en    = {CHAINS{1'b1}};
      grp_wr_index = g[2:0];
      grp_wr_data  = {CHAINS * GROUP_TAPS{1'b1, {(LIVE_W - 1) {1'b0}}}};
      for (int c = 0; c < CHAINS; c++)
      for (int i = 0; i < GROUP_TAPS; i++) live_ref[c][GROUPS*i+g] = {1'b1, {(LIVE_W - 1) {1'b0}}};
    end
    refresh_coefficients();
    sym_mode  = 1;
    sym_fixed = (SYM_W == `SEC_LEVEL_W) ? -15 : -(1 << (SYM_W - 1));
    stream(TAPS + 8);
    sym_fixed = (SYM_W == `SEC_LEVEL_W) ? 15 : (1 << (SYM_W - 1)) - 1;
    stream(TAPS + 8);
    sym_mode = 0;
  endtask

  // Receive swap at beat s of class cls while symbols flow
  task automatic swap(logic [1:0] cls);
    int s = beats + 6 + int'($urandom_range(0, 5));
    int m = s + SWAP_SPAN;
    bit rx = (cls == `SEC_SWAP_RX || cls == `SEC_SWAP_BOTH);
    swap_class = cls;
    mark_beat  = s;
    while (beats <= s) next_cycle();
    if (rx) begin
      for (int c = 0; c < CHAINS; c++)
      for (int k = 0; k < TAPS; k++) coef_new[c][k] = int'($signed(shadow_ref[c][k]));
      swap_index  = m;
      last_switch = m;
      wave_open   = 1'b1;
    end
    while (beats < m + 4) begin
      next_cycle();
      if ($urandom_range(0, 1) == 0)
        read_word(1'($urandom), word_address(
                  $urandom_range(0, CHAINS - 1), $urandom_range(0, TAPS - 1)));
      else if ($urandom_range(0, 3) == 0) group_read_check($urandom_range(0, GROUPS - 1), '0);
    end
    repeat (2 * `SEC_CANCEL_LAT) next_cycle();
    if (rx) begin
      for (int c = 0; c < CHAINS; c++)
      for (int k = 0; k < TAPS; k++) begin
        logic [COEF_W-1:0] old_live = live_ref[c][k][LIVE_W-1:GUARD_W];
        live_ref[c][k]   = {shadow_ref[c][k], {GUARD_W{1'b0}}};
        shadow_ref[c][k] = old_live;
      end
      refresh_coefficients();
      swap_index = NEVER;
      wave_open  = 1'b0;
    end
    mark_beat = -1;
    stream(TAPS + 16);
    swap_class = 2'd0;
  endtask

  function automatic void phase(string name);
    $display("cycle %0d beat %0d: %s", cyc, beats, name);
  endfunction

  task automatic run_rate(bit rate);
    cfg_rate = rate;
    phase(rate ? "200 MBd" : "400 MBd");
    apply_reset();
    phase("load and read back");
    load_all();
    read_all();
    masked_traffic(400);
    group_traffic();
    phase("stream");
    stream(3 * TAPS + 50);
    group_traffic();
    masked_traffic(100);
    live_change_in_flight();
    stream(2 * TAPS + 20);
    phase("receive swap");
    swap(`SEC_SWAP_RX);
    read_all();
    group_traffic();
    stream(TAPS);
    phase("transmit swap");
    swap(`SEC_SWAP_TX);
    phase("swap of both classes");
    swap(`SEC_SWAP_BOTH);
    group_traffic();
    read_all();
    stream(TAPS);
    phase("extremes");
    extremes();
    drain();
  endtask

  initial begin
    int seed;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    $display("tb_cancel_chain: %s replica, %0d taps, symbol %0d bits, seed %0d",
             UNIT == 0 ? "echo" : "NEXT", TAPS, SYM_W, seed);
    reset      = 1'b1;
    cfg_rate   = 1'b0;
    txh_valid  = 1'b0;
    txh_sym    = '0;
    swap_mark  = 1'b0;
    swap_class = 2'd0;
    grp_index  = '0;
    idle_buses();

    run_rate(1'b0);
    run_rate(1'b1);

    $display("outputs checked %0d (%0d next to a switch), reads %0d, group entries %0d",
             outputs_checked, outputs_switched, reads_checked, groups_checked);
    if (outputs_checked < 4 * TAPS || outputs_switched < 8 * TAPS || reads_checked < 4 * TAPS ||
        groups_checked == 0)
      error("too little was checked");
    if (errors != 0) $fatal(1, "FAIL: %0d errors", errors);
    $display("PASS");
    $finish;
  end

endmodule
