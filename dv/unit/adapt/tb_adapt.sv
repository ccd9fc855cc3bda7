// Unit testbench of sec_adapt against behavioral chain, history and FFE/DFE storage
`timescale 1ns / 1ps
`include "sec_defs.vh"

module tb_adapt #(
    parameter THP       = 0,
    parameter ECHO_TAPS = 64,
    parameter NEXT_TAPS = 32,
    parameter FEXT_TAPS = `SEC_FEXT_TAPS
);

  localparam PAIRS = `SEC_PAIRS;
  localparam PATHS = `SEC_PATHS;
  localparam LIVE_W = `SEC_LIVE_W;
  // Canceller regressors are levels, or precoded values v in Q5.5 in the THP
  // build, and FEXT regressors are levels or unfolded decisions u.
  localparam SYM_W = (THP != 0) ? `SEC_THP_W : `SEC_LEVEL_W;
  localparam DEC_W = (THP != 0) ? `SEC_UNFOLD_W : `SEC_LEVEL_W;
  localparam OPERAND_W = `SEC_FEXT_OPERAND_W;
  localparam FFE_TAPS = `SEC_FFE_TAPS;
  localparam FFE_PRE = `SEC_FFE_PRE;
  localparam DFE_TAPS = `SEC_DFE_TAPS;
  localparam ECHO_G = ECHO_TAPS / 8;
  localparam NEXT_G = NEXT_TAPS / 8;
  localparam longint LIVE_MAX = (1 << 23) - 1;
  localparam longint LIVE_MIN = -(1 << 23);
  localparam int FFE_INIT_LIVE = `SEC_FFE_INIT_RESET << `SEC_GUARD_W;
  localparam int COPY_SHIFTS[5] = '{0, 4, 7, 10, 15};
  localparam CANCEL_POINT = (THP != 0) ? `SEC_STEP_P_THP : `SEC_STEP_P_CANCEL;
  localparam PRE_DECISIONS = `SEC_FFE_PRE;
  localparam EF_SPAN = `SEC_EF_TAPS - 1;
  localparam CLASS_ECHO = 0;
  localparam CLASS_NEXT = 1;
  localparam CLASS_FEXT = 2;
  localparam CLASS_FFE = 3;
  localparam CLASS_DFE = 4;

  // Beat arrays hold room for negative indices and the history past the end
  localparam MAX_BEATS = 40000;
  localparam OFS = 64;

  // Run options
  int seed;
  int rate;
  int beats_per_segment;
  int segments;
  string mode;
  bit closed_loop;
  bit filtered_loop;
  int errors;

  // Clock and cycle count
  logic clk = 0;
  always #1.25 clk = ~clk;
  longint now = -1;

  // Segment schedule: T0(i) = seg_base + i * step for 0 <= i < seg_beats
  bit in_segment;
  longint seg_base;
  int step;
  int seg_beats;
  int align[PAIRS];

  // Beat data of the segment
  int tx_level[PAIRS][MAX_BEATS+OFS];
  int res_value[PAIRS][MAX_BEATS+OFS];
  int dec_value[PAIRS][MAX_BEATS];
  int operand_value[PAIRS][MAX_BEATS];
  int err_value[PAIRS][MAX_BEATS];
  bit [PAIRS-1:0] clip_flags[MAX_BEATS+OFS];
  int hold_value;

  // Behavioral storage driven by the DUT
  int echo_mem[PAIRS][ECHO_TAPS];
  int next_mem[PATHS][NEXT_TAPS];
  int fext_mem[PATHS][FEXT_TAPS];
  int ffe_mem[PAIRS][FFE_TAPS];
  int dfe_mem[PAIRS][DFE_TAPS];
  longint ffe_step[PAIRS][MAX_BEATS+OFS];
  int unsigned ffe_rho[PAIRS];
  int unsigned dfe_rho[PAIRS];

  // Closed-loop line: the echo channel the cancellers should find
  int true_echo[PAIRS][ECHO_TAPS];
  real alternating_start;

  // Inputs in the current cycle and as computed for the next one
  logic cur_reset = 1'b1, nxt_reset;
  logic cur_freeze, nxt_freeze;
  logic cur_filtered, nxt_filtered;
  logic cur_master, nxt_master;
  logic cur_hold_en, nxt_hold_en;
  logic cur_hold_source, nxt_hold_source;
  logic cur_started, nxt_started;
  logic cur_hold_drift, nxt_hold_drift;
  logic cur_lock, nxt_lock;
  logic [15:0] cur_holdoff, nxt_holdoff;
  logic [`SEC_STEP_REGS*32-1:0] cur_step, nxt_step;
  logic cur_swap, nxt_swap;
  logic cur_drain, nxt_drain;
  logic [PAIRS-1:0] cur_diag, nxt_diag;
  logic [2:0] cur_state, nxt_state;
  logic [`SEC_GEAR_W-1:0] cur_gear, nxt_gear;
  logic [`SEC_GEAR_W-1:0] cur_gain, nxt_gain;
  logic cur_init_start, nxt_init_start;
  logic cur_ing_valid, nxt_ing_valid;
  logic [PAIRS-1:0] cur_ing_clip, nxt_ing_clip;
  logic cur_res_valid, nxt_res_valid;
  logic [PAIRS*16-1:0] cur_res_data, nxt_res_data;
  logic cur_dec_valid, nxt_dec_valid;
  logic [PAIRS*DEC_W-1:0] cur_dec_level, nxt_dec_level;
  logic cur_operand_valid, nxt_operand_valid;
  logic [PAIRS*OPERAND_W-1:0] cur_operand, nxt_operand;
  logic cur_slc_valid, nxt_slc_valid;
  logic [PAIRS*16-1:0] cur_slc_error, nxt_slc_error;
  logic [PAIRS*FFE_TAPS*8-1:0] cur_ffe_q, nxt_ffe_q;
  logic [PAIRS*ECHO_G*LIVE_W-1:0] cur_echo_rd, nxt_echo_rd;
  logic [PATHS*NEXT_G*LIVE_W-1:0] cur_next_rd, nxt_next_rd;
  logic [PATHS*2*LIVE_W-1:0] cur_fext_rd, nxt_fext_rd;
  logic [PAIRS*ECHO_G*SYM_W-1:0] cur_rgr_echo, nxt_rgr_echo;
  logic [PATHS*NEXT_G*SYM_W-1:0] cur_rgr_next, nxt_rgr_next;

  // DUT outputs
  logic [2:0] dut_echo_index, dut_next_index, dut_fext_index;
  logic [PAIRS-1:0] dut_echo_wr_en;
  logic [2:0] dut_echo_wr_index;
  logic [PAIRS*ECHO_G*LIVE_W-1:0] dut_echo_wr_data;
  logic [PATHS-1:0] dut_next_wr_en;
  logic [2:0] dut_next_wr_index;
  logic [PATHS*NEXT_G*LIVE_W-1:0] dut_next_wr_data;
  logic [PATHS-1:0] dut_fext_wr_en;
  logic [2:0] dut_fext_wr_index;
  logic [PATHS*2*LIVE_W-1:0] dut_fext_wr_data;
  logic [2:0] dut_rgr_group;
  logic [5:0] dut_rgr_lag;
  logic [PAIRS-1:0] dut_ffe_en, dut_ffe_neg, dut_dfe_en, dut_dfe_neg;
  logic dut_ffe_main;
  logic [4:0] dut_ffe_shift, dut_dfe_shift;
  logic dut_ffe_hold, dut_ffe_init, dut_dfe_init, dut_thp_init;
  logic dut_ffe_keep;
  logic dut_ffe_drift;
  logic dut_cap_ahead;
  logic dut_cap_valid;
  logic [31:0] dut_cap_index;
  logic dut_ovf_cancel, dut_ovf_fext, dut_frozen;

  sec_adapt #(
      .THP      (THP),
      .ECHO_TAPS(ECHO_TAPS),
      .NEXT_TAPS(NEXT_TAPS),
      .FEXT_TAPS(FEXT_TAPS),
      .FFE_TAPS (FFE_TAPS),
      .FFE_PRE  (FFE_PRE),
      .DFE_TAPS (DFE_TAPS)
  ) dut (
      .clk              (clk),
      .reset            (cur_reset),
      .cfg_rate         (rate[0]),
      .cfg_freeze       (cur_freeze),
      .cfg_filtered     (cur_filtered),
      .cfg_master       (cur_master),
      .cfg_ffe_hold_en  (cur_hold_en),
      .cfg_hold_source  (cur_hold_source),
      .cfg_hold_drift   (cur_hold_drift),
      .timing_settled   (cur_started),
      .timing_lock      (cur_lock),
      .cfg_clip_holdoff (cur_holdoff),
      .cfg_step         (cur_step),
      .cfg_rule_enable  (1'b0),
      .cfg_rule_echo    ('0),
      .cfg_rule_next    ('0),
      .cfg_rule_cap     ('0),
      .swap_pending     (cur_swap),
      .mm_drain         (cur_drain),
      .diag_hold        (cur_diag),
      .train_state      (cur_state),
      .train_gear       (cur_gear),
      .cfg_gain_gears   (cur_gain),
      .init_start       (cur_init_start),
      .acq_retry        (1'b0),
      .ing_valid        (cur_ing_valid),
      .ing_clip         (cur_ing_clip),
      .res_valid        (cur_res_valid),
      .res_data         (cur_res_data),
      .dec_valid        (cur_dec_valid),
      .dec_level        (cur_dec_level),
      .operand_valid    (cur_operand_valid),
      .operand          (cur_operand),
      .slc_valid        (cur_slc_valid),
      .slc_error        (cur_slc_error),
      .ffe_live_q       (cur_ffe_q),
      .res_power        ('0),
      .error_power      ('0),
      .ffe_main_tap     ('0),
      .res_armed        (1'b0),
      .error_armed      (1'b0),
      .echo_grp_index   (dut_echo_index),
      .echo_grp_rd_data (cur_echo_rd),
      .echo_grp_wr_en   (dut_echo_wr_en),
      .echo_grp_wr_index(dut_echo_wr_index),
      .echo_grp_wr_data (dut_echo_wr_data),
      .next_grp_index   (dut_next_index),
      .next_grp_rd_data (cur_next_rd),
      .next_grp_wr_en   (dut_next_wr_en),
      .next_grp_wr_index(dut_next_wr_index),
      .next_grp_wr_data (dut_next_wr_data),
      .fext_grp_index   (dut_fext_index),
      .fext_grp_rd_data (cur_fext_rd),
      .fext_grp_wr_en   (dut_fext_wr_en),
      .fext_grp_wr_index(dut_fext_wr_index),
      .fext_grp_wr_data (dut_fext_wr_data),
      .rgr_group        (dut_rgr_group),
      .rgr_lag          (dut_rgr_lag),
      .rgr_echo         (cur_rgr_echo),
      .rgr_next         (cur_rgr_next),
      .ffe_upd_en       (dut_ffe_en),
      .ffe_upd_main     (dut_ffe_main),
      .ffe_upd_negative (dut_ffe_neg),
      .ffe_shift        (dut_ffe_shift),
      .ffe_hold_en      (dut_ffe_hold),
      .ffe_hold_keep    (dut_ffe_keep),
      .ffe_hold_drift   (dut_ffe_drift),
      .ffe_init         (dut_ffe_init),
      .dfe_upd_en       (dut_dfe_en),
      .dfe_upd_negative (dut_dfe_neg),
      .dfe_upd_shift    (dut_dfe_shift),
      .dfe_init         (dut_dfe_init),
      .thp_init         (dut_thp_init),
      .cap_ahead        (dut_cap_ahead),
      .cap_valid        (dut_cap_valid),
      .cap_index        (dut_cap_index),
      .ovf_cancel       (dut_ovf_cancel),
      .ovf_fext         (dut_ovf_fext),
      .adapt_frozen     (dut_frozen)
  );

  // Failures
  function automatic void fail(string message);
    errors++;
    if (errors <= 20) $display("ERROR cycle %0d: %s", now, message);
  endfunction

  // Beat schedule
  // Returns i when cycle t is T0(i) + offset of a beat of this segment, else
  // -1. Samples and residuals run on for STREAM_TAIL beats after the last
  // decision, so that the last samples decided still see a regular cadence.
  localparam STREAM_TAIL = 48;

  function automatic int beat_at(longint t, int offset, int tail = 0);
    longint distance = t - seg_base - offset;
    if (!in_segment || distance < 0 || distance % step != 0) return -1;
    if (distance / step >= seg_beats + tail) return -1;
    return int'(distance / step);
  endfunction

  // Index of the chain input on txh in cycle c, or of the last one presented
  function automatic int chain_input_at(longint c);
    longint distance = c + `SEC_CANCEL_IN_LEAD - seg_base;
    if (distance < 0) return -1000;
    return int'(distance / step);
  endfunction

  // Beat data, zero before the first beat after reset
  function automatic int tx_of(int pair, int m);
    if (m < 0) return 0;
    return tx_level[pair][m];
  endfunction

  function automatic int residual_of(int pair, int j);
    if (j < 0) return 0;
    return res_value[pair][j];
  endfunction

  function automatic int decision_of(int pair, int n);
    if (n < -PRE_DECISIONS) return 0;
    return dec_value[pair][n+PRE_DECISIONS];
  endfunction

  // Rebuilt FEXT operand o of decision n (THP build)
  function automatic int operand_of(int pair, int n);
    if (n < -PRE_DECISIONS) return 0;
    return operand_value[pair][n+PRE_DECISIONS];
  endfunction

  function automatic int error_of(int pair, int n);
    if (n < -PRE_DECISIONS) return 0;
    return err_value[pair][n+PRE_DECISIONS];
  endfunction

  function automatic int aggressor_of(int path);
    int victim = path / 3;
    int slot = path % 3;
    return (slot < victim) ? slot : slot + 1;
  endfunction

  // DUT write words
  function automatic int dut_echo_wr_word(int chain, int entry);
    return $signed(dut_echo_wr_data[(chain*ECHO_G+entry)*LIVE_W+:LIVE_W]);
  endfunction

  function automatic int dut_next_wr_word(int path, int entry);
    return $signed(dut_next_wr_data[(path*NEXT_G+entry)*LIVE_W+:LIVE_W]);
  endfunction

  function automatic int dut_fext_wr_word(int path, int entry);
    return $signed(dut_fext_wr_data[(path*2+entry)*LIVE_W+:LIVE_W]);
  endfunction

  function automatic longint saturate(longint value, longint low, longint high);
    if (value > high) return high;
    if (value < low) return low;
    return value;
  endfunction

  `include "adapt_ref.svh"
  `include "adapt_stim.svh"

  // Stand-ins
  // Chains: a group read returns the live values one cycle after its index,
  // a group write lands at the end of its cycle.
  task automatic chains_cycle();
    for (int p = 0; p < PAIRS; p++)
      for (int i = 0; i < ECHO_G; i++)
        nxt_echo_rd[(p*ECHO_G+i)*LIVE_W+:LIVE_W] = echo_mem[p][8*i+dut_echo_index];
    for (int path = 0; path < PATHS; path++) begin
      for (int i = 0; i < NEXT_G; i++)
      nxt_next_rd[(path*NEXT_G+i)*LIVE_W+:LIVE_W] = next_mem[path][8*i+dut_next_index];
      for (int e = 0; e < 2; e++) begin
        int k = 8 * e + dut_fext_index;
        nxt_fext_rd[(path*2+e)*LIVE_W+:LIVE_W] = (k < FEXT_TAPS) ? fext_mem[path][k] : 0;
      end
    end

    for (int p = 0; p < PAIRS; p++)
      if (dut_echo_wr_en[p])
        for (int i = 0; i < ECHO_G; i++)
          echo_mem[p][8*i+dut_echo_wr_index] = dut_echo_wr_word(p, i);
    for (int path = 0; path < PATHS; path++) begin
      if (dut_next_wr_en[path])
        for (int i = 0; i < NEXT_G; i++)
        next_mem[path][8*i+dut_next_wr_index] = dut_next_wr_word(path, i);
      if (dut_fext_wr_en[path])
        for (int e = 0; e < 2; e++)
        if (8 * e + dut_fext_wr_index < FEXT_TAPS)
          fext_mem[path][8*e+dut_fext_wr_index] = dut_fext_wr_word(path, e);
    end
  endtask

  // Transmit history: entry i of chain p is a_p(J - L - 8i - g - 8 - A_p)
  task automatic regressor_cycle(longint t);
    int base = chain_input_at(t) - int'(dut_rgr_lag) - int'(dut_rgr_group) - 8;
    for (int p = 0; p < PAIRS; p++) begin
      for (int i = 0; i < ECHO_G; i++)
      nxt_rgr_echo[(p*ECHO_G+i)*SYM_W+:SYM_W] = SYM_W'(tx_of(p, base - 8 * i - align[p]));
      for (int slot = 0; slot < 3; slot++) begin
        int path = 3 * p + slot;
        for (int i = 0; i < NEXT_G; i++)
        nxt_rgr_next[(path*NEXT_G+i)*SYM_W+:SYM_W] =
            SYM_W'(tx_of(aggressor_of(path), base - 8 * i - align[p]));
      end
    end
  endtask

  // FFE and DFE update in place: init, then hold, then update
  task automatic fb_storage_cycle(longint t);
    int beat = beat_at(t, 6, STREAM_TAIL);
    int decision = beat_at(t, 13) - PRE_DECISIONS;

    if (beat >= 0)
      for (int p = 0; p < PAIRS; p++) begin
        ffe_step[p][beat] = (dut_ffe_shift == 31) ? 0 :
            step_of(residual_of(p, beat), 18, dut_ffe_shift, ffe_rho[p]);
        if (dither_used(18, dut_ffe_shift)) ffe_rho[p] = dither_next(ffe_rho[p]);
      end

    // The FFE registers its copies from the values held in this cycle
    for (int p = 0; p < PAIRS; p++)
      for (int k = 0; k < FFE_TAPS; k++)
        nxt_ffe_q[(p*FFE_TAPS+k)*8+:8] = 8'(filt_copy(ffe_mem[p][k], filt_shift_at(t)));

    if ((|dut_ffe_en || |dut_dfe_en) && decision < -PRE_DECISIONS)
      fail("FFE or DFE update enabled outside an update cycle");

    if (dut_ffe_init) begin
      for (int p = 0; p < PAIRS; p++)
      for (int k = 0; k < FFE_TAPS; k++) ffe_mem[p][k] = (k == FFE_PRE) ? FFE_INIT_LIVE : 0;
    end else begin
      for (int p = 0; p < PAIRS; p++) begin
        if (dut_ffe_en[p])
          for (int k = 0; k < FFE_TAPS; k++) begin
            longint delta = (decision + 8 - k >= 0) ? ffe_step[p][decision+8-k] : 0;
            if (dut_ffe_hold && k == FFE_PRE - 1) continue;
            if (dut_ffe_main && k != FFE_PRE) continue;
            ffe_mem[p][k] = int'(saturate(longint'(ffe_mem[p][k]) +
                                          (dut_ffe_neg[p] ? -delta : delta), LIVE_MIN, LIVE_MAX));
          end
        if (dut_ffe_hold && !dut_ffe_keep) ffe_mem[p][FFE_PRE-1] = hold_value << 6;
      end
    end

    if (dut_dfe_init) begin
      for (int p = 0; p < PAIRS; p++) for (int k = 0; k < DFE_TAPS; k++) dfe_mem[p][k] = 0;
    end else begin
      for (int p = 0; p < PAIRS; p++)
      if (dut_dfe_en[p]) begin
        for (int k = 1; k <= DFE_TAPS; k++) begin
          longint delta = step_of(decision_of(p, decision - k), 20, dut_dfe_shift, dfe_rho[p]);
          dfe_mem[p][k-1] = int'(saturate(longint'(dfe_mem[p][k-1]) +
                                          (dut_dfe_neg[p] ? -delta : delta), LIVE_MIN, LIVE_MAX));
        end
        if (dither_used(20, dut_dfe_shift)) dfe_rho[p] = dither_next(dfe_rho[p]);
      end
    end

    // The dither words of the FFE and DFE restart with reset
    if (cur_reset)
      for (int p = 0; p < PAIRS; p++) begin
        ffe_rho[p] = dither_seed(28 + p);
        dfe_rho[p] = dither_seed(32 + p);
      end
  endtask

  // Cycle loop
  // Outputs are read mid-cycle, next-cycle inputs are computed then and
  // applied at the clock edge.
  always @(posedge clk) begin
    cur_reset      <= nxt_reset;
    cur_freeze     <= nxt_freeze;
    cur_filtered   <= nxt_filtered;
    cur_master     <= nxt_master;
    cur_hold_en    <= nxt_hold_en;
    cur_hold_source <= nxt_hold_source;
    cur_started    <= nxt_started;
    cur_hold_drift <= nxt_hold_drift;
    cur_lock       <= nxt_lock;
    cur_holdoff    <= nxt_holdoff;
    cur_step       <= nxt_step;
    cur_swap       <= nxt_swap;
    cur_drain      <= nxt_drain;
    cur_diag       <= nxt_diag;
    cur_state      <= nxt_state;
    cur_gear       <= nxt_gear;
    cur_gain       <= nxt_gain;
    cur_init_start <= nxt_init_start;
    cur_ing_valid  <= nxt_ing_valid;
    cur_ing_clip   <= nxt_ing_clip;
    cur_res_valid  <= nxt_res_valid;
    cur_res_data   <= nxt_res_data;
    cur_dec_valid  <= nxt_dec_valid;
    cur_dec_level  <= nxt_dec_level;
    cur_operand_valid <= nxt_operand_valid;
    cur_operand    <= nxt_operand;
    cur_slc_valid  <= nxt_slc_valid;
    cur_slc_error  <= nxt_slc_error;
    cur_ffe_q      <= nxt_ffe_q;
    cur_echo_rd    <= nxt_echo_rd;
    cur_next_rd    <= nxt_next_rd;
    cur_fext_rd    <= nxt_fext_rd;
    cur_rgr_echo   <= nxt_rgr_echo;
    cur_rgr_next   <= nxt_rgr_next;
  end

  task automatic run_cycle();
    @(negedge clk);
    now++;
    if (now > 0) ref_cycle(now);
    chains_cycle();
    regressor_cycle(now);
    fb_storage_cycle(now);
    stim_cycle(now + 1);
  endtask

  // Storage is undefined until the first reset ends, so the reference starts from what is there
  task automatic ref_take_storage();
    for (int p = 0; p < PAIRS; p++) begin
      for (int k = 0; k < ECHO_TAPS; k++) ref_echo[p][k] = echo_mem[p][k];
      for (int k = 0; k < FFE_TAPS; k++) ref_ffe[p][k] = ffe_mem[p][k];
      for (int k = 0; k < DFE_TAPS; k++) ref_dfe[p][k] = dfe_mem[p][k];
    end
    for (int path = 0; path < PATHS; path++) begin
      for (int k = 0; k < NEXT_TAPS; k++) ref_next[path][k] = next_mem[path][k];
      for (int k = 0; k < FEXT_TAPS; k++) ref_fext[path][k] = fext_mem[path][k];
    end
  endtask

  // Coefficient compare at the end
  task automatic compare_storage();
    int mismatches = 0;
    for (int p = 0; p < PAIRS; p++) begin
      for (int k = 0; k < ECHO_TAPS; k++) if (echo_mem[p][k] != ref_echo[p][k]) mismatches++;
      for (int k = 0; k < FFE_TAPS; k++) if (ffe_mem[p][k] != ref_ffe[p][k]) mismatches++;
      for (int k = 0; k < DFE_TAPS; k++) if (dfe_mem[p][k] != ref_dfe[p][k]) mismatches++;
    end
    for (int path = 0; path < PATHS; path++) begin
      for (int k = 0; k < NEXT_TAPS; k++) if (next_mem[path][k] != ref_next[path][k]) mismatches++;
      for (int k = 0; k < FEXT_TAPS; k++) if (fext_mem[path][k] != ref_fext[path][k]) mismatches++;
    end
    if (mismatches != 0)
      fail($sformatf("%0d coefficients differ from the reference at the end", mismatches));
  endtask

  task automatic require(int count, string what);
    if (count == 0) fail($sformatf("the stimulus never produced %s", what));
  endtask

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("rate=%d", rate)) rate = 0;
    if (!$value$plusargs("beats=%d", beats_per_segment)) beats_per_segment = 8000;
    if (!$value$plusargs("segments=%d", segments)) segments = 2;
    if (!$value$plusargs("mode=%s", mode)) mode = "random";
    gain_test = $test$plusargs("gain");
    closed_loop   = (mode == "filtered" || mode == "plain");
    filtered_loop = (mode == "filtered");
    if (beats_per_segment > MAX_BEATS - OFS)
      $fatal(1, "at most %0d beats per segment", MAX_BEATS - OFS);
    void'($urandom(seed));
    step = rate ? 2 : 1;

    stim_start();
    ref_reset_state();
    ref_take_storage();

    for (int segment = 0; segment < segments; segment++) run_segment(segment);

    compare_storage();
    $display(
        "updates: echo %0d NEXT %0d FEXT %0d FFE %0d DFE %0d; sources: residual %0d filtered %0d plain %0d",
        n_echo_writes, n_next_writes, n_fext_writes, n_ffe_updates, n_dfe_updates,
        n_source_residual, n_source_filtered, n_source_plain);
    $display(
        "saturated writes: cancel %0d FEXT %0d; INIT writes %0d, pulses %0d; hold cycles %0d, of the live value %0d, drifting %0d",
        n_sat_cancel, n_sat_fext, n_init_writes, n_init_pulses, n_holds, n_keeps, n_drifts);
    $display("frozen decisions: clip %0d freeze %0d swap %0d drain %0d; diag drops %0d",
             n_frozen_clip, n_frozen_freeze, n_frozen_swap, n_frozen_drain, n_diag_dropped);
    $display("reset cycles with a landing %0d", n_reset_landings);
    $display("dithered updates: cancel %0d FEXT %0d FFE steps %0d DFE %0d", n_dithered_cancel,
             n_dithered_fext, n_dithered_ffe, n_dithered_dfe);
    $display("gain gears: FFE main tap updates %0d, DFE stopped %0d, FEXT stopped %0d", n_gain_ffe,
             n_gain_dfe, n_gain_fext);

    if (closed_loop) loop_verdict();
    else begin
      require(n_echo_writes, "an echo write");
      require(n_next_writes, "a NEXT write");
      require(n_fext_writes, "a FEXT write");
      require(n_ffe_updates, "an FFE update");
      require(n_dfe_updates, "a DFE update");
      require(n_source_residual, "a canceller update from the residual");
      require(n_source_filtered, "a canceller update from the filtered error");
      require(n_source_plain, "a canceller update from the plain error");
      require(n_sat_cancel, "a saturated canceller write");
      require(n_sat_fext, "a saturated FEXT write");
      require(n_init_writes, "an INIT write");
      require(n_holds, "an FFE hold");
      require(n_keeps, "an FFE hold of the live value");
      require(n_drifts, "an FFE hold that drifts");
      require(n_holds - n_keeps, "an FFE hold of FFE_HOLD.VALUE");
      require(n_frozen_clip, "a decision frozen by a clip");
      require(n_frozen_freeze, "a decision frozen by CTRL.FREEZE");
      require(n_frozen_swap, "a decision frozen by a swap");
      require(n_frozen_drain, "a decision frozen by the drain");
      require(n_diag_dropped, "an echo update dropped by diag_hold");
      require(n_dithered_cancel, "a dithered canceller update");
      require(n_dithered_fext, "a dithered FEXT update");
      if (gain_test) begin
        require(n_gain_ffe, "an FFE update in a gain gear");
        require(n_gain_dfe, "a DFE update stopped by a gain gear");
        require(n_gain_fext, "a FEXT update stopped by a gain gear");
      end
      if (segments > 1) require(n_reset_landings, "a landing in the first cycle of a reset");
      // A shift of 0 cannot round, and one of 15 cannot saturate an 18-bit tap
      foreach (COPY_SHIFTS[i]) begin
        automatic int shift = COPY_SHIFTS[i];
        if (shift != 0) begin
          require(n_copy_up[shift], $sformatf("an FFE copy rounded up at shift %0d", shift));
          require(n_copy_down[shift], $sformatf("an FFE copy rounded down at shift %0d", shift));
        end
        if (shift != 15)
          require(n_copy_sat[shift], $sformatf("a saturated FFE copy at shift %0d", shift));
      end
    end

    if (errors == 0) $display("PASS");
    else $display("FAIL: %0d errors", errors);
    $finish;
  end

endmodule
