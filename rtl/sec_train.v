// Start-up sequencer. It steps IDLE, INIT, CANCEL or QUIET in the order of
// the role, EQUALIZE and TRACK by counting beats in each phase, checks the
// per-pair monitors at the last beat of CANCEL and EQUALIZE, and restarts
// training on a failed check, divergence in TRACK or a rate change. A restart
// that meets a pending swap waits, with the state held, until the swap ends.
// The THP build runs EXCHANGE between EQUALIZE and TRACK, and leaves it for
// TRACK only if both precoder swaps of the link are armed. A slave's
// acquisition retry restarts the gears of EQUALIZE but not its length.

`include "sec_defs.vh"

module sec_train #(
    parameter THP       = 0,
    parameter ECHO_TAPS = `SEC_ECHO_TAPS,
    // Pairs from MONITORS on have no monitor and pass every check, which is
    // only meant for a layout of this unit on its own.
    parameter MONITORS  = `SEC_PAIRS
) (
    input wire clk,
    input wire reset,

    input wire s_sample_valid,

    input wire        cfg_rate,
    input wire        cfg_master,
    input wire        cfg_auto_start,
    input wire        cfg_auto_retrain,
    input wire [19:0] cfg_cancel_len,
    input wire [19:0] cfg_equalize_len,
    input wire [59:0] cfg_gear_len,
    input wire [ 4:0] cfg_cancel_check,
    input wire [23:0] cfg_mse_eq,
    input wire [23:0] cfg_mse_div,
    input wire [19:0] cfg_div_count,
    input wire [19:0] cfg_lock_limit,
    input wire [ 3:0] cfg_mse_leak,
    // The DFE build never exchanges
    /* verilator lint_off UNUSEDSIGNAL */
    input wire [19:0] cfg_exchange_len,
    input wire        precoder_armed,
    input wire        partner_armed,
    /* verilator lint_on UNUSEDSIGNAL */

    input wire cmd_start,
    input wire cmd_halt,
    input wire swap_pending,
    input wire timing_lock,
    input wire acq_retry_want,

    input wire                              ing_valid,
    input wire [`SEC_PAIRS*`SEC_TRIM_W-1:0] ing_sample,
    input wire                              res_valid,
    input wire [ `SEC_PAIRS*`SEC_RES_W-1:0] res_data,
    input wire                              slc_valid,
    input wire [ `SEC_PAIRS*`SEC_ERR_W-1:0] slc_error,

    output wire [         `SEC_STATE_W-1:0] train_state,
    output wire [          `SEC_GEAR_W-1:0] train_gear,
    output wire                             init_busy,
    output wire                             init_due,
    output wire                             init_start,
    output wire                             train_fail,
    output wire                             diverge,
    output wire                             train_done,
    output wire                             retrain_req,
    output wire                             exchange_pass,
    output wire                             set_ready,
    output wire                             set_ready_event,
    output wire                             acq_retry,
    output wire                             lock_restart,
    output wire [`SEC_PAIRS*`SEC_SNR_W-1:0] snr,
    output wire [`SEC_PAIRS*`SEC_MSE_W-1:0] mse,

    // Residual and error averages for the canceller step rule, each armed
    // once it holds 2^LEAK samples since INIT
    output wire [`SEC_PAIRS*`SEC_POWER_W-1:0] res_power,
    output wire [`SEC_PAIRS*`SEC_POWER_W-1:0] error_power,
    output wire                               res_armed,
    output wire                               error_armed
);

  localparam PAIRS = `SEC_PAIRS;
  localparam STATE_W = `SEC_STATE_W;
  localparam GEAR_W = `SEC_GEAR_W;
  localparam MSE_W = `SEC_MSE_W;
  localparam SNR_W = `SEC_SNR_W;
  localparam LEN_W = 20;
  localparam POWER_W = `SEC_POWER_W;
  localparam SHIFT_W = 5;

  // The beat position saturates above the longest phase, so the phase end
  // stays exact however long TRACK runs.
  localparam POSITION_W = LEN_W + 2;
  localparam [POSITION_W-1:0] POSITION_MAX = {POSITION_W{1'b1}};
  localparam integer INIT_BEATS = `SEC_INIT_BEATS + ECHO_TAPS + `SEC_FLUSH_EXTRA;
  localparam [POSITION_W-1:0] INIT_LEN = INIT_BEATS[POSITION_W-1:0];

  localparam [STATE_W-1:0] ST_IDLE = `SEC_ST_IDLE;
  localparam [STATE_W-1:0] ST_INIT = `SEC_ST_INIT;
  localparam [STATE_W-1:0] ST_CANCEL = `SEC_ST_CANCEL;
  localparam [STATE_W-1:0] ST_QUIET = `SEC_ST_QUIET;
  localparam [STATE_W-1:0] ST_EQUALIZE = `SEC_ST_EQUALIZE;
  localparam [STATE_W-1:0] ST_TRACK = `SEC_ST_TRACK;
  localparam [STATE_W-1:0] ST_EXCHANGE = `SEC_ST_EXCHANGE;

  wire beat = s_sample_valid;

  reg [STATE_W-1:0] state_reg;
  reg [STATE_W-1:0] state_next;

  // Monitor controls
  wire in_init_next = (state_next == ST_INIT);
  wire take_error = slc_valid && (state_reg == ST_IDLE || state_reg == ST_EQUALIZE ||
                                  state_reg == ST_EXCHANGE || state_reg == ST_TRACK);
  wire take_sample = res_valid && (state_reg == ST_CANCEL);
  wire in_track = (state_reg == ST_TRACK);

  // Monitors
  wire [PAIRS*POWER_W-1:0] raw_power;
  wire [PAIRS*MSE_W-1:0] mse_all;
  wire [PAIRS*SNR_W-1:0] snr_all;
  wire [PAIRS-1:0] diverge_pair;

  genvar p;
  generate
    for (p = 0; p < MONITORS; p = p + 1) begin : g_pair
      sec_train_monitor u_monitor (
          .clk          (clk),
          .reset        (reset),
          .clear        (in_init_next),
          .cfg_mse_leak (cfg_mse_leak),
          .cfg_mse_div  (cfg_mse_div),
          .cfg_div_count(cfg_div_count),
          .ing_valid    (ing_valid),
          .ing_sample   (ing_sample[p*`SEC_TRIM_W+:`SEC_TRIM_W]),
          .take_sample  (take_sample),
          .res_data     (res_data[p*`SEC_RES_W+:`SEC_RES_W]),
          .take_error   (take_error),
          .slc_error    (slc_error[p*`SEC_ERR_W+:`SEC_ERR_W]),
          .in_track     (in_track),
          .raw_power    (raw_power[p*POWER_W+:POWER_W]),
          .res_power    (res_power[p*POWER_W+:POWER_W]),
          .error_power  (error_power[p*POWER_W+:POWER_W]),
          .mse          (mse_all[p*MSE_W+:MSE_W]),
          .snr          (snr_all[p*SNR_W+:SNR_W]),
          .diverged     (diverge_pair[p])
      );
    end

    for (p = MONITORS; p < PAIRS; p = p + 1) begin : g_pair_idle
      assign raw_power[p*POWER_W+:POWER_W] = {POWER_W{1'b0}};
      assign res_power[p*POWER_W+:POWER_W] = {POWER_W{1'b0}};
      assign error_power[p*POWER_W+:POWER_W] = {POWER_W{1'b0}};
      assign mse_all[p*MSE_W+:MSE_W] = {MSE_W{1'b0}};
      assign snr_all[p*SNR_W+:SNR_W] = {SNR_W{1'b0}};
      assign diverge_pair[p] = 1'b0;
    end
  endgenerate

  // Samples in the averages since INIT, landing with them two cycles after the take
  localparam ARM_W = `SEC_ARM_W;

  reg [1:0] res_take_reg;
  reg [1:0] err_take_reg;
  reg [ARM_W-1:0] res_count_reg;
  reg [ARM_W-1:0] res_count_next;
  reg [ARM_W-1:0] err_count_reg;
  reg [ARM_W-1:0] err_count_next;

  always @* begin
    res_count_next = res_count_reg;
    err_count_next = err_count_reg;
    if (res_take_reg[1] && res_count_reg != {ARM_W{1'b1}}) res_count_next = res_count_reg + 1'b1;
    if (err_take_reg[1] && err_count_reg != {ARM_W{1'b1}}) err_count_next = err_count_reg + 1'b1;
    if (in_init_next) begin
      res_count_next = {ARM_W{1'b0}};
      err_count_next = {ARM_W{1'b0}};
    end
  end

  always @(posedge clk) begin
    if (reset) begin
      res_take_reg  <= 2'b00;
      err_take_reg  <= 2'b00;
      res_count_reg <= {ARM_W{1'b0}};
      err_count_reg <= {ARM_W{1'b0}};
    end else begin
      res_take_reg  <= {res_take_reg[0], take_sample};
      err_take_reg  <= {err_take_reg[0], take_error};
      res_count_reg <= res_count_next;
      err_count_reg <= err_count_next;
    end
  end

  assign res_armed   = (res_count_reg >> cfg_mse_leak) != {ARM_W{1'b0}};
  assign error_armed = (err_count_reg >> cfg_mse_leak) != {ARM_W{1'b0}};

  // Checks at the last beat of a phase
  // Ares * 2^SHIFT < Araw is tested as (Ares << SHIFT) < Araw on a width that
  // holds the largest shift, so nothing is lost off the top.
  localparam SHIFTED_W = POWER_W + (1 << SHIFT_W) - 1;

  reg     [SHIFTED_W-1:0] res_shifted;
  reg                     cancel_pass;
  reg                     equalize_pass;
  integer                 i;

  always @* begin
    cancel_pass   = 1'b1;
    equalize_pass = 1'b1;
    for (i = 0; i < MONITORS; i = i + 1) begin
      res_shifted = {{(SHIFTED_W - POWER_W) {1'b0}}, res_power[i*POWER_W+:POWER_W]} <<
          cfg_cancel_check;
      if (res_shifted >= {{(SHIFTED_W - POWER_W) {1'b0}}, raw_power[i*POWER_W+:POWER_W]})
        cancel_pass = 1'b0;
      if (mse_all[i*MSE_W+:MSE_W] >= cfg_mse_eq) equalize_pass = 1'b0;
    end
  end

  // Phase length
  // position_reg counts the coming beat of the phase from 1, so it is b + 1
  // for beat b and the compare below needs no adder.
  reg [POSITION_W-1:0] position_reg;
  reg [POSITION_W-1:0] position_next;
  reg [POSITION_W-1:0] phase_len;

  always @* begin
    case (state_reg)
      ST_INIT: phase_len = INIT_LEN;
      ST_CANCEL, ST_QUIET: phase_len = {2'b00, cfg_cancel_len};
      ST_EXCHANGE: phase_len = {2'b00, cfg_exchange_len};
      default: phase_len = {2'b00, cfg_equalize_len};
    endcase
  end

  // Gears
  // Gear g lasts L * 2^g beats. gear_left_reg holds the beats of the current
  // gear still to come, and L is taken from the row's GEAR_LEN in the first
  // cycle of the phase, so a write in mid-phase waits for the next phase.
  localparam LEFT_W = LEN_W + GEAR_W + 4;
  localparam [GEAR_W-1:0] GEAR_LAST = {GEAR_W{1'b1}};

  reg              first_reg;
  reg [ LEN_W-1:0] gear_len_reg;
  reg [ LEN_W-1:0] gear_len_next;
  reg [LEFT_W-1:0] gear_left_reg;
  reg [LEFT_W-1:0] gear_left_next;
  reg [GEAR_W-1:0] gear_reg;
  reg [GEAR_W-1:0] gear_next;
  reg [ LEN_W-1:0] row_len;
  reg              row_valid;
  reg [ LEN_W-1:0] gear_len_now;
  reg [LEFT_W-1:0] gear_left_now;
  reg              gear_counting;
  reg              gear_up;
  reg [LEFT_W-1:0] gear_reload;

  always @* begin
    row_valid = 1'b1;
    case (state_reg)
      ST_CANCEL: row_len = cfg_gear_len[0+:LEN_W];
      ST_EQUALIZE: row_len = cfg_gear_len[LEN_W+:LEN_W];
      ST_TRACK: row_len = cfg_gear_len[2*LEN_W+:LEN_W];
      default: begin
        row_len   = {LEN_W{1'b0}};
        row_valid = 1'b0;
      end
    endcase

    gear_len_now = first_reg ? row_len : gear_len_reg;
    gear_left_now = first_reg ? {{(LEFT_W - LEN_W) {1'b0}}, row_len} : gear_left_reg;
    gear_counting = row_valid && (gear_len_now != {LEN_W{1'b0}}) && (gear_reg != GEAR_LAST);
    gear_up = gear_counting && (gear_left_now == {{(LEFT_W - 1) {1'b0}}, 1'b1});
    gear_reload = {{(LEFT_W - LEN_W) {1'b0}}, gear_len_now} << (gear_reg + 1'b1);
  end

  wire timed_phase = (state_reg == ST_INIT || state_reg == ST_CANCEL || state_reg == ST_QUIET ||
                      state_reg == ST_EQUALIZE || state_reg == ST_EXCHANGE);

  // Beats of a slave in TRACK without lock
  reg [LEN_W-1:0] unlocked_reg;
  reg [LEN_W-1:0] unlocked_next;
  wire unlocked_counting = in_track && !cfg_master;
  wire [LEN_W-1:0] unlocked_after = unlocked_reg + 1'b1;
  wire unlocked_over = unlocked_counting && beat && !timing_lock &&
      (cfg_lock_limit != {LEN_W{1'b0}}) && (unlocked_after >= cfg_lock_limit);

  always @* begin
    unlocked_next = unlocked_reg;
    if (!unlocked_counting) unlocked_next = {LEN_W{1'b0}};
    else if (beat && timing_lock) unlocked_next = {LEN_W{1'b0}};
    else if (beat && unlocked_reg != {LEN_W{1'b1}}) unlocked_next = unlocked_after;
  end

  // Restart control
  reg rate_reg;
  reg after_reset_reg;
  reg deferred_reg;
  reg deferred_next;
  reg owe_fail_reg;
  reg owe_fail_next;
  reg owe_diverge_reg;
  reg owe_diverge_next;
  reg init_start_reg;
  reg init_start_next;
  reg init_busy_reg;
  reg retrain_reg;
  reg retrain_next;
  reg fail_reg;
  reg fail_next;
  reg diverge_reg;
  reg diverge_next;
  reg done_reg;
  reg done_next;
  reg ready_reg;
  reg ready_event_reg;
  reg lock_end_reg;

  // Events are not taken again while a restart waits for its swap
  wire last_beat = beat && timed_phase && !deferred_reg && (position_reg >= phase_len);
  wire both_armed = precoder_armed && partner_armed;
  wire fail_event = last_beat && ((state_reg == ST_CANCEL && !cancel_pass) ||
                                  (state_reg == ST_EQUALIZE && !equalize_pass) ||
                                  (state_reg == ST_EXCHANGE && !both_armed));
  wire diverge_event = in_track && !deferred_reg && (|diverge_pair || unlocked_over);
  wire rate_event = (cfg_rate != rate_reg) && (state_reg != ST_IDLE) && !deferred_reg;
  wire restart_wanted = fail_event || diverge_event || rate_event || deferred_reg;
  wire restart_fire = restart_wanted && !swap_pending;
  wire owe_fail = fail_event || owe_fail_reg;
  wire owe_diverge = diverge_event || owe_diverge_reg;

  // INIT without a command in the next cycle, or a restart waiting for the
  // swap. restart_fire settles late, after the phase checks, and sec_csr
  // refuses SWAP and ARM on it in the same cycle, so this is a combinational
  // path across the two units that the per-unit port budget does not cover.
  wire init_coming = deferred_reg || (after_reset_reg && cfg_auto_start) ||
      (restart_fire && cfg_auto_retrain && !cmd_halt);

  reg entry;
  reg retry_now;

  // Next state
  always @* begin
    state_next = state_reg;
    entry = 1'b0;
    deferred_next = 1'b0;
    retrain_next = 1'b0;
    done_next = 1'b0;

    if (cmd_halt) begin
      state_next = ST_IDLE;
      entry = 1'b1;
    end else if (cmd_start) begin
      state_next = ST_INIT;
      entry = 1'b1;
    end else if (restart_fire) begin
      state_next = cfg_auto_retrain ? ST_INIT : ST_IDLE;
      entry = 1'b1;
      retrain_next = 1'b1;
    end else if (restart_wanted) begin
      deferred_next = 1'b1;
    end else if (after_reset_reg && cfg_auto_start) begin
      state_next = ST_INIT;
      entry = 1'b1;
    end else if (last_beat) begin
      entry = 1'b1;
      case (state_reg)
        ST_INIT:   state_next = cfg_master ? ST_CANCEL : ST_QUIET;
        ST_CANCEL: state_next = cfg_master ? ST_QUIET : ST_EQUALIZE;
        ST_QUIET:  state_next = cfg_master ? ST_EQUALIZE : ST_CANCEL;
        ST_EQUALIZE: begin
          state_next = (THP != 0) ? ST_EXCHANGE : ST_TRACK;
          done_next  = THP == 0;
        end
        default: begin
          state_next = ST_TRACK;
          done_next  = 1'b1;
        end
      endcase
    end

    // A failure or divergence is reported with the next state, whatever it is
    owe_fail_next = owe_fail && !entry;
    owe_diverge_next = owe_diverge && !entry;
    fail_next = owe_fail && entry;
    diverge_next = owe_diverge && entry;
    init_start_next = entry && (state_next == ST_INIT);

    // A retry waits while the state is about to change, a restart is
    // wanted or a swap runs, so it never mixes with a phase entry.
    retry_now = acq_retry_want && (state_reg == ST_EQUALIZE) && !entry && !restart_wanted &&
        !swap_pending;

    gear_len_next = gear_len_now;
    if (entry) begin
      position_next = {{(POSITION_W - 1) {1'b0}}, 1'b1};
      gear_next = {GEAR_W{1'b0}};
      gear_left_next = gear_left_now;
    end else if (retry_now) begin
      position_next = (beat && position_reg != POSITION_MAX) ? position_reg + 1'b1 : position_reg;
      gear_next = {GEAR_W{1'b0}};
      gear_left_next = {{(LEFT_W - LEN_W) {1'b0}}, gear_len_now};
    end else if (beat) begin
      position_next = (position_reg == POSITION_MAX) ? position_reg : position_reg + 1'b1;
      gear_next = gear_up ? gear_reg + 1'b1 : gear_reg;
      if (gear_up) gear_left_next = gear_reload;
      else if (gear_counting) gear_left_next = gear_left_now - 1'b1;
      else gear_left_next = gear_left_now;
    end else begin
      position_next = position_reg;
      gear_next = gear_reg;
      gear_left_next = gear_left_now;
    end
  end

  always @(posedge clk) begin
    if (reset) begin
      state_reg <= ST_IDLE;
      position_reg <= {{(POSITION_W - 1) {1'b0}}, 1'b1};
      gear_reg <= {GEAR_W{1'b0}};
      first_reg <= 1'b1;
      after_reset_reg <= 1'b1;
      deferred_reg <= 1'b0;
      owe_fail_reg <= 1'b0;
      owe_diverge_reg <= 1'b0;
      init_start_reg <= 1'b0;
      init_busy_reg <= 1'b0;
      retrain_reg <= 1'b0;
      fail_reg <= 1'b0;
      diverge_reg <= 1'b0;
      done_reg <= 1'b0;
      ready_reg <= 1'b0;
      ready_event_reg <= 1'b0;
      lock_end_reg <= 1'b0;
      unlocked_reg <= {LEN_W{1'b0}};
    end else begin
      state_reg <= state_next;
      position_reg <= position_next;
      gear_reg <= gear_next;
      first_reg <= entry;
      after_reset_reg <= 1'b0;
      deferred_reg <= deferred_next;
      owe_fail_reg <= owe_fail_next;
      owe_diverge_reg <= owe_diverge_next;
      init_start_reg <= init_start_next;
      init_busy_reg <= in_init_next;
      retrain_reg <= retrain_next;
      fail_reg <= fail_next;
      diverge_reg <= diverge_next;
      done_reg <= done_next;
      ready_reg <= THP != 0 && (state_reg == ST_EXCHANGE || state_reg == ST_TRACK);
      ready_event_reg <= THP != 0 && entry && state_next == ST_EXCHANGE;
      lock_end_reg <= in_track && (lock_end_reg || (unlocked_over && !deferred_reg));
      unlocked_reg <= unlocked_next;
    end
  end

  // The rate is compared with its value one cycle earlier, which reset does
  // not need to set because IDLE ignores a change. The gear length and count
  // are loaded in the first cycle of every phase before they are used.
  always @(posedge clk) begin
    rate_reg <= cfg_rate;
    gear_len_reg <= gear_len_next;
    gear_left_reg <= gear_left_next;
  end

  assign train_state     = state_reg;
  assign train_gear      = gear_reg;
  assign init_busy       = init_busy_reg;
  assign init_due        = init_coming;
  assign init_start      = init_start_reg;
  assign train_fail      = fail_reg;
  assign diverge         = diverge_reg;
  assign train_done      = done_reg;
  assign retrain_req     = retrain_reg;
  assign exchange_pass   = (state_reg == ST_EXCHANGE) && (state_next == ST_TRACK);
  assign set_ready       = ready_reg;
  assign set_ready_event = ready_event_reg;
  assign acq_retry       = retry_now;
  assign lock_restart    = lock_end_reg;
  assign snr             = snr_all;
  assign mse             = mse_all;

endmodule
