// Unchanged and mutated command units side by side, capture_busy from one sec_diag
`include "sec_defs.vh"

module sec_capture_miter #(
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

  wire capture_busy;
  wire [10:0] gold_out;
  wire [10:0] gate_out;

  // Both units see the same capture_busy, which follows the unchanged unit's
  // cmd_capture. While the outputs agree, that is the mutant's own as well.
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


  /* verilator lint_off PINCONNECTEMPTY */
  sec_diag #(
      .ECHO_TAPS(ECHO_TAPS)
  ) u_diag (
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
      .m_diag_empty        ()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // Reset in the first cycle, then any input sequence
  reg started = 1'b0;

  always @(posedge clk) started <= 1'b1;

  always @(*) begin
    if (!started) assume (reset);
    if (started) assert (gold_out == gate_out);
  end

endmodule
