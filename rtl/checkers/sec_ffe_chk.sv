// Bound assertions for sec_ffe
`include "sec_defs.vh"

module sec_ffe_chk #(
    parameter TAPS = `SEC_FFE_TAPS,
    parameter PRE  = `SEC_FFE_PRE
) (
    input logic                                            clk,
    input logic                                            reset,
    input logic                                            ing_valid,
    input logic                                            echo_valid,
    input logic                                            swap_mark,
    input logic [                          `SEC_PAIRS-1:0] upd_en,
    input logic [                                     4:0] upd_shift,
    input logic                                            hold_en,
    input logic                                            hold_keep,
    input logic                                            hold_drift,
    input logic [                    `SEC_HOLD_RATIO_W-1:0] hold_ratio,
    input logic                                            upd_main,
    input logic [                         `SEC_COEF_W-1:0] hold_value,
    input logic                                            init_en,
    input logic [                         `SEC_COEF_W-1:0] init_value,
    input logic [                   `SEC_FILT_SHIFT_W-1:0] filt_shift,
    input logic                                            wr_hit,
    input logic                                            coef_rd_valid,
    input logic [                         `SEC_COEF_W-1:0] coef_rd_data,
    input logic                                            res_valid,
    input logic [               `SEC_PAIRS*`SEC_RES_W-1:0] res_data,
    input logic                                            ffe_valid,
    input logic                                            ovf_ffe,
    input logic [`SEC_PAIRS*`SEC_FFE_TAPS*`SEC_FFEQ_W-1:0] live_q,
    input logic [                         `SEC_LIVE_W+1:0] step_head_0,
    input logic [                         `SEC_LIVE_W+1:0] step_head_1,
    input logic [                         `SEC_LIVE_W+1:0] step_head_2,
    input logic [                         `SEC_LIVE_W+1:0] step_head_3,
    input logic [                                     4:0] mark_reg,
    input logic                                            count_run_reg,
    input logic [                                TAPS-1:0] token_reg,
    input logic [             `SEC_PAIRS*`SEC_LIVE_W-1:0] held_live,
    input logic [             `SEC_PAIRS*`SEC_COEF_W-1:0] main_live
);

  localparam int PAIRS = `SEC_PAIRS;
  localparam int STRIDE = `SEC_FFE_TAPS;
  localparam int Q_W = `SEC_FFEQ_W;
  localparam int RES_W = `SEC_RES_W;
  localparam int STEP_W = `SEC_LIVE_W + 2;

  // Filtered-error copy of one coefficient
  function automatic logic [Q_W-1:0] filt_copy(logic [`SEC_COEF_W-1:0] coef,
                                               logic [`SEC_FILT_SHIFT_W-1:0] shift);
    longint value;
    value = longint'($signed(coef));
    if (shift != 0) value += longint'(1) <<< (shift - 1);
    value = value >>> shift;
    if (value > 127) value = 127;
    if (value < -128) value = -128;
    return Q_W'(value);
  endfunction

  logic wave_active;
  logic [2:0] ready_count;
  logic [PAIRS*STRIDE*Q_W-1:0] init_q;
  logic [`SEC_COEF_W-1:0] init_value_reg;
  logic [`SEC_COEF_W-1:0] hold_value_reg;
  logic [`SEC_FILT_SHIFT_W-1:0] filt_shift_reg;
  logic [Q_W-1:0] hold_copy;
  logic [PAIRS*STRIDE*Q_W-1:0] pad_mask;
  logic [PAIRS*Q_W-1:0] hold_q;
  logic [PAIRS-1:0] step_zero;
  logic [PAIRS*STEP_W-1:0] step_head;
  logic [PAIRS-1:0] step_sign;
  logic [PAIRS-1:0] res_sign;

  assign wave_active = (|mark_reg) || count_run_reg || (|token_reg);

  // Drift of the held first precursor, one step per full update toward RATIO times the main
  // tap of the cycle before
  localparam longint LIVE_TOP = (longint'(1) <<< (`SEC_LIVE_W - 1)) - 1;
  logic [PAIRS*`SEC_COEF_W-1:0] main_before;
  logic [`SEC_HOLD_RATIO_W-1:0] ratio_before;
  logic [PAIRS*`SEC_LIVE_W-1:0] held_expected;

  always_ff @(posedge clk) begin
    main_before  <= main_live;
    ratio_before <= hold_ratio;
  end

  always_comb begin
    for (int p = 0; p < PAIRS; p++) begin
      longint held, target, next;
      held = longint'($signed(held_live[`SEC_LIVE_W*p+:`SEC_LIVE_W]));
      target = longint'($signed(main_before[`SEC_COEF_W*p+:`SEC_COEF_W])) * longint'($signed(ratio_before));
      next = held;
      if (hold_drift && upd_en[p] && !upd_main) begin
        if (2 * held < target) next = (held + `SEC_HOLD_DRIFT_STEP > LIVE_TOP) ? LIVE_TOP : held + `SEC_HOLD_DRIFT_STEP;
        else if (2 * held > target) next = held - `SEC_HOLD_DRIFT_STEP;
      end
      held_expected[`SEC_LIVE_W*p+:`SEC_LIVE_W] = `SEC_LIVE_W'(next);
    end
  end

  // Expected live_q after an init, and the slots past TAPS
  always_ff @(posedge clk) begin
    init_value_reg <= init_value;
    hold_value_reg <= hold_value;
    filt_shift_reg <= filt_shift;
  end

  // The taps see the shift one cycle late
  assign hold_copy = filt_copy(hold_value_reg, filt_shift_reg);

  always_comb begin
    init_q   = '0;
    pad_mask = '0;
    for (int p = 0; p < PAIRS; p++) begin
      init_q[Q_W*(STRIDE*p+PRE)+:Q_W] = filt_copy(init_value_reg, filt_shift_reg);
      for (int k = TAPS; k < STRIDE; k++) pad_mask[Q_W*(STRIDE*p+k)+:Q_W] = '1;
    end
  end

  // Per pair views of the hold tap and the newest step
  assign step_head = {step_head_3, step_head_2, step_head_1, step_head_0};

  always_comb begin
    for (int p = 0; p < PAIRS; p++) begin
      hold_q[Q_W*p+:Q_W] = live_q[Q_W*(STRIDE*p+PRE-1)+:Q_W];
      step_zero[p] = step_head[STEP_W*p+:STEP_W] == '0;
      step_sign[p] = step_head[STEP_W*(p+1)-1];
      res_sign[p] = res_data[RES_W*(p+1)-1];
    end
  end

  // Cycles since reset, saturating, so that $past never reaches into reset
  always_ff @(posedge clk) begin
    if (reset) ready_count <= '0;
    else if (ready_count != 3'd7) ready_count <= ready_count + 3'd1;
  end

  // Fixed output latency
  a_ffe_latency :
  assert property (@(posedge clk) disable iff (reset) (ready_count >= 3'd4) |-> (ffe_valid == $past(
      ing_valid, 4
  )))
  else $error("ffe_valid is not four cycles after ing_valid");

  // The wavefront owns the banks
  a_no_update_in_wave :
  assert property (@(posedge clk) disable iff (reset) wave_active |-> (upd_en == '0))
  else $error("FFE update during a swap wavefront");

  a_no_write_in_wave :
  assert property (@(posedge clk) disable iff (reset) wave_active |-> !wr_hit)
  else $error("FFE shadow write during a swap wavefront");

  a_no_mark_in_wave :
  assert property (@(posedge clk) disable iff (reset) (count_run_reg || (|token_reg)) |-> !swap_mark)
  else $error("swap mark while a wavefront runs");

  // Initialization and hold as seen on live_q, whose copy lags the live bank by a cycle
  a_init_live :
  assert property (@(posedge clk) disable iff (reset) init_en |=> ##1 (live_q == $past(init_q)))
  else $error("live FFE not at FFE_INIT after init_en");

  a_hold_live :
  assert property (@(posedge clk) disable iff (reset) (hold_en && !hold_keep && !init_en) |=> ##1 (hold_q == {PAIRS{$past(
      hold_copy
  )}}))
  else $error("first precursor not at the hold value after hold_en");

  a_hold_keep :
  assert property (@(posedge clk) disable iff (reset) ((ready_count >= 3'd2) && hold_en && hold_keep &&
      !hold_drift && !init_en && (filt_shift == $past(
      filt_shift
  ))) |=> ##1 (hold_q == $past(
      hold_q
  )))
  else $error("first precursor moved while its live value is held");

  a_hold_drift :
  assert property (@(posedge clk) disable iff (reset) ((ready_count >= 3'd2) && hold_en && hold_keep &&
      !init_en) |=> (held_live == $past(held_expected)))
  else $error("held first precursor off its drift step");

  a_live_q_pad :
  assert property (@(posedge clk) disable iff (reset) (live_q & pad_mask) == '0)
  else $error("live_q slot past the last tap is not zero");

  // Steps formed at the broadcast: zero at shift 31, otherwise the sign of the residual
  a_step_stop :
  assert property (@(posedge clk) disable iff (reset) ((ready_count >= 3'd2) && $past(
      res_valid, 2
  ) && ($past(
      upd_shift
  ) == `SEC_STEP_STOP)) |-> (&step_zero))
  else $error("FFE step not zero at shift 31");

  a_step_sign :
  assert property (@(posedge clk) disable iff (reset) ((ready_count >= 3'd2) && $past(
      res_valid, 2
  ) && ($past(
      upd_shift
  ) != `SEC_STEP_STOP)) |-> (step_sign == $past(
      res_sign, 2
  )))
  else $error("FFE step sign differs from its residual");

  // Read-back is zero unless requested three cycles before
  a_read_idle_zero :
  assert property (@(posedge clk) disable iff (reset) ((ready_count >= 3'd3) && !$past(
      coef_rd_valid, 3
  )) |-> (coef_rd_data == '0))
  else $error("coef_rd_data not zero without a read");

  // Control outputs known after reset
  a_known :
  assert property (@(posedge clk) disable iff (reset) !$isunknown({res_valid, ffe_valid, ovf_ffe}))
  else $error("unknown control output");

endmodule

bind sec_ffe sec_ffe_chk #(
    .TAPS(TAPS),
    .PRE (PRE)
) u_sec_ffe_chk (
    .clk          (clk),
    .reset        (reset),
    .ing_valid    (ing_valid),
    .echo_valid   (echo_valid),
    .swap_mark    (swap_mark),
    .upd_en       (upd_en),
    .upd_shift    (upd_shift),
    .hold_en      (hold_en),
    .hold_keep    (hold_keep),
    .hold_drift   (hold_drift),
    .hold_ratio   (hold_ratio),
    .upd_main     (upd_main),
    .hold_value   (hold_value),
    .init_en      (init_en),
    .init_value   (init_value),
    .filt_shift   (filt_shift),
    .wr_hit       (wr_hit),
    .coef_rd_valid(coef_rd_valid),
    .coef_rd_data (coef_rd_data),
    .res_valid    (res_valid),
    .res_data     (res_data),
    .ffe_valid    (ffe_valid),
    .ovf_ffe      (ovf_ffe),
    .live_q       (live_q),
    .step_head_0  (g_pair[0].u_pair.delay_reg[0]),
    .step_head_1  (g_pair[1].u_pair.delay_reg[0]),
    .step_head_2  (g_pair[2].u_pair.delay_reg[0]),
    .step_head_3  (g_pair[3].u_pair.delay_reg[0]),
    .mark_reg     (mark_reg),
    .count_run_reg(count_run_reg),
    .token_reg    (token_reg),
    .held_live    ({g_pair[3].u_pair.g_tap[PRE-1].live_reg, g_pair[2].u_pair.g_tap[PRE-1].live_reg,
                    g_pair[1].u_pair.g_tap[PRE-1].live_reg, g_pair[0].u_pair.g_tap[PRE-1].live_reg}),
    .main_live    ({g_pair[3].u_pair.main_tap, g_pair[2].u_pair.main_tap, g_pair[1].u_pair.main_tap,
                    g_pair[0].u_pair.main_tap})
);
