// sec_timing unit testbench: replays a case from timing_case.py, or closes the
// loop through a behavioral sampler, and traces every cycle for timing_check.py

`timescale 1ns / 1ps
`include "sec_defs.vh"

module tb_timing;

  parameter THP = 0;
  parameter MAX_CYCLES = 2000000;

  localparam PAIRS = `SEC_PAIRS;
  localparam LEVEL_W = (THP != 0) ? `SEC_UNFOLD_W : `SEC_LEVEL_W;
  localparam MSE_W = `SEC_MSE_W;
  localparam LAT = `SEC_LAT_CYCLES;
  localparam PRE = `SEC_FFE_PRE;
  localparam PHASES = 1 << `SEC_PHASE_W;

  reg clk = 1'b0;
  always #1.25 clk = ~clk;

  // Stimulus
  reg reset = 1'b1;
  reg cfg_master = 1'b0;
  reg [PAIRS-1:0] cfg_timing_pairs = '1;
  reg [4:0] cfg_kp_shift = 5'd8;
  reg [4:0] cfg_ki_shift = 5'd16;
  reg [`SEC_PHASE_W-1:0] cfg_phase_master = '0;
  reg [15:0] cfg_lock_window = 16'h0100;
  reg [MSE_W-1:0] cfg_lock_mse = (THP != 0) ? `SEC_LOCK_MSE_THP_RESET : `SEC_LOCK_MSE_RESET;
  reg [PAIRS*MSE_W-1:0] mse = '0;
  // The first precursor hold waiting for the loop, fixed for a run (+hold_live)
  reg cfg_hold_live = 1'b0;
  reg [`SEC_STATE_W-1:0] train_state = `SEC_ST_IDLE;
  reg [`SEC_GEAR_W-1:0] train_gear = '0;
  reg [`SEC_GEAR_W-1:0] cfg_gain_gears = '0;
  reg [PAIRS*LEVEL_W-1:0] dec_level = '0;
  reg slc_valid = 1'b0;
  reg [PAIRS*`SEC_DEC_W-1:0] slc_decision = '0;
  // The sequencer's share of a retry: it blocks one while the state changes or a swap runs
  reg [`SEC_ACQ_LIMIT_W-1:0] cfg_acq_limit = '0;
  reg retry_block = 1'b1;
  reg lock_restart = 1'b0;

  wire [`SEC_PHASE_W-1:0] phase_code;
  wire timing_lock;
  wire lock_lost;
  wire ovf_timing;
  wire timing_settled;
  wire acq_retry_want;
  wire [`SEC_ACQ_RETRIES_W-1:0] acq_retries;
  wire acq_retry = acq_retry_want && !retry_block;

  sec_timing #(
      .THP(THP)
  ) dut (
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
      .train_gear      (train_gear),
      .cfg_gain_gears  (cfg_gain_gears),
      .mse             (mse),
      .cfg_acq_limit   (cfg_acq_limit),
      .acq_retry       (acq_retry),
      .lock_restart    (lock_restart),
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

  integer cycle = 0;
  integer trace_fd;
  string  trace_file;
  string  truth;

  task automatic trace_cycle;
    $fdisplay(
        trace_fd,
        "T %0h %0h %0h %0h %0h %0h %0h %0h %0h %0h %0h %0h %0h %0h %0h %0h %0h %0h %0h %0h %0h %0h %0h %0h %0h %s",
        reset, slc_valid, train_state, cfg_master, cfg_timing_pairs, cfg_kp_shift, cfg_ki_shift,
        cfg_phase_master, cfg_lock_window, slc_decision, dec_level, train_gear, cfg_gain_gears,
        cfg_lock_mse, mse, cfg_acq_limit, retry_block, lock_restart, phase_code,
        timing_lock, lock_lost, ovf_timing, timing_settled, acq_retry_want, acq_retries, truth);
  endtask

  // Replay of a generated case
  task automatic replay(string case_file);
    integer fd, got;
    string tag;
    reg [31:0] f_reset, f_valid, f_state, f_master, f_pairs, f_kp, f_ki, f_code, f_window;
    reg [31:0] f_gear, f_gain, f_lock_mse, f_limit, f_block, f_lock_restart;
    reg [127:0] f_decision, f_level, f_mse;
    fd = $fopen(case_file, "r");
    if (fd == 0) $fatal(1, "cannot open %s", case_file);
    truth = "-";
    forever begin
      @(negedge clk);
      got = $fscanf(fd, "%s", tag);
      if (got != 1) $fatal(1, "case file ends without E at cycle %0d", cycle);
      if (tag == "E") break;
      if (tag != "C") $fatal(1, "unknown line '%s' at cycle %0d", tag, cycle);
      got = $fscanf(
          fd,
          "%h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h",
          f_reset,
          f_valid,
          f_state,
          f_master,
          f_pairs,
          f_kp,
          f_ki,
          f_code,
          f_window,
          f_decision,
          f_level,
          f_gear,
          f_gain,
          f_lock_mse,
          f_mse,
          f_limit,
          f_block,
          f_lock_restart
      );
      if (got != 18) $fatal(1, "bad stimulus at cycle %0d", cycle);
      reset            = f_reset[0];
      slc_valid        = f_valid[0];
      train_state      = f_state[`SEC_STATE_W-1:0];
      cfg_master       = f_master[0];
      cfg_timing_pairs = f_pairs[PAIRS-1:0];
      cfg_kp_shift     = f_kp[4:0];
      cfg_ki_shift     = f_ki[4:0];
      cfg_phase_master = f_code[`SEC_PHASE_W-1:0];
      cfg_lock_window  = f_window[15:0];
      slc_decision     = f_decision[PAIRS*`SEC_DEC_W-1:0];
      dec_level        = f_level[PAIRS*LEVEL_W-1:0];
      train_gear       = f_gear[`SEC_GEAR_W-1:0];
      cfg_gain_gears   = f_gain[`SEC_GEAR_W-1:0];
      cfg_lock_mse     = f_lock_mse[MSE_W-1:0];
      mse              = f_mse[PAIRS*MSE_W-1:0];
      cfg_acq_limit    = f_limit[`SEC_ACQ_LIMIT_W-1:0];
      retry_block      = f_block[0];
      lock_restart     = f_lock_restart[0];
      #0.1;
      trace_cycle();
      cycle = cycle + 1;
    end
    $fclose(fd);
  endtask

  // Behavioral sampler
  // Every pair sees random symbols through a raised-cosine pulse of 25 %
  // roll-off, sampled at n + (code + offset + drift) / 128 with the code
  // unwrapped, which is the interpolator turning the whole clock.
  localparam real PI = 3.14159265358979;
  localparam real ROLL_OFF = 0.25;
  localparam integer SPAN = 8;
  localparam integer BASE = 64;

  int far_level[PAIRS][];
  real skew[PAIRS] = '{-2.0, 1.0, 3.0, -1.0};

  function automatic real pulse(real t);
    real x, sinc, shaping;
    if (t > SPAN || t < -SPAN) return 0.0;
    if (t < 1e-9 && t > -1e-9) return 1.0;
    x = 2.0 * ROLL_OFF * t;
    sinc = $sin(PI * t) / (PI * t);
    if (x * x > 1.0 - 1e-9 && x * x < 1.0 + 1e-9) return sinc * PI / 4.0;
    shaping = $cos(PI * ROLL_OFF * t) / (1.0 - x * x);
    return sinc * shaping;
  endfunction

  function automatic real gauss();
    real u1, u2;
    u1 = (real'($urandom) + 1.0) / 4294967297.0;
    u2 = real'($urandom) / 4294967296.0;
    return $sqrt(-2.0 * $ln(u1)) * $cos(2.0 * PI * u2);
  endfunction

  task automatic closed_loop();
    int rate, ppm, offset, cycles, loop_start, eq_beats, step_cycle, step, noise_milli;
    int beat, code_before, unwrapped, wrapped, index, first, m, pair, symbol;
    int out_count, level_count, eq_end, start_gain_milli, isi_milli, settle_beats, cursor;
    real drift, when, y, noise, error_codes, unsettled;
    int previous_symbol[PAIRS];
    int soft_q[$], index_q[$], error_q[$];
    bit sample_valid[$];
    bit pam2;
    bit looping;
    reg [PAIRS*`SEC_DEC_W-1:0] word;
    reg [PAIRS*LEVEL_W-1:0] levels;

    rate = 0;
    ppm = 100;
    offset = 40;
    cycles = 60000;
    loop_start = 100;
    eq_beats = 6000;
    step_cycle = 0;
    step = 0;
    noise_milli = 150;
    start_gain_milli = 1000;
    isi_milli = 0;
    settle_beats = 300;
    void'($value$plusargs("rate=%d", rate));
    void'($value$plusargs("ppm=%d", ppm));
    void'($value$plusargs("offset=%d", offset));
    void'($value$plusargs("cycles=%d", cycles));
    void'($value$plusargs("loop_start=%d", loop_start));
    void'($value$plusargs("eq_beats=%d", eq_beats));
    void'($value$plusargs("step_cycle=%d", step_cycle));
    void'($value$plusargs("step=%d", step));
    void'($value$plusargs("noise_milli=%d", noise_milli));
    void'($value$plusargs("start_gain_milli=%d", start_gain_milli));
    void'($value$plusargs("isi_milli=%d", isi_milli));
    void'($value$plusargs("settle_beats=%d", settle_beats));
    $fdisplay(
        trace_fd,
        "# closed rate=%0d ppm=%0d offset=%0d loop_start=%0d eq_beats=%0d step_cycle=%0d step=%0d noise_milli=%0d start_gain_milli=%0d isi_milli=%0d settle_beats=%0d",
        rate, ppm, offset, loop_start, eq_beats, step_cycle, step, noise_milli, start_gain_milli,
        isi_milli, settle_beats);

    for (pair = 0; pair < PAIRS; pair++) begin
      far_level[pair] = new[cycles + 2 * BASE];
      for (int k = 0; k < cycles + 2 * BASE; k++)
      far_level[pair][k] = 2 * int'($urandom_range(15, 0)) - 15;
    end

    beat = 0;
    code_before = 0;
    unwrapped = 0;
    out_count = 0;
    level_count = 0;
    eq_end = 0;
    looping = 1'b0;
    foreach (previous_symbol[pair]) previous_symbol[pair] = 0;
    for (int k = 0; k < LAT; k++) sample_valid.push_back(1'b0);

    for (int t = 0; t < cycles; t++) begin
      @(negedge clk);
      reset = (t < 4);
      truth = "-";
      if (reset) begin
        train_state = `SEC_ST_IDLE;
        code_before = 0;
        unwrapped   = 0;
      end else if (t < loop_start) train_state = `SEC_ST_IDLE;
      else begin
        if (!looping) eq_end = beat + eq_beats;
        looping = 1'b1;
        train_state = (beat < eq_end) ? `SEC_ST_EQUALIZE : `SEC_ST_TRACK;
      end

      // Phase seen by this cycle's sample
      wrapped = int'(phase_code) - code_before;
      if (wrapped >= PHASES / 2) wrapped -= PHASES;
      if (wrapped < -PHASES / 2) wrapped += PHASES;
      unwrapped += wrapped;
      code_before = int'(phase_code);
      if (step_cycle != 0 && t == step_cycle) offset += step;

      // Sample beat
      sample_valid.push_back(!reset && (rate == 0 || (t % 2) == 0));
      if (sample_valid[$]) begin
        drift  = real'(ppm) * 1e-6 * PHASES * beat;
        pam2   = (train_state == `SEC_ST_EQUALIZE);
        word   = '0;
        levels = '0;
        for (pair = 0; pair < PAIRS; pair++) begin
          when = beat + (unwrapped + offset + drift + skew[pair]) / PHASES;
          first = int'($floor(when)) - SPAN;
          y = 0.0;
          // The far end sends PAM2 until EQUALIZE ends
          for (m = first; m <= first + 2 * SPAN + 1; m++) begin
            if (m + BASE >= 0 && m + BASE < far_level[pair].size()) begin
              symbol = far_level[pair][m+BASE];
              if (!looping || m < eq_end) symbol = (symbol >= 0) ? 9 : -9;
              y += symbol * pulse(when - m);
            end
          end
          noise = gauss() * noise_milli / 1000.0;
          y += noise;

          // Equalizer start: the gain begins start_gain_milli / 1000 too high
          // and an uncancelled postcursor of isi_milli / 1000 remains, both
          // fading over settle_beats from the start of the loop
          if (looping && (start_gain_milli != 1000 || isi_milli != 0)) begin
            unsettled = $exp(-real'(beat - (eq_end - eq_beats)) / real'(settle_beats));
            y = (y + isi_milli / 1000.0 * unsettled * previous_symbol[pair]) *
                (1.0 + (start_gain_milli / 1000.0 - 1.0) * unsettled);
          end
          cursor = first + SPAN;
          previous_symbol[pair] = far_level[pair][cursor+BASE];
          if (!looping || cursor < eq_end)
            previous_symbol[pair] = previous_symbol[pair] >= 0 ? 9 : -9;
          soft_q.push_back(
              (y * 256.0 >= 32767.0) ? 32767 : (y * 256.0 <= -32768.0) ? -32768 : int'($floor(
              y * 256.0 + 0.5)));
          if (pam2) index_q.push_back(y >= 0.0 ? `SEC_PAM2_HIGH_IDX : `SEC_PAM2_LOW_IDX);
          else begin
            index = int'($floor(y / 2.0)) + 8;
            index_q.push_back(index < 0 ? 0 : index > 15 ? 15 : index);
          end
        end
        // The loop balances the pairs, so its best phase sits at the mean skew
        error_codes = unwrapped + offset + drift + (skew[0] + skew[1] + skew[2] + skew[3]) / 4.0;
        error_codes = error_codes - PHASES * $floor(error_codes / PHASES + 0.5);
        error_q.push_back(int'(error_codes * 1024.0));
        beat++;
      end

      // Decisions leave LAT cycles after the sample beat eight later, and
      // dec_level one cycle ahead of them
      slc_valid = sample_valid[0];
      void'(sample_valid.pop_front());
      if (sample_valid[0] && level_count >= PRE) begin
        for (pair = 0; pair < PAIRS; pair++)
        levels[pair*LEVEL_W+:LEVEL_W] = LEVEL_W'(2 * index_q[(level_count-PRE)*PAIRS+pair] - 15);
        dec_level = levels;
      end
      if (sample_valid[0]) level_count++;
      if (slc_valid) begin
        if (out_count >= PRE) begin
          for (pair = 0; pair < PAIRS; pair++) begin
            word[pair*`SEC_DEC_W+:`SEC_DEC_W] = {
              4'(index_q[(out_count-PRE)*PAIRS+pair]), 16'(soft_q[(out_count-PRE)*PAIRS+pair])
            };
          end
          truth = $sformatf("%0d", error_q[out_count-PRE]);
        end else word = '0;
        slc_decision = word;
        out_count++;
      end
      #0.1;
      trace_cycle();
      cycle = cycle + 1;
    end
  endtask

  initial begin
    string case_file;
    if (!$value$plusargs("trace=%s", trace_file)) $fatal(1, "no +trace=<file>");
    trace_fd = $fopen(trace_file, "w");
    if (trace_fd == 0) $fatal(1, "cannot write %s", trace_file);
    cfg_hold_live = $test$plusargs("hold_live");
    $fdisplay(trace_fd, "# thp=%0d hold_live=%0d", THP, cfg_hold_live);
    if ($value$plusargs("case=%s", case_file)) replay(case_file);
    else if ($test$plusargs("closed")) begin
      if (THP != 0) $fatal(1, "the closed loop runs in the DFE build only");
      closed_loop();
    end else $fatal(1, "no +case=<file> or +closed");
    $fdisplay(trace_fd, "E");
    $fclose(trace_fd);
    $display("%0d cycles traced to %s", cycle, trace_file);
    $finish;
  end

  // Watchdog
  initial begin
    #(MAX_CYCLES * 2.5);
    $fatal(1, "FAIL: watchdog at %0d cycles", MAX_CYCLES);
  end

endmodule
