// Bound assertions for sec_ingress

`include "sec_defs.vh"

module sec_ingress_chk (
    input logic       clk,
    input logic       reset,
    input logic       s_sample_valid,
    input logic       s_txsym_valid,
    input logic       cfg_rate,
    input logic       ing_valid,
    input logic [3:0] ing_clip,
    input logic       ovf_ingress,
    input logic       cadence_err,

    input logic                                                prod_valid,
    input logic [`SEC_PAIRS*(`SEC_SAMPLE_W+`SEC_GAIN_W+2)-1:0] prod,
    input logic [                  `SEC_PAIRS*`SEC_TRIM_W-1:0] trim_next,
    input logic                                                ovf_next
);

  localparam int LATENCY = `SEC_ING_LAT;

  // Trim: the product rounded half up, clipped to the trim width, and the
  // overflow event exactly when a pair clips
  localparam PROD_W = `SEC_SAMPLE_W + `SEC_GAIN_W + 2;
  localparam TRIM_W = `SEC_TRIM_W;
  localparam SHIFT = `SEC_TRIM_SHIFT;
  localparam WIDE_W = PROD_W + 2;
  localparam logic signed [WIDE_W-1:0] TRIM_HIGH = (WIDE_W'(1) <<< (TRIM_W - 1)) - 1;
  localparam logic signed [WIDE_W-1:0] TRIM_LOW = -(WIDE_W'(1) <<< (TRIM_W - 1));

  logic [3:0] trim_clips;

  for (genvar p = 0; p < 4; p++) begin : g_pair
    logic signed [WIDE_W-1:0] exact;
    logic [TRIM_W-1:0] expected;

    assign exact = (WIDE_W'($signed(
        prod[p*PROD_W+:PROD_W]
    )) + (WIDE_W'(1) <<< (SHIFT - 1))) >>> SHIFT;
    assign trim_clips[p] = exact > TRIM_HIGH || exact < TRIM_LOW;
    assign expected = (exact > TRIM_HIGH) ? TRIM_HIGH[TRIM_W-1:0] :
        ((exact < TRIM_LOW) ? TRIM_LOW[TRIM_W-1:0] : exact[TRIM_W-1:0]);

    a_trim_exact :
    assert property (@(posedge clk) disable iff (reset)
        prod_valid |-> trim_next[p*TRIM_W+:TRIM_W] == expected);
  end

  a_trim_flag :
  assert property (@(posedge clk) disable iff (reset) ovf_next == (prod_valid && |trim_clips));

  logic sample_beat;
  logic txsym_beat;
  logic [2:0] settled;

  assign sample_beat = s_sample_valid && !reset;
  assign txsym_beat  = s_txsym_valid && !reset;

  // Cycles since reset, saturating
  always_ff @(posedge clk) begin
    if (reset) settled <= '0;
    else if (settled != '1) settled <= settled + 3'd1;
  end

  a_latency :
  assert property (@(posedge clk) disable iff (reset)
      ing_valid == (int'(settled) >= LATENCY && $past(
      sample_beat, LATENCY
  )));

  a_clip_with_valid :
  assert property (@(posedge clk) disable iff (reset) ing_clip != '0 |-> ing_valid);

  a_ovf_with_valid :
  assert property (@(posedge clk) disable iff (reset) ovf_ingress |-> ing_valid);

  a_cadence :
  assert property (@(posedge clk) disable iff (reset) settled != '0 |-> cadence_err == ($past(
      sample_beat
  ) != $past(
      txsym_beat
  ) || ($past(
      cfg_rate
  ) && (($past(
      sample_beat
  ) && $past(
      sample_beat, 2
  )) || ($past(
      txsym_beat
  ) && $past(
      txsym_beat, 2
  ))))));

endmodule

bind sec_ingress sec_ingress_chk u_ingress_chk (
    .clk           (clk),
    .reset         (reset),
    .s_sample_valid(s_sample_valid),
    .s_txsym_valid (s_txsym_valid),
    .cfg_rate      (cfg_rate),
    .ing_valid     (ing_valid),
    .ing_clip      (ing_clip),
    .ovf_ingress   (ovf_ingress),
    .cadence_err   (cadence_err),
    .prod_valid    (prod_valid_reg),
    .prod          (prod_reg),
    .trim_next     (trim_next),
    .ovf_next      (ovf_next)
);
