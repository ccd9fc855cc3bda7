// sec_timing from an unknown power-up state, in a four-state simulator

`timescale 1ns / 1ps
`include "sec_defs.vh"

module tb_timing_x;

  parameter RATE = 0;

  localparam PAIRS = `SEC_PAIRS;
  localparam LEVEL_W = `SEC_LEVEL_W;
  localparam DEC_W = `SEC_DEC_W;

  reg clk = 1'b0;
  always #1.25 clk = ~clk;

  // Every data input is unknown until a defined decision arrives
  reg                         reset = 1'b1;
  reg                         cfg_master = 1'b0;
  reg  [           PAIRS-1:0] cfg_timing_pairs = 4'hF;
  reg  [                 4:0] cfg_kp_shift = 5'd4;
  reg  [                 4:0] cfg_ki_shift = 5'd12;
  reg  [    `SEC_PHASE_W-1:0] cfg_phase_master = 7'd77;
  reg  [                15:0] cfg_lock_window = 16'h0100;
  reg  [      `SEC_MSE_W-1:0] cfg_lock_mse = `SEC_LOCK_MSE_RESET;
  reg  [PAIRS*`SEC_MSE_W-1:0] mse = '0;
  reg                         cfg_hold_live = 1'b1;
  reg  [    `SEC_STATE_W-1:0] train_state = `SEC_ST_IDLE;
  reg  [   PAIRS*LEVEL_W-1:0] dec_level;
  reg                         slc_valid = 1'b0;
  reg  [     PAIRS*DEC_W-1:0] slc_decision;

  wire [    `SEC_PHASE_W-1:0] phase_code;
  wire                        timing_lock;
  wire                        lock_lost;
  wire                        ovf_timing;
  wire                        timing_settled;
  wire                        acq_retry_want;
  wire [`SEC_ACQ_RETRIES_W-1:0] acq_retries;

  sec_timing dut (
      .clk             (clk),
      .reset           (reset),
      .cfg_master      (cfg_master),
      .cfg_timing_pairs(cfg_timing_pairs),
      .cfg_kp_shift    (cfg_kp_shift),
      .cfg_ki_shift    (cfg_ki_shift),
      .cfg_phase_master(cfg_phase_master),
      .cfg_lock_window (cfg_lock_window),
      .cfg_lock_mse    (cfg_lock_mse),
      .cfg_hold_live   (cfg_hold_live),
      .train_state     (train_state),
      .mse             (mse),
      .cfg_acq_limit   (20'd300),
      .acq_retry       (acq_retry_want),
      .lock_restart    (1'b0),
      .dec_level       (dec_level),
      .slc_valid       (slc_valid),
      .slc_decision    (slc_decision),
      .phase_code      (phase_code),
      .timing_lock     (timing_lock),
      .lock_lost       (lock_lost),
      .timing_settled  (timing_settled),
      .ovf_timing      (ovf_timing),
      .acq_retry_want  (acq_retry_want),
      .acq_retries     (acq_retries)
  );

  integer cycle;
  integer beats;
  integer unknown = 0;
  integer moves = 0;
  integer master_wrong = 0;
  reg [`SEC_PHASE_W-1:0] code_before;

  // Beats follow the rate; decisions stay unknown for the first eight beats
  // and between beats, and dec_level is known only in the cycle before a beat.
  task automatic drive(input integer t);
    integer p, index;
    reg beat_now, beat_next;
    begin
      beat_now = (RATE == 0) || (t % 2 == 0);
      beat_next = (RATE == 0) || (t % 2 == 1);
      slc_valid = beat_now;
      slc_decision = {PAIRS * DEC_W{1'bx}};
      dec_level = {PAIRS * LEVEL_W{1'bx}};
      // Soft values within a level of their decision, so the eye is open
      if (beat_now && beats >= 8)
        for (p = 0; p < PAIRS; p = p + 1) begin
          index = {$random} % 16;
          slc_decision[p*DEC_W+:DEC_W] = {
            index[3:0], 16'((2 * index - 15) * 256 + ($random % 256))
          };
        end
      if (beat_next && beats >= 7)
        for (p = 0; p < PAIRS; p = p + 1) dec_level[p*LEVEL_W+:LEVEL_W] = 2 * ({$random} % 16) - 15;
      if (beat_now) beats = beats + 1;
    end
  endtask

  initial begin
    beats = 0;
    for (cycle = 0; cycle < 4000; cycle = cycle + 1) begin
      @(negedge clk);
      reset = (cycle < 3);
      if (cycle < 3) begin
        slc_valid = 1'bx;
        slc_decision = {PAIRS * DEC_W{1'bx}};
        dec_level = {PAIRS * LEVEL_W{1'bx}};
      end else drive(cycle);

      // IDLE past the unknown beats, then the loop, master mode and the loop again
      if (cycle < 60) train_state = `SEC_ST_IDLE;
      else if (cycle < 2000) train_state = `SEC_ST_TRACK;
      else if (cycle < 2100) train_state = `SEC_ST_QUIET;
      else train_state = `SEC_ST_EQUALIZE;
      cfg_master = (cycle >= 2500 && cycle < 2600);

      #0.1;
      if (cycle >= 3) begin
        if (^{phase_code, timing_lock, lock_lost, ovf_timing, timing_settled, acq_retry_want,
              acq_retries} === 1'bx) begin
          unknown = unknown + 1;
          if (unknown <= 5) $display("unknown output in cycle %0d", cycle);
        end
        if (phase_code !== code_before) moves = moves + 1;
        if (cycle > 2501 && cycle < 2601 && phase_code !== cfg_phase_master)
          master_wrong = master_wrong + 1;
      end
      code_before = phase_code;
    end
    $display("%0d cycles, %0d with unknown outputs, %0d phase moves, %0d wrong master codes",
             cycle, unknown, moves, master_wrong);
    if (unknown == 0 && moves > 100 && master_wrong == 0) $display("PASS");
    else $display("FAIL");
    $finish;
  end

endmodule
