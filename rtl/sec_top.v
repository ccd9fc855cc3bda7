// Senecio-EC top level: one four-pair port.
//
// The receive path runs sec_ingress, the echo and NEXT replicas from
// sec_txhist (two instances of sec_replica), then sec_ffe, sec_fext and
// sec_slicer. sec_csr owns the management port, the coefficient bus and the
// swap. sec_train sequences start-up and sec_adapt updates every live bank
// from it. sec_timing drives phase_code and sec_diag sends the echo
// snapshots captured from the adapter's group reads.

`include "sec_defs.vh"

module sec_top #(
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

    input  wire                                 s_sample_valid,
    input  wire [ `SEC_PAIRS*`SEC_SAMPLE_W-1:0] s_sample_data,
    input  wire                                 s_txsym_valid,
    input  wire [`SEC_PAIRS*`SEC_SYM_IDX_W-1:0] s_txsym_data,
    output wire                                 m_txdac_valid,
    output wire [  `SEC_PAIRS*`SEC_TXDAC_W-1:0] m_txdac_data,
    output wire                                 m_decision_valid,
    output wire [    `SEC_PAIRS*`SEC_DEC_W-1:0] m_decision_data,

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

    output wire [ `SEC_DIAG_DATA_W-1:0] m_diag_data,
    output wire                         m_diag_valid,
    input  wire                         m_diag_ready,
    output wire                         m_diag_startofpacket,
    output wire                         m_diag_endofpacket,
    output wire [`SEC_DIAG_EMPTY_W-1:0] m_diag_empty,

    output wire [`SEC_PHASE_W-1:0] phase_code,
    output wire [`SEC_STATE_W-1:0] train_state,
    output wire                    retrain_req
);

  localparam SYM_W = (THP != 0) ? `SEC_THP_W : `SEC_LEVEL_W;
  localparam ECHO_SUM_W = (THP != 0) ? `SEC_THP_ECHO_SUM_W : `SEC_ECHO_SUM_W;
  localparam NEXT_SUM_W = (THP != 0) ? `SEC_THP_NEXT_SUM_W : `SEC_NEXT_SUM_W;
  localparam REPLICA_FRAC = (THP != 0) ? `SEC_THP_CANCEL_FRAC : `SEC_CANCEL_FRAC;
  localparam REPLICA_W = (THP != 0) ? `SEC_THP_REPLICA_W : `SEC_REPLICA_W;
  localparam TAIL_W = (THP != 0) ? `SEC_THP_SLICE_W : `SEC_SLICE_W;
  localparam DEC_LEVEL_W = (THP != 0) ? `SEC_UNFOLD_W : `SEC_LEVEL_W;
  localparam SWAP_SPAN = ECHO_TAPS + `SEC_SWAP_LEAD;
  localparam FLUSH = ECHO_TAPS + `SEC_FLUSH_EXTRA;
  localparam ECHO_GROUP = ECHO_TAPS / `SEC_UPDATE_GROUPS;
  localparam NEXT_GROUP = NEXT_TAPS / `SEC_UPDATE_GROUPS;
  localparam FEXT_ENTRIES = 2;
  localparam PAIRS = `SEC_PAIRS;
  localparam PATHS = `SEC_PATHS;
  localparam LIVE_W = `SEC_LIVE_W;
  localparam FEXT_TABLE_W = PATHS * `SEC_FEXT_TABLE_LAGS * 8 * `SEC_FB_PROD_W;
  localparam FEXT_IN_W = (THP != 0) ? `SEC_FEXT_OPERAND_W : `SEC_LEVEL_W;
  localparam OPERAND_W = `SEC_FEXT_OPERAND_W;

  // Configuration from the register file
  wire cfg_rate;
  wire cfg_master;
  wire cfg_auto_start;
  wire cfg_auto_retrain;
  wire cfg_freeze;
  wire cfg_quiet;
  wire cfg_filtered;
  wire [PAIRS*`SEC_OFFSET_W-1:0] cfg_offset;
  wire [PAIRS*`SEC_GAIN_W-1:0] cfg_gain;
  wire [PAIRS*`SEC_BULK_W-1:0] cfg_bulk;
  wire [PAIRS*`SEC_ALIGN_W-1:0] cfg_align;
  wire [8:0] cfg_clip_level;
  wire [15:0] cfg_clip_holdoff;
  wire [19:0] cfg_cancel_len;
  wire [19:0] cfg_equalize_len;
  wire [59:0] cfg_gear_len;
  wire [`SEC_GEAR_W-1:0] cfg_gain_gears;
  wire [4:0] cfg_cancel_check;
  wire [23:0] cfg_mse_eq;
  wire [23:0] cfg_mse_div;
  wire [19:0] cfg_div_count;
  wire [3:0] cfg_mse_leak;
  wire [`SEC_COEF_W-1:0] cfg_ffe_hold;
  wire cfg_ffe_hold_en;
  wire cfg_hold_source;
  wire cfg_hold_drift;
  wire [`SEC_HOLD_RATIO_W-1:0] cfg_hold_ratio;
  wire [`SEC_COEF_W-1:0] cfg_ffe_init;
  wire [`SEC_FILT_SHIFT_W-1:0] cfg_filt_shift;
  wire [3:0] cfg_timing_pairs;
  wire [4:0] cfg_kp_shift;
  wire [4:0] cfg_ki_shift;
  wire [`SEC_PHASE_W-1:0] cfg_phase_master;
  wire [15:0] cfg_lock_window;
  wire [19:0] cfg_lock_limit;
  wire [23:0] cfg_lock_mse;
  wire [8:0] cfg_capture_first;
  wire [8:0] cfg_capture_count;
  wire [1:0] cfg_capture_pair;
  wire [`SEC_STEP_REGS*32-1:0] cfg_step;
  wire cfg_rule_enable;
  wire [`SEC_RULE_OFS_W-1:0] cfg_rule_echo;
  wire [`SEC_RULE_OFS_W-1:0] cfg_rule_next;
  wire [31:0] cfg_rule_cap;
  wire cmd_start;
  wire cmd_halt;
  wire cmd_capture;
  wire mm_drain;

  // Coefficient bus and swap
  wire coef_wr_valid;
  wire [`SEC_WIN_OFS_W-1:0] coef_wr_addr;
  wire [`SEC_COEF_W-1:0] coef_wr_data;
  wire [2:0] coef_wr_mask;
  wire coef_rd_valid;
  wire coef_rd_bank;
  wire [`SEC_WIN_OFS_W-1:0] coef_rd_addr;
  wire [`SEC_COEF_W-1:0] txhist_rd_data;
  wire [`SEC_COEF_W-1:0] echo_rd_data;
  wire [`SEC_COEF_W-1:0] next_rd_data;
  wire [`SEC_COEF_W-1:0] fext_rd_data;
  wire [`SEC_COEF_W-1:0] ffe_rd_data;
  wire [`SEC_COEF_W-1:0] slicer_rd_data;
  wire [`SEC_COEF_W-1:0] coef_rd_data;
  wire swap_mark;
  wire [1:0] swap_class;
  wire swap_pending;

  // sec_adapt freezes on swap_pending, of which this is a copy, so it is
  // left unread.
  /* verilator lint_off UNUSEDSIGNAL */
  wire swap_freeze;
  /* verilator lint_on UNUSEDSIGNAL */

  // Datapath
  wire ing_valid;
  wire [PAIRS*`SEC_TRIM_W-1:0] ing_sample;
  wire [PAIRS-1:0] ing_clip;
  wire txh_valid;
  wire [PAIRS*SYM_W-1:0] txh_echo_sym;
  wire [PATHS*SYM_W-1:0] txh_next_sym;
  wire [PAIRS*ECHO_GROUP*SYM_W-1:0] rgr_echo;
  wire [PATHS*NEXT_GROUP*SYM_W-1:0] rgr_next;
  wire echo_valid;
  wire [PAIRS*ECHO_SUM_W-1:0] echo_replica;

  // Both replicas start from txh_valid with the same chain latency, so sec_ffe
  // takes the NEXT sums on echo_valid and this copy is left unread.
  /* verilator lint_off UNUSEDSIGNAL */
  wire next_valid;
  /* verilator lint_on UNUSEDSIGNAL */

  wire [PATHS*NEXT_SUM_W-1:0] next_replica;
  wire [PAIRS*ECHO_GROUP*LIVE_W-1:0] echo_grp_rd_data;
  wire [PATHS*NEXT_GROUP*LIVE_W-1:0] next_grp_rd_data;
  wire [PATHS*FEXT_ENTRIES*LIVE_W-1:0] fext_grp_rd_data;
  wire res_valid;
  wire [PAIRS*`SEC_RES_W-1:0] res_data;
  wire ffe_valid;
  wire [PAIRS*`SEC_FFE_OUT_W-1:0] ffe_out;
  wire [PAIRS*`SEC_FFE_TAPS*`SEC_FFEQ_W-1:0] ffe_live_q;
  wire [PAIRS*`SEC_COEF_W-1:0] ffe_main_tap;
  wire [PAIRS*TAIL_W-1:0] fext_tail;
  wire [FEXT_TABLE_W-1:0] fext_table;
  wire dec_valid;
  wire [PAIRS*DEC_LEVEL_W-1:0] dec_level;
  wire [PAIRS*`SEC_ERR_W-1:0] slc_error;
  wire [PATHS*`SEC_THP_FEXT_PROD_W-1:0] fext_lag4;
  wire fext_valid;
  wire [PAIRS*FEXT_IN_W-1:0] fext_in;
  wire operand_valid;
  wire [PAIRS*OPERAND_W-1:0] operand;

  // Only the THP build's FEXT rebuild reads the trained precoder set. The DFE
  // build has no partner sequence to rebuild, and its slicer ties the set to
  // zero.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [PAIRS*`SEC_THP_TAPS*`SEC_COEF_W-1:0] train_set;
  /* verilator lint_on UNUSEDSIGNAL */

  // Capture stream for the diagnostics unit
  wire cap_ahead;
  wire cap_valid;
  wire [31:0] cap_index;

  // Training
  wire [`SEC_GEAR_W-1:0] train_gear;
  wire init_busy;
  wire init_due;
  wire init_start;
  wire train_fail;
  wire diverge;
  wire train_done;
  wire [PAIRS*`SEC_SNR_W-1:0] snr;
  wire [PAIRS*`SEC_MSE_W-1:0] mse;
  wire [PAIRS*`SEC_POWER_W-1:0] res_power;
  wire [PAIRS*`SEC_POWER_W-1:0] error_power;
  wire res_armed;
  wire error_armed;
  wire tx_quiet = cfg_quiet | (train_state == `SEC_ST_QUIET);
  wire slice_pam2 = train_state == `SEC_ST_EQUALIZE || train_state == `SEC_ST_EXCHANGE;
  wire exchange_pass;
  wire set_ready;
  wire set_ready_event;
  wire precoder_armed;
  wire partner_armed;
  wire [19:0] cfg_exchange_len;

  // Adaptation
  wire [2:0] echo_grp_index;
  wire [PAIRS-1:0] echo_grp_wr_en;
  wire [2:0] echo_grp_wr_index;
  wire [PAIRS*ECHO_GROUP*LIVE_W-1:0] echo_grp_wr_data;
  wire [2:0] next_grp_index;
  wire [PATHS-1:0] next_grp_wr_en;
  wire [2:0] next_grp_wr_index;
  wire [PATHS*NEXT_GROUP*LIVE_W-1:0] next_grp_wr_data;
  wire [2:0] fext_grp_index;
  wire [PATHS-1:0] fext_grp_wr_en;
  wire [2:0] fext_grp_wr_index;
  wire [PATHS*FEXT_ENTRIES*LIVE_W-1:0] fext_grp_wr_data;
  wire [2:0] rgr_group;
  wire [5:0] rgr_lag;
  wire [PAIRS-1:0] ffe_upd_en;
  wire ffe_upd_main;
  wire [PAIRS-1:0] ffe_upd_negative;
  wire [4:0] ffe_shift;
  wire ffe_hold_en;
  wire ffe_hold_keep;
  wire ffe_hold_drift;
  wire ffe_init;
  wire [PAIRS-1:0] dfe_upd_en;
  wire [PAIRS-1:0] dfe_upd_negative;
  wire [4:0] dfe_upd_shift;
  wire dfe_init;
  wire thp_init;
  wire adapt_frozen;
  wire ovf_cancel;
  wire ovf_fext_update;

  // Diagnostics and timing recovery
  wire [PAIRS-1:0] diag_hold;
  wire capture_busy;
  wire capture_done;
  wire timing_lock;
  wire lock_lost;
  wire timing_settled;
  wire acq_retry_want;
  wire acq_retry;
  wire lock_restart;
  wire [`SEC_ACQ_RETRIES_W-1:0] acq_retries;
  wire [`SEC_ACQ_LIMIT_W-1:0] cfg_acq_limit;
  wire timing_hold_live = cfg_ffe_hold_en && cfg_hold_source;
  wire ovf_timing;

  // Events
  wire ovf_ingress;
  wire ovf_ffe;
  wire ovf_fext;
  wire ovf_slicer;
  wire ovf_thp;
  wire ovf_train;
  wire cadence_err;

  // OVF_FEXT is raised by the adapter's FEXT updates as well as by sec_fext
  wire ovf_fext_any = ovf_fext | ovf_fext_update;

  assign coef_rd_data = txhist_rd_data | echo_rd_data | next_rd_data | fext_rd_data |
                        ffe_rd_data | slicer_rd_data;

  sec_csr #(
      .THP      (THP),
      .ECHO_TAPS(ECHO_TAPS),
      .NEXT_TAPS(NEXT_TAPS),
      .FEXT_TAPS(FEXT_TAPS),
      .FFE_TAPS (FFE_TAPS),
      .FFE_PRE  (FFE_PRE),
      .DFE_TAPS (DFE_TAPS)
  ) u_csr (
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
      .irq                    (irq),
      .sym_valid              (s_sample_valid),
      .coef_wr_valid          (coef_wr_valid),
      .coef_wr_addr           (coef_wr_addr),
      .coef_wr_data           (coef_wr_data),
      .coef_wr_mask           (coef_wr_mask),
      .coef_rd_valid          (coef_rd_valid),
      .coef_rd_bank           (coef_rd_bank),
      .coef_rd_addr           (coef_rd_addr),
      .coef_rd_data           (coef_rd_data),
      .swap_mark              (swap_mark),
      .swap_class             (swap_class),
      .swap_pending           (swap_pending),
      .swap_freeze            (swap_freeze),
      .cfg_rate               (cfg_rate),
      .cfg_master             (cfg_master),
      .cfg_auto_start         (cfg_auto_start),
      .cfg_auto_retrain       (cfg_auto_retrain),
      .cfg_freeze             (cfg_freeze),
      .cfg_quiet              (cfg_quiet),
      .cfg_filtered           (cfg_filtered),
      .cfg_offset             (cfg_offset),
      .cfg_gain               (cfg_gain),
      .cfg_bulk               (cfg_bulk),
      .cfg_align              (cfg_align),
      .cfg_clip_level         (cfg_clip_level),
      .cfg_clip_holdoff       (cfg_clip_holdoff),
      .cfg_cancel_len         (cfg_cancel_len),
      .cfg_equalize_len       (cfg_equalize_len),
      .cfg_gear_len           (cfg_gear_len),
      .cfg_gain_gears         (cfg_gain_gears),
      .cfg_cancel_check       (cfg_cancel_check),
      .cfg_mse_eq             (cfg_mse_eq),
      .cfg_mse_div            (cfg_mse_div),
      .cfg_div_count          (cfg_div_count),
      .cfg_mse_leak           (cfg_mse_leak),
      .cfg_ffe_hold           (cfg_ffe_hold),
      .cfg_ffe_hold_en        (cfg_ffe_hold_en),
      .cfg_hold_source        (cfg_hold_source),
      .cfg_hold_drift         (cfg_hold_drift),
      .cfg_hold_ratio         (cfg_hold_ratio),
      .cfg_ffe_init           (cfg_ffe_init),
      .cfg_filt_shift         (cfg_filt_shift),
      .cfg_timing_pairs       (cfg_timing_pairs),
      .cfg_kp_shift           (cfg_kp_shift),
      .cfg_ki_shift           (cfg_ki_shift),
      .cfg_phase_master       (cfg_phase_master),
      .cfg_lock_window        (cfg_lock_window),
      .cfg_lock_limit         (cfg_lock_limit),
      .cfg_lock_mse           (cfg_lock_mse),
      .cfg_acq_limit          (cfg_acq_limit),
      .cfg_capture_first      (cfg_capture_first),
      .cfg_capture_count      (cfg_capture_count),
      .cfg_capture_pair       (cfg_capture_pair),
      .cfg_step               (cfg_step),
      .cfg_rule_enable        (cfg_rule_enable),
      .cfg_rule_echo          (cfg_rule_echo),
      .cfg_rule_next          (cfg_rule_next),
      .cfg_rule_cap           (cfg_rule_cap),
      .cfg_exchange_len       (cfg_exchange_len),
      .partner_armed          (partner_armed),
      .precoder_armed         (precoder_armed),
      .cmd_start              (cmd_start),
      .cmd_halt               (cmd_halt),
      .cmd_capture            (cmd_capture),
      .mm_drain               (mm_drain),
      .init_busy              (init_busy),
      .init_due               (init_due),
      .capture_busy           (capture_busy),
      .timing_lock            (timing_lock),
      .adapt_frozen           (adapt_frozen),
      .train_state            (train_state),
      .phase_now              (phase_code),
      .snr                    (snr),
      .mse                    (mse),
      .acq_retries            (acq_retries),
      .ing_valid              (ing_valid),
      .ing_clip               (ing_clip),
      .cadence_err            (cadence_err),
      .ovf_ingress            (ovf_ingress),
      .ovf_cancel             (ovf_cancel),
      .ovf_fext               (ovf_fext_any),
      .ovf_ffe                (ovf_ffe),
      .ovf_slicer             (ovf_slicer),
      .ovf_thp                (ovf_thp | ovf_train),
      .train_fail             (train_fail),
      .diverge                (diverge),
      .train_done             (train_done),
      .lock_lost              (lock_lost),
      .capture_done           (capture_done),
      .ovf_timing             (ovf_timing),
      .exchange_pass          (exchange_pass),
      .set_ready              (set_ready),
      .set_ready_event        (set_ready_event)
  );

  sec_ingress u_ingress (
      .clk           (clk),
      .reset         (reset),
      .s_sample_valid(s_sample_valid),
      .s_sample_data (s_sample_data),
      .s_txsym_valid (s_txsym_valid),
      .cfg_rate      (cfg_rate),
      .cfg_offset    (cfg_offset),
      .cfg_gain      (cfg_gain),
      .cfg_bulk      (cfg_bulk),
      .cfg_clip_level(cfg_clip_level),
      .ing_valid     (ing_valid),
      .ing_sample    (ing_sample),
      .ing_clip      (ing_clip),
      .ovf_ingress   (ovf_ingress),
      .cadence_err   (cadence_err)
  );

  sec_txhist #(
      .THP      (THP),
      .ECHO_TAPS(ECHO_TAPS),
      .NEXT_TAPS(NEXT_TAPS),
      .SYM_W    (SYM_W)
  ) u_txhist (
      .clk          (clk),
      .reset        (reset),
      .s_txsym_valid(s_txsym_valid),
      .s_txsym_data (s_txsym_data),
      .cfg_rate     (cfg_rate),
      .cfg_quiet    (tx_quiet),
      .cfg_align    (cfg_align),
      .swap_mark    (swap_mark),
      .swap_class   (swap_class),
      .coef_wr_valid(coef_wr_valid),
      .coef_wr_addr (coef_wr_addr),
      .coef_wr_data (coef_wr_data),
      .coef_wr_mask (coef_wr_mask),
      .coef_rd_valid(coef_rd_valid),
      .coef_rd_bank (coef_rd_bank),
      .coef_rd_addr (coef_rd_addr),
      .thp_init     (thp_init),
      .coef_rd_data (txhist_rd_data),
      .ovf_thp      (ovf_thp),
      .m_txdac_valid(m_txdac_valid),
      .m_txdac_data (m_txdac_data),
      .txh_valid    (txh_valid),
      .txh_echo_sym (txh_echo_sym),
      .txh_next_sym (txh_next_sym),
      .rgr_group    (rgr_group),
      .rgr_lag      (rgr_lag),
      .rgr_echo     (rgr_echo),
      .rgr_next     (rgr_next)
  );

  sec_replica #(
      .CHAINS    (`SEC_PAIRS),
      .TAPS      (ECHO_TAPS),
      .SYM_W     (SYM_W),
      .SUM_W     (ECHO_SUM_W),
      .SWAP_SPAN (SWAP_SPAN),
      .WIN_BASE  (`SEC_OFS_ECHO),
      .WIN_STRIDE(`SEC_ECHO_TAPS)
  ) u_echo (
      .clk          (clk),
      .reset        (reset),
      .cfg_rate     (cfg_rate),
      .txh_valid    (txh_valid),
      .txh_sym      (txh_echo_sym),
      .swap_mark    (swap_mark),
      .swap_class   (swap_class),
      .coef_wr_valid(coef_wr_valid),
      .coef_wr_addr (coef_wr_addr),
      .coef_wr_data (coef_wr_data),
      .coef_wr_mask (coef_wr_mask),
      .coef_rd_valid(coef_rd_valid),
      .coef_rd_bank (coef_rd_bank),
      .coef_rd_addr (coef_rd_addr),
      .coef_rd_data (echo_rd_data),
      .grp_index    (echo_grp_index),
      .grp_rd_data  (echo_grp_rd_data),
      .grp_wr_en    (echo_grp_wr_en),
      .grp_wr_index (echo_grp_wr_index),
      .grp_wr_data  (echo_grp_wr_data),
      .replica_valid(echo_valid),
      .replica      (echo_replica)
  );

  sec_replica #(
      .CHAINS    (`SEC_PATHS),
      .TAPS      (NEXT_TAPS),
      .SYM_W     (SYM_W),
      .SUM_W     (NEXT_SUM_W),
      .SWAP_SPAN (SWAP_SPAN),
      .WIN_BASE  (`SEC_OFS_NEXT),
      .WIN_STRIDE(`SEC_NEXT_TAPS)
  ) u_next (
      .clk          (clk),
      .reset        (reset),
      .cfg_rate     (cfg_rate),
      .txh_valid    (txh_valid),
      .txh_sym      (txh_next_sym),
      .swap_mark    (swap_mark),
      .swap_class   (swap_class),
      .coef_wr_valid(coef_wr_valid),
      .coef_wr_addr (coef_wr_addr),
      .coef_wr_data (coef_wr_data),
      .coef_wr_mask (coef_wr_mask),
      .coef_rd_valid(coef_rd_valid),
      .coef_rd_bank (coef_rd_bank),
      .coef_rd_addr (coef_rd_addr),
      .coef_rd_data (next_rd_data),
      .grp_index    (next_grp_index),
      .grp_rd_data  (next_grp_rd_data),
      .grp_wr_en    (next_grp_wr_en),
      .grp_wr_index (next_grp_wr_index),
      .grp_wr_data  (next_grp_wr_data),
      .replica_valid(next_valid),
      .replica      (next_replica)
  );

  sec_ffe #(
      .TAPS        (FFE_TAPS),
      .PRE         (FFE_PRE),
      .SWAP_SPAN   (SWAP_SPAN),
      .FLUSH       (FLUSH),
      .REPLICA_FRAC(REPLICA_FRAC),
      .ECHO_W      (ECHO_SUM_W),
      .NEXT_W      (NEXT_SUM_W),
      .REPLICA_W   (REPLICA_W)
  ) u_ffe (
      .clk          (clk),
      .reset        (reset),
      .cfg_rate     (cfg_rate),
      .ing_valid    (ing_valid),
      .ing_sample   (ing_sample),
      .echo_valid   (echo_valid),
      .echo_replica (echo_replica),
      .next_replica (next_replica),
      .swap_mark    (swap_mark),
      .swap_class   (swap_class),
      .coef_wr_valid(coef_wr_valid),
      .coef_wr_addr (coef_wr_addr),
      .coef_wr_data (coef_wr_data),
      .coef_wr_mask (coef_wr_mask),
      .coef_rd_valid(coef_rd_valid),
      .coef_rd_bank (coef_rd_bank),
      .coef_rd_addr (coef_rd_addr),
      .upd_en       (ffe_upd_en),
      .upd_main     (ffe_upd_main),
      .upd_negative (ffe_upd_negative),
      .upd_shift    (ffe_shift),
      .hold_en      (ffe_hold_en),
      .hold_keep    (ffe_hold_keep),
      .hold_drift   (ffe_hold_drift),
      .hold_ratio   (cfg_hold_ratio),
      .hold_value   (cfg_ffe_hold),
      .init_en      (ffe_init),
      .init_value   (cfg_ffe_init),
      .filt_shift   (cfg_filt_shift),
      .coef_rd_data (ffe_rd_data),
      .res_valid    (res_valid),
      .res_data     (res_data),
      .ffe_valid    (ffe_valid),
      .ffe_out      (ffe_out),
      .live_q       (ffe_live_q),
      .main_tap     (ffe_main_tap),
      .ovf_ffe      (ovf_ffe)
  );

  // FEXT runs on the partner's rebuilt sequence in the THP build and on the
  // decisions in the DFE build
  generate
    if (THP != 0) begin : g_rebuild
      sec_fext_rebuild u_rebuild (
          .clk          (clk),
          .reset        (reset),
          .track_state  (train_state == `SEC_ST_TRACK),
          .dec_valid    (dec_valid),
          .dec_level    (dec_level),
          .partner_set  (train_set),
          .operand_valid(operand_valid),
          .operand      (operand)
      );

      assign fext_valid = operand_valid;
      assign fext_in    = operand;
    end else begin : g_decisions
      assign operand_valid = 1'b0;
      assign operand       = {(PAIRS * OPERAND_W) {1'b0}};
      assign fext_valid    = dec_valid;
      assign fext_in       = dec_level;
    end
  endgenerate

  sec_fext #(
      .THP      (THP),
      .TAPS     (FEXT_TAPS),
      .PRE      (FFE_PRE),
      .SWAP_SPAN(SWAP_SPAN)
  ) u_fext (
      .clk          (clk),
      .reset        (reset),
      .cfg_rate     (cfg_rate),
      .dec_valid    (fext_valid),
      .dec_level    (fext_in),
      .ffe_valid    (ffe_valid),
      .swap_mark    (swap_mark),
      .swap_class   (swap_class),
      .coef_wr_valid(coef_wr_valid),
      .coef_wr_addr (coef_wr_addr),
      .coef_wr_data (coef_wr_data),
      .coef_wr_mask (coef_wr_mask),
      .coef_rd_valid(coef_rd_valid),
      .coef_rd_bank (coef_rd_bank),
      .coef_rd_addr (coef_rd_addr),
      .grp_index    (fext_grp_index),
      .grp_wr_en    (fext_grp_wr_en),
      .grp_wr_index (fext_grp_wr_index),
      .grp_wr_data  (fext_grp_wr_data),
      .coef_rd_data (fext_rd_data),
      .grp_rd_data  (fext_grp_rd_data),
      .fext_tail    (fext_tail),
      .fext_table   (fext_table),
      .fext_lag4    (fext_lag4),
      .ovf_fext     (ovf_fext)
  );

  sec_slicer #(
      .THP      (THP),
      .DFE_TAPS (DFE_TAPS),
      .FEXT_TAPS(FEXT_TAPS),
      .SWAP_SPAN(SWAP_SPAN),
      .FLUSH    (FLUSH)
  ) u_slicer (
      .clk             (clk),
      .reset           (reset),
      .cfg_rate        (cfg_rate),
      .cfg_pam2        (slice_pam2),
      .train_equalize  (train_state == `SEC_ST_EQUALIZE),
      .ffe_valid       (ffe_valid),
      .ffe_out         (ffe_out),
      .fext_tail       (fext_tail),
      .fext_table      (fext_table),
      .fext_lag4       (fext_lag4),
      .swap_mark       (swap_mark),
      .swap_class      (swap_class),
      .coef_wr_valid   (coef_wr_valid),
      .coef_wr_addr    (coef_wr_addr),
      .coef_wr_data    (coef_wr_data),
      .coef_wr_mask    (coef_wr_mask),
      .coef_rd_valid   (coef_rd_valid),
      .coef_rd_bank    (coef_rd_bank),
      .coef_rd_addr    (coef_rd_addr),
      .upd_en          (dfe_upd_en),
      .upd_negative    (dfe_upd_negative),
      .upd_shift       (dfe_upd_shift),
      .dfe_init        (dfe_init),
      .coef_rd_data    (slicer_rd_data),
      .dec_valid       (dec_valid),
      .dec_level       (dec_level),
      .m_decision_valid(m_decision_valid),
      .m_decision_data (m_decision_data),
      .slc_error       (slc_error),
      .train_set       (train_set),
      .ovf_slicer      (ovf_slicer),
      .ovf_train       (ovf_train)
  );

  sec_train #(
      .THP      (THP),
      .ECHO_TAPS(ECHO_TAPS)
  ) u_train (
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
      .cfg_exchange_len(cfg_exchange_len),
      .precoder_armed  (precoder_armed),
      .partner_armed   (partner_armed),
      .cmd_start       (cmd_start),
      .cmd_halt        (cmd_halt),
      .swap_pending    (swap_pending),
      .timing_lock     (timing_lock),
      .acq_retry_want  (acq_retry_want),
      .ing_valid       (ing_valid),
      .ing_sample      (ing_sample),
      .res_valid       (res_valid),
      .res_data        (res_data),
      .slc_valid       (m_decision_valid),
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
      .exchange_pass   (exchange_pass),
      .set_ready       (set_ready),
      .set_ready_event (set_ready_event),
      .acq_retry       (acq_retry),
      .lock_restart    (lock_restart),
      .snr             (snr),
      .mse             (mse),
      .res_power       (res_power),
      .error_power     (error_power),
      .res_armed       (res_armed),
      .error_armed     (error_armed)
  );

  sec_adapt #(
      .THP      (THP),
      .ECHO_TAPS(ECHO_TAPS),
      .NEXT_TAPS(NEXT_TAPS),
      .FEXT_TAPS(FEXT_TAPS),
      .FFE_TAPS (FFE_TAPS),
      .FFE_PRE  (FFE_PRE),
      .DFE_TAPS (DFE_TAPS)
  ) u_adapt (
      .clk              (clk),
      .reset            (reset),
      .cfg_rate         (cfg_rate),
      .cfg_freeze       (cfg_freeze),
      .cfg_filtered     (cfg_filtered),
      .cfg_master       (cfg_master),
      .cfg_ffe_hold_en  (cfg_ffe_hold_en),
      .cfg_hold_source  (cfg_hold_source),
      .cfg_hold_drift   (cfg_hold_drift),
      .timing_settled   (timing_settled),
      .timing_lock      (timing_lock),
      .cfg_clip_holdoff (cfg_clip_holdoff),
      .cfg_step         (cfg_step),
      .cfg_rule_enable  (cfg_rule_enable),
      .cfg_rule_echo    (cfg_rule_echo),
      .cfg_rule_next    (cfg_rule_next),
      .cfg_rule_cap     (cfg_rule_cap),
      .swap_pending     (swap_pending),
      .mm_drain         (mm_drain),
      .diag_hold        (diag_hold),
      .train_state      (train_state),
      .train_gear       (train_gear),
      .cfg_gain_gears   (cfg_gain_gears),
      .init_start       (init_start),
      .acq_retry        (acq_retry),
      .ing_valid        (ing_valid),
      .ing_clip         (ing_clip),
      .res_valid        (res_valid),
      .res_data         (res_data),
      .dec_valid        (dec_valid),
      .dec_level        (dec_level),
      .operand_valid    (operand_valid),
      .operand          (operand),
      .slc_valid        (m_decision_valid),
      .slc_error        (slc_error),
      .ffe_live_q       (ffe_live_q),
      .res_power        (res_power),
      .error_power      (error_power),
      .ffe_main_tap     (ffe_main_tap),
      .res_armed        (res_armed),
      .error_armed      (error_armed),
      .echo_grp_index   (echo_grp_index),
      .echo_grp_rd_data (echo_grp_rd_data),
      .echo_grp_wr_en   (echo_grp_wr_en),
      .echo_grp_wr_index(echo_grp_wr_index),
      .echo_grp_wr_data (echo_grp_wr_data),
      .next_grp_index   (next_grp_index),
      .next_grp_rd_data (next_grp_rd_data),
      .next_grp_wr_en   (next_grp_wr_en),
      .next_grp_wr_index(next_grp_wr_index),
      .next_grp_wr_data (next_grp_wr_data),
      .fext_grp_index   (fext_grp_index),
      .fext_grp_rd_data (fext_grp_rd_data),
      .fext_grp_wr_en   (fext_grp_wr_en),
      .fext_grp_wr_index(fext_grp_wr_index),
      .fext_grp_wr_data (fext_grp_wr_data),
      .rgr_group        (rgr_group),
      .rgr_lag          (rgr_lag),
      .rgr_echo         (rgr_echo),
      .rgr_next         (rgr_next),
      .ffe_upd_en       (ffe_upd_en),
      .ffe_upd_main     (ffe_upd_main),
      .ffe_upd_negative (ffe_upd_negative),
      .ffe_shift        (ffe_shift),
      .ffe_hold_en      (ffe_hold_en),
      .ffe_hold_keep    (ffe_hold_keep),
      .ffe_hold_drift   (ffe_hold_drift),
      .ffe_init         (ffe_init),
      .dfe_upd_en       (dfe_upd_en),
      .dfe_upd_negative (dfe_upd_negative),
      .dfe_upd_shift    (dfe_upd_shift),
      .dfe_init         (dfe_init),
      .thp_init         (thp_init),
      .cap_ahead        (cap_ahead),
      .cap_valid        (cap_valid),
      .cap_index        (cap_index),
      .ovf_cancel       (ovf_cancel),
      .ovf_fext         (ovf_fext_update),
      .adapt_frozen     (adapt_frozen)
  );

  sec_diag #(
      .ECHO_TAPS(ECHO_TAPS)
  ) u_diag (
      .clk                 (clk),
      .reset               (reset),
      .cfg_capture_first   (cfg_capture_first),
      .cfg_capture_count   (cfg_capture_count),
      .cfg_capture_pair    (cfg_capture_pair),
      .cmd_capture         (cmd_capture),
      .cap_ahead           (cap_ahead),
      .cap_valid           (cap_valid),
      .cap_index           (cap_index),
      .echo_grp_rd_data    (echo_grp_rd_data),
      .diag_hold           (diag_hold),
      .capture_busy        (capture_busy),
      .capture_done        (capture_done),
      .m_diag_data         (m_diag_data),
      .m_diag_valid        (m_diag_valid),
      .m_diag_ready        (m_diag_ready),
      .m_diag_startofpacket(m_diag_startofpacket),
      .m_diag_endofpacket  (m_diag_endofpacket),
      .m_diag_empty        (m_diag_empty)
  );

  sec_timing #(
      .THP(THP)
  ) u_timing (
      .clk             (clk),
      .reset           (reset),
      .cfg_master      (cfg_master),
      .cfg_timing_pairs(cfg_timing_pairs),
      .cfg_kp_shift    (cfg_kp_shift),
      .cfg_ki_shift    (cfg_ki_shift),
      .cfg_phase_master(cfg_phase_master),
      .cfg_lock_window (cfg_lock_window),
      .cfg_lock_mse    (cfg_lock_mse),
      .cfg_hold_live   (timing_hold_live),
      .train_state     (train_state),
      .train_gear      (train_gear),
      .cfg_gain_gears  (cfg_gain_gears),
      .mse             (mse),
      .cfg_acq_limit   (cfg_acq_limit),
      .acq_retry       (acq_retry),
      .lock_restart    (lock_restart),
      .dec_level       (dec_level),
      .slc_valid       (m_decision_valid),
      .slc_decision    (m_decision_data),
      .phase_code      (phase_code),
      .timing_lock     (timing_lock),
      .lock_lost       (lock_lost),
      .timing_settled  (timing_settled),
      .ovf_timing      (ovf_timing),
      .acq_retry_want  (acq_retry_want),
      .acq_retries     (acq_retries)
  );

endmodule
