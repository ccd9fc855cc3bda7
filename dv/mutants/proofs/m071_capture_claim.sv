// Unchanged and mutated command units side by side, and the capture_busy they rely on
`include "sec_defs.vh"

// The two units with capture_busy free, except that it is high in the cycle
// after a CAPTURE pulse, which sec_capture_busy proves of the unchanged unit
// driving sec_diag
module sec_capture_miter (
    input wire clk
);

  (* anyseq *) wire reset;
  (* anyseq *) wire sym_valid;
  (* anyseq *) wire probe_valid;
  (* anyseq *) wire [`SEC_COMMAND_W-1:0] probe_fields;
  (* anyseq *) wire init_busy;
  (* anyseq *) wire init_due;
  (* anyseq *) wire [`SEC_STATE_W-1:0] train_state;
  (* anyseq *) wire exchange_pass;
  (* anyseq *) wire capture_busy;

  wire [10:0] gold_out;
  wire [10:0] gate_out;

  sec_csr_ctl_gold gold (
      .clk           (clk),
      .reset         (reset),
      .sym_valid     (sym_valid),
      .probe_valid   (probe_valid),
      .probe_fields  (probe_fields),
      .probe_error   (gold_out[0]),
      .init_busy     (init_busy),
      .init_due      (init_due),
      .capture_busy  (capture_busy),
      .train_state   (train_state),
      .exchange_pass (exchange_pass),
      .precoder_armed(gold_out[1]),
      .swap_mark     (gold_out[2]),
      .swap_class    (gold_out[4:3]),
      .swap_pending  (gold_out[5]),
      .swap_claim    (gold_out[6]),
      .swap_done     (gold_out[7]),
      .cmd_start     (gold_out[8]),
      .cmd_halt      (gold_out[9]),
      .cmd_capture   (gold_out[10])
  );

  sec_csr_ctl gate (
      .clk           (clk),
      .reset         (reset),
      .sym_valid     (sym_valid),
      .probe_valid   (probe_valid),
      .probe_fields  (probe_fields),
      .probe_error   (gate_out[0]),
      .init_busy     (init_busy),
      .init_due      (init_due),
      .capture_busy  (capture_busy),
      .train_state   (train_state),
      .exchange_pass (exchange_pass),
      .precoder_armed(gate_out[1]),
      .swap_mark     (gate_out[2]),
      .swap_class    (gate_out[4:3]),
      .swap_pending  (gate_out[5]),
      .swap_claim    (gate_out[6]),
      .swap_done     (gate_out[7]),
      .cmd_start     (gate_out[8]),
      .cmd_halt      (gate_out[9]),
      .cmd_capture   (gate_out[10])
  );

  reg started = 1'b0;
  reg capture_last = 1'b0;

  always @(posedge clk) begin
    started <= 1'b1;
    capture_last <= gold_out[10] && !reset;
  end

  always @(*) begin
    if (!started) assume (reset);
    if (capture_last) assume (capture_busy);
    if (started) assert (gold_out == gate_out);
  end

endmodule

// The unchanged unit driving one sec_diag: capture_busy is high in the cycle
// after every CAPTURE pulse. The packet source is cut at last_sent, which may
// rise only while a packet is open, as the diagnostics source proof shows
// under the conditions asserted here.
module sec_capture_busy #(
    parameter ECHO_TAPS = 16
) (
    input wire clk
);

  (* anyseq *) wire reset;
  (* anyseq *) wire sym_valid;
  (* anyseq *) wire probe_valid;
  (* anyseq *) wire [`SEC_COMMAND_W-1:0] probe_fields;
  (* anyseq *) wire init_busy;
  (* anyseq *) wire init_due;
  (* anyseq *) wire [`SEC_STATE_W-1:0] train_state;
  (* anyseq *) wire exchange_pass;
  (* anyseq *) wire [8:0] cfg_capture_first;
  (* anyseq *) wire [8:0] cfg_capture_count;
  (* anyseq *) wire [1:0] cfg_capture_pair;
  (* anyseq *) wire cap_valid;
  (* anyseq *) wire [31:0] cap_index;
  (* anyseq *) wire [`SEC_PAIRS*ECHO_TAPS/`SEC_UPDATE_GROUPS*`SEC_LIVE_W-1:0] echo_grp_rd_data;
  (* anyseq *) wire m_diag_ready;

  (* anyseq *) wire last_sent;

  wire capture_busy;
  wire [10:0] gold_out;
  wire send_start;
  wire [6:0] packet_words;

  sec_csr_ctl_gold gold (
      .clk           (clk),
      .reset         (reset),
      .sym_valid     (sym_valid),
      .probe_valid   (probe_valid),
      .probe_fields  (probe_fields),
      .probe_error   (gold_out[0]),
      .init_busy     (init_busy),
      .init_due      (init_due),
      .capture_busy  (capture_busy),
      .train_state   (train_state),
      .exchange_pass (exchange_pass),
      .precoder_armed(gold_out[1]),
      .swap_mark     (gold_out[2]),
      .swap_class    (gold_out[4:3]),
      .swap_pending  (gold_out[5]),
      .swap_claim    (gold_out[6]),
      .swap_done     (gold_out[7]),
      .cmd_start     (gold_out[8]),
      .cmd_halt      (gold_out[9]),
      .cmd_capture   (gold_out[10])
  );

  /* verilator lint_off PINCONNECTEMPTY */
  // ECHO_TAPS is set on sec_diag in the script, before expose
  sec_diag u_diag (
      .clk                 (clk),
      .reset               (reset),
      .cfg_capture_first   (cfg_capture_first),
      .cfg_capture_count   (cfg_capture_count),
      .cfg_capture_pair    (cfg_capture_pair),
      .cmd_capture         (gold_out[10]),
      .cap_valid           (cap_valid),
      .cap_index           (cap_index),
      .echo_grp_rd_data    (echo_grp_rd_data),
      .diag_hold           (),
      .capture_busy        (capture_busy),
      .capture_done        (),
      .m_diag_data         (),
      .m_diag_valid        (),
      .m_diag_ready        (m_diag_ready),
      .m_diag_startofpacket(),
      .m_diag_endofpacket  (),
      .m_diag_empty        (),
      .\last_sent.i        (last_sent),
      .last_sent           (),
      .send_start_reg      (send_start),
      .packet_words        (packet_words)
  );
  /* verilator lint_on PINCONNECTEMPTY */

  reg started = 1'b0;
  reg reset_last = 1'b1;
  reg capture_last = 1'b0;
  reg packet_open = 1'b0;

  always @(posedge clk) begin
    started <= 1'b1;
    reset_last <= reset;
    capture_last <= gold_out[10] && !reset;
    if (reset) packet_open <= 1'b0;
    else if (send_start) packet_open <= 1'b1;
    else if (last_sent) packet_open <= 1'b0;
  end

  always @(*) begin
    if (!started) assume (reset);
    if (started && capture_last) assert (capture_busy);

    // Packet source: its output register is reset, so nothing ends in the
    // cycle after reset, and later a packet ends only while one is open
    if (reset_last) assume (!last_sent);
    if (started && !reset && last_sent) assume (packet_open);
    if (started && !reset && send_start) assert (!packet_open && packet_words != 0);
  end

endmodule
