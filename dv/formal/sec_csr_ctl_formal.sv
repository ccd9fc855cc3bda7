// Formal harness for the command unit: an accepted SWAP, START or CAPTURE acts when specified
`include "sec_defs.vh"

module sec_csr_ctl_formal (
    input wire clk
);

  localparam ECHO_TAPS = 8;
  localparam FFE_PRE = 2;
  localparam DRAIN = `SEC_SWAP_DRAIN;
  localparam RX_END = `SEC_SWAP_DRAIN + ECHO_TAPS + `SEC_SWAP_LEAD + FFE_PRE;

  (* anyseq *) wire reset;
  (* anyseq *) wire sym_valid;
  (* anyseq *) wire probe_valid;
  (* anyseq *) wire [`SEC_COMMAND_W-1:0] probe_fields;
  (* anyseq *) wire init_busy;
  (* anyseq *) wire init_due;
  (* anyseq *) wire capture_busy;
  (* anyseq *) wire [`SEC_STATE_W-1:0] train_state;
  (* anyseq *) wire exchange_pass;

  wire probe_error;
  wire swap_mark;
  wire [1:0] swap_class;
  wire swap_pending;
  wire swap_claim;
  wire swap_done;
  wire precoder_armed;
  wire cmd_start;
  wire cmd_halt;
  wire cmd_capture;

  sec_csr_ctl #(
      .THP      (1),
      .ECHO_TAPS(ECHO_TAPS),
      .FFE_PRE  (FFE_PRE)
  ) dut (
      .clk         (clk),
      .reset       (reset),
      .sym_valid   (sym_valid),
      .probe_valid (probe_valid),
      .probe_fields(probe_fields),
      .probe_error (probe_error),
      .init_busy   (init_busy),
      .init_due    (init_due),
      .capture_busy(capture_busy),
      .train_state (train_state),
      .exchange_pass(exchange_pass),
      .precoder_armed(precoder_armed),
      .swap_mark   (swap_mark),
      .swap_class  (swap_class),
      .swap_pending(swap_pending),
      .swap_claim  (swap_claim),
      .swap_done   (swap_done),
      .cmd_start   (cmd_start),
      .cmd_halt    (cmd_halt),
      .cmd_capture (cmd_capture)
  );

  wire accept = probe_valid && !probe_error;
  wire take_swap = accept && probe_fields[`SEC_CMD_SWAP];
  wire take_start = accept && probe_fields[`SEC_CMD_START];
  wire take_capture = accept && probe_fields[`SEC_CMD_CAPTURE];
  wire [1:0] take_class = probe_fields[`SEC_CMD_CLASS_LSB+:2];

  // Swap timeline from the cycle w it is judged. Beats are counted from the
  // first one at least two cycles after w.
  reg started = 1'b0;
  reg swapping;
  reg tx_only;
  reg [1:0] settle;
  reg [5:0] beat;
  reg [3:0] tail;
  reg beat_last;
  reg tail_running;

  wire counting = swapping && settle == 0 && !tail_running;
  wire mark_beat = counting && sym_valid && beat == DRAIN;
  wire end_beat = counting && sym_valid && beat == (tx_only ? DRAIN : RX_END);
  wire [3:0] tail_cycles = tx_only ? `SEC_TXDAC_LAT : `SEC_LAT_CYCLES;

  always @(*) if (!started) assume (reset);

  // The sequencer passes EXCHANGE only with our precoder swap armed
  always @(*) if (exchange_pass) assume (precoder_armed);

  always @(posedge clk) begin
    started <= 1'b1;
    if (reset) begin
      swapping <= 1'b0;
      tail_running <= 1'b0;
      beat_last <= 1'b0;
    end else begin
      beat_last <= mark_beat;
      if (exchange_pass && !swapping) begin
        // the armed precoder swap acts from the next beat
        swapping <= 1'b1;
        tx_only <= 1'b1;
        settle <= 2'd0;
        beat <= DRAIN;
      end else if (take_swap) begin
        swapping <= 1'b1;
        tx_only <= (take_class == `SEC_SWAP_TX);
        settle <= 2'd1;
        beat <= 0;
      end else if (swapping) begin
        if (settle != 0) settle <= settle - 1'b1;
        else if (!tail_running && sym_valid) begin
          beat <= beat + 1'b1;
          if (end_beat) begin
            tail_running <= 1'b1;
            tail <= 1;
          end
        end else if (tail_running) begin
          tail <= tail + 1'b1;
          if (tail + 1'b1 == tail_cycles) begin
            swapping <= 1'b0;
            tail_running <= 1'b0;
          end
        end
      end
    end
  end

  // START and CAPTURE act three cycles after they are judged, a START that
  // meets a swap in the cycle after the swap ends unless a HALT cancels it
  reg [2:0] start_flight;
  reg [2:0] capture_flight;
  reg [1:0] halt_flight;
  reg start_waiting;
  reg start_due;

  wire take_halt = accept && probe_fields[`SEC_CMD_HALT];

  always @(posedge clk) begin
    if (reset) begin
      start_flight <= 0;
      capture_flight <= 0;
      halt_flight <= 0;
      start_waiting <= 1'b0;
      start_due <= 1'b0;
    end else begin
      start_flight <= {start_flight[1:0], take_start};
      capture_flight <= {capture_flight[1:0], take_capture};
      halt_flight <= {halt_flight[0], take_halt};
      // the armed swap runs from the cycle after exchange_pass
      start_due <= (start_flight[1] && (!(swap_pending || exchange_pass) || swap_done)) ||
          (start_waiting && swap_done);
      if (start_flight[1] && (swap_pending || exchange_pass) && !swap_done) start_waiting <= 1'b1;
      if (swap_done || halt_flight[1]) start_waiting <= 1'b0;
    end
  end

  reg reset_last;

  always @(posedge clk) reset_last <= reset;

  always @(*)
    if (started && !reset && !reset_last) begin
      // the wavefront is marked in the cycle after beat S, and the swap
      // stays pending from the cycle after w until it ends
      assert (swap_mark == beat_last);
      assert (swap_pending == swapping);

      // CAPTURE in w + 3, START in w + 3 or after the swap it met
      assert (cmd_capture == capture_flight[2]);
      assert (cmd_start == start_due);
    end

endmodule
