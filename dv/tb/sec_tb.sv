// Senecio-EC top-level testbench
`timescale 1ns / 1ps
`include "sec_defs.vh"

module sec_tb #(
    parameter int THP       = 0,
    parameter int ECHO_TAPS = `SEC_ECHO_TAPS,
    parameter int NEXT_TAPS = `SEC_NEXT_TAPS,
    parameter int FEXT_TAPS = `SEC_FEXT_TAPS,
    parameter int FFE_TAPS  = `SEC_FFE_TAPS,
    parameter int FFE_PRE   = `SEC_FFE_PRE,
    parameter int DFE_TAPS  = `SEC_DFE_TAPS
);

  localparam int PAIRS = `SEC_PAIRS;
  localparam int SAMPLE_W = `SEC_PAIRS * `SEC_SAMPLE_W;
  localparam int TXSYM_W = `SEC_PAIRS * `SEC_SYM_IDX_W;
  localparam int TXDAC_W = `SEC_PAIRS * `SEC_TXDAC_W;
  localparam int DECISION_W = `SEC_PAIRS * `SEC_DEC_W;
  localparam int FLUSH = ECHO_TAPS + `SEC_FLUSH_EXTRA;

  // Clock and reset
  logic clk = 1'b0;
  logic reset = 1'b1;
  logic reset_req = 1'b0;
  longint unsigned cycle = 0;

  always #1.25 clk = ~clk;
  always @(posedge clk) cycle <= cycle + 1;

  // Symbol cadence
  bit   stream_on = 1'b0;
  bit   half_rate = 1'b0;
  bit   cadence_odd = 1'b0;
  bit   drop_txsym = 1'b0;
  bit   extra_beat = 1'b0;
  logic beat_next;

  // extra_beat sends in the odd cycle of 200 MBd as well, which is off the cadence
  assign beat_next = stream_on && (!(half_rate && cadence_odd) || extra_beat);

  always @(posedge clk) cadence_odd <= stream_on && half_rate && !cadence_odd;

  // Line models
  logic [TXSYM_W-1:0] pcs_symbols;
  logic signed [`SEC_LEVEL_W-1:0] far_levels[PAIRS];
  logic signed [`SEC_TXDAC_W-1:0] far_words[PAIRS];
  logic [`SEC_PHASE_W-1:0] far_phase;
  int far_slip;
  longint line_signal[PAIRS];
  logic [SAMPLE_W-1:0] adc_sample;

  logic [`SEC_PHASE_W-1:0] phase_code;
  logic [`SEC_STATE_W-1:0] train_state;
  logic retrain_req;
  logic m_txdac_valid;
  logic [TXDAC_W-1:0] m_txdac_data;

  sec_pcs_model u_pcs (
      .clk        (clk),
      .step       (beat_next),
      .train_state(train_state),
      .symbols    (pcs_symbols)
  );

  sec_far_tx_model u_far (
      .clk        (clk),
      .step       (beat_next),
      .train_state(train_state),
      .levels     (far_levels),
      .words      (far_words)
  );

  sec_phase_interp_model u_interp (
      .clk       (clk),
      .reset     (reset),
      .step      (beat_next),
      .phase_code(phase_code),
      .phase     (far_phase),
      .slip      (far_slip)
  );

  sec_cable_model u_cable (
      .clk        (clk),
      .step       (beat_next),
      .far_words  (far_words),
      .phase      (far_phase),
      .slip       (far_slip),
      .tx_valid   (m_txdac_valid),
      .tx_data    (m_txdac_data),
      .line_signal(line_signal)
  );

  sec_adc_model u_adc (
      .clk   (clk),
      .step  (beat_next),
      .line_signal(line_signal),
      .sample(adc_sample)
  );

  // Directed samples replace the ADC while pattern_on is set
  bit pattern_on = 1'b0;
  logic [SAMPLE_W-1:0] pattern[$];
  int unsigned pattern_index = 0;
  logic [SAMPLE_W-1:0] sample_next;

  always_comb begin
    if (!pattern_on) sample_next = adc_sample;
    else if (pattern_index < pattern.size()) sample_next = pattern[pattern_index];
    else sample_next = '0;
  end

  always @(posedge clk) if (pattern_on && beat_next) pattern_index <= pattern_index + 1;

  // Streaming ports
  logic s_sample_valid;
  logic [SAMPLE_W-1:0] s_sample_data;
  logic s_txsym_valid;
  logic [TXSYM_W-1:0] s_txsym_data;
  logic m_decision_valid;
  logic [DECISION_W-1:0] m_decision_data;

  sec_avst_source #(
      .DATA_W(SAMPLE_W),
      .SEED  (101)
  ) u_sample_source (
      .clk      (clk),
      .send     (beat_next),
      .send_data(sample_next),
      .valid    (s_sample_valid),
      .data     (s_sample_data)
  );

  sec_avst_source #(
      .DATA_W(TXSYM_W),
      .SEED  (202)
  ) u_txsym_source (
      .clk      (clk),
      .send     (beat_next && !drop_txsym),
      .send_data(pcs_symbols),
      .valid    (s_txsym_valid),
      .data     (s_txsym_data)
  );

  sec_avst_sink #(
      .DATA_W(DECISION_W)
  ) u_decision_sink (
      .clk  (clk),
      .valid(m_decision_valid),
      .data (m_decision_data)
  );

  sec_avst_sink #(
      .DATA_W(TXDAC_W)
  ) u_txdac_sink (
      .clk  (clk),
      .valid(m_txdac_valid),
      .data (m_txdac_data)
  );

  // Management port
  logic [`SEC_MM_ADDR_W-1:0] s_mm_address;
  logic s_mm_read;
  logic s_mm_write;
  logic [`SEC_MM_DATA_W-1:0] s_mm_writedata;
  logic [`SEC_MM_BE_W-1:0] s_mm_byteenable;
  logic [`SEC_MM_BURST_W-1:0] s_mm_burstcount;
  logic s_mm_waitrequest;
  logic [`SEC_MM_DATA_W-1:0] s_mm_readdata;
  logic s_mm_readdatavalid;
  logic [1:0] s_mm_response;
  logic s_mm_writeresponsevalid;
  logic irq;

  sec_avmm_master_bfm #(
      .ADDR_W(`SEC_MM_ADDR_W),
      .SEED  (303)
  ) u_mm (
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
      .ADDR_W     (`SEC_MM_ADDR_W),
      .MAX_PENDING(`SEC_MM_MAX_PENDING),
      .ALLOWANCE  (`SEC_MM_ALLOWANCE),
      .MAX_BURST  (`SEC_MM_MAX_BURST)
  ) u_mm_monitor (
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

  // Diagnostics port
  logic [`SEC_DIAG_DATA_W-1:0] m_diag_data;
  logic m_diag_valid;
  logic m_diag_ready;
  logic m_diag_startofpacket;
  logic m_diag_endofpacket;
  logic [`SEC_DIAG_EMPTY_W-1:0] m_diag_empty;

  sec_avst_ready_sink #(
      .DATA_W (`SEC_DIAG_DATA_W),
      .EMPTY_W(`SEC_DIAG_EMPTY_W),
      .SEED   (404)
  ) u_diag_sink (
      .clk          (clk),
      .reset        (reset),
      .data         (m_diag_data),
      .valid        (m_diag_valid),
      .ready        (m_diag_ready),
      .startofpacket(m_diag_startofpacket),
      .endofpacket  (m_diag_endofpacket),
      .empty        (m_diag_empty)
  );

  sec_top #(
      .THP      (THP),
      .ECHO_TAPS(ECHO_TAPS),
      .NEXT_TAPS(NEXT_TAPS),
      .FEXT_TAPS(FEXT_TAPS),
      .FFE_TAPS (FFE_TAPS),
      .FFE_PRE  (FFE_PRE),
      .DFE_TAPS (DFE_TAPS)
  ) dut (
      .clk                    (clk),
      .reset                  (reset),
      .reset_req              (reset_req),
      .s_sample_valid         (s_sample_valid),
      .s_sample_data          (s_sample_data),
      .s_txsym_valid          (s_txsym_valid),
      .s_txsym_data           (s_txsym_data),
      .m_txdac_valid          (m_txdac_valid),
      .m_txdac_data           (m_txdac_data),
      .m_decision_valid       (m_decision_valid),
      .m_decision_data        (m_decision_data),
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
      .m_diag_data            (m_diag_data),
      .m_diag_valid           (m_diag_valid),
      .m_diag_ready           (m_diag_ready),
      .m_diag_startofpacket   (m_diag_startofpacket),
      .m_diag_endofpacket     (m_diag_endofpacket),
      .m_diag_empty           (m_diag_empty),
      .phase_code             (phase_code),
      .train_state            (train_state),
      .retrain_req            (retrain_req)
  );

  // Beats since the last reset
  longint unsigned sample_cycles[$];
  longint unsigned txsym_cycles [$];

  always @(posedge clk) begin
    if (reset) begin
      sample_cycles.delete();
      txsym_cycles.delete();
    end else begin
      if (s_sample_valid) sample_cycles.push_back(cycle);
      if (s_txsym_valid) txsym_cycles.push_back(cycle);
    end
  end

  // Trace
  int trace_fd = 0;
  logic irq_traced = 1'b0;
  logic reset_req_traced = 1'b0;
  logic reset_traced = 1'b1;
  logic [`SEC_STATE_W-1:0] state_traced = '0;
  logic [`SEC_PHASE_W-1:0] phase_traced = '0;

  task automatic trace_open(string path);
    trace_fd = $fopen(path, "w");
    if (trace_fd == 0) $fatal(1, "cannot write trace %s", path);
    $fwrite(trace_fd, "P THP %0h\n", THP);
    $fwrite(trace_fd, "P WRITE_RESPONSES 1\n");
    $fwrite(trace_fd, "P ECHO_TAPS %0h\n", ECHO_TAPS);
    $fwrite(trace_fd, "P NEXT_TAPS %0h\n", NEXT_TAPS);
    $fwrite(trace_fd, "P FEXT_TAPS %0h\n", FEXT_TAPS);
    $fwrite(trace_fd, "P FFE_TAPS %0h\n", FFE_TAPS);
    $fwrite(trace_fd, "P FFE_PRE %0h\n", FFE_PRE);
    $fwrite(trace_fd, "P DFE_TAPS %0h\n", DFE_TAPS);
    u_mm.trace_fd = trace_fd;
  endtask

  // The end record names the last cycle whose records are written
  task automatic trace_close();
    if (trace_fd == 0) return;
    #0.1;
    $fwrite(trace_fd, "E %0d\n", cycle - 1);
    u_mm.trace_fd = 0;
    $fclose(trace_fd);
    trace_fd = 0;
  endtask

  always @(posedge clk) begin
    if (trace_fd != 0) begin
      if (reset) $fwrite(trace_fd, "R %0d\n", cycle);
      if (s_sample_valid || s_txsym_valid)
        $fwrite(
            trace_fd,
            "I %0d %0d %h %0d %h\n",
            cycle,
            s_sample_valid,
            s_sample_data,
            s_txsym_valid,
            s_txsym_data
        );
      if (m_decision_valid) $fwrite(trace_fd, "O %0d %h\n", cycle, m_decision_data);
      if (m_txdac_valid) $fwrite(trace_fd, "X %0d %h\n", cycle, m_txdac_data);
      if (irq !== irq_traced) $fwrite(trace_fd, "Q %0d %0d\n", cycle, irq);
      if (reset_req !== reset_req_traced) $fwrite(trace_fd, "Z %0d %0d\n", cycle, reset_req);
      if (!reset && (reset_traced || train_state !== state_traced))
        $fwrite(trace_fd, "T %0d %h\n", cycle, train_state);
      if (retrain_req) $fwrite(trace_fd, "Y %0d\n", cycle);
      if (!reset && (reset_traced || phase_code !== phase_traced))
        $fwrite(trace_fd, "H %0d %h\n", cycle, phase_code);
      if (!reset && m_diag_valid)
        $fwrite(
            trace_fd,
            "G %0d %h %0d %0d %0d\n",
            cycle,
            m_diag_data,
            m_diag_startofpacket,
            m_diag_endofpacket,
            m_diag_empty
        );
    end
    irq_traced <= irq;
    reset_req_traced <= reset_req;
    reset_traced <= reset;
    state_traced <= train_state;
    phase_traced <= phase_code;
  end

  // Far-end levels by beat since reset, for the symbol error count
  logic [`SEC_PAIRS*`SEC_LEVEL_W-1:0] far_sent[$];

  always @(posedge clk) begin
    if (reset) far_sent.delete();
    else if (beat_next)
      far_sent.push_back({far_levels[3], far_levels[2], far_levels[1], far_levels[0]});
  end

  // Management port log with +mm_log
  bit mm_log = 1'b0;

  initial mm_log = $test$plusargs("mm_log");

  always @(posedge clk) begin
    if (mm_log && (s_mm_read || s_mm_write || s_mm_readdatavalid || s_mm_writeresponsevalid))
      $display(
          "mm %0d: rd %b wr %b wait %b addr %h burst %0d wdata %h | rdv %b rdata %h wrv %b resp %b",
          cycle,
          s_mm_read,
          s_mm_write,
          s_mm_waitrequest,
          s_mm_address,
          s_mm_burstcount,
          s_mm_writedata,
          s_mm_readdatavalid,
          s_mm_readdata,
          s_mm_writeresponsevalid,
          s_mm_response
      );
  end

  // Watchdog
  longint unsigned max_cycles = 200000;

  always @(posedge clk) begin
    if (cycle >= max_cycles) begin
      if (trace_fd != 0) $fclose(trace_fd);
      $fatal(1, "watchdog: no end after %0d cycles", max_cycles);
    end
  end

  `include "sec_tb_tasks.svh"
  `include "sec_tb_regs.svh"
  `include "sec_tb_tests.svh"
  `include "sec_tb_train.svh"
  `include "sec_tb_startup.svh"
  `include "sec_tb_track.svh"
  `include "sec_tb_irq.svh"
  `include "sec_tb_diag.svh"
  `include "sec_tb_thp.svh"
  `include "sec_tb_adaptcfg.svh"
  `include "sec_tb_errors.svh"
  `include "sec_tb_rate.svh"
  `include "sec_tb_armsweep.svh"

endmodule
