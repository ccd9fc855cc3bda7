// Bound assertions on the ports of sec_top

`include "sec_defs.vh"

module sec_top_chk (
    input logic                         clk,
    input logic                         reset,
    input logic                         s_sample_valid,
    input logic                         s_txsym_valid,
    input logic                         m_txdac_valid,
    input logic                         m_decision_valid,
    input logic                         s_mm_waitrequest,
    input logic                         s_mm_readdatavalid,
    input logic                         s_mm_writeresponsevalid,
    input logic                         irq,
    input logic                         m_diag_valid,
    input logic                         m_diag_ready,
    input logic                         m_diag_startofpacket,
    input logic                         m_diag_endofpacket,
    input logic [`SEC_DIAG_EMPTY_W-1:0] m_diag_empty,
    input logic [     `SEC_STATE_W-1:0] train_state,
    input logic                         retrain_req,
    input logic                         init_busy,
    input logic                         swap_pending,
    input logic                         precoder_armed
);

  localparam int LAT = `SEC_LAT_CYCLES;
  localparam int TXDAC_LAT = `SEC_TXDAC_LAT;

  // Expected output cadence. Every sample beat is followed by a decision
  // beat, the first eight after reset without a defined value.
  logic [LAT:1] decision_pipe;
  logic [TXDAC_LAT:1] txdac_pipe;

  always_ff @(posedge clk) begin
    if (reset) begin
      decision_pipe <= '0;
      txdac_pipe    <= '0;
    end else begin
      decision_pipe <= {decision_pipe[LAT-1:1], s_sample_valid};
      txdac_pipe    <= {txdac_pipe[TXDAC_LAT-1:1], s_txsym_valid};
    end
  end

  // Diagnostics packet state
  logic in_packet;
  logic [2:1] ready_seen;

  always_ff @(posedge clk) begin
    if (reset) begin
      in_packet  <= 1'b0;
      ready_seen <= '0;
    end else begin
      ready_seen <= {ready_seen[1], m_diag_ready};
      if (m_diag_valid) in_packet <= !m_diag_endofpacket;
    end
  end

  // Reset
  // Every valid, irq, waitrequest and retrain_req comes from a register, so
  // the ports go idle in the cycle after reset is sampled high and stay idle
  // through the first cycle after it falls. In the first reset cycle they
  // still show what was registered before it.
  a_no_source_valid_in_reset :
  assert property (@(posedge clk) reset |=> !m_txdac_valid && !m_decision_valid && !m_diag_valid);

  a_no_response_in_reset :
  assert property (@(posedge clk) reset |=> !s_mm_readdatavalid && !s_mm_writeresponsevalid);

  a_waitrequest_in_reset :
  assert property (@(posedge clk) reset |=> s_mm_waitrequest);

  a_irq_low_in_reset :
  assert property (@(posedge clk) reset |=> !irq);

  a_retrain_low_in_reset :
  assert property (@(posedge clk) reset |=> !retrain_req);

  // Streaming cadence
  // A beat due in the first reset cycle still leaves.
  a_decision_cadence :
  assert property (@(posedge clk) !reset |=> m_decision_valid == decision_pipe[LAT]);

  a_txdac_cadence :
  assert property (@(posedge clk) !reset |=> m_txdac_valid == txdac_pipe[TXDAC_LAT]);

  // Diagnostics handshake, readyLatency 1 and readyAllowance 2. Ready
  // seen during reset does not count.
  a_diag_ready_window :
  assert property (@(posedge clk) !reset && m_diag_valid |-> ready_seen != '0);

  a_diag_start :
  assert property (@(posedge clk) !reset && m_diag_valid && !in_packet |-> m_diag_startofpacket);

  a_diag_no_restart :
  assert property (@(posedge clk) !reset && m_diag_valid && in_packet |-> !m_diag_startofpacket);

  a_diag_empty_last :
  assert property (@(posedge clk) !reset && m_diag_valid && m_diag_empty != '0 |-> m_diag_endofpacket);

  // Sequencer. Both role orders are accepted here because CTRL.MASTER is
  // not a port. The trace check follows the exact order.
  function automatic logic state_step_legal(logic [`SEC_STATE_W-1:0] from,
                                            logic [`SEC_STATE_W-1:0] to);
    if (to == from || to == `SEC_ST_IDLE || to == `SEC_ST_INIT) return 1'b1;
    case (from)
      `SEC_ST_INIT:     return to == `SEC_ST_CANCEL || to == `SEC_ST_QUIET;
      `SEC_ST_CANCEL:   return to == `SEC_ST_QUIET || to == `SEC_ST_EQUALIZE;
      `SEC_ST_QUIET:    return to == `SEC_ST_CANCEL || to == `SEC_ST_EQUALIZE;
      `SEC_ST_EQUALIZE: return to == `SEC_ST_TRACK || to == `SEC_ST_EXCHANGE;
      `SEC_ST_EXCHANGE: return to == `SEC_ST_TRACK;
      default:          return 1'b0;
    endcase
  endfunction

  logic [`SEC_STATE_W-1:0] state_before;
  logic state_before_valid;

  always_ff @(posedge clk) begin
    state_before <= train_state;
    state_before_valid <= !reset;
  end

  a_state_known :
  assert property (@(posedge clk) !reset |-> train_state <= `SEC_ST_EXCHANGE);

  a_state_idle_after_reset :
  assert property (@(posedge clk) $fell(reset) |-> train_state == `SEC_ST_IDLE);

  a_state_step :
  assert property (@(posedge clk) !reset && state_before_valid |-> state_step_legal(
      state_before, train_state
  ));

  a_retrain_state :
  assert property (@(posedge clk) !reset && retrain_req |->
                   train_state == `SEC_ST_IDLE || train_state == `SEC_ST_INIT);

  // Swaps and INIT
  // A swap never runs beside INIT's writes, and an ARM is never taken for an
  // INIT that shows next, so PRECODER_ARMED rises outside INIT.
  a_swap_not_in_init :
  assert property (@(posedge clk) disable iff (reset) !(swap_pending && init_busy));

  a_arm_not_in_init :
  assert property (@(posedge clk) disable iff (reset) $rose(precoder_armed) |-> !init_busy);

endmodule

bind sec_top sec_top_chk u_top_chk (
    .clk                    (clk),
    .reset                  (reset),
    .s_sample_valid         (s_sample_valid),
    .s_txsym_valid          (s_txsym_valid),
    .m_txdac_valid          (m_txdac_valid),
    .m_decision_valid       (m_decision_valid),
    .s_mm_waitrequest       (s_mm_waitrequest),
    .s_mm_readdatavalid     (s_mm_readdatavalid),
    .s_mm_writeresponsevalid(s_mm_writeresponsevalid),
    .irq                    (irq),
    .m_diag_valid           (m_diag_valid),
    .m_diag_ready           (m_diag_ready),
    .m_diag_startofpacket   (m_diag_startofpacket),
    .m_diag_endofpacket     (m_diag_endofpacket),
    .m_diag_empty           (m_diag_empty),
    .train_state            (train_state),
    .retrain_req            (retrain_req),
    .init_busy              (init_busy),
    .swap_pending           (swap_pending),
    .precoder_armed         (precoder_armed)
);
