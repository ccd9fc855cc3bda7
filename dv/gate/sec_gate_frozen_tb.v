// Gate-level frozen run on the mid cable at 400 MBd, for Icarus
`timescale 1ns / 1ps
`include "sec_defs.vh"

module sec_gate_frozen_tb;

  // Sizes and stream lengths of the generated case
  `include "gate_case.vh"

  localparam SAMPLE_BITS = `SEC_PAIRS * `SEC_SAMPLE_W;
  localparam TXSYM_BITS = `SEC_PAIRS * `SEC_SYM_IDX_W;
  localparam DECISION_BITS = `SEC_PAIRS * `SEC_DEC_W;
  localparam TXDAC_BITS = `SEC_PAIRS * `SEC_TXDAC_W;
  localparam MM_WORD_W = 56;
  localparam STREAM_WORD_W = 56;
  localparam RESET_CYCLES = 16;
  localparam REPLY_WAIT = 64;
  localparam STREAM_START_WAIT = 8;
  localparam PIPELINE_BEATS = `SEC_LAT_CYCLES + 4;

  reg clk = 1'b0;
  reg reset = 1'b1;
  reg reset_req = 1'b0;
  reg s_sample_valid = 1'b0;
  reg [SAMPLE_BITS-1:0] s_sample_data = 0;
  reg s_txsym_valid = 1'b0;
  reg [TXSYM_BITS-1:0] s_txsym_data = 0;
  reg [`SEC_MM_ADDR_W-1:0] s_mm_address = 0;
  reg s_mm_read = 1'b0;
  reg s_mm_write = 1'b0;
  reg [`SEC_MM_DATA_W-1:0] s_mm_writedata = 0;
  reg [`SEC_MM_BE_W-1:0] s_mm_byteenable = {`SEC_MM_BE_W{1'b1}};
  reg [`SEC_MM_BURST_W-1:0] s_mm_burstcount = 1;
  reg m_diag_ready = 1'b1;

  wire m_txdac_valid;
  wire [TXDAC_BITS-1:0] m_txdac_data;
  wire m_decision_valid;
  wire [DECISION_BITS-1:0] m_decision_data;
  wire s_mm_waitrequest;
  wire [`SEC_MM_DATA_W-1:0] s_mm_readdata;
  wire s_mm_readdatavalid;
  wire [1:0] s_mm_response;
  wire s_mm_writeresponsevalid;
  wire irq;
  wire [`SEC_DIAG_DATA_W-1:0] m_diag_data;
  wire m_diag_valid;
  wire m_diag_startofpacket;
  wire m_diag_endofpacket;
  wire [`SEC_DIAG_EMPTY_W-1:0] m_diag_empty;
  wire [`SEC_PHASE_W-1:0] phase_code;
  wire [`SEC_STATE_W-1:0] train_state;
  wire retrain_req;

  // The netlist has its sizes built in
  sec_top dut (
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

  always #1.25 clk = ~clk;

  // Stimulus from the model
  reg [MM_WORD_W-1:0] mm_words[0:MM_BEATS-1];
  reg [STREAM_WORD_W-1:0] stream_words[0:STREAM_BEATS-1];
  reg [8*256-1:0] case_dir;
  reg [8*256-1:0] trace_path;
  integer trace_fd = 0;
  integer file_check;
  reg file_found;

  initial begin
    if (!$value$plusargs("case=%s", case_dir)) begin
      $display("FAIL gate frozen: no +case=<dir>");
      $finish;
    end
    if (!$value$plusargs("trace=%s", trace_path)) begin
      $display("FAIL gate frozen: no +trace=<file>");
      $finish;
    end
    file_check = $fopen({case_dir, "/mm.hex"}, "r");
    if (file_check != 0) $fclose(file_check);
    file_found = file_check != 0;
    file_check = $fopen({case_dir, "/stream.hex"}, "r");
    if (file_check != 0) $fclose(file_check);
    if (!file_found || file_check == 0) begin
      $display("FAIL gate frozen: no mm.hex or stream.hex in %0s", case_dir);
      $finish;
    end
    $readmemh({case_dir, "/mm.hex"}, mm_words);
    $readmemh({case_dir, "/stream.hex"}, stream_words);
    if (^mm_words[MM_BEATS-1] === 1'bx || ^stream_words[STREAM_BEATS-1] === 1'bx) begin
      $display("FAIL gate frozen: stimulus files in %0s short or missing", case_dir);
      $finish;
    end
    trace_fd = $fopen(trace_path, "w");
    if (trace_fd == 0) begin
      $display("FAIL gate frozen: cannot write %0s", trace_path);
      $finish;
    end
    $fwrite(trace_fd, "P THP %0h\n", THP);
    $fwrite(trace_fd, "P WRITE_RESPONSES 1\n");
    $fwrite(trace_fd, "P ECHO_TAPS %0h\n", ECHO_TAPS);
    $fwrite(trace_fd, "P NEXT_TAPS %0h\n", NEXT_TAPS);
    $fwrite(trace_fd, "P FEXT_TAPS %0h\n", FEXT_TAPS);
    $fwrite(trace_fd, "P FFE_TAPS %0h\n", FFE_TAPS);
    $fwrite(trace_fd, "P FFE_PRE %0h\n", FFE_PRE);
    $fwrite(trace_fd, "P DFE_TAPS %0h\n", DFE_TAPS);
  end

  // Cycle k is the rising edge numbered k from the start. Inputs for edge k
  // are driven at the falling edge before it and every output is sampled
  // just after, so the gate netlist's zero-delay cells race with nothing.
  integer cycle = 0;
  always @(posedge clk) cycle <= cycle + 1;

  // Control outputs
  wire [`SEC_DIAG_EMPTY_W+`SEC_PHASE_W+`SEC_STATE_W+12-1:0] control = {
    m_txdac_valid,
    m_decision_valid,
    s_mm_waitrequest,
    s_mm_readdatavalid,
    s_mm_response,
    s_mm_writeresponsevalid,
    irq,
    m_diag_valid,
    m_diag_startofpacket,
    m_diag_endofpacket,
    m_diag_empty,
    phase_code,
    train_state,
    retrain_req
  };

  reg m_mm_taken = 1'b0;
  reg first_beat = 1'b0;
  reg awaiting_reply = 1'b0;
  reg stream_on = 1'b0;
  integer beat_offset = 0;
  integer mm_index = 0;
  integer burst_left = 0;
  integer stream_index = 0;
  integer wait_count;

  integer errors = 0;
  integer unknown_early = 0;
  integer decision_beats = 0;
  integer txdac_beats = 0;

  task fail;
    input [8*80-1:0] what;
    begin
      errors = errors + 1;
      if (errors <= 20) $display("FAIL cycle %0d: %0s", cycle, what);
    end
  endtask

  // Unknown bits are traced as 0, where the checks below allow them at all
  function [DECISION_BITS-1:0] known;
    input [DECISION_BITS-1:0] word;
    integer bit_index;
    begin
      for (bit_index = 0; bit_index < DECISION_BITS; bit_index = bit_index + 1) begin
        known[bit_index] = word[bit_index] === 1'b1;
      end
    end
  endfunction

  // Trace records and unknown-value checks, one set per cycle
  reg traced_irq = 1'b0;
  reg traced_reset = 1'b1;
  reg [`SEC_STATE_W-1:0] traced_state = 0;
  reg [`SEC_PHASE_W-1:0] traced_phase = 0;
  reg [8*80-1:0] message;

  task sample_outputs;
    begin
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

      // The first reset edge has not yet been seen in cycle 0
      if (cycle > 0) begin
        if (^control === 1'bx) begin
          $sformat(message, "control output unknown (%b)", control);
          fail(message);
        end
        if (m_decision_valid === 1'b1) begin
          // Decisions below SEC_FLUSH come from unreset chain registers
          if (^m_decision_data === 1'bx) begin
            if (decision_beats >= FLUSH + FFE_PRE) fail("decision data unknown past the flush");
            else unknown_early = unknown_early + 1;
          end
          $fwrite(trace_fd, "O %0d %h\n", cycle, known(m_decision_data));
          if (!reset) decision_beats = decision_beats + 1;
        end
        if (m_txdac_valid === 1'b1) begin
          if (^m_txdac_data === 1'bx) fail("line-driver word unknown");
          $fwrite(trace_fd, "X %0d %h\n", cycle, m_txdac_data);
          if (!reset) txdac_beats = txdac_beats + 1;
        end
        if (irq !== traced_irq) $fwrite(trace_fd, "Q %0d %0d\n", cycle, irq);
        if (!reset && (traced_reset || train_state !== traced_state))
          $fwrite(trace_fd, "T %0d %h\n", cycle, train_state);
        if (retrain_req === 1'b1) $fwrite(trace_fd, "Y %0d\n", cycle);
        if (!reset && (traced_reset || phase_code !== traced_phase))
          $fwrite(trace_fd, "H %0d %h\n", cycle, phase_code);
        if (!reset && m_diag_valid === 1'b1) begin
          if (^m_diag_data === 1'bx) fail("diagnostics data unknown");
          $fwrite(trace_fd, "G %0d %h %0d %0d %0d\n", cycle, m_diag_data, m_diag_startofpacket,
                  m_diag_endofpacket, m_diag_empty);
        end
        if (m_mm_taken) begin
          if (s_mm_burstcount != 0 && first_beat)
            $fwrite(trace_fd, "W %0d %h\n", cycle, s_mm_burstcount);
          $fwrite(trace_fd, "C %0d %h %h %h\n", cycle, s_mm_address + beat_offset, s_mm_writedata,
                  s_mm_byteenable);
        end
        if (s_mm_writeresponsevalid === 1'b1) begin
          $fwrite(trace_fd, "A %0d %0d\n", cycle, s_mm_response);
          if (s_mm_response !== 2'b00) fail("write answered with an error");
        end
        if (s_mm_readdatavalid === 1'b1) fail("read data with no read issued");
        traced_irq   = irq;
        traced_state = train_state;
        traced_phase = phase_code;
      end
      traced_reset = reset;
    end
  endtask

  // Write commands, one at a time, each beat presented only while
  // waitrequest is low, so no beat leans on the allowance
  task next_inputs;
    reg [MM_WORD_W-1:0] word;
    begin
      // Streams at 400 MBd, one beat per cycle once started
      s_sample_valid = stream_on && stream_index < STREAM_BEATS;
      s_txsym_valid  = s_sample_valid;
      if (s_sample_valid) begin
        {s_txsym_data, s_sample_data} = stream_words[stream_index][TXSYM_BITS+SAMPLE_BITS-1:0];
        stream_index = stream_index + 1;
      end

      // Management writes
      m_mm_taken = 1'b0;
      s_mm_write = 1'b0;
      if (!reset && mm_index < MM_BEATS && !awaiting_reply && s_mm_waitrequest === 1'b0) begin
        word = mm_words[mm_index];
        first_beat = burst_left == 0;
        if (first_beat) begin
          burst_left = word[55:48];
          beat_offset = 0;
          s_mm_address = word[32+:`SEC_MM_ADDR_W];
          s_mm_burstcount = word[55:48];
          if (burst_left == 0) fail("burst without a count in the stimulus");
        end else begin
          beat_offset = beat_offset + 1;
        end
        s_mm_writedata = word[31:0];
        s_mm_write = 1'b1;
        m_mm_taken = 1'b1;
        mm_index = mm_index + 1;
        burst_left = burst_left - 1;
        if (burst_left == 0) awaiting_reply = 1'b1;
      end
    end
  endtask

  initial begin
    #0.1 sample_outputs;
    while (cycle < RESET_CYCLES) begin
      @(negedge clk);
      if (cycle == RESET_CYCLES) reset = 1'b0;
      next_inputs;
      #0.1 sample_outputs;
    end

    // Writes, answered one by one; the stream starts after the swap command
    wait_count = 0;
    while (!(mm_index == MM_BEATS && !awaiting_reply) && wait_count < REPLY_WAIT) begin
      @(negedge clk);
      if (awaiting_reply && s_mm_writeresponsevalid === 1'b1) begin
        awaiting_reply = 1'b0;
        wait_count = 0;
      end
      next_inputs;
      if (m_mm_taken) wait_count = 0;
      #0.1 sample_outputs;
      wait_count = wait_count + 1;
    end
    if (wait_count >= REPLY_WAIT) fail("write not taken or not answered");
    repeat (STREAM_START_WAIT) begin
      @(negedge clk);
      next_inputs;
      #0.1 sample_outputs;
    end

    // The stream, then the last decisions while it still runs
    stream_on = 1'b1;
    while (stream_index < STREAM_BEATS) begin
      @(negedge clk);
      next_inputs;
      #0.1 sample_outputs;
      if (stream_index % 256 == 0) $display("beat %0d of %0d", stream_index, STREAM_BEATS);
    end
    $fwrite(trace_fd, "E %0d\n", cycle);
    $fclose(trace_fd);

    if (decision_beats < STREAM_BEATS - PIPELINE_BEATS || txdac_beats < STREAM_BEATS - PIPELINE_BEATS)
      fail("output beats missing");
    if (errors == 0)
      $display(
          "PASS gate frozen: %0d decision beats, %0d with unknown data before the flush",
          decision_beats,
          unknown_early
      );
    else $display("FAIL gate frozen: %0d errors", errors);
    $finish;
  end

endmodule
