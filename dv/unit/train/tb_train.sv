// sec_train unit testbench: replays a case from train_case.py cycle by cycle

`timescale 1ns / 1ps
`include "sec_defs.vh"

module tb_train;

  parameter ECHO_TAPS = `SEC_ECHO_TAPS;
  parameter MAX_CYCLES = 1000000;

  localparam PAIRS = `SEC_PAIRS;
  localparam POWER_W = 31 + `SEC_MON_FRAC;

  reg clk = 1'b0;
  always #1.25 clk = ~clk;

  // Stimulus
  reg                          reset = 1'b1;
  reg                          s_sample_valid = 1'b0;
  reg                          cfg_rate = 1'b0;
  reg                          cfg_master = 1'b0;
  reg                          cfg_auto_start = 1'b1;
  reg                          cfg_auto_retrain = 1'b1;
  reg  [                 19:0] cfg_cancel_len = '0;
  reg  [                 19:0] cfg_equalize_len = '0;
  reg  [                 59:0] cfg_gear_len = '0;
  reg  [                  4:0] cfg_cancel_check = '0;
  reg  [                 23:0] cfg_mse_eq = '0;
  reg  [                 23:0] cfg_mse_div = '0;
  reg  [                 19:0] cfg_div_count = '0;
  reg  [                  3:0] cfg_mse_leak = '0;
  reg  [                 19:0] cfg_lock_limit = '0;
  reg                          cmd_start = 1'b0;
  reg                          cmd_halt = 1'b0;
  reg                          swap_pending = 1'b0;
  reg                          timing_lock = 1'b0;
  reg                          acq_retry_want = 1'b0;
  reg                          ing_valid = 1'b0;
  reg  [PAIRS*`SEC_TRIM_W-1:0] ing_sample = '0;
  reg                          res_valid = 1'b0;
  reg  [ PAIRS*`SEC_RES_W-1:0] res_data = '0;
  reg                          slc_valid = 1'b0;
  reg  [ PAIRS*`SEC_ERR_W-1:0] slc_error = '0;

  wire [     `SEC_STATE_W-1:0] train_state;
  wire [      `SEC_GEAR_W-1:0] train_gear;
  wire                         init_busy;
  wire                         init_due;
  wire                         init_start;
  wire                         train_fail;
  wire                         diverge;
  wire                         train_done;
  wire                         retrain_req;
  wire                         acq_retry;
  wire                         lock_restart;
  wire [ PAIRS*`SEC_SNR_W-1:0] snr;
  wire [ PAIRS*`SEC_MSE_W-1:0] mse;

  sec_train #(
      .ECHO_TAPS(ECHO_TAPS)
  ) dut (
      .clk             (clk),
      .reset           (reset),
      .s_sample_valid  (s_sample_valid),
      .cfg_rate        (cfg_rate),
      .cfg_master      (cfg_master),
      .cfg_auto_start  (cfg_auto_start),
      .cfg_auto_retrain(cfg_auto_retrain),
      .cfg_cancel_len  (cfg_cancel_len),
      .cfg_equalize_len(cfg_equalize_len),
      .cfg_gear_len    (cfg_gear_len),
      .cfg_cancel_check(cfg_cancel_check),
      .cfg_mse_eq      (cfg_mse_eq),
      .cfg_mse_div     (cfg_mse_div),
      .cfg_div_count   (cfg_div_count),
      .cfg_lock_limit  (cfg_lock_limit),
      .cfg_mse_leak    (cfg_mse_leak),
      .cmd_start       (cmd_start),
      .cmd_halt        (cmd_halt),
      .swap_pending    (swap_pending),
      .timing_lock     (timing_lock),
      .acq_retry_want  (acq_retry_want),
      .ing_valid       (ing_valid),
      .ing_sample      (ing_sample),
      .res_valid       (res_valid),
      .res_data        (res_data),
      .slc_valid       (slc_valid),
      .slc_error       (slc_error),
      .train_state     (train_state),
      .train_gear      (train_gear),
      .init_busy       (init_busy),
      .init_due        (init_due),
      .init_start      (init_start),
      .train_fail      (train_fail),
      .diverge         (diverge),
      .train_done      (train_done),
      .retrain_req     (retrain_req),
      .acq_retry       (acq_retry),
      .lock_restart    (lock_restart),
      .snr             (snr),
      .mse             (mse)
  );

  // The CANCEL averages are internal, so they are compared through the hierarchy
  wire    [   PAIRS*POWER_W-1:0] raw_power = dut.raw_power;
  wire    [   PAIRS*POWER_W-1:0] res_power = dut.res_power;

  // Expected values of the current cycle
  reg     [                16:0] expect_flags;
  reg     [PAIRS*`SEC_MSE_W-1:0] expect_mse;
  reg     [PAIRS*`SEC_SNR_W-1:0] expect_snr;
  reg     [   PAIRS*POWER_W-1:0] expect_raw;
  reg     [   PAIRS*POWER_W-1:0] expect_res;

  // Replay state
  string                         case_file;
  integer                        fd;
  integer                        got;
  string                         tag;
  reg [31:0] k_cancel, k_equalize, k_gear0, k_gear1, k_gear2, k_check, k_eq, k_div, k_count;
  reg [31:0] k_leak, k_flags, k_lock;
  reg [31:0] c_ctl;
  reg [255:0] word_mse, word_snr, word_raw, word_res;

  integer errors = 0;
  integer cycle = 0;
  integer compared = 0;
  integer events = 0;

  task automatic fail(input string what);
    errors = errors + 1;
    if (errors <= 20) $display("ERROR cycle %0d: %s", cycle, what);
  endtask

  task automatic compare;
    reg [14:0] got;
    got = {
      lock_restart,
      acq_retry,
      1'b1,
      train_done,
      diverge,
      train_fail,
      retrain_req,
      init_start,
      init_busy,
      train_gear,
      train_state
    };
    if (!expect_flags[12]) return;
    compared = compared + 1;
    events   = events + (train_done | diverge | train_fail | retrain_req | init_start);
    if (got !== expect_flags[14:0])
      fail($sformatf(
           "state %0d gear %0d busy %b start %b retrain %b fail %b diverge %b done %b retry %b lock restart %b, expected %0d %0d %b %b %b %b %b %b %b %b",
           train_state,
           train_gear,
           init_busy,
           init_start,
           retrain_req,
           train_fail,
           diverge,
           train_done,
           acq_retry,
           lock_restart,
           expect_flags[2:0],
           expect_flags[5:3],
           expect_flags[6],
           expect_flags[7],
           expect_flags[8],
           expect_flags[9],
           expect_flags[10],
           expect_flags[11],
           expect_flags[13],
           expect_flags[14]
           ));
    if (expect_flags[16] && init_due !== expect_flags[15])
      fail($sformatf("init_due %b, expected %b", init_due, expect_flags[15]));
    if (mse !== expect_mse) fail($sformatf("mse %h, expected %h", mse, expect_mse));
    if (snr !== expect_snr) fail($sformatf("snr %h, expected %h", snr, expect_snr));
    if (raw_power !== expect_raw)
      fail($sformatf("raw power %h, expected %h", raw_power, expect_raw));
    if (res_power !== expect_res)
      fail($sformatf("residual power %h, expected %h", res_power, expect_res));
  endtask

  // A field of "-" keeps the previous expectation
  task automatic read_word(inout reg [255:0] word);
    string text;
    if ($fscanf(fd, "%s", text) != 1) $fatal(1, "case file ends inside cycle %0d", cycle);
    if (text != "-") void'($sscanf(text, "%h", word));
  endtask

  initial begin
    if (!$value$plusargs("case=%s", case_file)) $fatal(1, "no +case=<file>");
    fd = $fopen(case_file, "r");
    if (fd == 0) $fatal(1, "cannot open %s", case_file);
    void'($fgets(tag, fd));
    word_mse = '0;
    word_snr = '0;
    word_raw = '0;
    word_res = '0;
    forever begin
      @(negedge clk);
      got = $fscanf(fd, "%s", tag);
      while (got == 1 && tag == "K") begin
        got = $fscanf(
            fd,
            "%h %h %h %h %h %h %h %h %h %h %h %h",
            k_cancel,
            k_equalize,
            k_gear0,
            k_gear1,
            k_gear2,
            k_check,
            k_eq,
            k_div,
            k_count,
            k_leak,
            k_flags,
            k_lock
        );
        if (got != 12) $fatal(1, "bad configuration before cycle %0d", cycle);
        cfg_cancel_len   = k_cancel[19:0];
        cfg_equalize_len = k_equalize[19:0];
        cfg_gear_len     = {k_gear2[19:0], k_gear1[19:0], k_gear0[19:0]};
        cfg_cancel_check = k_check[4:0];
        cfg_mse_eq       = k_eq[23:0];
        cfg_mse_div      = k_div[23:0];
        cfg_div_count    = k_count[19:0];
        cfg_mse_leak     = k_leak[3:0];
        cfg_lock_limit   = k_lock[19:0];
        cfg_rate         = k_flags[0];
        cfg_master       = k_flags[1];
        cfg_auto_start   = k_flags[2];
        cfg_auto_retrain = k_flags[3];
        got              = $fscanf(fd, "%s", tag);
      end
      if (got != 1) $fatal(1, "case file ends without E at cycle %0d", cycle);
      if (tag == "E") break;
      if (tag != "C") $fatal(1, "unknown line '%s' at cycle %0d", tag, cycle);
      got = $fscanf(fd, "%h %h %h %h %h", c_ctl, ing_sample, res_data, slc_error, expect_flags);
      if (got != 5) $fatal(1, "bad stimulus at cycle %0d", cycle);
      read_word(word_mse);
      read_word(word_snr);
      read_word(word_raw);
      read_word(word_res);
      expect_mse     = word_mse[PAIRS*`SEC_MSE_W-1:0];
      expect_snr     = word_snr[PAIRS*`SEC_SNR_W-1:0];
      expect_raw     = word_raw[PAIRS*POWER_W-1:0];
      expect_res     = word_res[PAIRS*POWER_W-1:0];
      reset          = c_ctl[0];
      s_sample_valid = c_ctl[1];
      cmd_start      = c_ctl[2];
      cmd_halt       = c_ctl[3];
      swap_pending   = c_ctl[4];
      ing_valid      = c_ctl[5];
      res_valid      = c_ctl[6];
      slc_valid      = c_ctl[7];
      timing_lock    = c_ctl[8];
      acq_retry_want = c_ctl[9];
      #0.1;
      compare();
      cycle = cycle + 1;
    end
    $fclose(fd);
    $display("%s: %0d cycles, %0d compared, %0d events and INIT entries", case_file, cycle,
             compared, events);
    if (compared < 1000 || events < 4) $fatal(1, "FAIL: too little was checked");
    if (errors != 0) $fatal(1, "FAIL: %0d mismatches", errors);
    $display("PASS");
    $finish;
  end

  // Watchdog
  initial begin
    #(MAX_CYCLES * 2.5);
    $fatal(1, "FAIL: watchdog at %0d cycles", MAX_CYCLES);
  end

endmodule
