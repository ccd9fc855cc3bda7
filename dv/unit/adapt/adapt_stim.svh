// Stimulus for tb_adapt: a sequencer-like state walk, freeze sources, step
// table changes and random beat data, or the closed loop through a small
// echo line for the filtered-error runs.

localparam [`SEC_STEP_REGS*32-1:0] STEP_RESET = {
  `SEC_STEP_RESET_29,
  `SEC_STEP_RESET_28,
  `SEC_STEP_RESET_27,
  `SEC_STEP_RESET_26,
  `SEC_STEP_RESET_25,
  `SEC_STEP_RESET_24,
  `SEC_STEP_RESET_23,
  `SEC_STEP_RESET_22,
  `SEC_STEP_RESET_21,
  `SEC_STEP_RESET_20,
  `SEC_STEP_RESET_19,
  `SEC_STEP_RESET_18,
  `SEC_STEP_RESET_17,
  `SEC_STEP_RESET_16,
  `SEC_STEP_RESET_15,
  `SEC_STEP_RESET_14,
  `SEC_STEP_RESET_13,
  `SEC_STEP_RESET_12,
  `SEC_STEP_RESET_11,
  `SEC_STEP_RESET_10,
  `SEC_STEP_RESET_9,
  `SEC_STEP_RESET_8,
  `SEC_STEP_RESET_7,
  `SEC_STEP_RESET_6,
  `SEC_STEP_RESET_5,
  `SEC_STEP_RESET_4,
  `SEC_STEP_RESET_3,
  `SEC_STEP_RESET_2,
  `SEC_STEP_RESET_1,
  `SEC_STEP_RESET_0
};

// Closed loop: echo shift in TRACK, starting tap error
localparam LOOP_SHIFT = 13;
localparam LOOP_ERROR = 6554;  // 0.05 in live units

// Segment plan
longint reset_from;
longint reset_to;
longint planned_base;
longint segment_cut;

// Processes
int state_left;
int gear_left;
bit short_init;
int freeze_left;
int swap_left;
int drain_left;
int diag_left[PAIRS];
int clip_left;
bit [PAIRS-1:0] clip_mask;
bit adapt_to_cut;

function automatic int pick(int low, int high);
  return low + int'($urandom % (high - low + 1));
endfunction

function automatic bit chance(int per_million);
  return ($urandom % 1000000) < per_million;
endfunction

// The drift and lock toggles draw from a generator of their own, so that
// they leave every other draw of a seed where it was
int unsigned side_state;

function automatic bit side_chance(int per_million);
  side_state ^= side_state << 13;
  side_state ^= side_state >> 17;
  side_state ^= side_state << 5;
  return (side_state % 1000000) < per_million;
endfunction

function automatic int odd_level();
  return 2 * pick(0, 15) - 15;
endfunction

// Transmit symbol as the chains see it: a level, or a precoded value v
function automatic int tx_symbol();
  if (THP != 0) return pick(-512, 511);
  return (pick(0, 19) == 0) ? 0 : odd_level();
endfunction

// Decision on dec_level: a level, or an unfolded decision u = a + 32k
function automatic int decision_symbol();
  if (THP != 0) return odd_level() + 32 * pick(-2, 2);
  return odd_level();
endfunction

// Rebuilt FEXT operand of a decision (Q7.5): 32 u outside TRACK, a rebuilt
// value in -16 to 16 in TRACK, or anything the width holds
function automatic int operand_symbol(int decision);
  int choice;
  if (THP == 0) return 0;
  choice = pick(0, 3);
  if (choice == 0) return decision * 32;
  if (choice == 1) return pick(-512, 511);
  if (choice == 2) return pick(0, 1) ? -2528 : 2528;
  return pick(-2528, 2528);
endfunction

function automatic int spread(int narrow, int wide);
  int choice = pick(0, 9);
  if (choice < 5) return pick(-narrow, narrow - 1);
  if (choice < 8) return pick(-wide, wide - 1);
  return pick(-32768, 32767);
endfunction

function automatic int random_shift();
  int choice = pick(0, 19);
  if (choice < 4) return 31;
  if (choice < 7) return pick(0, 4);
  return pick(5, 30);
endfunction

// FILT_CFG.SHIFT, mostly the values the unit cases name
function automatic int random_filt_shift();
  int choice = pick(0, 5);
  if (choice == 5) return pick(0, 15);
  return (choice == 0) ? 0 : (choice == 1) ? 4 : (choice == 2) ? 7 : (choice == 3) ? 10 : 15;
endfunction

// Live coefficients, with a share close to either rail
function automatic int random_live();
  int choice = pick(0, 9);
  if (choice < 6) return pick(-200000, 200000);
  if (choice < 8) return LIVE_MAX - pick(0, 3000000);
  return LIVE_MIN + pick(0, 3000000);
endfunction

// Alternating component of the echo tap error, in coefficient units
function automatic real alternating_error();
  real total = 0.0;
  for (int p = 0; p < PAIRS; p++) begin
    longint sum = 0;
    for (int k = 0; k < ECHO_TAPS; k++)
    sum += (k % 2 == 0 ? 1 : -1) * (longint'(true_echo[p][k]) - longint'(echo_mem[p][k]));
    total += ((sum < 0) ? -sum : sum) / $sqrt(real'(ECHO_TAPS)) / 131072.0;
  end
  return total / PAIRS;
endfunction

task automatic stim_start();
  hold_value = pick(-131072, 131071);
  for (int p = 0; p < PAIRS; p++) begin
    for (int k = 0; k < ECHO_TAPS; k++) begin
      true_echo[p][k] = pick(-4000, 4000);
      echo_mem[p][k] = closed_loop ? true_echo[p][k] + ((k % 2 == 0) ? LOOP_ERROR : -LOOP_ERROR) :
          random_live();
    end
    for (int k = 0; k < FFE_TAPS; k++) ffe_mem[p][k] = closed_loop ? 0 : random_live();
    for (int k = 0; k < DFE_TAPS; k++) dfe_mem[p][k] = random_live();
    if (closed_loop) begin
      ffe_mem[p][FFE_PRE-1] = 1258291;
      ffe_mem[p][FFE_PRE]   = 1 << 21;
      ffe_mem[p][FFE_PRE+1] = 1258291;
    end
  end
  for (int path = 0; path < PATHS; path++) begin
    for (int k = 0; k < NEXT_TAPS; k++) next_mem[path][k] = random_live();
    for (int k = 0; k < FEXT_TAPS; k++) fext_mem[path][k] = random_live();
  end
  for (int p = 0; p < PAIRS; p++)
    for (int k = 0; k < FFE_TAPS; k++) nxt_ffe_q[(p*FFE_TAPS+k)*8+:8] = 8'(filt_copy(ffe_mem[p][k], filt_shift_at(0)));
  alternating_start = alternating_error();

  nxt_reset = 1;
  nxt_freeze = 0;
  nxt_filtered = closed_loop ? filtered_loop : 1;
  nxt_master = closed_loop;
  nxt_hold_en = !closed_loop;
  nxt_hold_source = 0;
  nxt_started = 0;
  nxt_hold_drift = 0;
  nxt_lock = 0;
  side_state = 32'h9E37_79B9 ^ 32'(seed);
  nxt_holdoff = 16'd24;
  nxt_swap = 0;
  nxt_drain = 0;
  nxt_diag = 0;
  nxt_state = `SEC_ST_IDLE;
  nxt_gear = 0;
  nxt_gain = 0;
  nxt_init_start = 0;
  nxt_step = STEP_RESET;
  if (closed_loop) begin
    nxt_step = {`SEC_STEP_REGS{32'h1F1F_1F1F}};
    nxt_step[32*(2*(3*CLASS_ECHO+2))+:5] = LOOP_SHIFT;
  end
  nxt_ing_valid = 0;
  nxt_ing_clip = 0;
  nxt_res_valid = 0;
  nxt_res_data = 0;
  nxt_dec_valid = 0;
  nxt_dec_level = 0;
  nxt_operand_valid = 0;
  nxt_operand = 0;
  nxt_slc_valid = 0;
  nxt_slc_error = 0;
  nxt_echo_rd = 0;
  nxt_next_rd = 0;
  nxt_fext_rd = 0;
  nxt_rgr_echo = 0;
  nxt_rgr_next = 0;
  in_segment = 0;
  reset_from = 1 << 40;
endtask

// Data of a new segment
task automatic new_segment();
  in_segment = 0;
  for (int p = 0; p < PAIRS; p++) align[p] = pick(0, 63);
  for (int m = 0; m < seg_beats + OFS; m++)
    for (int p = 0; p < PAIRS; p++) tx_level[p][m] = tx_symbol();
  clip_left = 0;
  for (int i = 0; i < seg_beats + STREAM_TAIL; i++) begin
    for (int p = 0; p < PAIRS; p++) begin
      res_value[p][i] = spread(64, 2048);
      dec_value[p][i] = decision_symbol();
      operand_value[p][i] = operand_symbol(dec_value[p][i]);
      err_value[p][i] = spread(256, 4096);
    end
    if (!closed_loop && clip_left == 0 && chance(2500)) begin
      clip_left = pick(1, 4);
      clip_mask = 4'(pick(1, 15));
    end
    clip_flags[i] = (clip_left != 0) ? clip_mask : 4'd0;
    if (clip_left != 0) clip_left--;
  end
  seg_base   = planned_base;
  in_segment = 1;
endtask

// Sequencer-like state walk
task automatic enter(logic [2:0] state, int length);
  nxt_state  = state;
  state_left = length;
  nxt_gear   = 0;
  gear_left  = pick(100, 600);
endtask

task automatic state_cycle();
  nxt_init_start = 0;
  // GAIN_GEARS changes now and then, only in the runs that ask for it
  if (gain_test && chance(2000)) nxt_gain = `SEC_GEAR_W'($urandom_range(0, `SEC_GEARS - 1));
  if (gear_left > 0) gear_left--;
  else begin
    gear_left = pick(100, 600);
    if (nxt_gear != `SEC_GEARS - 1) nxt_gear = nxt_gear + 1;
  end
  if (state_left > 0) begin
    state_left--;
    // Occasional HALT or START in the middle of a phase
    if (nxt_state != `SEC_ST_IDLE && nxt_state != `SEC_ST_INIT && chance(150))
      enter(`SEC_ST_IDLE, pick(20, 200));
    else if (nxt_state != `SEC_ST_INIT && chance(100)) begin
      enter(`SEC_ST_INIT, pick(12, 100));
      nxt_init_start = 1;
      short_init = 0;
    end
    return;
  end

  case (nxt_state)
    `SEC_ST_IDLE: begin
      short_init = chance(250000);
      enter(`SEC_ST_INIT, short_init ? pick(1, 11) : pick(12, 100));
      nxt_init_start = 1;
    end
    `SEC_ST_INIT: begin
      if (short_init && chance(500000)) begin
        short_init = chance(250000);
        enter(`SEC_ST_INIT, short_init ? pick(1, 11) : pick(12, 100));
        nxt_init_start = 1;
      end else if (short_init) enter(`SEC_ST_IDLE, pick(20, 200));
      else enter(cur_master ? `SEC_ST_CANCEL : `SEC_ST_QUIET, pick(300, 1500));
    end
    `SEC_ST_CANCEL: enter(cur_master ? `SEC_ST_QUIET : `SEC_ST_EQUALIZE, pick(300, 1500));
    `SEC_ST_QUIET: enter(cur_master ? `SEC_ST_EQUALIZE : `SEC_ST_CANCEL, pick(300, 1500));
    `SEC_ST_EQUALIZE: enter(`SEC_ST_TRACK, pick(1500, 5000));
    default: begin
      if (chance(500000)) enter(`SEC_ST_IDLE, pick(20, 200));
      else begin
        enter(`SEC_ST_INIT, pick(12, 100));
        nxt_init_start = 1;
        short_init = 0;
      end
    end
  endcase
endtask

// Windows of a freeze source
task automatic window(ref int left, ref logic value, input int per_million, input int low,
                      input int high);
  if (left > 0) begin
    left--;
    if (left == 0) value = 0;
  end else if (chance(per_million)) begin
    left  = pick(low, high);
    value = 1;
  end
endtask

task automatic controls_cycle();
  logic diag_bit;
  window(freeze_left, nxt_freeze, 500, 20, 300);
  window(swap_left, nxt_swap, 400, 30, 400);
  window(drain_left, nxt_drain, 250, 10, 100);
  for (int p = 0; p < PAIRS; p++) begin
    diag_bit = nxt_diag[p];
    window(diag_left[p], diag_bit, 300, 50, 500);
    nxt_diag[p] = diag_bit;
  end
  if (chance(700)) nxt_filtered = !nxt_filtered;
  if (chance(250)) nxt_master = !nxt_master;
  if (chance(500)) nxt_hold_en = !nxt_hold_en;
  if (chance(500)) nxt_hold_source = !nxt_hold_source;
  if (chance(300)) nxt_started = !nxt_started;
  if (side_chance(20000)) nxt_hold_drift = !nxt_hold_drift;
  if (side_chance(15000)) nxt_lock = !nxt_lock;
  if (chance(300)) nxt_holdoff = 16'(chance(100000) ? pick(49, 300) : pick(0, 48));
  // Twice the old rate of writes, as the table has twice the words
  if (chance(1400)) begin
    int word = pick(0, `SEC_STEP_REGS - 1);
    for (int gear = 0; gear < 4; gear++) nxt_step[32*word+8*gear+:5] = 5'(random_shift());
  end

  // Now and then every class of the current row gets a step large enough to
  // drive coefficients into saturation.
  if (chance(250)) begin
    int row = (nxt_state == `SEC_ST_CANCEL) ? 0 : (nxt_state == `SEC_ST_EQUALIZE) ? 1 : 2;
    for (int step_class = 0; step_class < 5; step_class++)
    for (int gear = 0; gear < `SEC_GEARS; gear++)
    nxt_step[32*(2*(3*step_class+row)+gear/4)+8*(gear%4)+:5] = 5'(pick(0, 2));
  end

  // Now and then every class of the current row gets a step past the point
  // of every class, so that each of them makes dithered updates.
  if (chance(250)) begin
    int row = (nxt_state == `SEC_ST_CANCEL) ? 0 : (nxt_state == `SEC_ST_EQUALIZE) ? 1 : 2;
    for (int step_class = 0; step_class < 5; step_class++)
    for (int gear = 0; gear < `SEC_GEARS; gear++)
    nxt_step[32*(2*(3*step_class+row)+gear/4)+8*(gear%4)+:5] = 5'(pick(21, 30));
  end
endtask

// Before a cut that a reset follows, every class adapts in TRACK, so
// that updates are still in flight when the reset comes. Open-loop runs
// also hold the first precursor there as a slave, so every seed has a hold,
// keeping the live value once the loop has settled, with the drift and the
// lock still toggling.
task automatic ending_cycle();
  nxt_init_start = 0;
  if (!closed_loop) begin
    nxt_master  = 1'b0;
    nxt_hold_en = 1'b1;
    nxt_hold_source = 1'b1;
    nxt_started = 1'b1;
    if (side_chance(20000)) nxt_hold_drift = !nxt_hold_drift;
    if (side_chance(15000)) nxt_lock = !nxt_lock;
  end
  if (nxt_state != `SEC_ST_TRACK) begin
    enter(`SEC_ST_TRACK, 1000);
    for (int step_class = 0; step_class < 5; step_class++)
    for (int gear = 0; gear < `SEC_GEARS; gear++)
    nxt_step[32*(2*(3*step_class+2)+gear/4)+8*(gear%4)+:5] = 5'(pick(5, 30));
  end
  freeze_left = 0;
  swap_left = 0;
  drain_left = 0;
  nxt_freeze = 0;
  nxt_swap = 0;
  nxt_drain = 0;
  nxt_holdoff = 0;
  for (int p = 0; p < PAIRS; p++) diag_left[p] = 0;
  nxt_diag = 0;
endtask

// Closed-loop residual and slicer error
function automatic int loop_residual(int p, int j);
  longint sum = 0;
  for (int k = 0; k < ECHO_TAPS; k++)
  sum += (longint'(true_echo[p][k]) - longint'(echo_mem[p][k])) * tx_of(p, j - 8 - align[p] - k);
  return int'(saturate(sum >>> 14, -32768, 32767));
endfunction

function automatic int loop_error(int p, int n);
  longint sum = 0;
  for (int k = 0; k < FFE_TAPS; k++)
  sum += longint'(ffe_mem[p][k] >>> 6) * residual_of(p, n + 8 - k);
  return int'(saturate(sum >>> 10, -32768, 32767));
endfunction

// Inputs of cycle c
task automatic stim_cycle(longint c);
  int beat;

  // Segment boundaries
  // The old data stays until the first reset cycle has been checked, because
  // the writes landing there were formed from it.
  if (c == reset_from + 1) begin
    seg_beats = beats_per_segment;
    new_segment();
  end
  nxt_reset = (c >= reset_from && c <= reset_to);

  // Controls
  if (nxt_reset) begin
    enter(`SEC_ST_IDLE, closed_loop ? 64 * step : pick(64 * step, 200));
    nxt_init_start = 0;
  end else if (closed_loop) begin
    if (state_left > 0) state_left--;
    else nxt_state = `SEC_ST_TRACK;
  end else if (adapt_to_cut && c >= segment_cut - 300) begin
    ending_cycle();
  end else begin
    state_cycle();
    controls_cycle();
  end

  // Beats
  beat = beat_at(c, `SEC_ING_LAT, STREAM_TAIL);
  nxt_ing_valid = beat >= 0;
  nxt_ing_clip = (beat >= 0) ? clip_flags[beat] : 4'(pick(0, 15));

  beat = beat_at(c, `SEC_ING_LAT + 1, STREAM_TAIL);
  nxt_res_valid = beat >= 0;
  for (int p = 0; p < PAIRS; p++) begin
    if (beat >= 0 && closed_loop) res_value[p][beat] = loop_residual(p, beat);
    nxt_res_data[16*p+:16] = 16'((beat >= 0) ? res_value[p][beat] : pick(-32768, 32767));
  end

  beat = beat_at(c, `SEC_DEC_LAT);
  nxt_dec_valid = beat >= 0;
  for (int p = 0; p < PAIRS; p++)
    nxt_dec_level[DEC_W*p+:DEC_W] = DEC_W'((beat >= 0) ? dec_value[p][beat] : decision_symbol());

  beat = beat_at(c, `SEC_LAT_CYCLES);
  nxt_operand_valid = beat >= 0;
  if (THP != 0) begin
    for (int p = 0; p < PAIRS; p++)
      nxt_operand[OPERAND_W*p+:OPERAND_W] = OPERAND_W'((beat >= 0) ? operand_value[p][beat] :
                                                       pick(-4096, 4095));
  end
  nxt_slc_valid = beat >= 0;
  for (int p = 0; p < PAIRS; p++) begin
    if (beat >= 0 && closed_loop) err_value[p][beat] = loop_error(p, beat - PRE_DECISIONS);
    nxt_slc_error[16*p+:16] = 16'((beat >= 0) ? err_value[p][beat] : pick(-32768, 32767));
  end
endtask

// A segment: reset, then beats until a cut that may fall mid-pipeline
task automatic run_segment(int segment);
  int reset_length = pick(1, 4);
  reset_from   = now + 2;
  reset_to     = reset_from + reset_length - 1;
  planned_base = reset_to + pick(1, 6);
  segment_cut  = planned_base + longint'(beats_per_segment - 1) * step + pick(0, 30);
  adapt_to_cut = !closed_loop && segment < segments - 1;
  if (adapt_to_cut) segment_cut = planned_base + longint'(beats_per_segment - 1) * step + pick(0, 10);
  if (segment == segments - 1)
    segment_cut = planned_base + longint'(beats_per_segment - 1) * step + 30;
  while (now < segment_cut) run_cycle();
endtask

task automatic loop_verdict();
  real   final_error = alternating_error();
  string source = filtered_loop ? "filtered" : "plain";
  $display("alternating echo tap error: %f at the start, %f at the end (%s error)",
           alternating_start, final_error, source);
  if (filtered_loop && !(final_error < 0.75 * alternating_start))
    fail("the alternating tap error did not decay with the filtered error");
  if (!filtered_loop && !(final_error > 2.0 * alternating_start))
    fail("the alternating tap error did not grow with the plain error");
endtask
