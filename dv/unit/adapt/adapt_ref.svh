// Reference adapter for tb_adapt, from the Adaptation and Diagnostics packets
// sections of the specification. It works on beat indices: for every error it
// finds the decision cycle, decides there from the controls of that cycle,
// and expects the write or enable at the cycle the specification gives.

// Coefficients as the reference expects them
int ref_echo[PAIRS][ECHO_TAPS];
int ref_next[PATHS][NEXT_TAPS];
int ref_fext[PATHS][FEXT_TAPS];
int ref_ffe[PAIRS][FFE_TAPS];
int ref_dfe[PAIRS][DFE_TAPS];

// Sequencer-independent state
int ref_clip_count;
longint ref_init_cycle;
bit ref_prev_valid;
bit ref_prev_reset;
bit ref_running;
int n_reset_landings;
int ref_prev_ffe_shift;
bit ref_prev_hold;
bit ref_prev_keep;
bit ref_prev_drift;
int n_drifts;

// FILT_CFG.SHIFT by cycle, drawn the first time a cycle is asked for
int filt_shift_of[longint];
int n_copy_up[16];
int n_copy_down[16];
int n_copy_sat[16];

function automatic int filt_shift_at(longint t);
  if (!filt_shift_of.exists(t)) filt_shift_of[t] = closed_loop ? 10 : random_filt_shift();
  return filt_shift_of[t];
endfunction

// Fq = sat8((F + H) >>> S) of a live value, F its upper 18 bits
function automatic int filt_copy(int live, int shift);
  longint coef = longint'(live >>> `SEC_GUARD_W);
  longint value = coef;
  if (shift != 0) value += longint'(1) <<< (shift - 1);
  value = value >>> shift;
  if (value > 127 || value < -128) begin
    n_copy_sat[shift]++;
    return (value > 127) ? 127 : -128;
  end
  if ((value <<< shift) > coef) n_copy_up[shift]++;
  else if ((value <<< shift) < coef) n_copy_down[shift]++;
  return int'(value);
endfunction

// Steps of the FFE, formed per residual, and filtered canceller errors
longint ref_ffe_step[PAIRS][MAX_BEATS+OFS];
longint ref_filtered[PAIRS][MAX_BEATS+OFS];

// Expected events, in a ring indexed by cycle
typedef struct {
  longint cycle;
  bit cancel_write;
  int cancel_sample;
  bit [PAIRS-1:0] echo_en;
  bit [PAIRS-1:0] next_en;
  bit [PAIRS-1:0] cancel_neg;
  int echo_shift;
  int next_shift;
  bit fext_write;
  int fext_decision;
  bit [PAIRS-1:0] fext_en;
  bit [PAIRS-1:0] fext_neg;
  int fext_shift;
  bit fb_update;
  int fb_decision;
  bit [PAIRS-1:0] ffe_en;
  bit ffe_main;
  bit [PAIRS-1:0] ffe_neg;
  bit [PAIRS-1:0] dfe_en;
  bit [PAIRS-1:0] dfe_neg;
  int dfe_shift;
  bit cancel_read;
  int read_sample;
  bit fext_read;
  int read_decision;
  bit cap;
  int cap_sample;
} expect_t;

localparam RING = 8;
expect_t ring[RING];

// Saturating overflow events still to be seen on ovf_cancel and ovf_fext
longint ovf_cancel_due[$];
longint ovf_fext_due[$];

// Coverage of the stimulus
int n_echo_writes, n_next_writes, n_fext_writes, n_ffe_updates, n_dfe_updates;
int n_source_residual, n_source_filtered, n_source_plain;
int n_sat_cancel, n_sat_fext, n_init_writes, n_init_pulses, n_holds, n_keeps;
int n_frozen_clip, n_frozen_freeze, n_frozen_swap, n_frozen_drain, n_diag_dropped;

// Arithmetic
function automatic longint sat_live(longint value);
  if (value > LIVE_MAX) return LIVE_MAX;
  if (value < LIVE_MIN) return LIVE_MIN;
  return value;
endfunction

function automatic bit live_saturates(longint value);
  return (value > LIVE_MAX) || (value < LIVE_MIN);
endfunction

// Dither words: reset value of updater i, and 19 steps of x^20 + x^17 + 1 per use
function automatic int unsigned dither_seed(int index);
  return int'((longint'(40503) * (index + 1)) % (1 << 20));
endfunction

function automatic int unsigned dither_next(int unsigned word);
  for (int i = 0; i < 19; i++) word = ((word << 1) | (((word >> 19) ^ (word >> 16)) & 1)) & 20'hF_FFFF;
  return word;
endfunction

function automatic bit dither_used(int point, int shift);
  return shift > point && shift < 31;
endfunction

// Δ(x) = x * 2^(P - s) up to the point, (x + (rho mod 2^(s - P))) >>> (s - P) past it
function automatic longint step_of(int x, int point, int shift, int unsigned rho);
  if (shift <= point) return longint'(x) <<< (point - shift);
  return (longint'(x) + longint'(rho % (1 << (shift - point)))) >>> (shift - point);
endfunction

// Dither words of the reference, indexed as the specification numbers them
int unsigned ref_rho_echo[PAIRS];
int unsigned ref_rho_next[PATHS];
int unsigned ref_rho_fext[PATHS];
int unsigned ref_rho_ffe[PAIRS];
int unsigned ref_rho_dfe[PAIRS];
int n_dithered_cancel, n_dithered_fext, n_dithered_ffe, n_dithered_dfe;

// Gain gears: only the FFE main tap adapts
bit gain_test;
int n_gain_ffe, n_gain_dfe, n_gain_fext;

task automatic ref_reset_dither();
  for (int p = 0; p < PAIRS; p++) begin
    ref_rho_echo[p] = dither_seed(p);
    ref_rho_ffe[p]  = dither_seed(28 + p);
    ref_rho_dfe[p]  = dither_seed(32 + p);
  end
  for (int path = 0; path < PATHS; path++) begin
    ref_rho_next[path] = dither_seed(4 + path);
    ref_rho_fext[path] = dither_seed(16 + path);
  end
endtask

function automatic int quantized_error(int pair, int n);
  int value;
  if (n < -PRE_DECISIONS) return 0;
  value = error_of(pair, n) >>> 4;
  if (value > 127) return 127;
  if (value < -128) return -128;
  return value;
endfunction

// Shift of a class in the current cycle, 31 where the state has no row
function automatic int class_shift(int step_class);
  int row;
  case (cur_state)
    `SEC_ST_CANCEL: row = 0;
    `SEC_ST_EQUALIZE: row = 1;
    `SEC_ST_TRACK: row = 2;
    default: return 31;
  endcase
  return int'((cur_step >> (32 * (2 * (3 * step_class + row) + cur_gear / 4) + 8 * (cur_gear % 4))) &
               32'h1f);
endfunction

function automatic bit gain_gear();
  return cur_state == `SEC_ST_EQUALIZE && cur_gear < cur_gain;
endfunction

function automatic bit adapting_state();
  return cur_state == `SEC_ST_CANCEL || cur_state == `SEC_ST_EQUALIZE || cur_state == `SEC_ST_TRACK;
endfunction

function automatic bit ref_frozen();
  return cur_freeze || cur_swap || cur_drain || (ref_clip_count != 0);
endfunction

function automatic bit hold_condition();
  return (cur_state == `SEC_ST_EQUALIZE || cur_state == `SEC_ST_TRACK) && !cur_master &&
      cur_hold_en && (!cur_hold_source || cur_started);
endfunction

// Ring slots
function automatic int slot(longint cycle);
  int index = int'(cycle % RING);
  if (ring[index].cycle != cycle) begin
    ring[index] = '{default: 0};
    ring[index].cycle = cycle;
  end
  return index;
endfunction

task automatic ref_reset_state();
  for (int index = 0; index < RING; index++) ring[index] = '{default: 0};
  for (int index = 0; index < RING; index++) ring[index].cycle = -1;
  ref_clip_count = 0;
  ref_init_cycle = -1000;
  ref_reset_dither();
  ovf_cancel_due.delete();
  ovf_fext_due.delete();
endtask

task automatic count_drop(bit would_run);
  if (!would_run) return;
  if (ref_clip_count != 0) n_frozen_clip++;
  if (cur_freeze) n_frozen_freeze++;
  if (cur_swap) n_frozen_swap++;
  if (cur_drain) n_frozen_drain++;
endtask

// Decisions of cycle t
task automatic ref_decide(longint t);
  int beat;
  int index;
  bit adapt;
  bit frozen;

  adapt  = adapting_state();
  frozen = ref_frozen();

  // FFE steps are formed as residual i enters the update history
  beat   = beat_at(t, 5, STREAM_TAIL);
  if (beat >= 0) begin
    int shift = class_shift(CLASS_FFE);
    for (int p = 0; p < PAIRS; p++) begin
      ref_ffe_step[p][beat] = (shift == 31) ? 0 : step_of(residual_of(p, beat), 18, shift, ref_rho_ffe[p]);
      if (dither_used(18, shift)) begin
        ref_rho_ffe[p] = dither_next(ref_rho_ffe[p]);
        n_dithered_ffe++;
      end
    end
  end

  // FEXT, FFE and DFE decide in the cycle of the slicer error
  beat = beat_at(t, 12);
  if (beat >= 0) begin
    int n = beat - PRE_DECISIONS;
    int s_fext = class_shift(CLASS_FEXT);
    int s_ffe = class_shift(CLASS_FFE);
    int s_dfe = class_shift(CLASS_DFE);
    bit gain = gain_gear();

    count_drop(adapt && (s_fext != 31 || s_ffe != 31 || s_dfe != 31));
    if (adapt && !frozen && gain) begin
      n_gain_ffe += int'(s_ffe != 31);
      n_gain_dfe += int'(s_dfe != 31);
      n_gain_fext += int'(s_fext != 31);
    end

    index = slot(t + 1);
    ring[index].fb_update = 1;
    ring[index].fb_decision = n;
    ring[index].dfe_shift = s_dfe;
    ring[index].ffe_main = gain;
    ring[index].fext_read = 1;
    ring[index].read_decision = n;
    for (int p = 0; p < PAIRS; p++) begin
      bit negative = error_of(p, n) < 0;
      ring[index].ffe_en[p]  = adapt && !frozen && s_ffe != 31;
      ring[index].ffe_neg[p] = !negative;
      ring[index].dfe_en[p]  = adapt && !frozen && s_dfe != 31 && !gain;
      ring[index].dfe_neg[p] = negative;
    end

    index = slot(t + 3);
    ring[index].fext_write = 1;
    ring[index].fext_decision = n;
    ring[index].fext_shift = s_fext;
    for (int p = 0; p < PAIRS; p++) begin
      ring[index].fext_en[p]  = adapt && !frozen && s_fext != 31 && !gain;
      ring[index].fext_neg[p] = error_of(p, n) < 0;
    end
  end

  // Filtered error of sample j with the FFE as it stands in T0(j + 31) + 13
  beat = beat_at(t, 13);
  if (beat >= 0) begin
    int j = beat - EF_SPAN;
    for (int p = 0; p < PAIRS; p++) begin
      longint sum = 0;
      for (int m = 0; m < FFE_TAPS; m++) begin
        int fq = filt_copy(ref_ffe[p][m], filt_shift_at(t));
        sum += fq * quantized_error(p, j - FFE_PRE + m);
      end
      ref_filtered[p][j+OFS] = sum;
    end
  end

  // Canceller decisions in T0(j + 31) + 15
  beat = beat_at(t, 15);
  if (beat >= 0) begin
    int j = beat - EF_SPAN;
    int s_echo = class_shift(CLASS_ECHO);
    int s_next = class_shift(CLASS_NEXT);
    bit any = 0;

    count_drop(adapt && (s_echo != 31 || s_next != 31));

    index = slot(t + 1);
    ring[index].cancel_read = 1;
    ring[index].read_sample = j;

    index = slot(t + 2);
    ring[index].cap = 1;
    ring[index].cap_sample = j;

    index = slot(t + 3);
    ring[index].cancel_write = 1;
    ring[index].cancel_sample = j;
    ring[index].echo_shift = s_echo;
    ring[index].next_shift = s_next;
    for (int p = 0; p < PAIRS; p++) begin
      longint error;
      ring[index].echo_en[p] = adapt && !frozen && s_echo != 31 && !cur_diag[p];
      ring[index].next_en[p] = adapt && !frozen && s_next != 31;
      if (adapt && !frozen && s_echo != 31 && cur_diag[p]) n_diag_dropped++;
      if (cur_state == `SEC_ST_CANCEL) error = residual_of(p, j);
      else if (cur_filtered) error = ref_filtered[p][j+OFS];
      else error = error_of(p, j);
      ring[index].cancel_neg[p] = error < 0;
      any |= ring[index].echo_en[p] | ring[index].next_en[p];
    end
    if (any) begin
      if (cur_state == `SEC_ST_CANCEL) n_source_residual++;
      else if (cur_filtered) n_source_filtered++;
      else n_source_plain++;
    end
  end
endtask

// Expected group write data of one entry
function automatic longint echo_update_value(int p, int k, int j, bit negative, int shift);
  longint delta = step_of(tx_of(p, j - 8 - align[p] - k), CANCEL_POINT, shift, ref_rho_echo[p]);
  return longint'(ref_echo[p][k]) + (negative ? -delta : delta);
endfunction

function automatic longint next_update_value(int path, int k, int j, bit negative, int shift);
  int victim = path / 3;
  int aggressor = aggressor_of(path);
  longint delta =
      step_of(tx_of(aggressor, j - 8 - align[victim] - k), CANCEL_POINT, shift, ref_rho_next[path]);
  return longint'(ref_next[path][k]) + (negative ? -delta : delta);
endfunction

// In the THP build lags from 4 on take the rebuilt operand with P = 15, lags 2
// and 3 the unfolded decision with P = 20, and the word is used past P = 15
localparam int FEXT_DITHER_POINT = (THP != 0) ? `SEC_STEP_P_FEXT_THP : 20;

function automatic longint fext_update_value(int path, int k, int n, bit negative, int shift);
  int aggressor = aggressor_of(path);
  int lag = k + 2;
  longint delta;
  if (THP != 0 && lag >= `SEC_FEXT_REBUILT_LAG)
    delta = step_of(operand_of(aggressor, n - lag), `SEC_STEP_P_FEXT_THP, shift, ref_rho_fext[path]);
  else delta = step_of(decision_of(aggressor, n - lag), 20, shift, ref_rho_fext[path]);
  return longint'(ref_fext[path][k]) + (negative ? -delta : delta);
endfunction

// Compare cycle t and apply what lands at its end
// In the first cycle of a reset only the landings are compared, because the
// enables registered before it still reach the storage there.
task automatic ref_compare(longint t, bit landing_only = 0);
  int index = slot(t);
  int init_group = int'(t - ref_init_cycle) - 4;
  bit init_write = init_group >= 0 && init_group < 8;
  bit saturated;
  int g;

  if (landing_only && (|dut_echo_wr_en || |dut_next_wr_en || |dut_fext_wr_en || |dut_ffe_en ||
                       |dut_dfe_en || dut_ffe_init))
    n_reset_landings++;

  // Status
  if (!landing_only && dut_frozen !== ref_frozen())
    fail($sformatf("adapt_frozen %0b, expected %0b", dut_frozen, ref_frozen()));

  // Group reads and regressor reads
  if (!landing_only && ring[index].cancel_read) begin
    int j = ring[index].read_sample;
    if (dut_echo_index != 3'(j) || dut_next_index != 3'(j) || dut_rgr_group != 3'(j))
      fail($sformatf(
           "sample %0d: group read %0d/%0d, regressor group %0d, expected %0d",
           j,
           dut_echo_index,
           dut_next_index,
           dut_rgr_group,
           j & 7
           ));
    if (chain_input_at(t) - int'(dut_rgr_lag) != j)
      fail($sformatf(
           "sample %0d: regressor lag %0d selects sample %0d",
           j,
           dut_rgr_lag,
           chain_input_at(
               t
           ) - int'(dut_rgr_lag)
           ));
  end
  if (!landing_only && ring[index].fext_read && dut_fext_index != 3'(ring[index].read_decision))
    fail($sformatf("decision %0d: FEXT group read %0d", ring[index].read_decision, dut_fext_index));

  // Capture stream
  if (landing_only && dut_cap_valid !== 1'b0) fail("capture while reset is high");
  else if (landing_only);
  else if (dut_cap_valid !== ring[index].cap)
    fail($sformatf("cap_valid %0b, expected %0b", dut_cap_valid, ring[index].cap));
  else if (ring[index].cap && dut_cap_index != 32'(ring[index].cap_sample))
    fail($sformatf("cap_index %0d, expected %0d", $signed(dut_cap_index), ring[index].cap_sample));

  // Canceller writes
  if (init_write && ring[index].cancel_write && (|ring[index].echo_en || |ring[index].next_en))
    fail("testbench: an update lands on an INIT write");
  saturated = 0;
  for (int p = 0; p < PAIRS; p++) begin
    bit expect_en = init_write || (ring[index].cancel_write && ring[index].echo_en[p]);
    if (dut_echo_wr_en[p] !== expect_en) begin
      fail($sformatf("echo %0d write enable %0b, expected %0b", p, dut_echo_wr_en[p], expect_en));
      continue;
    end
    if (!expect_en) continue;
    g = init_write ? init_group : (ring[index].cancel_sample & 7);
    if (dut_echo_wr_index != 3'(g))
      fail($sformatf("echo write index %0d, expected %0d", dut_echo_wr_index, g));
    for (int i = 0; i < ECHO_G; i++) begin
      int k = 8 * i + g;
      longint value = init_write ? 0 : echo_update_value(
          p, k, ring[index].cancel_sample, ring[index].cancel_neg[p], ring[index].echo_shift
      );
      saturated |= live_saturates(value);
      if (dut_echo_wr_word(p, i) != sat_live(value))
        fail($sformatf(
             "echo %0d tap %0d: write %0d, expected %0d (sample %0d)",
             p,
             k,
             dut_echo_wr_word(
                 p, i
             ),
             sat_live(
                 value
             ),
             ring[index].cancel_sample
             ));
      ref_echo[p][k] = int'(sat_live(value));
    end
    if (!init_write) n_echo_writes++;
    if (!init_write && dither_used(CANCEL_POINT, ring[index].echo_shift)) begin
      ref_rho_echo[p] = dither_next(ref_rho_echo[p]);
      n_dithered_cancel++;
    end
  end
  for (int path = 0; path < PATHS; path++) begin
    bit expect_en = init_write || (ring[index].cancel_write && ring[index].next_en[path/3]);
    if (dut_next_wr_en[path] !== expect_en) begin
      fail($sformatf(
           "NEXT %0d write enable %0b, expected %0b", path, dut_next_wr_en[path], expect_en));
      continue;
    end
    if (!expect_en) continue;
    g = init_write ? init_group : (ring[index].cancel_sample & 7);
    if (dut_next_wr_index != 3'(g))
      fail($sformatf("NEXT write index %0d, expected %0d", dut_next_wr_index, g));
    for (int i = 0; i < NEXT_G; i++) begin
      int k = 8 * i + g;
      longint value = init_write ? 0 : next_update_value(
          path, k, ring[index].cancel_sample, ring[index].cancel_neg[path/3], ring[index].next_shift
      );
      saturated |= live_saturates(value);
      if (dut_next_wr_word(path, i) != sat_live(value))
        fail($sformatf(
             "NEXT %0d tap %0d: write %0d, expected %0d (sample %0d)",
             path,
             k,
             dut_next_wr_word(
                 path, i
             ),
             sat_live(
                 value
             ),
             ring[index].cancel_sample
             ));
      ref_next[path][k] = int'(sat_live(value));
    end
    if (!init_write) n_next_writes++;
    if (!init_write && dither_used(CANCEL_POINT, ring[index].next_shift))
      ref_rho_next[path] = dither_next(ref_rho_next[path]);
  end
  if (saturated) begin
    ovf_cancel_due.push_back(t);
    n_sat_cancel++;
  end

  // FEXT writes
  if (init_write && ring[index].fext_write && |ring[index].fext_en)
    fail("testbench: a FEXT update lands on an INIT write");
  saturated = 0;
  for (int path = 0; path < PATHS; path++) begin
    bit expect_en = init_write || (ring[index].fext_write && ring[index].fext_en[path/3]);
    if (dut_fext_wr_en[path] !== expect_en) begin
      fail($sformatf(
           "FEXT %0d write enable %0b, expected %0b", path, dut_fext_wr_en[path], expect_en));
      continue;
    end
    if (!expect_en) continue;
    g = init_write ? init_group : (ring[index].fext_decision & 7);
    if (dut_fext_wr_index != 3'(g))
      fail($sformatf("FEXT write index %0d, expected %0d", dut_fext_wr_index, g));
    for (int e = 0; e < 2; e++) begin
      int k = 8 * e + g;
      longint value;
      if (k >= FEXT_TAPS) continue;
      value = init_write ? 0 : fext_update_value(
          path, k, ring[index].fext_decision, ring[index].fext_neg[path/3], ring[index].fext_shift);
      saturated |= live_saturates(value);
      if (dut_fext_wr_word(path, e) != sat_live(value))
        fail($sformatf(
             "FEXT %0d lag %0d: write %0d, expected %0d (decision %0d)",
             path,
             k + 2,
             dut_fext_wr_word(
                 path, e
             ),
             sat_live(
                 value
             ),
             ring[index].fext_decision
             ));
      ref_fext[path][k] = int'(sat_live(value));
    end
    if (!init_write) n_fext_writes++;
    if (!init_write && dither_used(FEXT_DITHER_POINT, ring[index].fext_shift)) begin
      ref_rho_fext[path] = dither_next(ref_rho_fext[path]);
      n_dithered_fext++;
    end
  end
  if (saturated) begin
    ovf_fext_due.push_back(t);
    n_sat_fext++;
  end
  if (init_write) n_init_writes++;

  // Overflow events follow their write within two cycles
  if (!landing_only) begin
    check_overflow(t, dut_ovf_cancel, ovf_cancel_due, "ovf_cancel");
    check_overflow(t, dut_ovf_fext, ovf_fext_due, "ovf_fext");
  end

  // FFE and DFE enables
  for (int p = 0; p < PAIRS; p++) begin
    bit ffe_en = ring[index].fb_update && ring[index].ffe_en[p];
    bit dfe_en = ring[index].fb_update && ring[index].dfe_en[p];
    if (dut_ffe_en[p] !== ffe_en)
      fail($sformatf("ffe_upd_en[%0d] %0b, expected %0b", p, dut_ffe_en[p], ffe_en));
    else if (ffe_en && dut_ffe_main !== ring[index].ffe_main)
      fail($sformatf("ffe_upd_main %0b, expected %0b", dut_ffe_main, ring[index].ffe_main));
    else if (ffe_en && dut_ffe_neg[p] !== ring[index].ffe_neg[p])
      fail($sformatf(
           "ffe_upd_negative[%0d] %0b, expected %0b", p, dut_ffe_neg[p], ring[index].ffe_neg[p]));
    if (dut_dfe_en[p] !== dfe_en)
      fail($sformatf("dfe_upd_en[%0d] %0b, expected %0b", p, dut_dfe_en[p], dfe_en));
    else if (dfe_en && dut_dfe_neg[p] !== ring[index].dfe_neg[p])
      fail($sformatf(
           "dfe_upd_negative[%0d] %0b, expected %0b", p, dut_dfe_neg[p], ring[index].dfe_neg[p]));
    if (dfe_en && dut_dfe_shift != 5'(ring[index].dfe_shift))
      fail($sformatf("dfe_upd_shift %0d, expected %0d", dut_dfe_shift, ring[index].dfe_shift));
  end

  // Shift, hold and initialization pulses
  if (!landing_only && ref_prev_valid && dut_ffe_shift != 5'(ref_prev_ffe_shift))
    fail($sformatf("ffe_shift %0d, expected %0d", dut_ffe_shift, ref_prev_ffe_shift));
  if (dut_ffe_hold !== ref_prev_hold)
    fail($sformatf("ffe_hold_en %0b, expected %0b", dut_ffe_hold, ref_prev_hold));
  if (dut_ffe_keep !== ref_prev_keep)
    fail($sformatf("ffe_hold_keep %0b, expected %0b", dut_ffe_keep, ref_prev_keep));
  if (dut_ffe_drift !== ref_prev_drift)
    fail($sformatf("ffe_hold_drift %0b, expected %0b", dut_ffe_drift, ref_prev_drift));
  if (ref_prev_drift && ref_prev_hold && ref_prev_keep) n_drifts++;
  if (dut_ffe_init !== (init_group == 0) || dut_dfe_init !== (init_group == 0))
    fail($sformatf(
         "ffe_init %0b dfe_init %0b, expected %0b", dut_ffe_init, dut_dfe_init, init_group == 0));
  if (dut_thp_init !== (THP != 0 && init_group == 0))
    fail($sformatf("thp_init %0b, expected %0b", dut_thp_init, THP != 0 && init_group == 0));

  // FFE and DFE land at the end of the cycle: init, then hold, then update
  if (init_group == 0) begin
    n_init_pulses++;
    for (int p = 0; p < PAIRS; p++) begin
      for (int k = 0; k < FFE_TAPS; k++) ref_ffe[p][k] = (k == FFE_PRE) ? FFE_INIT_LIVE : 0;
      for (int k = 0; k < DFE_TAPS; k++) ref_dfe[p][k] = 0;
    end
  end else begin
    if (ref_prev_hold) n_holds++;
    if (ref_prev_hold && ref_prev_keep) n_keeps++;
    for (int p = 0; p < PAIRS; p++) begin
      int m = ring[index].fb_decision;
      if (ring[index].fb_update && ring[index].ffe_en[p]) begin
        n_ffe_updates++;
        for (int k = 0; k < FFE_TAPS; k++) begin
          longint delta = (m + 8 - k >= 0) ? ref_ffe_step[p][m+8-k] : 0;
          if (ref_prev_hold && k == FFE_PRE - 1) continue;
          if (ring[index].ffe_main && k != FFE_PRE) continue;
          ref_ffe[p][k] =
              int'(sat_live(longint'(ref_ffe[p][k]) + (ring[index].ffe_neg[p] ? -delta : delta)));
        end
      end
      if (ref_prev_hold && !ref_prev_keep) ref_ffe[p][FFE_PRE-1] = hold_value << 6;
      if (ring[index].fb_update && ring[index].dfe_en[p]) begin
        n_dfe_updates++;
        for (int k = 1; k <= DFE_TAPS; k++) begin
          longint delta = step_of(decision_of(p, m - k), 20, ring[index].dfe_shift, ref_rho_dfe[p]);
          ref_dfe[p][k-1] =
              int'(sat_live(longint'(ref_dfe[p][k-1]) + (ring[index].dfe_neg[p] ? -delta : delta)));
        end
        if (dither_used(20, ring[index].dfe_shift)) begin
          ref_rho_dfe[p] = dither_next(ref_rho_dfe[p]);
          n_dithered_dfe++;
        end
      end
    end
  end
endtask

task automatic check_overflow(longint t, bit seen, ref longint due[$], input string name);
  if (seen) begin
    if (due.size() == 0 || due[0] > t)
      fail($sformatf("%s with no saturated write before it", name));
    else void'(due.pop_front());
  end
  if (due.size() != 0 && due[0] + 2 < t) begin
    fail($sformatf("%s missing for the saturated write in cycle %0d", name, due[0]));
    void'(due.pop_front());
  end
endtask

// End of cycle t
task automatic ref_end_cycle(longint t);
  if (cur_ing_valid && (|cur_ing_clip)) ref_clip_count = cur_holdoff;
  else if (cur_ing_valid && ref_clip_count != 0) ref_clip_count--;
  if (cur_init_start) ref_init_cycle = t;
  ref_prev_ffe_shift = class_shift(CLASS_FFE);
  ref_prev_hold = hold_condition();
  ref_prev_keep = cur_hold_source;
  ref_prev_drift = cur_hold_drift && cur_lock;
  ref_prev_valid = 1;
endtask

// One cycle of the reference
task automatic ref_cycle(longint t);
  if (!ref_running) ref_take_storage();
  if (cur_reset) begin
    if (ref_running && !ref_prev_reset) ref_compare(t, 1);
    else if (ref_running && (|dut_echo_wr_en || |dut_next_wr_en || |dut_fext_wr_en || |dut_ffe_en ||
                             |dut_dfe_en || dut_ffe_init || dut_dfe_init || dut_cap_valid))
      fail("write, update, init or capture after the first reset cycle");
    ref_prev_reset = 1;
    ref_reset_state();
    ref_prev_ffe_shift = class_shift(CLASS_FFE);
    ref_prev_hold = 0;
    ref_prev_keep = 0;
    ref_prev_drift = 0;
    ref_prev_valid = 1;
    return;
  end
  ref_running = 1;
  ref_prev_reset = 0;
  ref_decide(t);
  ref_compare(t);
  ref_end_cycle(t);
endtask
