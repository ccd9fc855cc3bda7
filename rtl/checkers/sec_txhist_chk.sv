// Bound assertions for sec_txhist

`include "sec_defs.vh"

module sec_txhist_chk #(
    parameter int THP        = 0,
    parameter int ALIGN_BITS = `SEC_ALIGN_W,
    parameter int LAG_BITS   = 6
) (
    input logic                               clk,
    input logic                               reset,
    input logic                               s_txsym_valid,
    input logic                               cfg_rate,
    input logic                               cfg_quiet,
    input logic                               m_txdac_valid,
    input logic [`SEC_PAIRS*`SEC_TXDAC_W-1:0] m_txdac_data,
    input logic                               txh_valid,
    input logic [            `SEC_COEF_W-1:0] coef_rd_data,
    input logic [`SEC_PAIRS*`SEC_ALIGN_W-1:0] cfg_align,
    input logic [                        5:0] rgr_lag
);

  localparam int LATENCY = `SEC_TXDAC_LAT;
  localparam int FRAC = `SEC_TXDAC_FRAC;
  localparam int WORD_W = `SEC_TXDAC_W;

  logic beat;
  logic [2:0] settled;

  assign beat = s_txsym_valid && !reset;

  // Cycles since reset, saturating
  always_ff @(posedge clk) begin
    if (reset) settled <= '0;
    else if (settled != '1) settled <= settled + 3'd1;
  end

  a_no_valid_in_reset :
  assert property (@(posedge clk) reset |=> !m_txdac_valid);

  a_txdac_latency :
  assert property (@(posedge clk) disable iff (reset)
      m_txdac_valid == (int'(settled) >= LATENCY && $past(
      beat, LATENCY
  )));

  a_quiet_zero :
  assert property (@(posedge clk) disable iff (reset) m_txdac_valid && $past(
      cfg_quiet, LATENCY
  ) |-> m_txdac_data == '0);

  a_txh_after_beat :
  assert property (@(posedge clk) disable iff (reset) txh_valid |-> $past(beat) || $past(beat, 2));

  // A CTRL.RATE write leaves old-cadence beats in flight and on the line, so
  // the check waits after the change until a beat follows a gap.
  logic       rate_last;
  logic [1:0] txh_last;
  logic       cadence_held;
  logic       rate_steady;

  assign rate_steady = cfg_rate == rate_last;

  always_ff @(posedge clk) begin
    rate_last <= cfg_rate;
    txh_last  <= {txh_last[0], txh_valid};
    if (reset || !rate_steady) cadence_held <= 1'b0;
    else if (txh_valid && txh_last == 2'b10) cadence_held <= 1'b1;
  end

  // An off-cadence beat at 200 MBd is allowed, so two history beats in a row
  // are only required to follow two symbol beats in a row
  a_txh_half_rate :
  assert property (@(posedge clk) disable iff (reset)
      cfg_rate && rate_steady && cadence_held && txh_valid && $past(
      txh_valid
  ) |-> $past(
      beat, 2
  ) && $past(
      beat, 3
  ));

  // Reduced alignment and lag span
  if (LAG_BITS < 6) begin : g_lag_span
    a_lag_served :
    assert property (@(posedge clk) disable iff (reset) rgr_lag[5:LAG_BITS] == '0);
  end

  if (ALIGN_BITS < `SEC_ALIGN_W) begin : g_align_span
    for (genvar pair = 0; pair < `SEC_PAIRS; pair++) begin : g_pair
      a_align_served :
      assert property (@(posedge clk) disable iff (reset)
          cfg_align[pair*`SEC_ALIGN_W+ALIGN_BITS+:`SEC_ALIGN_W-ALIGN_BITS] == '0);
    end
  end

  // The plain build has no precoder window and sends an odd level or zero
  if (THP == 0) begin : g_plain
    a_coef_read_zero :
    assert property (@(posedge clk) disable iff (reset) coef_rd_data == '0);

    for (genvar pair = 0; pair < `SEC_PAIRS; pair++) begin : g_word
      a_level_word :
      assert property (@(posedge clk) disable iff (reset)
          m_txdac_valid |->
          m_txdac_data[pair*WORD_W+:FRAC] == '0 &&
          (m_txdac_data[pair*WORD_W+FRAC] || m_txdac_data[pair*WORD_W+:WORD_W] == '0));
    end
  end

endmodule

bind sec_txhist sec_txhist_chk #(
    .THP       (THP),
    .ALIGN_BITS(ALIGN_BITS),
    .LAG_BITS  (LAG_BITS)
) u_txhist_chk (
    .clk          (clk),
    .reset        (reset),
    .s_txsym_valid(s_txsym_valid),
    .cfg_rate     (cfg_rate),
    .cfg_quiet    (cfg_quiet),
    .m_txdac_valid(m_txdac_valid),
    .m_txdac_data (m_txdac_data),
    .txh_valid    (txh_valid),
    .coef_rd_data (coef_rd_data),
    .cfg_align    (cfg_align),
    .rgr_lag      (rgr_lag)
);
