// Sign-error LMS adaptation of every filter
//
// The canceller and FEXT chains update one group of taps per error through a
// read-modify-write on their group ports: the group and its regressors are
// read one cycle after the decision, the new values are formed the cycle
// after that and written in the next. The FFE and DFE update in place, so we
// only send them an enable and a sign. sec_adapt_ctl decides, sec_adapt_error
// forms each pair's canceller error sign and sec_adapt_group does the update.

`include "sec_defs.vh"

module sec_adapt #(
    parameter THP       = 0,
    parameter ECHO_TAPS = `SEC_ECHO_TAPS,
    parameter NEXT_TAPS = `SEC_NEXT_TAPS,
    parameter FEXT_TAPS = `SEC_FEXT_TAPS,
    parameter FFE_TAPS  = `SEC_FFE_TAPS,
    parameter FFE_PRE   = `SEC_FFE_PRE,
    /* verilator lint_off UNUSEDPARAM */
    // The DFE updates in place from its own history, so its tap count only
    // matters to the bound checker.
    parameter DFE_TAPS  = `SEC_DFE_TAPS,
    /* verilator lint_on UNUSEDPARAM */
    // Victim pairs from VICTIMS on get no canceller or FEXT update, which is
    // only meant for a layout of this unit on its own.
    parameter VICTIMS   = `SEC_PAIRS
) (
    input wire clk,
    input wire reset,

    input wire                         cfg_rate,
    input wire                         cfg_freeze,
    input wire                         cfg_filtered,
    input wire                         cfg_master,
    input wire                         cfg_ffe_hold_en,
    input wire                         cfg_hold_source,
    input wire                         cfg_hold_drift,
    input wire                         timing_settled,
    input wire                         timing_lock,
    input wire [                 15:0] cfg_clip_holdoff,
    input wire [`SEC_STEP_REGS*32-1:0] cfg_step,
    input wire                         cfg_rule_enable,
    input wire [  `SEC_RULE_OFS_W-1:0] cfg_rule_echo,
    input wire [  `SEC_RULE_OFS_W-1:0] cfg_rule_next,
    input wire [                 31:0] cfg_rule_cap,

    input wire                  swap_pending,
    input wire                  mm_drain,
    input wire [`SEC_PAIRS-1:0] diag_hold,

    input wire [`SEC_STATE_W-1:0] train_state,
    input wire [ `SEC_GEAR_W-1:0] train_gear,
    input wire [ `SEC_GEAR_W-1:0] cfg_gain_gears,
    input wire                    init_start,
    input wire                    acq_retry,

    input wire                  ing_valid,
    input wire [`SEC_PAIRS-1:0] ing_clip,

    input wire                             res_valid,
    input wire [`SEC_PAIRS*`SEC_RES_W-1:0] res_data,

    input wire                                                              dec_valid,
    input wire [`SEC_PAIRS*((THP != 0) ? `SEC_UNFOLD_W : `SEC_LEVEL_W)-1:0] dec_level,

    // The rebuilt FEXT operand, THP build only
    /* verilator lint_off UNUSEDSIGNAL */
    input wire                                      operand_valid,
    input wire [`SEC_PAIRS*`SEC_FEXT_OPERAND_W-1:0] operand,
    /* verilator lint_on UNUSEDSIGNAL */

    input wire                             slc_valid,
    input wire [`SEC_PAIRS*`SEC_ERR_W-1:0] slc_error,

    input wire [`SEC_PAIRS*`SEC_FFE_TAPS*`SEC_FFEQ_W-1:0] ffe_live_q,

    // Step rule inputs: monitor averages and the FFE main taps
    input wire [`SEC_PAIRS*`SEC_POWER_W-1:0] res_power,
    input wire [`SEC_PAIRS*`SEC_POWER_W-1:0] error_power,
    input wire [ `SEC_PAIRS*`SEC_COEF_W-1:0] ffe_main_tap,
    input wire                               res_armed,
    input wire                               error_armed,

    // Echo and NEXT group ports
    output wire [                                                    2:0] echo_grp_index,
    input  wire [`SEC_PAIRS*ECHO_TAPS/`SEC_UPDATE_GROUPS*`SEC_LIVE_W-1:0] echo_grp_rd_data,
    output wire [                                         `SEC_PAIRS-1:0] echo_grp_wr_en,
    output wire [                                                    2:0] echo_grp_wr_index,
    output wire [`SEC_PAIRS*ECHO_TAPS/`SEC_UPDATE_GROUPS*`SEC_LIVE_W-1:0] echo_grp_wr_data,

    output wire [                                                    2:0] next_grp_index,
    input  wire [`SEC_PATHS*NEXT_TAPS/`SEC_UPDATE_GROUPS*`SEC_LIVE_W-1:0] next_grp_rd_data,
    output wire [                                         `SEC_PATHS-1:0] next_grp_wr_en,
    output wire [                                                    2:0] next_grp_wr_index,
    output wire [`SEC_PATHS*NEXT_TAPS/`SEC_UPDATE_GROUPS*`SEC_LIVE_W-1:0] next_grp_wr_data,

    // FEXT group port, two entries per path
    output wire [                         2:0] fext_grp_index,
    input  wire [`SEC_PATHS*2*`SEC_LIVE_W-1:0] fext_grp_rd_data,
    output wire [              `SEC_PATHS-1:0] fext_grp_wr_en,
    output wire [                         2:0] fext_grp_wr_index,
    output wire [`SEC_PATHS*2*`SEC_LIVE_W-1:0] fext_grp_wr_data,

    // Regressors from sec_txhist
    output wire [2:0] rgr_group,
    output wire [5:0] rgr_lag,
    input wire [`SEC_PAIRS*(ECHO_TAPS/`SEC_UPDATE_GROUPS)*((THP != 0) ? `SEC_THP_W : `SEC_LEVEL_W)-1:0]
        rgr_echo,
    input wire [`SEC_PATHS*(NEXT_TAPS/`SEC_UPDATE_GROUPS)*((THP != 0) ? `SEC_THP_W : `SEC_LEVEL_W)-1:0]
        rgr_next,

    // In-place updates and initialization
    output wire [`SEC_PAIRS-1:0] ffe_upd_en,
    output wire                  ffe_upd_main,
    output wire [`SEC_PAIRS-1:0] ffe_upd_negative,
    output wire [           4:0] ffe_shift,
    output wire                  ffe_hold_en,
    output wire                  ffe_hold_keep,
    output wire                  ffe_hold_drift,
    output wire                  ffe_init,
    output wire [`SEC_PAIRS-1:0] dfe_upd_en,
    output wire [`SEC_PAIRS-1:0] dfe_upd_negative,
    output wire [           4:0] dfe_upd_shift,
    output wire                  dfe_init,
    output wire                  thp_init,

    // Capture, events and status
    output wire        cap_ahead,
    output wire        cap_valid,
    output wire [31:0] cap_index,
    output wire        ovf_cancel,
    output wire        ovf_fext,
    output wire        adapt_frozen
);

  localparam PAIRS = `SEC_PAIRS;
  localparam PATHS = `SEC_PATHS;
  localparam LIVE_W = `SEC_LIVE_W;
  localparam RES_W = `SEC_RES_W;
  localparam ERR_W = `SEC_ERR_W;
  localparam GROUPS = `SEC_UPDATE_GROUPS;
  localparam SYM_W = (THP != 0) ? `SEC_THP_W : `SEC_LEVEL_W;
  localparam DEC_W = (THP != 0) ? `SEC_UNFOLD_W : `SEC_LEVEL_W;
  localparam CANCEL_POINT = (THP != 0) ? `SEC_STEP_P_THP : `SEC_STEP_P_CANCEL;
  localparam ECHO_GROUP = ECHO_TAPS / GROUPS;
  localparam NEXT_GROUP = NEXT_TAPS / GROUPS;
  localparam FEXT_ENTRIES = 2;
  localparam FEXT_W = (THP != 0) ? `SEC_FEXT_OPERAND_W : `SEC_LEVEL_W;
  localparam FEXT_POINT = (THP != 0) ? `SEC_STEP_P_FEXT_THP : `SEC_STEP_P_FB;
  localparam FEXT_LEVEL_SHIFT = (THP != 0) ? `SEC_THP_FRAC : 0;
  localparam [2:0] LEVEL_GROUPS = `SEC_FEXT_REBUILT_LAG - `SEC_FEXT_FIRST_LAG;
  localparam PAIR_Q_W = `SEC_FFE_TAPS * `SEC_FFEQ_W;

  genvar g;

  // Control
  wire [                          2:0] cancel_index;
  wire [                          2:0] cancel_group;
  wire [                    PAIRS-1:0] echo_update;
  wire [                    PAIRS-1:0] next_update;
  wire [                          4:0] echo_shift;
  wire [                          4:0] next_shift;
  wire [                          2:0] fext_index;
  wire [                          2:0] fext_group;
  wire [                    PAIRS-1:0] fext_update;
  wire [                    PAIRS-1:0] fext_negative;
  wire [                          4:0] fext_shift;
  wire [PAIRS*FEXT_ENTRIES*FEXT_W-1:0] fext_regressor;
  wire                                 init_clear;
  wire                                 init_pulse;
  wire [                    PAIRS-1:0] slc_negative;
  wire [                    PAIRS-1:0] cancel_negative;
  wire [                    PAIRS-1:0] echo_write;
  wire [                    PATHS-1:0] next_write;
  wire [                    PATHS-1:0] fext_write;
  wire [                    PAIRS-1:0] ffe_enable;
  wire [                    PAIRS-1:0] dfe_enable;
  wire                                 capture_ahead;
  wire                                 capture;
  wire                                 cancel_adds;
  wire [                          4:0] echo_table;
  wire [                          4:0] next_table;

  generate
    for (g = 0; g < PAIRS; g = g + 1) begin : g_sign
      assign slc_negative[g] = slc_error[g*ERR_W+ERR_W-1];
    end
  endgenerate

  sec_adapt_ctl #(
      .DEC_W  (DEC_W),
      .REBUILD(THP)
  ) u_ctl (
      .clk             (clk),
      .reset           (reset),
      .cfg_rate        (cfg_rate),
      .cfg_freeze      (cfg_freeze),
      .cfg_master      (cfg_master),
      .cfg_ffe_hold_en (cfg_ffe_hold_en),
      .cfg_hold_source (cfg_hold_source),
      .cfg_hold_drift  (cfg_hold_drift),
      .timing_settled  (timing_settled),
      .timing_lock     (timing_lock),
      .cfg_clip_holdoff(cfg_clip_holdoff),
      .cfg_step        (cfg_step),
      .swap_pending    (swap_pending),
      .mm_drain        (mm_drain),
      .diag_hold       (diag_hold),
      .train_state     (train_state),
      .train_gear      (train_gear),
      .cfg_gain_gears  (cfg_gain_gears),
      .init_start      (init_start),
      .ing_valid       (ing_valid),
      .ing_clip        (ing_clip),
      .dec_valid       (dec_valid),
      .dec_level       (dec_level),
      .operand_valid   (operand_valid),
      .operand         (operand),
      .slc_valid       (slc_valid),
      .slc_negative    (slc_negative),
      .cancel_index    (cancel_index),
      .cancel_group    (cancel_group),
      .echo_update     (echo_update),
      .next_update     (next_update),
      .echo_shift      (echo_shift),
      .next_shift      (next_shift),
      .cancel_wr_index (echo_grp_wr_index),
      .rgr_lag         (rgr_lag),
      .cancel_adds     (cancel_adds),
      .echo_table      (echo_table),
      .next_table      (next_table),
      .fext_index      (fext_index),
      .fext_group      (fext_group),
      .fext_update     (fext_update),
      .fext_negative   (fext_negative),
      .fext_shift      (fext_shift),
      .fext_regressor  (fext_regressor),
      .fext_wr_index   (fext_grp_wr_index),
      .init_clear      (init_clear),
      .init_pulse      (init_pulse),
      .ffe_upd_en      (ffe_enable),
      .ffe_upd_main    (ffe_upd_main),
      .ffe_upd_negative(ffe_upd_negative),
      .ffe_shift       (ffe_shift),
      .ffe_hold_en     (ffe_hold_en),
      .ffe_hold_keep   (ffe_hold_keep),
      .ffe_hold_drift  (ffe_hold_drift),
      .dfe_upd_en      (dfe_enable),
      .dfe_upd_negative(dfe_upd_negative),
      .dfe_upd_shift   (dfe_upd_shift),
      .cap_ahead       (capture_ahead),
      .cap_valid       (capture),
      .cap_index       (cap_index),
      .frozen          (adapt_frozen)
  );

  // Canceller error signs, one per victim pair
  generate
    for (g = 0; g < VICTIMS; g = g + 1) begin : g_error
      sec_adapt_error #(
          .FFE_TAPS(FFE_TAPS),
          .FFE_PRE (FFE_PRE)
      ) u_error (
          .clk         (clk),
          .reset       (reset),
          .cfg_rate    (cfg_rate),
          .res_valid   (res_valid),
          .res_negative(res_data[g*RES_W+RES_W-1]),
          .slc_valid   (slc_valid),
          .slc_error   (slc_error[g*ERR_W+:ERR_W]),
          .ffe_q       (ffe_live_q[g*PAIR_Q_W+:PAIR_Q_W]),
          .use_residual(train_state == `SEC_ST_CANCEL),
          .use_filtered(cfg_filtered),
          .negative    (cancel_negative[g])
      );
    end

    for (g = VICTIMS; g < PAIRS; g = g + 1) begin : g_error_idle
      assign cancel_negative[g] = 1'b0;
    end
  endgenerate

  // Step rule per victim pair
  wire [  PAIRS-1:0] rule_scaled;
  wire [PAIRS*6-1:0] echo_rule_shift;
  wire [PAIRS*2-1:0] echo_mantissa;
  wire [  PAIRS-1:0] echo_stop;
  wire [PAIRS*6-1:0] next_rule_shift;
  wire [PAIRS*2-1:0] next_mantissa;
  wire [  PAIRS-1:0] next_stop;

  generate
    for (g = 0; g < VICTIMS; g = g + 1) begin : g_step
      sec_adapt_step u_step (
          .clk            (clk),
          .reset          (reset),
          .cfg_enable     (cfg_rule_enable),
          .cfg_offset_echo(cfg_rule_echo),
          .cfg_offset_next(cfg_rule_next),
          .cfg_cap        (cfg_rule_cap),
          .train_state    (train_state),
          .res_power      (res_power[g*`SEC_POWER_W+:`SEC_POWER_W]),
          .error_power    (error_power[g*`SEC_POWER_W+:`SEC_POWER_W]),
          .main_tap       (ffe_main_tap[g*`SEC_COEF_W+:`SEC_COEF_W]),
          .res_armed      (res_armed),
          .error_armed    (error_armed),
          .adds           (cancel_adds),
          .table_echo     (echo_table),
          .table_next     (next_table),
          .scaled         (rule_scaled[g]),
          .echo_shift     (echo_rule_shift[6*g+:6]),
          .echo_mantissa  (echo_mantissa[2*g+:2]),
          .echo_stop      (echo_stop[g]),
          .next_shift     (next_rule_shift[6*g+:6]),
          .next_mantissa  (next_mantissa[2*g+:2]),
          .next_stop      (next_stop[g])
      );
    end

    for (g = VICTIMS; g < PAIRS; g = g + 1) begin : g_step_idle
      assign rule_scaled[g] = 1'b0;
      assign echo_rule_shift[6*g+:6] = 6'd0;
      assign echo_mantissa[2*g+:2] = 2'd0;
      assign echo_stop[g] = 1'b0;
      assign next_rule_shift[6*g+:6] = 6'd0;
      assign next_mantissa[2*g+:2] = 2'd0;
      assign next_stop[g] = 1'b0;
    end
  endgenerate

  // Echo chains
  wire [PAIRS-1:0] echo_saturated;

  generate
    for (g = 0; g < VICTIMS; g = g + 1) begin : g_echo
      sec_adapt_group #(
          .ENTRIES   (ECHO_GROUP),
          .TAPS      (ECHO_TAPS),
          .SYM_W     (SYM_W),
          .STEP_POINT(CANCEL_POINT),
          .DITHER    (`SEC_DITHER_ECHO + g),
          .RULE      (1)
      ) u_group (
          .clk        (clk),
          .reset      (reset),
          .update     (echo_update[g] && !echo_stop[g]),
          .negative   (cancel_negative[g]),
          .shift      (echo_shift),
          .group      (cancel_group),
          .clear      (init_clear),
          .scaled     (rule_scaled[g]),
          .rule_shift (echo_rule_shift[6*g+:6]),
          .mantissa   (echo_mantissa[2*g+:2]),
          .rd_data    (echo_grp_rd_data[g*ECHO_GROUP*LIVE_W+:ECHO_GROUP*LIVE_W]),
          .regressor  (rgr_echo[g*ECHO_GROUP*SYM_W+:ECHO_GROUP*SYM_W]),
          .level_entry({ECHO_GROUP{1'b0}}),
          .wr_en      (echo_write[g]),
          .wr_data    (echo_grp_wr_data[g*ECHO_GROUP*LIVE_W+:ECHO_GROUP*LIVE_W]),
          .saturated  (echo_saturated[g])
      );
    end

    for (g = VICTIMS; g < PAIRS; g = g + 1) begin : g_echo_idle
      assign echo_write[g] = 1'b0;
      assign echo_grp_wr_data[g*ECHO_GROUP*LIVE_W+:ECHO_GROUP*LIVE_W] =
          {(ECHO_GROUP * LIVE_W) {1'b0}};
      assign echo_saturated[g] = 1'b0;
    end
  endgenerate

  // NEXT chains, path 3p + s into victim p
  wire [PATHS-1:0] next_saturated;

  generate
    for (g = 0; g < VICTIMS * (PAIRS - 1); g = g + 1) begin : g_next
      sec_adapt_group #(
          .ENTRIES   (NEXT_GROUP),
          .TAPS      (NEXT_TAPS),
          .SYM_W     (SYM_W),
          .STEP_POINT(CANCEL_POINT),
          .DITHER    (`SEC_DITHER_NEXT + g),
          .RULE      (1)
      ) u_group (
          .clk        (clk),
          .reset      (reset),
          .update     (next_update[g/(PAIRS-1)] && !next_stop[g/(PAIRS-1)]),
          .negative   (cancel_negative[g/(PAIRS-1)]),
          .shift      (next_shift),
          .group      (cancel_group),
          .clear      (init_clear),
          .scaled     (rule_scaled[g/(PAIRS-1)]),
          .rule_shift (next_rule_shift[6*(g/(PAIRS-1))+:6]),
          .mantissa   (next_mantissa[2*(g/(PAIRS-1))+:2]),
          .rd_data    (next_grp_rd_data[g*NEXT_GROUP*LIVE_W+:NEXT_GROUP*LIVE_W]),
          .regressor  (rgr_next[g*NEXT_GROUP*SYM_W+:NEXT_GROUP*SYM_W]),
          .level_entry({NEXT_GROUP{1'b0}}),
          .wr_en      (next_write[g]),
          .wr_data    (next_grp_wr_data[g*NEXT_GROUP*LIVE_W+:NEXT_GROUP*LIVE_W]),
          .saturated  (next_saturated[g])
      );
    end

    for (g = VICTIMS * (PAIRS - 1); g < PATHS; g = g + 1) begin : g_next_idle
      assign next_write[g] = 1'b0;
      assign next_grp_wr_data[g*NEXT_GROUP*LIVE_W+:NEXT_GROUP*LIVE_W] =
          {(NEXT_GROUP * LIVE_W) {1'b0}};
      assign next_saturated[g] = 1'b0;
    end
  endgenerate

  // FEXT paths, regressors from the aggressor's decisions. In the THP build
  // entry 0 of groups 0 and 1 (lags 2 and 3) is 32 u and every other entry
  // the rebuilt operand.
  wire [PATHS-1:0] fext_saturated;
  wire [FEXT_ENTRIES-1:0] fext_level_entry = {1'b0, (THP != 0) && (fext_group < LEVEL_GROUPS)};

  generate
    for (g = 0; g < VICTIMS * (PAIRS - 1); g = g + 1) begin : g_fext
      localparam VICTIM = g / (PAIRS - 1);
      localparam SLOT = g % (PAIRS - 1);
      localparam AGGRESSOR = (SLOT < VICTIM) ? SLOT : SLOT + 1;

      sec_adapt_group #(
          .ENTRIES    (FEXT_ENTRIES),
          .TAPS       (FEXT_TAPS),
          .SYM_W      (FEXT_W),
          .STEP_POINT (FEXT_POINT),
          .DITHER     (`SEC_DITHER_FEXT + g),
          .LEVEL_SHIFT(FEXT_LEVEL_SHIFT)
      ) u_group (
          .clk        (clk),
          .reset      (reset),
          .update     (fext_update[VICTIM]),
          .negative   (fext_negative[VICTIM]),
          .shift      (fext_shift),
          .group      (fext_group),
          .clear      (init_clear),
          .scaled     (1'b0),
          .rule_shift (6'd0),
          .mantissa   (2'd0),
          .rd_data    (fext_grp_rd_data[g*FEXT_ENTRIES*LIVE_W+:FEXT_ENTRIES*LIVE_W]),
          .regressor  (fext_regressor[AGGRESSOR*FEXT_ENTRIES*FEXT_W+:FEXT_ENTRIES*FEXT_W]),
          .level_entry(fext_level_entry),
          .wr_en      (fext_write[g]),
          .wr_data    (fext_grp_wr_data[g*FEXT_ENTRIES*LIVE_W+:FEXT_ENTRIES*LIVE_W]),
          .saturated  (fext_saturated[g])
      );
    end

    for (g = VICTIMS * (PAIRS - 1); g < PATHS; g = g + 1) begin : g_fext_idle
      assign fext_write[g] = 1'b0;
      assign fext_grp_wr_data[g*FEXT_ENTRIES*LIVE_W+:FEXT_ENTRIES*LIVE_W] =
          {(FEXT_ENTRIES * LIVE_W) {1'b0}};
      assign fext_saturated[g] = 1'b0;
    end
  endgenerate

  // Overflow events
  reg ovf_cancel_reg;
  reg ovf_fext_reg;

  always @(posedge clk) begin
    if (reset) begin
      ovf_cancel_reg <= 1'b0;
      ovf_fext_reg   <= 1'b0;
    end else begin
      ovf_cancel_reg <= (|echo_saturated) || (|next_saturated);
      ovf_fext_reg   <= |fext_saturated;
    end
  end

  // A slave's acquisition retry clears the receive equalizers at the end of
  // the next cycle, as INIT does, and leaves the cancellers, FEXT and precoder.
  reg retry_clear_reg;

  always @(posedge clk) begin
    if (reset) retry_clear_reg <= 1'b0;
    else retry_clear_reg <= acq_retry;
  end

  // Outputs
  // A write or update registered before reset still lands in the first reset
  // cycle, as the coefficient storage is data and its enables come straight
  // from reset registers. Only the capture is dropped there.
  assign echo_grp_wr_en    = echo_write;
  assign next_grp_wr_en    = next_write;
  assign fext_grp_wr_en    = fext_write;
  assign ffe_upd_en        = ffe_enable;
  assign dfe_upd_en        = dfe_enable;
  assign cap_ahead         = capture_ahead & ~reset;
  assign cap_valid         = capture & ~reset;
  assign echo_grp_index    = cancel_index;
  assign next_grp_index    = cancel_index;
  assign next_grp_wr_index = echo_grp_wr_index;
  assign fext_grp_index    = fext_index;
  assign rgr_group         = cancel_index;
  assign ffe_init          = init_pulse || retry_clear_reg;
  assign dfe_init          = init_pulse || retry_clear_reg;
  assign thp_init          = (THP != 0) && init_pulse;
  assign ovf_cancel        = ovf_cancel_reg;
  assign ovf_fext          = ovf_fext_reg;

endmodule
