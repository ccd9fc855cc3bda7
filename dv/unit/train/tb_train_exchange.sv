// sec_train in the THP build: EXCHANGE and the link-wide TRACK entry, against a
// reference of the sequencer rules written here from the specification

`timescale 1ns / 1ps
`include "sec_defs.vh"

module tb_train_exchange;

  parameter ECHO_TAPS = 64;
  parameter RATE = 0;

  localparam PAIRS = `SEC_PAIRS;
  localparam [2:0] IDLE = `SEC_ST_IDLE;
  localparam [2:0] INIT = `SEC_ST_INIT;
  localparam [2:0] CANCEL = `SEC_ST_CANCEL;
  localparam [2:0] QUIET = `SEC_ST_QUIET;
  localparam [2:0] EQUALIZE = `SEC_ST_EQUALIZE;
  localparam [2:0] TRACK = `SEC_ST_TRACK;
  localparam [2:0] EXCHANGE = `SEC_ST_EXCHANGE;
  localparam integer INIT_LEN = 8 + ECHO_TAPS + 192;
  localparam integer CANCEL_LEN = 40;
  localparam integer EQUALIZE_LEN = 50;
  localparam integer EXCHANGE_LEN = 30;

  reg clk = 1'b0;
  always #1.25 clk = ~clk;

  // Stimulus
  reg reset = 1'b1;
  reg beat = 1'b0;
  reg cfg_master = 1'b1;
  reg cmd_start = 1'b0;
  reg cmd_halt = 1'b0;
  reg swap_pending = 1'b0;
  reg precoder_armed = 1'b0;
  reg partner_armed = 1'b0;

  wire [`SEC_STATE_W-1:0] train_state;
  wire train_fail;
  wire train_done;
  wire retrain_req;
  wire exchange_pass;
  wire set_ready;
  wire set_ready_event;

  sec_train #(
      .THP      (1),
      .ECHO_TAPS(ECHO_TAPS)
  ) dut (
      .clk             (clk),
      .reset           (reset),
      .s_sample_valid  (beat),
      .cfg_rate        (RATE != 0),
      .cfg_master      (cfg_master),
      .cfg_auto_start  (1'b1),
      .cfg_auto_retrain(1'b1),
      .cfg_cancel_len  (CANCEL_LEN[19:0]),
      .cfg_equalize_len(EQUALIZE_LEN[19:0]),
      .cfg_gear_len    (20'd0),
      .cfg_cancel_check(5'd4),
      .cfg_mse_eq      (24'h005000),
      .cfg_mse_div     (24'hffffff),
      .cfg_div_count   (20'hfffff),
      .cfg_lock_limit  (20'd0),
      .cfg_mse_leak    (4'd4),
      .cfg_exchange_len(EXCHANGE_LEN[19:0]),
      .precoder_armed  (precoder_armed),
      .partner_armed   (partner_armed),
      .cmd_start       (cmd_start),
      .cmd_halt        (cmd_halt),
      .swap_pending    (swap_pending),
      .timing_lock     (1'b0),
      .acq_retry_want  (1'b0),
      .ing_valid       (beat),
      .ing_sample      ({PAIRS{14'd200}}),
      .res_valid       (beat),
      .res_data        ('0),
      .slc_valid       (beat),
      .slc_error       ('0),
      .train_state     (train_state),
      .train_gear      (),
      .init_busy       (),
      .init_due        (),
      .init_start      (),
      .train_fail      (train_fail),
      .diverge         (),
      .train_done      (train_done),
      .retrain_req     (retrain_req),
      .exchange_pass   (exchange_pass),
      .set_ready       (set_ready),
      .set_ready_event (set_ready_event),
      .acq_retry       (),
      .lock_restart    (),
      .snr             (),
      .mse             ()
  );

  // Reference sequencer
  reg [2:0] ref_state;
  reg [2:0] ref_before;
  integer ref_count;
  reg ref_first;
  reg ref_wait;
  reg ref_owe;
  reg ref_done;
  reg ref_fail;
  reg ref_retrain;
  reg ref_ready_event;

  function automatic integer length(input [2:0] state);
    case (state)
      INIT: length = INIT_LEN;
      CANCEL, QUIET: length = CANCEL_LEN;
      EQUALIZE: length = EQUALIZE_LEN;
      default: length = EXCHANGE_LEN;
    endcase
  endfunction

  function automatic [2:0] following(input [2:0] state);
    case (state)
      INIT: following = cfg_master ? CANCEL : QUIET;
      CANCEL: following = cfg_master ? QUIET : EQUALIZE;
      QUIET: following = cfg_master ? EQUALIZE : CANCEL;
      EQUALIZE: following = EXCHANGE;
      default: following = TRACK;
    endcase
  endfunction

  wire timed = ref_state != IDLE && ref_state != TRACK;
  wire last = beat && timed && !ref_wait && ref_count == length(ref_state) - 1;
  wire failed = last && ref_state == EXCHANGE && !(precoder_armed && partner_armed);
  wire restart = (failed || ref_wait) && !swap_pending;
  wire passing = last && ref_state == EXCHANGE && precoder_armed && partner_armed &&
      !cmd_halt && !cmd_start;

  always @(posedge clk) begin
    ref_before <= ref_state;
    if (reset) begin
      ref_state <= IDLE;
      ref_count <= 0;
      ref_first <= 1'b1;
      ref_wait <= 1'b0;
      ref_owe <= 1'b0;
      ref_done <= 1'b0;
      ref_fail <= 1'b0;
      ref_retrain <= 1'b0;
      ref_ready_event <= 1'b0;
    end else begin
      ref_first <= 1'b0;
      ref_done <= 1'b0;
      ref_fail <= 1'b0;
      ref_retrain <= 1'b0;
      ref_ready_event <= 1'b0;
      ref_count <= beat ? ref_count + 1 : ref_count;
      if (cmd_halt || cmd_start) begin
        ref_state <= cmd_halt ? IDLE : INIT;
        ref_count <= 0;
        ref_wait <= 1'b0;
        ref_owe <= 1'b0;
        ref_fail <= ref_owe || failed;
      end else if (restart) begin
        ref_state <= INIT;
        ref_count <= 0;
        ref_wait <= 1'b0;
        ref_owe <= 1'b0;
        ref_fail <= 1'b1;
        ref_retrain <= 1'b1;
      end else if (failed) begin
        ref_wait <= 1'b1;
        ref_owe <= 1'b1;
      end else if (ref_first) begin
        ref_state <= INIT;
        ref_count <= 0;
      end else if (last) begin
        ref_state <= following(ref_state);
        ref_count <= 0;
        ref_done <= following(ref_state) == TRACK;
        ref_ready_event <= following(ref_state) == EXCHANGE;
      end
    end
  end

  // Compare just before every rising edge
  integer errors = 0;
  integer cycle = 0;
  integer passes = 0;
  integer fails = 0;

  task automatic fail(input string what);
    errors = errors + 1;
    if (errors <= 20) $display("ERROR cycle %0d: %s", cycle, what);
  endtask

  always @(negedge clk) begin
    #0.5;
    cycle = cycle + 1;
    if (!reset && ref_first === 1'b0) begin
      if (train_state !== ref_state) fail($sformatf("state %0d, expected %0d", train_state, ref_state));
      if (train_done !== ref_done) fail($sformatf("train_done %b, expected %b", train_done, ref_done));
      if (train_fail !== ref_fail) fail($sformatf("train_fail %b, expected %b", train_fail, ref_fail));
      if (retrain_req !== ref_retrain)
        fail($sformatf("retrain_req %b, expected %b", retrain_req, ref_retrain));
      if (exchange_pass !== passing)
        fail($sformatf("exchange_pass %b, expected %b", exchange_pass, passing));
      if (set_ready !== (ref_before == EXCHANGE || ref_before == TRACK))
        fail($sformatf("set_ready %b after state %0d", set_ready, ref_before));
      if (set_ready_event !== ref_ready_event)
        fail($sformatf("set_ready_event %b, expected %b", set_ready_event, ref_ready_event));
      passes = passes + passing;
      fails = fails + ref_fail;
    end
  end

  // Beats, every cycle or every other cycle
  always @(negedge clk) begin
    if (reset) beat <= 1'b0;
    else beat <= (RATE == 0) ? 1'b1 : !beat;
  end

  task automatic wait_state(input [2:0] state, input integer limit);
    integer waited;
    waited = 0;
    while (ref_state !== state) begin
      @(negedge clk);
      waited = waited + 1;
      if (waited > limit) $fatal(1, "FAIL: state %0d not reached at cycle %0d", state, cycle);
    end
  endtask

  // Cycles until the last beat of the current phase is presented
  task automatic wait_last_beat;
    forever begin
      @(negedge clk);
      #0.1;
      if (beat && ref_count == length(ref_state) - 1) break;
    end
  endtask

  task automatic arm(input own, input partner);
    @(negedge clk);
    precoder_armed = own;
    partner_armed  = partner;
  endtask

  // INIT and IDLE clear both flags, as the management port does
  always @(negedge clk) begin
    if (ref_state == INIT || ref_state == IDLE) begin
      precoder_armed = 1'b0;
      partner_armed  = 1'b0;
    end
  end

  initial begin
    repeat (4) @(negedge clk);
    reset = 1'b0;

    // Both armed early: TRACK, then HALT
    wait_state(EXCHANGE, 20000);
    repeat (7) @(negedge clk);
    arm(1'b1, 1'b1);
    wait_state(TRACK, 200);
    repeat (20) @(negedge clk);
    cmd_halt = 1'b1;
    @(negedge clk);
    cmd_halt = 1'b0;
    repeat (5) @(negedge clk);
    cmd_start = 1'b1;
    @(negedge clk);
    cmd_start = 1'b0;

    // Own swap armed only, then the partner's only: both fail and restart
    wait_state(EXCHANGE, 20000);
    arm(1'b1, 1'b0);
    wait_state(INIT, 200);
    wait_state(EXCHANGE, 20000);
    arm(1'b0, 1'b1);
    wait_state(INIT, 200);

    // Armed in the cycle of the last beat counts, one cycle later does not
    wait_state(EXCHANGE, 20000);
    wait_last_beat();
    precoder_armed = 1'b1;
    partner_armed  = 1'b1;
    wait_state(TRACK, 10);
    cmd_start = 1'b1;
    @(negedge clk);
    cmd_start = 1'b0;
    wait_state(EXCHANGE, 20000);
    wait_last_beat();
    partner_armed = 1'b1;
    @(negedge clk);
    precoder_armed = 1'b1;
    wait_state(INIT, 10);

    // A failed exchange that meets a pending swap waits for its end
    wait_state(EXCHANGE, 20000);
    swap_pending = 1'b1;
    precoder_armed = 1'b1;
    wait_state(EXCHANGE, 10);
    repeat (EXCHANGE_LEN * 2 + 10) @(negedge clk);
    swap_pending = 1'b0;
    wait_state(INIT, 20);

    // HALT in EXCHANGE, with both armed in the same cycle as the last beat
    wait_state(EXCHANGE, 20000);
    arm(1'b1, 1'b1);
    wait_last_beat();
    cmd_halt = 1'b1;
    @(negedge clk);
    cmd_halt = 1'b0;
    wait_state(IDLE, 10);
    repeat (10) @(negedge clk);

    $display("%0d cycles, %0d TRACK entries, %0d failed exchanges", cycle, passes, fails);
    if (passes != 2 || fails != 4) $fatal(1, "FAIL: the scenarios did not run as planned");
    if (errors != 0) $fatal(1, "FAIL: %0d mismatches", errors);
    $display("PASS");
    $finish;
  end

endmodule
