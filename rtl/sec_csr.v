// Management port: the Avalon-MM slave, its register file, the coefficient
// windows and the bank swap. The transport takes commands, applies each write
// three cycles after it enters its pipeline (later than that only behind
// earlier reads) and answers in order, the register file holds configuration
// and status, and the command unit times the swap from the beats on sym_valid.

`include "sec_defs.vh"

module sec_csr #(
    parameter THP       = 0,
    parameter ECHO_TAPS = `SEC_ECHO_TAPS,
    parameter NEXT_TAPS = `SEC_NEXT_TAPS,
    parameter FEXT_TAPS = `SEC_FEXT_TAPS,
    parameter FFE_TAPS  = `SEC_FFE_TAPS,
    parameter FFE_PRE   = `SEC_FFE_PRE,
    parameter DFE_TAPS  = `SEC_DFE_TAPS
) (
    input wire clk,
    input wire reset,
    input wire reset_req,

    input  wire [ `SEC_MM_ADDR_W-1:0] s_mm_address,
    input  wire                       s_mm_read,
    input  wire                       s_mm_write,
    input  wire [ `SEC_MM_DATA_W-1:0] s_mm_writedata,
    input  wire [   `SEC_MM_BE_W-1:0] s_mm_byteenable,
    input  wire [`SEC_MM_BURST_W-1:0] s_mm_burstcount,
    output wire                       s_mm_waitrequest,
    output wire [ `SEC_MM_DATA_W-1:0] s_mm_readdata,
    output wire                       s_mm_readdatavalid,
    output wire [                1:0] s_mm_response,
    output wire                       s_mm_writeresponsevalid,
    output wire                       irq,

    input wire sym_valid,

    output wire                      coef_wr_valid,
    output wire [`SEC_WIN_OFS_W-1:0] coef_wr_addr,
    output wire [   `SEC_COEF_W-1:0] coef_wr_data,
    output wire [               2:0] coef_wr_mask,
    output wire                      coef_rd_valid,
    output wire                      coef_rd_bank,
    output wire [`SEC_WIN_OFS_W-1:0] coef_rd_addr,
    input  wire [   `SEC_COEF_W-1:0] coef_rd_data,

    output wire       swap_mark,
    output wire [1:0] swap_class,
    output wire       swap_pending,
    output wire       swap_freeze,

    output wire                                cfg_rate,
    output wire                                cfg_master,
    output wire                                cfg_auto_start,
    output wire                                cfg_auto_retrain,
    output wire                                cfg_freeze,
    output wire                                cfg_quiet,
    output wire                                cfg_filtered,
    output wire [`SEC_PAIRS*`SEC_OFFSET_W-1:0] cfg_offset,
    output wire [  `SEC_PAIRS*`SEC_GAIN_W-1:0] cfg_gain,
    output wire [  `SEC_PAIRS*`SEC_BULK_W-1:0] cfg_bulk,
    output wire [ `SEC_PAIRS*`SEC_ALIGN_W-1:0] cfg_align,
    output wire [                         8:0] cfg_clip_level,
    output wire [                        15:0] cfg_clip_holdoff,
    output wire [                        19:0] cfg_cancel_len,
    output wire [                        19:0] cfg_equalize_len,
    output wire [                        59:0] cfg_gear_len,
    output wire [             `SEC_GEAR_W-1:0] cfg_gain_gears,
    output wire [                         4:0] cfg_cancel_check,
    output wire [                        23:0] cfg_mse_eq,
    output wire [                        23:0] cfg_mse_div,
    output wire [                        19:0] cfg_div_count,
    output wire [                         3:0] cfg_mse_leak,
    output wire [             `SEC_COEF_W-1:0] cfg_ffe_hold,
    output wire                                cfg_ffe_hold_en,
    output wire                                cfg_hold_source,
    output wire                                cfg_hold_drift,
    output wire [      `SEC_HOLD_RATIO_W-1:0] cfg_hold_ratio,
    output wire [             `SEC_COEF_W-1:0] cfg_ffe_init,
    output wire [       `SEC_FILT_SHIFT_W-1:0] cfg_filt_shift,
    output wire [              `SEC_PAIRS-1:0] cfg_timing_pairs,
    output wire [                         4:0] cfg_kp_shift,
    output wire [                         4:0] cfg_ki_shift,
    output wire [            `SEC_PHASE_W-1:0] cfg_phase_master,
    output wire [                        15:0] cfg_lock_window,
    output wire [                        19:0] cfg_lock_limit,
    output wire [                        23:0] cfg_lock_mse,
    output wire [        `SEC_ACQ_LIMIT_W-1:0] cfg_acq_limit,
    output wire [                         8:0] cfg_capture_first,
    output wire [                         8:0] cfg_capture_count,
    output wire [                         1:0] cfg_capture_pair,
    output wire [       `SEC_STEP_REGS*32-1:0] cfg_step,
    output wire                                cfg_rule_enable,
    output wire [         `SEC_RULE_OFS_W-1:0] cfg_rule_echo,
    output wire [         `SEC_RULE_OFS_W-1:0] cfg_rule_next,
    output wire [                        31:0] cfg_rule_cap,
    output wire [                        19:0] cfg_exchange_len,
    output wire                                partner_armed,
    output wire                                precoder_armed,

    output wire cmd_start,
    output wire cmd_halt,
    output wire cmd_capture,
    output wire mm_drain,

    input wire                     init_busy,
    input wire                     init_due,
    input wire                     capture_busy,
    input wire                     timing_lock,
    input wire                     adapt_frozen,
    input wire [ `SEC_STATE_W-1:0] train_state,
    input wire [ `SEC_PHASE_W-1:0] phase_now,
    input wire [`SEC_PAIRS*16-1:0] snr,
    input wire [`SEC_PAIRS*24-1:0] mse,
    input wire [`SEC_ACQ_RETRIES_W-1:0] acq_retries,

    input wire                  ing_valid,
    input wire [`SEC_PAIRS-1:0] ing_clip,
    input wire                  cadence_err,
    input wire                  ovf_ingress,
    input wire                  ovf_cancel,
    input wire                  ovf_fext,
    input wire                  ovf_ffe,
    input wire                  ovf_slicer,
    input wire                  ovf_thp,
    input wire                  train_fail,
    input wire                  diverge,
    input wire                  train_done,
    input wire                  lock_lost,
    input wire                  capture_done,
    input wire                  ovf_timing,
    input wire                  exchange_pass,
    input wire                  set_ready,
    input wire                  set_ready_event
);

  wire                      probe_valid;
  wire [`SEC_COMMAND_W-1:0] probe_fields;
  wire                      probe_error;
  wire                      reg_wr_valid;
  wire [               7:0] reg_wr_index;
  wire [              31:0] reg_wr_data;
  wire [               3:0] reg_wr_be;
  wire                      reg_wr_error;
  wire [               7:0] reg_rd_index;
  wire [              31:0] reg_rd_data;
  wire                      reg_rd_error;
  wire                      swap_done;
  wire                      swap_claim;
  wire                      irq_level;

  sec_csr_mm #(
      .THP      (THP),
      .ECHO_TAPS(ECHO_TAPS),
      .NEXT_TAPS(NEXT_TAPS),
      .FEXT_TAPS(FEXT_TAPS),
      .FFE_TAPS (FFE_TAPS),
      .DFE_TAPS (DFE_TAPS)
  ) u_mm (
      .clk                    (clk),
      .reset                  (reset),
      .reset_req              (reset_req),
      .s_mm_address           (s_mm_address),
      .s_mm_read              (s_mm_read),
      .s_mm_write             (s_mm_write),
      .s_mm_writedata         (s_mm_writedata),
      .s_mm_byteenable        (s_mm_byteenable),
      .s_mm_burstcount        (s_mm_burstcount),
      .s_mm_waitrequest       (s_mm_waitrequest),
      .s_mm_readdata          (s_mm_readdata),
      .s_mm_readdatavalid     (s_mm_readdatavalid),
      .s_mm_response          (s_mm_response),
      .s_mm_writeresponsevalid(s_mm_writeresponsevalid),
      .probe_valid            (probe_valid),
      .probe_fields           (probe_fields),
      .probe_error            (probe_error),
      .swap_pending           (swap_pending),
      .swap_claim             (swap_claim),
      .cfg_rate               (cfg_rate),
      .precoder_armed         (precoder_armed),
      .reg_wr_valid           (reg_wr_valid),
      .reg_wr_index           (reg_wr_index),
      .reg_wr_data            (reg_wr_data),
      .reg_wr_be              (reg_wr_be),
      .reg_wr_error           (reg_wr_error),
      .reg_rd_index           (reg_rd_index),
      .reg_rd_data            (reg_rd_data),
      .reg_rd_error           (reg_rd_error),
      .coef_wr_valid          (coef_wr_valid),
      .coef_wr_addr           (coef_wr_addr),
      .coef_wr_data           (coef_wr_data),
      .coef_wr_mask           (coef_wr_mask),
      .coef_rd_valid          (coef_rd_valid),
      .coef_rd_bank           (coef_rd_bank),
      .coef_rd_addr           (coef_rd_addr),
      .coef_rd_data           (coef_rd_data)
  );

  sec_csr_ctl #(
      .THP      (THP),
      .ECHO_TAPS(ECHO_TAPS),
      .FFE_PRE  (FFE_PRE)
  ) u_ctl (
      .clk           (clk),
      .reset         (reset),
      .sym_valid     (sym_valid),
      .probe_valid   (probe_valid),
      .probe_fields  (probe_fields),
      .probe_error   (probe_error),
      .init_busy     (init_busy),
      .init_due      (init_due),
      .capture_busy  (capture_busy),
      .swap_mark     (swap_mark),
      .swap_class    (swap_class),
      .swap_pending  (swap_pending),
      .swap_claim    (swap_claim),
      .swap_done     (swap_done),
      .cmd_start     (cmd_start),
      .cmd_halt      (cmd_halt),
      .cmd_capture   (cmd_capture),
      .train_state   (train_state),
      .exchange_pass (exchange_pass),
      .precoder_armed(precoder_armed)
  );

  assign swap_freeze = swap_pending;

  sec_csr_regs #(
      .THP      (THP),
      .ECHO_TAPS(ECHO_TAPS),
      .NEXT_TAPS(NEXT_TAPS),
      .FEXT_TAPS(FEXT_TAPS),
      .FFE_TAPS (FFE_TAPS),
      .FFE_PRE  (FFE_PRE),
      .DFE_TAPS (DFE_TAPS)
  ) u_regs (
      .clk              (clk),
      .reset            (reset),
      .wr_valid         (reg_wr_valid),
      .wr_index         (reg_wr_index),
      .wr_data          (reg_wr_data),
      .wr_be            (reg_wr_be),
      .wr_error         (reg_wr_error),
      .rd_index         (reg_rd_index),
      .rd_data          (reg_rd_data),
      .rd_error         (reg_rd_error),
      .swap_pending     (swap_pending),
      .init_busy        (init_busy),
      .capture_busy     (capture_busy),
      .timing_lock      (timing_lock),
      .adapt_frozen     (adapt_frozen),
      .train_state      (train_state),
      .phase_now        (phase_now),
      .snr              (snr),
      .mse              (mse),
      .acq_retries      (acq_retries),
      .swap_done        (swap_done),
      .ing_valid        (ing_valid),
      .ing_clip         (ing_clip),
      .cadence_err      (cadence_err),
      .ovf_ingress      (ovf_ingress),
      .ovf_cancel       (ovf_cancel),
      .ovf_fext         (ovf_fext),
      .ovf_ffe          (ovf_ffe),
      .ovf_slicer       (ovf_slicer),
      .ovf_thp          (ovf_thp),
      .train_fail       (train_fail),
      .diverge          (diverge),
      .train_done       (train_done),
      .lock_lost        (lock_lost),
      .capture_done     (capture_done),
      .ovf_timing       (ovf_timing),
      .set_ready        (set_ready),
      .set_ready_event  (set_ready_event),
      .precoder_armed   (precoder_armed),
      .irq              (irq_level),
      .cfg_rate         (cfg_rate),
      .cfg_master       (cfg_master),
      .cfg_auto_start   (cfg_auto_start),
      .cfg_auto_retrain (cfg_auto_retrain),
      .cfg_freeze       (cfg_freeze),
      .cfg_quiet        (cfg_quiet),
      .cfg_filtered     (cfg_filtered),
      .cfg_offset       (cfg_offset),
      .cfg_gain         (cfg_gain),
      .cfg_bulk         (cfg_bulk),
      .cfg_align        (cfg_align),
      .cfg_clip_level   (cfg_clip_level),
      .cfg_clip_holdoff (cfg_clip_holdoff),
      .cfg_cancel_len   (cfg_cancel_len),
      .cfg_equalize_len (cfg_equalize_len),
      .cfg_gear_len     (cfg_gear_len),
      .cfg_gain_gears   (cfg_gain_gears),
      .cfg_cancel_check (cfg_cancel_check),
      .cfg_mse_eq       (cfg_mse_eq),
      .cfg_mse_div      (cfg_mse_div),
      .cfg_div_count    (cfg_div_count),
      .cfg_mse_leak     (cfg_mse_leak),
      .cfg_ffe_hold     (cfg_ffe_hold),
      .cfg_ffe_hold_en  (cfg_ffe_hold_en),
      .cfg_hold_source  (cfg_hold_source),
      .cfg_hold_drift   (cfg_hold_drift),
      .cfg_hold_ratio   (cfg_hold_ratio),
      .cfg_ffe_init     (cfg_ffe_init),
      .cfg_filt_shift   (cfg_filt_shift),
      .cfg_timing_pairs (cfg_timing_pairs),
      .cfg_kp_shift     (cfg_kp_shift),
      .cfg_ki_shift     (cfg_ki_shift),
      .cfg_phase_master (cfg_phase_master),
      .cfg_lock_window  (cfg_lock_window),
      .cfg_lock_limit   (cfg_lock_limit),
      .cfg_lock_mse     (cfg_lock_mse),
      .cfg_acq_limit    (cfg_acq_limit),
      .cfg_capture_first(cfg_capture_first),
      .cfg_capture_count(cfg_capture_count),
      .cfg_capture_pair (cfg_capture_pair),
      .cfg_step         (cfg_step),
      .cfg_rule_enable  (cfg_rule_enable),
      .cfg_rule_echo    (cfg_rule_echo),
      .cfg_rule_next    (cfg_rule_next),
      .cfg_rule_cap     (cfg_rule_cap),
      .cfg_exchange_len (cfg_exchange_len),
      .partner_armed    (partner_armed)
  );

  assign irq = irq_level;

  // Adaptation stays stopped from reset_req until reset
  reg drain_reg;

  always @(posedge clk) begin
    if (reset) drain_reg <= 1'b0;
    else drain_reg <= drain_reg || reset_req;
  end

  assign mm_drain = drain_reg || reset_req;

endmodule
