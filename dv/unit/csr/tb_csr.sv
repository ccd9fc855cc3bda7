// Unit testbench of the management port
`timescale 1ns / 1ps
`include "sec_defs.vh"

module tb_csr #(
    parameter int THP       = 0,
    parameter int ECHO_TAPS = `SEC_ECHO_TAPS,
    parameter int NEXT_TAPS = `SEC_NEXT_TAPS,
    parameter int FEXT_TAPS = `SEC_FEXT_TAPS,
    parameter int FFE_TAPS  = `SEC_FFE_TAPS,
    parameter int FFE_PRE   = `SEC_FFE_PRE,
    parameter int DFE_TAPS  = `SEC_DFE_TAPS
);

  localparam int PAIRS = `SEC_PAIRS;
  localparam int ADDR_W = `SEC_MM_ADDR_W;
  localparam int WINDOW = 1 << `SEC_WIN_OFS_W;
  localparam int RD_LAT = `SEC_COEF_RD_LAT;

  // Clock, reset and cycle count
  logic clk = 1'b0;
  logic reset = 1'b1;
  logic reset_req = 1'b0;
  longint unsigned cycle = 0;
  longint unsigned watchdog = 0;
  int errors = 0;

  always #1.25 clk = ~clk;
  always @(posedge clk) cycle <= cycle + 1;

  always @(posedge clk) begin
    if (watchdog != 0 && cycle >= watchdog)
      $fatal(1, "watchdog: test still running at cycle %0d", cycle);
  end

  function automatic void fail(string message);
    errors++;
    $error("cycle %0d: %s", cycle, message);
  endfunction

  // Symbol cadence
  bit stream_on = 1'b0;
  bit half_rate = 1'b0;
  logic sym_valid = 1'b0;
  longint unsigned beat_cycle[$];

  always @(posedge clk) begin
    if (!stream_on) sym_valid <= 1'b0;
    else if (half_rate) sym_valid <= !sym_valid;
    else sym_valid <= 1'b1;
    if (reset) beat_cycle.delete();
    else if (sym_valid) beat_cycle.push_back(cycle);
  end

  // Inputs from the other units
  logic init_busy;
  logic capture_busy = 1'b0;
  logic timing_lock = 1'b0;
  logic adapt_frozen = 1'b0;
  logic [2:0] train_state = 3'd0;
  logic exchange_pass = 1'b0;
  logic set_ready = 1'b0;
  logic [19:0] cfg_exchange_len;
  logic partner_armed;
  logic precoder_armed;
  logic [6:0] phase_now = 7'd0;
  logic [`SEC_ACQ_RETRIES_W-1:0] acq_retries = '0;
  logic [PAIRS*16-1:0] snr = '0;
  logic [PAIRS*24-1:0] mse = '0;
  logic ing_valid = 1'b0;
  logic [PAIRS-1:0] ing_clip = '0;
  logic [`SEC_IRQ_W-1:0] event_bits = '0;

  // Avalon-MM
  logic [ADDR_W-1:0] s_mm_address;
  logic s_mm_read;
  logic s_mm_write;
  logic [31:0] s_mm_writedata;
  logic [3:0] s_mm_byteenable;
  logic [7:0] s_mm_burstcount;
  logic s_mm_waitrequest;
  logic [31:0] s_mm_readdata;
  logic s_mm_readdatavalid;
  logic [1:0] s_mm_response;
  logic s_mm_writeresponsevalid;
  logic irq;

  sec_avmm_master_bfm #(
      .ADDR_W(ADDR_W),
      .SEED  (11)
  ) u_bfm (
      .clk                 (clk),
      .reset               (reset),
      .m_address           (s_mm_address),
      .m_read              (s_mm_read),
      .m_write             (s_mm_write),
      .m_writedata         (s_mm_writedata),
      .m_byteenable        (s_mm_byteenable),
      .m_burstcount        (s_mm_burstcount),
      .m_waitrequest       (s_mm_waitrequest),
      .m_readdata          (s_mm_readdata),
      .m_readdatavalid     (s_mm_readdatavalid),
      .m_response          (s_mm_response),
      .m_writeresponsevalid(s_mm_writeresponsevalid)
  );

  sec_avmm_monitor #(
      .ADDR_W(ADDR_W)
  ) u_monitor (
      .clk               (clk),
      .reset             (reset),
      .address           (s_mm_address),
      .read              (s_mm_read),
      .write             (s_mm_write),
      .writedata         (s_mm_writedata),
      .byteenable        (s_mm_byteenable),
      .burstcount        (s_mm_burstcount),
      .waitrequest       (s_mm_waitrequest),
      .readdata          (s_mm_readdata),
      .readdatavalid     (s_mm_readdatavalid),
      .response          (s_mm_response),
      .writeresponsevalid(s_mm_writeresponsevalid)
  );

  // Device under test
  logic coef_wr_valid;
  logic [11:0] coef_wr_addr;
  logic [17:0] coef_wr_data;
  logic [2:0] coef_wr_mask;
  logic coef_rd_valid;
  logic coef_rd_bank;
  logic [11:0] coef_rd_addr;
  logic [17:0] coef_rd_data;
  logic swap_mark;
  logic [1:0] swap_class;
  logic swap_pending;
  logic swap_freeze;
  logic cmd_start;
  logic cmd_halt;
  logic cmd_capture;
  logic mm_drain;

  logic cfg_rate;
  logic cfg_master;
  logic cfg_auto_start;
  logic cfg_auto_retrain;
  logic cfg_freeze;
  logic cfg_quiet;
  logic cfg_filtered;
  logic [PAIRS*`SEC_OFFSET_W-1:0] cfg_offset;
  logic [PAIRS*`SEC_GAIN_W-1:0] cfg_gain;
  logic [PAIRS*`SEC_BULK_W-1:0] cfg_bulk;
  logic [PAIRS*`SEC_ALIGN_W-1:0] cfg_align;
  logic [8:0] cfg_clip_level;
  logic [15:0] cfg_clip_holdoff;
  logic [19:0] cfg_cancel_len;
  logic [19:0] cfg_equalize_len;
  logic [59:0] cfg_gear_len;
  logic [`SEC_GEAR_W-1:0] cfg_gain_gears;
  logic [4:0] cfg_cancel_check;
  logic [23:0] cfg_mse_eq;
  logic [23:0] cfg_mse_div;
  logic [19:0] cfg_div_count;
  logic [3:0] cfg_mse_leak;
  logic [17:0] cfg_ffe_hold;
  logic cfg_ffe_hold_en;
  logic cfg_hold_source;
  logic cfg_hold_drift;
  logic [`SEC_HOLD_RATIO_W-1:0] cfg_hold_ratio;
  logic [17:0] cfg_ffe_init;
  logic [`SEC_FILT_SHIFT_W-1:0] cfg_filt_shift;
  logic [3:0] cfg_timing_pairs;
  logic [4:0] cfg_kp_shift;
  logic [4:0] cfg_ki_shift;
  logic [6:0] cfg_phase_master;
  logic [15:0] cfg_lock_window;
  logic [19:0] cfg_lock_limit;
  logic [`SEC_ACQ_LIMIT_W-1:0] cfg_acq_limit;
  logic [8:0] cfg_capture_first;
  logic [8:0] cfg_capture_count;
  logic [1:0] cfg_capture_pair;
  logic [`SEC_STEP_REGS*32-1:0] cfg_step;

  sec_csr #(
      .THP      (THP),
      .ECHO_TAPS(ECHO_TAPS),
      .NEXT_TAPS(NEXT_TAPS),
      .FEXT_TAPS(FEXT_TAPS),
      .FFE_TAPS (FFE_TAPS),
      .FFE_PRE  (FFE_PRE),
      .DFE_TAPS (DFE_TAPS)
  ) u_dut (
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
      .sym_valid              (sym_valid),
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
      .cfg_acq_limit          (cfg_acq_limit),
      .cfg_capture_first      (cfg_capture_first),
      .cfg_capture_count      (cfg_capture_count),
      .cfg_capture_pair       (cfg_capture_pair),
      .cfg_step               (cfg_step),
      .cmd_start              (cmd_start),
      .cmd_halt               (cmd_halt),
      .cmd_capture            (cmd_capture),
      .mm_drain               (mm_drain),
      .init_busy              (init_busy),
      .init_due               (1'b0),
      .capture_busy           (capture_busy),
      .timing_lock            (timing_lock),
      .adapt_frozen           (adapt_frozen),
      .train_state            (train_state),
      .phase_now              (phase_now),
      .snr                    (snr),
      .mse                    (mse),
      .acq_retries            (acq_retries),
      .ing_valid              (ing_valid),
      .ing_clip               (ing_clip),
      .cadence_err            (event_bits[`SEC_IRQ_CADENCE]),
      .ovf_ingress            (event_bits[`SEC_IRQ_OVF_INGRESS]),
      .ovf_cancel             (event_bits[`SEC_IRQ_OVF_CANCEL]),
      .ovf_fext               (event_bits[`SEC_IRQ_OVF_FEXT]),
      .ovf_ffe                (event_bits[`SEC_IRQ_OVF_FFE]),
      .ovf_slicer             (event_bits[`SEC_IRQ_OVF_SLICER]),
      .ovf_thp                (event_bits[`SEC_IRQ_OVF_THP]),
      .train_fail             (event_bits[`SEC_IRQ_TRAIN_FAIL]),
      .diverge                (event_bits[`SEC_IRQ_DIVERGE]),
      .train_done             (event_bits[`SEC_IRQ_TRAIN_DONE]),
      .lock_lost              (event_bits[`SEC_IRQ_LOCK_LOST]),
      .capture_done           (event_bits[`SEC_IRQ_CAPTURE_DONE]),
      .ovf_timing             (event_bits[`SEC_IRQ_OVF_TIMING]),
      .exchange_pass          (exchange_pass),
      .set_ready              (set_ready),
      .set_ready_event        (event_bits[`SEC_IRQ_SET_READY]),
      .cfg_exchange_len       (cfg_exchange_len),
      .partner_armed          (partner_armed),
      .precoder_armed         (precoder_armed)
  );

  // Coefficient storage model: both banks, shadow written through lane
  // masks, reads answered exactly RD_LAT cycles later.
  logic [17:0] live_bank[0:WINDOW-1];
  logic [17:0] shadow_bank[0:WINDOW-1];
  logic [17:0] read_pipe[1:RD_LAT];
  longint unsigned coef_writes = 0;
  longint unsigned coef_reads = 0;

  always @(posedge clk) begin
    logic [17:0] word;
    logic [17:0] lane_mask;
    read_pipe[1] <= coef_rd_valid ? (coef_rd_bank ? shadow_bank[coef_rd_addr] : live_bank[coef_rd_addr]) : 18'd0;
    for (int stage = 2; stage <= RD_LAT; stage++) read_pipe[stage] <= read_pipe[stage-1];
    if (!reset && coef_wr_valid) begin
      coef_writes++;
      if (!ref_window_mapped(int'(coef_wr_addr)))
        fail($sformatf("coefficient write to unmapped offset %h", coef_wr_addr));
      lane_mask = {{2{coef_wr_mask[2]}}, {8{coef_wr_mask[1]}}, {8{coef_wr_mask[0]}}};
      word = shadow_bank[coef_wr_addr];
      shadow_bank[coef_wr_addr] <= (word & ~lane_mask) | (coef_wr_data & lane_mask);
    end
    if (!reset && coef_rd_valid) begin
      coef_reads++;
      if (!ref_window_mapped(int'(coef_rd_addr), !coef_rd_bank))
        fail($sformatf("coefficient read of unmapped offset %h", coef_rd_addr));
    end
    if (!reset && swap_mark) swap_banks(swap_class);
  end

  assign coef_rd_data = read_pipe[RD_LAT];

  function automatic void swap_banks(logic [1:0] swap_class_now);
    logic [17:0] word;
    for (int offset = 0; offset < WINDOW; offset++) begin
      bit precoder = (offset >= 'hD00 && offset < 'hD60);
      bit training = (offset >= 'hD80 && offset < 'hDE0);
      if ((precoder && swap_class_now[1]) || (!precoder && !training && swap_class_now[0])) begin
        word = live_bank[offset];
        live_bank[offset] = shadow_bank[offset];
        shadow_bank[offset] = word;
      end
    end
  endfunction

  `include "csr_ref.svh"

  // INIT and IDLE cancel an armed precoder swap, and INIT clears LINK
  always @(posedge clk) begin
    if (train_state == `SEC_ST_INIT || train_state == `SEC_ST_IDLE) ref_armed = 1'b0;
    if (train_state == `SEC_ST_INIT) ref_rw['h04E] = 32'h0;
  end
  `include "csr_tests.svh"

endmodule
