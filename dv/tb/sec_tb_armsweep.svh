// Commands and writes around the armed precoder swap, included in sec_tb

// Every round trains with 300-beat phases into an EXCHANGE of 512 beats, arms
// both ends there and puts its stimulus in cycles T0(L) - 3 to T0(L) + 3.
// The armed swap then runs from T0(L) + 1 until SWAP_PENDING falls in
// T0(L + 1) + SEC_TXDAC_LAT. Each round leaves a marker in one shadow
// precoder word, so the banks show whether the swap ran.
localparam int SWEEP_EXCHANGE_BEATS = 512;
localparam int SWEEP_FIRST = -3;
localparam int SWEEP_SLOTS = 7;
localparam logic [`SEC_MM_ADDR_W-1:0] SWEEP_MARK_OFFSET = `SEC_OFS_THP + 3 * `SEC_THP_TAPS + 2;
localparam logic [`SEC_MM_ADDR_W-1:0] SWEEP_RX_WORD = `SEC_SHADOW_BASE + `SEC_OFS_FFE + 3;
// Beats after the round in which a receive swap taken by mistake would have ended
localparam int SWEEP_TAIL_BEATS = 300;

int sweep_round = 0;

function automatic longint unsigned sweep_swap_end(longint unsigned last);
  return last + (half_rate ? 2 : 1) + `SEC_TXDAC_LAT;
endfunction

// State shown in a cycle, from the recorded visits
function automatic logic [`SEC_STATE_W-1:0] state_in(longint unsigned at);
  logic [`SEC_STATE_W-1:0] state = 'x;
  foreach (state_visits[i]) if (state_visits[i].cycle <= at) state = state_visits[i].state;
  return state;
endfunction

// First cycle after the given one that shows the state, 0 if none
function automatic longint unsigned state_from(logic [`SEC_STATE_W-1:0] state, longint unsigned after);
  foreach (state_visits[i])
    if (state_visits[i].cycle > after && state_visits[i].state === state) return state_visits[i].cycle;
  return 0;
endfunction

function automatic int irq_rises_after(longint unsigned after, output longint unsigned first);
  int count = 0;
  first = 0;
  foreach (irq_rises[i])
    if (irq_rises[i] > after) begin
      if (count == 0) first = irq_rises[i];
      count++;
    end
  return count;
endfunction

task automatic sweep_begin(string name, int rate, bit auto_retrain, int rounds);
  logic [31:0] ctrl;
  test_begin({name, ".trace"});
  max_cycles = 40000 + rounds * 6000;
  thp_line_setup("mid", rate);
  line_cable = "mid";
  line_rate = rate;
  u_far.follow_state = 1'b1;
  u_pcs.follow_state = 1'b1;
  training_short(RESTART_PHASE_BEATS);
  mm_write(`SEC_REG_EXCHANGE_LEN, SWEEP_EXCHANGE_BEATS);
  ctrl = ctrl_training(rate, 1'b1, 1'b1);
  ctrl[`SEC_CTRL_AUTO_RETRAIN] = auto_retrain;
  ctrl_write(ctrl);
  mm_write(`SEC_REG_IRQ_ENABLE, 32'd1 << `SEC_IRQ_SWAP_DONE);
  stream_start();
endtask

// Training from INIT to EXCHANGE, then software arms both ends with the
// round's marker in the shadow precoder bank
task automatic sweep_arm(output longint unsigned last, output logic [31:0] marker);
  logic [31:0] status;
  sweep_round++;
  marker = coef_extend(32'h0_00a5 + 32'h0_1357 * sweep_round);
  training_start();
  phase_last_beat(`SEC_ST_EXCHANGE, SWEEP_EXCHANGE_BEATS, last);
  mm_write(`SEC_SHADOW_BASE | SWEEP_MARK_OFFSET, marker);
  irq_clear_all();
  command_write(`SEC_CMD_ARM);
  mm_write(`SEC_REG_LINK, 32'h1);
  mm_read(`SEC_REG_STATUS, status);
  if (!status[`SEC_STAT_PRECODER_ARMED]) fail("PRECODER_ARMED low after the ARM");
endtask

// Single writes taken in consecutive cycles from T0(L) - 3, nothing ahead
task automatic sweep_issue(longint unsigned last, logic [`SEC_MM_ADDR_W-1:0] address[SWEEP_SLOTS],
                           logic [31:0] data[SWEEP_SLOTS], output logic [1:0] response[SWEEP_SLOTS]);
  int id[SWEEP_SLOTS];
  longint unsigned first = last + longint'(SWEEP_FIRST);
  foreach (response[slot]) response[slot] = 2'bxx;
  wait (mm_jobs.size() == 0 && mm_jobs_done == mm_jobs_issued);
  u_mm.wait_idle();
  #0.1;
  if (cycle >= first) begin
    fail($sformatf("software still busy in cycle %0d, writes planned from %0d", cycle, first));
    return;
  end
  while (cycle < first) begin
    @(posedge clk);
    #0.1;
  end
  for (int slot = 0; slot < SWEEP_SLOTS; slot++) u_mm.issue_write(address[slot], data[slot], 4'hf, id[slot]);
  u_mm.wait_done(id[SWEEP_SLOTS-1]);
  for (int slot = 0; slot < SWEEP_SLOTS; slot++) begin
    if (u_mm.taken_cycle[id[slot]] != first + slot)
      fail($sformatf("write %0d taken in cycle %0d, planned for %0d", slot, u_mm.taken_cycle[id[slot]],
                     first + slot));
    response[slot] = u_mm.result_resp[id[slot]][0];
  end
endtask

// The round's outcome. With the swap run, TRACK shows from T0(L) + 1, irq
// rises once, in the cycle after SWAP_PENDING falls, and the marker has
// gone live (cleared again by a later INIT). Without it, the state left
// EXCHANGE for INIT or IDLE, nothing rose and the marker is still shadow.
task automatic sweep_outcome(longint unsigned last, longint unsigned swap_end, logic [31:0] marker, bit swap_ran,
                             bit live_kept, string what);
  longint unsigned rise;
  logic [31:0] status;
  int rises;
  while (cycle < swap_end + 24) @(posedge clk);
  rises = irq_rises_after(last, rise);
  if (swap_ran) begin
    if (state_in(last) !== `SEC_ST_EXCHANGE)
      fail($sformatf("%s: %s in T0(L), expected EXCHANGE", what, state_name(state_in(last))));
    if (state_in(last + 1) !== `SEC_ST_TRACK)
      fail($sformatf("%s: %s in T0(L) + 1, expected TRACK", what, state_name(state_in(last + 1))));
    if (rises != 1 || rise != swap_end + 1)
      fail($sformatf("%s: irq rose %0d times, first in T0(L) + %0d, expected once in T0(L) + %0d", what, rises,
                     longint'(rise) - longint'(last), swap_end + 1 - last));
    mm_check(`SEC_SHADOW_BASE | SWEEP_MARK_OFFSET, 32'h0);
    mm_check(`SEC_LIVE_BASE | SWEEP_MARK_OFFSET, live_kept ? marker : 32'h0);
  end else begin
    if (state_in(last + 1) === `SEC_ST_TRACK || state_in(last + 1) === `SEC_ST_EXCHANGE)
      fail($sformatf("%s: %s in T0(L) + 1, expected INIT or IDLE", what, state_name(state_in(last + 1))));
    if (rises != 0)
      fail($sformatf("%s: irq rose in T0(L) + %0d without a swap", what, longint'(rise) - longint'(last)));
    mm_check(`SEC_SHADOW_BASE | SWEEP_MARK_OFFSET, marker);
    mm_check(`SEC_LIVE_BASE | SWEEP_MARK_OFFSET, 32'h0);
  end
  mm_read(`SEC_REG_STATUS, status);
  if (status[`SEC_STAT_PRECODER_ARMED] || status[`SEC_STAT_SWAP_PENDING])
    fail($sformatf("%s: STATUS %h, PRECODER_ARMED or SWAP_PENDING still set", what, status));

  // SWAP_DONE cleared, so a later swap would raise irq again
  mm_read(`SEC_REG_IRQ_STATUS, status);
  if (status[`SEC_IRQ_SWAP_DONE] !== swap_ran)
    fail($sformatf("%s: SWAP_DONE reads %b", what, status[`SEC_IRQ_SWAP_DONE]));
  mm_write(`SEC_REG_IRQ_STATUS, 32'd1 << `SEC_IRQ_SWAP_DONE);
endtask

// START or HALT judged in T0(L) + slot acts three cycles later. A START
// acting after T0(L) meets the swap and acts when SWAP_PENDING falls, or
// later. One acting in T0(L) wins over TRACK entry and cancels the arm.
task automatic sweep_run_round(int field, int slot);
  longint unsigned last, swap_end, acted, shown, expected;
  logic [1:0] response;
  logic [31:0] marker;
  logic [`SEC_STATE_W-1:0] target = (field == `SEC_CMD_START) ? `SEC_ST_INIT : `SEC_ST_IDLE;
  string what = $sformatf("%s in T0(L) %0d", field == `SEC_CMD_START ? "START" : "HALT", slot);

  sweep_arm(last, marker);
  swap_end = sweep_swap_end(last);
  write_in_cycle(last + longint'(slot), `SEC_REG_CMD, 32'd1 << field, response);
  if (response !== `SEC_RESP_OKAY) fail($sformatf("%s answered %b", what, response));
  acted = last + longint'(slot) + 3;
  if (field == `SEC_CMD_START && acted > last && acted < swap_end) acted = swap_end;
  expected = acted + 1;
  while (cycle < expected + 24) @(posedge clk);
  shown = state_from(target, last + longint'(slot));
  $display("%s: T0(L) %0d, %s from T0(L) + %0d, expected T0(L) + %0d", what, last, state_name(target),
           longint'(shown) - longint'(last), expected - last);
  if (shown != expected)
    fail($sformatf("%s: %s from T0(L) + %0d, expected T0(L) + %0d", what, state_name(target),
                   longint'(shown) - longint'(last), expected - last));
  sweep_outcome(last, swap_end, marker, acted > last, field == `SEC_CMD_HALT, what);
endtask

task automatic test_sweep_run(string name, int field, int rate);
  sweep_begin(name, rate, 1'b0, SWEEP_SLOTS);
  for (int slot = SWEEP_FIRST; slot < SWEEP_FIRST + SWEEP_SLOTS; slot++) sweep_run_round(field, slot);
  wait_beats(200);
  check_counts();
  test_end(name);
endtask

// One kind of CMD in every cycle from T0(L) - 3 to T0(L) + 3. Each SWAP
// meets PRECODER_ARMED or SWAP_PENDING and is refused. An ARM in EXCHANGE
// while armed is answered OKAY and changes nothing, so the arm still
// clears at the end of T0(L), and from T0(L) + 1 it meets the swap.
task automatic sweep_command_round(logic [31:0] command, string what);
  longint unsigned last;
  logic [`SEC_MM_ADDR_W-1:0] address[SWEEP_SLOTS];
  logic [31:0] data[SWEEP_SLOTS];
  logic [1:0] response[SWEEP_SLOTS], expected;
  logic [31:0] marker, receive_word;
  int rises;
  longint unsigned rise;

  sweep_arm(last, marker);
  mm_read(SWEEP_RX_WORD, receive_word);
  foreach (address[slot]) begin
    address[slot] = `SEC_REG_CMD;
    data[slot] = command;
  end
  sweep_issue(last, address, data, response);
  foreach (response[slot]) begin
    int offset = SWEEP_FIRST + slot;
    expected = (command[`SEC_CMD_ARM] && offset <= 0) ? `SEC_RESP_OKAY : `SEC_RESP_SLVERR;
    if (response[slot] !== expected)
      fail($sformatf("%s in T0(L) %0d answered %b, expected %b", what, offset, response[slot], expected));
  end
  $display("%s: T0(L) %0d, answers %b %b %b %b %b %b %b", what, last, response[0], response[1], response[2],
           response[3], response[4], response[5], response[6]);
  sweep_outcome(last, sweep_swap_end(last), marker, 1'b1, 1'b1, what);

  // Nothing else ran: no second swap, the receive shadow bank as it was
  wait_beats(SWEEP_TAIL_BEATS);
  rises = irq_rises_after(last, rise);
  if (rises != 1) fail($sformatf("%s: irq rose %0d times after T0(L)", what, rises));
  mm_check(SWEEP_RX_WORD, receive_word);
endtask

// Window writes of every kind in the cycles around T0(L), with CAPTURE in
// one slot (or three refused ones from T0(L) + 1). Receive shadow words are
// written when judged up to T0(L) and refused while SWAP_PENDING is high.
// The shadow precoder window is refused throughout, by the arm and then by
// the swap, and so is the live window. A CTRL write that keeps RATE is OKAY.
localparam int WINDOW_KINDS = 7;
string window_kind_name[WINDOW_KINDS] = '{
    "echo shadow", "NEXT shadow", "FEXT shadow", "FFE shadow", "precoder shadow", "precoder live", "CTRL"
};

function automatic logic [`SEC_MM_ADDR_W-1:0] window_word(int kind, int pair, int index);
  int offset;
  case (kind)
    0: offset = `SEC_OFS_ECHO + `SEC_ECHO_TAPS * pair + index;
    1: offset = `SEC_OFS_NEXT + `SEC_NEXT_TAPS * (3 * pair + index % 3) + index;
    2: offset = `SEC_OFS_FEXT + `SEC_FEXT_TAPS * (3 * pair + index % 3) + index;
    3: offset = `SEC_OFS_FFE + `SEC_FFE_TAPS * pair + index;
    default: offset = `SEC_OFS_THP + `SEC_THP_TAPS * pair + index;
  endcase
  return ((kind == 5) ? `SEC_LIVE_BASE : `SEC_SHADOW_BASE) | offset[`SEC_MM_ADDR_W-1:0];
endfunction

task automatic sweep_window_round(int round, int capture_first, int capture_count);
  longint unsigned last;
  logic [`SEC_MM_ADDR_W-1:0] address[SWEEP_SLOTS];
  logic [31:0] data[SWEEP_SLOTS], kept[SWEEP_SLOTS], other[SWEEP_SLOTS];
  logic [1:0] response[SWEEP_SLOTS], expected[SWEEP_SLOTS];
  int kind[SWEEP_SLOTS];
  logic [31:0] marker, status;
  int unsigned packets_before;
  int pair = round % PAIRS;
  bit captured = 1'b0;
  string what = $sformatf("window round %0d, CAPTURE from T0(L) %0d", round, capture_first);

  sweep_arm(last, marker);
  mm_write(`SEC_REG_CAPTURE_CFG, diag_capture_cfg(pair, 2 + round, 9 + round));
  for (int slot = 0; slot < SWEEP_SLOTS; slot++) begin
    int offset = SWEEP_FIRST + slot;
    kind[slot] = -1;
    if (offset >= capture_first && offset < capture_first + capture_count) begin
      address[slot] = `SEC_REG_CMD;
      data[slot] = 32'd1 << `SEC_CMD_CAPTURE;
      expected[slot] = (offset <= 0) ? `SEC_RESP_OKAY : `SEC_RESP_SLVERR;
      captured |= (offset <= 0);
      continue;
    end
    kind[slot] = (slot + 2 * round) % WINDOW_KINDS;
    if (kind[slot] == 6) begin
      address[slot] = `SEC_REG_CTRL;
      data[slot] = ctrl_written;
      expected[slot] = `SEC_RESP_OKAY;
      continue;
    end
    address[slot] = window_word(kind[slot], (pair + slot) % 3, 1 + (slot + round) % 4);
    if (!window_mapped(int'(address[slot][`SEC_WIN_OFS_W-1:0])))
      fail($sformatf("%s: word %h is not mapped in this build", what, address[slot]));
    mm_read(address[slot], kept[slot]);
    mm_read(address[slot] ^ (`SEC_LIVE_BASE ^ `SEC_SHADOW_BASE), other[slot]);
    data[slot] = coef_extend(kept[slot] + 32'h0_1111 * (slot + 1));
    expected[slot] = (kind[slot] >= 4 || offset > 0) ? `SEC_RESP_SLVERR : `SEC_RESP_OKAY;
  end

  packets_before = u_diag_sink.packets;
  if (captured) begin
    u_diag_sink.expected_headers.push_back(diag_header(pair, 2 + round, 9 + round));
    u_diag_sink.packets_expected++;
  end
  sweep_issue(last, address, data, response);
  for (int slot = 0; slot < SWEEP_SLOTS; slot++) begin
    string target = kind[slot] < 0 ? "CAPTURE" : window_kind_name[kind[slot]];
    if (response[slot] !== expected[slot])
      fail($sformatf("%s: %s write in T0(L) %0d answered %b, expected %b", what, target, SWEEP_FIRST + slot,
                     response[slot], expected[slot]));
  end
  $display("%s: T0(L) %0d, answers %b %b %b %b %b %b %b", what, last, response[0], response[1], response[2],
           response[3], response[4], response[5], response[6]);
  sweep_outcome(last, sweep_swap_end(last), marker, 1'b1, 1'b1, what);

  // Packet for an accepted capture, none for refused ones
  if (captured) begin
    diag_capture_finish(packets_before, what);
  end else begin
    wait_beats(SWEEP_TAIL_BEATS);
    if (u_diag_sink.packets != packets_before) fail($sformatf("%s: a refused CAPTURE sent a packet", what));
    mm_read(`SEC_REG_IRQ_STATUS, status);
    if (status[`SEC_IRQ_CAPTURE_DONE]) fail($sformatf("%s: CAPTURE_DONE set", what));
  end

  // Storage: the precoder banks exchanged, receive shadow words as answered
  for (int slot = 0; slot < SWEEP_SLOTS; slot++) begin
    if (kind[slot] < 0) continue;
    if (kind[slot] == 6) begin
      mm_check(`SEC_REG_CTRL, ctrl_written);
    end else if (kind[slot] >= 4) begin
      mm_check(address[slot], other[slot]);
      mm_check(address[slot] ^ (`SEC_LIVE_BASE ^ `SEC_SHADOW_BASE), kept[slot]);
    end else begin
      mm_check(address[slot], response[slot] === `SEC_RESP_OKAY ? data[slot] : kept[slot]);
    end
  end
endtask

task automatic test_sweep_commands(string name, int rate);
  sweep_begin(name, rate, 1'b0, 9);
  for (int swap_class = 1; swap_class < 4; swap_class++)
    sweep_command_round(swap_command(2'(swap_class)), $sformatf("SWAP class %0d", swap_class));
  sweep_command_round(32'd1 << `SEC_CMD_ARM, "ARM while armed");
  for (int round = 0; round < 4; round++) sweep_window_round(round, SWEEP_FIRST + round, 1);
  sweep_window_round(4, 1, 3);
  wait_beats(200);
  check_counts();
  test_end(name);
endtask

// A CTRL write changing RATE that takes effect in T0(L) + offset. It is
// refused if SWAP_PENDING is high in that cycle or the one before, that is
// from T0(L) + 1 to the cycle SWAP_PENDING falls. Taken earlier, the rate
// change restarts training at once and cancels the arm. Taken later, it
// restarts TRACK after the swap. The line follows every accepted change.
task automatic sweep_rate_round(int rate, int offset);
  longint unsigned last, swap_end, effect, shown;
  logic [1:0] response, expected;
  logic [31:0] marker, kept, change, ctrl;
  bit refused;
  string what = $sformatf("RATE change at %0d MBd taking effect in T0(L) %0d", rate, offset);

  // The round's rate, set while no swap runs
  if ((rate == 200) != half_rate) rate_switch(rate, 0);
  sweep_arm(last, marker);
  swap_end = sweep_swap_end(last);
  effect = last + longint'(offset);
  refused = effect > last && effect <= swap_end;
  expected = refused ? `SEC_RESP_SLVERR : `SEC_RESP_OKAY;
  kept = ctrl_written;
  change = kept;
  change[`SEC_CTRL_RATE] = !kept[`SEC_CTRL_RATE];
  write_in_cycle(effect - 3, `SEC_REG_CTRL, change, response);
  if (response === `SEC_RESP_OKAY) begin
    rate = (rate == 400) ? 200 : 400;
    ctrl_written = change;
    set_rate(rate);
    line_rate = rate;
    line_load(line_cable, rate);
    u_cable.truncate(ECHO_TAPS, NEXT_TAPS);
    for (int p = 0; p < PAIRS; p++)
      mm_write(`SEC_REG_DELAY0 + p, (echo_round_trip(rate) - `SEC_ALIGN_OFFSET) << 8);
  end
  mm_read(`SEC_REG_CTRL, ctrl);
  $display("%s: T0(L) %0d, answered %b, CTRL reads %h", what, last, response, ctrl);
  if (response !== expected) fail($sformatf("%s: answered %b, expected %b", what, response, expected));
  if (ctrl !== (refused ? kept : change))
    fail($sformatf("%s: CTRL reads %h, expected %h", what, ctrl, refused ? kept : change));

  // An accepted change restarts into INIT from the cycle after it
  while (cycle < swap_end + 40) @(posedge clk);
  shown = state_from(`SEC_ST_INIT, effect - 3);
  if (!refused && shown != effect + 1)
    fail($sformatf("%s: INIT from T0(L) + %0d, expected T0(L) + %0d", what, longint'(shown) - longint'(last),
                   offset + 1));
  if (refused && shown != 0)
    fail($sformatf("%s: INIT from T0(L) + %0d after a refused change", what, longint'(shown) - longint'(last)));
  sweep_outcome(last, swap_end, marker, effect > last, refused, what);
endtask

// From T0(L) + 1 to the fall of SWAP_PENDING at each rate, then the first
// cycle after it. The early rounds alternate between 400 and 200 MBd.
localparam int RATE_LATE_ROUNDS = 11;
localparam int RATE_EARLY_ROUNDS = 8;

task automatic test_sweep_rate(string name, bit late);
  int late_offsets[RATE_LATE_ROUNDS] = '{1, 2, 3, 4, 5, 1, 2, 3, 4, 5, 6};
  int late_rates[RATE_LATE_ROUNDS] = '{400, 400, 400, 400, 400, 200, 200, 200, 200, 200, 200};
  int early_offsets[RATE_EARLY_ROUNDS] = '{-3, -3, -2, -2, -1, -1, 0, 0};
  sweep_begin(name, 400, 1'b1, late ? RATE_LATE_ROUNDS : RATE_EARLY_ROUNDS);
  if (late) foreach (late_offsets[round]) sweep_rate_round(late_rates[round], late_offsets[round]);
  else foreach (early_offsets[round]) sweep_rate_round(round % 2 == 0 ? 400 : 200, early_offsets[round]);
  wait_beats(200);
  check_counts();
  test_end(name);
endtask

task automatic run_armsweep_test(string name, output bit found);
  found = 1'b1;
  case (1'b1)
    name == "top_thp_armed_sweep_start_400": test_sweep_run(name, `SEC_CMD_START, 400);
    name == "top_thp_armed_sweep_start_200": test_sweep_run(name, `SEC_CMD_START, 200);
    name == "top_thp_armed_sweep_halt_400": test_sweep_run(name, `SEC_CMD_HALT, 400);
    name == "top_thp_armed_sweep_halt_200": test_sweep_run(name, `SEC_CMD_HALT, 200);
    name == "top_thp_armed_sweep_commands_400": test_sweep_commands(name, 400);
    name == "top_thp_armed_sweep_commands_200": test_sweep_commands(name, 200);
    name == "top_thp_armed_sweep_rate_late": test_sweep_rate(name, 1'b1);
    name == "top_thp_armed_sweep_rate_early": test_sweep_rate(name, 1'b0);
    default: found = 1'b0;
  endcase
endtask
