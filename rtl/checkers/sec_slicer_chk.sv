// Bound checks for sec_slicer

`include "sec_defs.vh"

module sec_slicer_chk #(
    parameter THP       = 0,
    parameter LEVEL_W   = (THP != 0) ? `SEC_UNFOLD_W : `SEC_LEVEL_W,
    parameter DFE_TAPS  = `SEC_DFE_TAPS,
    parameter SWAP_SPAN = `SEC_ECHO_TAPS + `SEC_SWAP_LEAD,
    parameter MARK_W    = `SEC_FFE_OUT_LAT - 1,
    parameter DEC_DELAY = `SEC_DEC_LAT - `SEC_FFE_OUT_LAT,
    parameter RD_LAT    = `SEC_COEF_RD_LAT
) (
    input logic                          clk,
    input logic                          reset,
    input logic                          cfg_rate,
    input logic                          ffe_valid,
    input logic                          swap_mark,
    input logic                          swap_receive,
    input logic                          mark_start,
    input logic [            MARK_W-1:0] mark_reg,
    input logic                          armed_reg,
    input logic                          front_s1_reg,
    input logic                          front_s2_reg,
    input logic                          front_dec_reg,
    input logic                          table_s1_reg,
    input logic                          table_s2_reg,
    input logic [          DFE_TAPS-1:0] front_reg,
    input logic [        `SEC_PAIRS-1:0] upd_en,
    input logic                          dfe_init,
    input logic                          wr_valid_reg,
    input logic                          coef_rd_valid,
    input logic [       `SEC_COEF_W-1:0] coef_rd_data,
    input logic                          feed_reg,
    input logic                          dec_valid,
    input logic [`SEC_PAIRS*LEVEL_W-1:0] dec_level,
    input logic                          m_decision_valid
);

  // Parameters
  initial begin
    if (DFE_TAPS <= `SEC_DFE_TABLE_TAPS || DFE_TAPS > 32)
      $fatal(1, "DFE_TAPS %0d outside %0d to 32", DFE_TAPS, `SEC_DFE_TABLE_TAPS + 1);
    // The front must start on or after the first counted beat
    if (SWAP_SPAN + `SEC_FFE_PRE - 1 < DFE_TAPS)
      $fatal(1, "SWAP_SPAN %0d too short for %0d DFE taps", SWAP_SPAN, DFE_TAPS);
  end

  wire wave_busy = |mark_reg || armed_reg || front_s1_reg || front_s2_reg || front_dec_reg
      || table_s1_reg || table_s2_reg || |front_reg;

  // Reset within the last RD_LAT cycles
  logic [RD_LAT-1:0] reset_seen;
  always_ff @(posedge clk) reset_seen <= {reset_seen[RD_LAT-2:0], reset};

  // Latency
  a_decision_latency :
  assert property (@(posedge clk) disable iff (reset) ffe_valid |-> ##DEC_DELAY dec_valid);

  a_no_stray_decision :
  assert property (@(posedge clk) disable iff (reset) dec_valid |-> $past(ffe_valid, DEC_DELAY));

  a_output_follows :
  assert property (@(posedge clk) disable iff (reset) dec_valid |=> m_decision_valid);

  a_no_stray_output :
  assert property (@(posedge clk) disable iff (reset) m_decision_valid |-> $past(dec_valid));

  a_idle_after_reset :
  assert property (@(posedge clk) reset |=> !dec_valid && !m_decision_valid);

  // Every decision made is odd, and an unfolded one is a + 32k with
  // |k| <= 2. A decision held after reset stays at level 0.
  localparam int UNFOLD_MAX = 15 + 32 * `SEC_FOLD_COUNT_MAX;

  genvar p;
  generate
    for (p = 0; p < `SEC_PAIRS; p = p + 1) begin : g_pair
      a_odd_level :
      assert property (@(posedge clk) disable iff (reset)
          dec_valid && $past(feed_reg) |-> dec_level[p*LEVEL_W]);

      a_held_level :
      assert property (@(posedge clk) disable iff (reset)
          dec_valid && !$past(feed_reg) |-> dec_level[p*LEVEL_W+:LEVEL_W] == '0);

      if (THP != 0) begin : g_unfolded
        int unfolded;
        assign unfolded = int'($signed(dec_level[p*LEVEL_W+:LEVEL_W]));

        a_unfolded_range :
        assert property (@(posedge clk) disable iff (reset)
            dec_valid |-> unfolded <= UNFOLD_MAX && unfolded >= -UNFOLD_MAX);
      end
    end
  endgenerate

  // Cadence at 200 MBd
  // Beats in flight at a CTRL.RATE write keep the old cadence, and so may the
  // line for a while after it. We hold off the check from the change until a
  // beat follows a gap, which marks the new cadence at the slicer.
  logic       rate_last;
  logic [1:0] valid_last;
  logic       cadence_held;
  logic       rate_steady;

  assign rate_steady = cfg_rate == rate_last;

  always_ff @(posedge clk) begin
    rate_last  <= cfg_rate;
    valid_last <= {valid_last[0], ffe_valid};
    if (reset || !rate_steady) cadence_held <= 1'b0;
    else if (ffe_valid && valid_last == 2'b10) cadence_held <= 1'b1;
  end

  // A beat off the cadence at a steady 200 MBd is allowed and processed, so
  // two decisions in a row are only required to come from two FFE beats in a row
  a_cadence :
  assert property (@(posedge clk) disable iff (reset)
      cfg_rate && rate_steady && cadence_held && dec_valid && $past(
      dec_valid
  ) |-> $past(
      ffe_valid, DEC_DELAY
  ) && $past(
      ffe_valid, DEC_DELAY + 1
  ));

  // Wavefront: the delayed mark lands on an FFE beat, and nothing else
  // touches the banks while the front runs
  a_mark_on_beat :
  assert property (@(posedge clk) disable iff (reset) mark_start |-> ffe_valid);

  a_no_update_in_wave :
  assert property (@(posedge clk) disable iff (reset) wave_busy |-> upd_en == '0);

  a_no_init_in_wave :
  assert property (@(posedge clk) disable iff (reset) wave_busy |-> !dfe_init);

  a_no_write_in_wave :
  assert property (@(posedge clk) disable iff (reset) wave_busy |-> !wr_valid_reg);

  a_no_mark_in_wave :
  assert property (@(posedge clk) disable iff (reset) swap_mark && swap_receive |-> !wave_busy);

  a_one_front :
  assert property (@(posedge clk) disable iff (reset) $onehot0(front_reg));

  // Coefficient bus: nothing is driven without a read RD_LAT cycles earlier
  a_read_idle :
  assert property (@(posedge clk) disable iff (reset) reset_seen == '0 && !$past(
      coef_rd_valid, RD_LAT
  ) |-> coef_rd_data == '0);

endmodule

bind sec_slicer sec_slicer_chk #(
    .THP      (THP),
    .DFE_TAPS (DFE_TAPS),
    .SWAP_SPAN(SWAP_SPAN)
) u_chk (
    .clk             (clk),
    .reset           (reset),
    .cfg_rate        (cfg_rate),
    .ffe_valid       (ffe_valid),
    .swap_mark       (swap_mark),
    .swap_receive    (swap_receive),
    .mark_start      (mark_start),
    .mark_reg        (mark_reg),
    .armed_reg       (armed_reg),
    .front_s1_reg    (front_s1_reg),
    .front_s2_reg    (front_s2_reg),
    .front_dec_reg   (front_dec_reg),
    .table_s1_reg    (table_s1_reg),
    .table_s2_reg    (table_s2_reg),
    .front_reg       (front_reg),
    .upd_en          (upd_en),
    .dfe_init        (dfe_init),
    .wr_valid_reg    (wr_valid_reg),
    .coef_rd_valid   (coef_rd_valid),
    .coef_rd_data    (coef_rd_data),
    .feed_reg        (feed_reg),
    .dec_valid       (dec_valid),
    .dec_level       (dec_level),
    .m_decision_valid(m_decision_valid)
);
