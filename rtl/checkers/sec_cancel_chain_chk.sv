// Bound checks for one canceller chain

`include "sec_defs.vh"

module sec_cancel_chain_chk #(
    parameter TAPS        = `SEC_ECHO_TAPS,
    parameter SYM_W       = `SEC_LEVEL_W,
    parameter SWAP_SPAN   = `SEC_ECHO_TAPS + `SEC_SWAP_LEAD,
    parameter PRODUCT_REG = 0
) (
    input logic             clk,
    input logic             reset,
    input logic             txh_valid,
    input logic [SYM_W-1:0] txh_sym,
    input logic             swap_mark,
    input logic             grp_wr_en,
    input logic             wr_hit,
    input logic             chain_valid,
    input logic             wave_busy,
    input logic [ TAPS-1:0] token
);

  localparam LATENCY = `SEC_CANCEL_LAT;

  // Parameters
  initial begin
    if (TAPS % `SEC_UPDATE_GROUPS != 0)
      $fatal(1, "canceller chain of %0d taps is not a whole number of groups", TAPS);
    // The token must enter after the first beat that follows the mark.
    if (SWAP_SPAN < TAPS + `SEC_CANCEL_IN_LEAD + 3)
      $fatal(1, "SWAP_SPAN %0d too short for a chain of %0d taps", SWAP_SPAN, TAPS);
  end

  // Latency
  a_latency :
  assert property (@(posedge clk) disable iff (reset) txh_valid |-> ##(LATENCY) chain_valid);

  a_no_stray_valid :
  assert property (@(posedge clk) disable iff (reset) chain_valid |-> $past(txh_valid, LATENCY));

  // Wavefront ownership
  a_no_group_write_in_wave :
  assert property (@(posedge clk) disable iff (reset) (swap_mark || wave_busy) |-> !grp_wr_en);

  a_no_shadow_write_in_wave :
  assert property (@(posedge clk) disable iff (reset) wave_busy |-> !wr_hit);

  a_no_mark_in_wave :
  assert property (@(posedge clk) disable iff (reset) swap_mark |-> !wave_busy);

  a_one_token :
  assert property (@(posedge clk) disable iff (reset) $onehot0(token));

  // Swap ownership. We follow the set of every tap and the sets that each
  // partial sum was formed from. A registered product was formed from the
  // set of the cycle before.
  logic [TAPS-1:0] exchange;
  logic [TAPS-1:0] sum_enable;
  logic [TAPS-1:0] live_kept;

  for (genvar k = 0; k < TAPS; k++) begin : g_tap
    assign exchange[k] = sec_cancel_chain.g_tap[k].u_tap.exchange;
    assign sum_enable[k] = sec_cancel_chain.g_tap[k].u_tap.sum_enable;
    assign live_kept[k] = (sec_cancel_chain.g_tap[k].u_tap.live_next ==
        sec_cancel_chain.g_tap[k].u_tap.live_reg);
  end

  logic            wave;
  logic [TAPS-1:0] exchanged;
  logic [TAPS-1:0] tap_set;
  logic [TAPS-1:0] tap_set_last;
  logic [TAPS-1:0] product_set;
  logic [TAPS-1:0] sum_set;
  logic [TAPS-1:0] sum_mixed;
  logic            output_mixed;

  assign product_set = (PRODUCT_REG != 0) ? tap_set_last : tap_set;

  always_ff @(posedge clk) begin
    if (reset) begin
      wave      <= 1'b0;
      exchanged <= '0;
      tap_set   <= '0;
      sum_set   <= '0;
      sum_mixed <= '0;
    end else begin
      if (swap_mark) begin
        wave      <= 1'b1;
        exchanged <= '0;
      end else begin
        if (exchange[0]) wave <= 1'b0;
        exchanged <= exchanged | exchange;
      end
      tap_set <= tap_set ^ exchange;
      for (int i = 0; i < TAPS; i++) begin
        if (sum_enable[i]) begin
          sum_set[i] <= product_set[i];
          if (i == TAPS - 1) sum_mixed[i] <= 1'b0;
          else sum_mixed[i] <= sum_mixed[i+1] || (sum_set[i+1] != product_set[i]);
        end
      end
    end
    tap_set_last <= tap_set;
    output_mixed <= sum_mixed[0];
  end

  a_live_only_by_exchange :
  assert property (@(posedge clk) disable iff (reset) wave |-> (live_kept | exchange) == '1);

  a_exchange_once :
  assert property (@(posedge clk) disable iff (reset) (exchange & exchanged) == '0);

  a_exchange_in_wave :
  assert property (@(posedge clk) disable iff (reset) exchange != '0 |-> wave);

  a_wave_complete :
  assert property (@(posedge clk) disable iff (reset) exchange[0] |-> (exchanged | exchange) == '1);

  a_output_one_set :
  assert property (@(posedge clk) disable iff (reset) chain_valid |-> !output_mixed);

  // In the DFE build the symbol is an odd level or the quiet zero. Level -16
  // would need one more sum bit than the chain carries.
  generate
    if (SYM_W == `SEC_LEVEL_W) begin : g_level
      a_level :
      assert property (@(posedge clk) disable iff (reset)
          txh_valid |-> (txh_sym[0] || txh_sym == '0) && txh_sym != {1'b1, {(SYM_W - 1) {1'b0}}});
    end
  endgenerate

endmodule

bind sec_cancel_chain sec_cancel_chain_chk #(
    .TAPS       (TAPS),
    .SYM_W      (SYM_W),
    .SWAP_SPAN  (SWAP_SPAN),
    .PRODUCT_REG(PRODUCT_REG)
) u_chk (
    .clk        (clk),
    .reset      (reset),
    .txh_valid  (txh_valid),
    .txh_sym    (txh_sym),
    .swap_mark  (swap_mark),
    .grp_wr_en  (grp_wr_en),
    .wr_hit     (wr_hit),
    .chain_valid(chain_valid),
    .wave_busy  (wave_busy_reg),
    .token      (token_link[TAPS-1:0])
);
