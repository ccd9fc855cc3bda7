// FEXT canceller on past decisions
`include "sec_defs.vh"

// We cancel FEXT from the other pairs' decisions at lags 2 to 17. Lags 2 to 4
// leave as level tables for the slicer, lags from 5 on are summed per victim
// in a transposed chain whose output is fext_tail. At 200 MBd the decisions
// are delayed five cycles first, so the chain keeps the 400 MBd cycle timing
// and its output lands on the ffe_valid cycle of the same symbol. The THP
// build takes the rebuilt operand o one cycle after the decision instead: only
// lags 2 and 3 stay tables, lag 4 leaves as product registers in fext_lag4,
// and the tail and those products land one cycle after ffe_valid.
module sec_fext #(
    parameter THP       = 0,
    parameter TAPS      = `SEC_FEXT_TAPS,
    parameter PRE       = `SEC_FFE_PRE,
    parameter SWAP_SPAN = `SEC_ECHO_TAPS + `SEC_SWAP_LEAD
) (
    input  wire                                                                    clk,
    input  wire                                                                    reset,
    input  wire                                                                    cfg_rate,
    input  wire                                                                    dec_valid,
    input  wire [`SEC_PAIRS*((THP != 0) ? `SEC_FEXT_OPERAND_W : `SEC_LEVEL_W)-1:0] dec_level,
    /* verilator lint_off UNUSEDSIGNAL */
    // Only the bound checker reads ffe_valid, to hold the tail against it.
    input  wire                                                                    ffe_valid,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire                                                                    swap_mark,
    input  wire [                                                             1:0] swap_class,
    input  wire                                                                    coef_wr_valid,
    input  wire [                                              `SEC_WIN_OFS_W-1:0] coef_wr_addr,
    input  wire [                                                 `SEC_COEF_W-1:0] coef_wr_data,
    input  wire [                                                             2:0] coef_wr_mask,
    input  wire                                                                    coef_rd_valid,
    input  wire                                                                    coef_rd_bank,
    input  wire [                                              `SEC_WIN_OFS_W-1:0] coef_rd_addr,
    input  wire [                                                             2:0] grp_index,
    input  wire [                                                  `SEC_PATHS-1:0] grp_wr_en,
    input  wire [                                                             2:0] grp_wr_index,
    input  wire [                                    `SEC_PATHS*2*`SEC_LIVE_W-1:0] grp_wr_data,
    output wire [                                                 `SEC_COEF_W-1:0] coef_rd_data,
    output wire [                                    `SEC_PATHS*2*`SEC_LIVE_W-1:0] grp_rd_data,
    output wire [   `SEC_PAIRS*((THP != 0) ? `SEC_THP_SLICE_W : `SEC_SLICE_W)-1:0] fext_tail,
    output wire [            `SEC_PATHS*`SEC_FEXT_TABLE_LAGS*8*`SEC_FB_PROD_W-1:0] fext_table,
    output wire [                             `SEC_PATHS*`SEC_THP_FEXT_PROD_W-1:0] fext_lag4,
    output wire                                                                    ovf_fext
);

  localparam PAIRS = `SEC_PAIRS;
  localparam LEVEL_W = (THP != 0) ? `SEC_FEXT_OPERAND_W : `SEC_LEVEL_W;
  localparam CHAIN_W = (THP != 0) ? `SEC_THP_FEXT_PROD_W : `SEC_FB_PROD_W;
  localparam COEF_W = `SEC_COEF_W;
  localparam LIVE_W = `SEC_LIVE_W;
  localparam SUM_W = (THP != 0) ? `SEC_THP_SLICE_W : `SEC_SLICE_W;
  localparam OFS_W = `SEC_WIN_OFS_W;
  localparam STRIDE = `SEC_FEXT_TAPS;
  localparam TAP_W = $clog2(STRIDE);
  localparam PAIR_W = $clog2(PAIRS);
  localparam PATHS = `SEC_PATHS;
  localparam TABLE_W = `SEC_FEXT_TABLE_LAGS * 8 * `SEC_FB_PROD_W;
  localparam [OFS_W-1:0] WINDOW = PATHS * STRIDE;
  localparam integer TAP_COUNT = TAPS;
  localparam [TAP_W:0] TAP_LIMIT = TAP_COUNT[TAP_W:0];

  // Tap index of lag 4, the last exchanged by the token
  localparam TOKEN_LAST = `SEC_FEXT_TABLE_LAGS - 1;

  // Decisions at 200 MBd wait this long to meet the 400 MBd chain timing
  localparam RATE_DELAY = 5;

  // The operand of the THP build comes one cycle after the decision
  localparam MARK_DELAY = (THP != 0) ? 6 : 5;
  localparam COUNT_W = $clog2(SWAP_SPAN + 12);
  localparam integer WAVE_START_BEAT = SWAP_SPAN + PRE + 2 - TAPS;
  localparam [COUNT_W-1:0] WAVE_START = WAVE_START_BEAT[COUNT_W-1:0];

  integer                     i;
  integer                     j;

  // Decision alignment
  reg     [PAIRS*LEVEL_W-1:0] delay_level_reg    [0:RATE_DELAY-1];
  reg     [PAIRS*LEVEL_W-1:0] delay_level_next   [0:RATE_DELAY-1];
  reg     [   RATE_DELAY-1:0] delay_valid_reg;
  reg     [   RATE_DELAY-1:0] delay_valid_next;
  reg                         prod_valid_reg;
  reg                         prod_valid_next;
  wire                        aligned_valid;
  wire    [PAIRS*LEVEL_W-1:0] aligned_level;
  wire                        lag4_valid;
  wire    [PAIRS*LEVEL_W-1:0] lag4_level;

  // Swap wavefront
  reg     [   MARK_DELAY-1:0] mark_reg;
  reg     [   MARK_DELAY-1:0] mark_next;
  reg                         count_run_reg;
  reg                         count_run_next;
  reg     [      COUNT_W-1:0] count_reg;
  reg     [      COUNT_W-1:0] count_next;
  reg     [      COUNT_W-1:0] beat_index;
  reg     [TAPS-1:TOKEN_LAST] token_reg;
  reg     [TAPS-1:TOKEN_LAST] token_next;
  reg                         lag2_exchange_reg;
  reg                         lag2_exchange_next;
  wire    [         TAPS-1:0] exchange;
  wire                        dec_mark;

  // Coefficient bus
  reg     [        OFS_W-1:0] wr_offset;
  reg                         wr_hit;
  reg     [       PAIR_W-1:0] wr_victim;
  reg     [              1:0] wr_slot;
  reg     [        OFS_W-1:0] rd_offset;
  reg                         rd_hit_reg;
  reg                         rd_hit_next;
  reg                         rd_bank_reg;
  reg                         rd_bank_next;
  reg     [       PAIR_W-1:0] rd_victim_reg;
  reg     [       PAIR_W-1:0] rd_victim_next;
  reg     [              1:0] rd_slot_reg;
  reg     [              1:0] rd_slot_next;
  reg     [        TAP_W-1:0] rd_tap_reg;
  reg     [        TAP_W-1:0] rd_tap_next;
  reg                         rd_hit2_reg;
  reg                         rd_hit2_next;
  reg     [       PAIR_W-1:0] rd_victim2_reg;
  reg     [       PAIR_W-1:0] rd_victim2_next;
  reg     [       COEF_W-1:0] rd_data_reg;
  reg     [       COEF_W-1:0] rd_data_next;
  wire    [ PAIRS*COEF_W-1:0] victim_rd_data;

  // Path number to victim and slot, three paths per victim
  function [PAIR_W+1:0] path_split;
    input [3:0] path;
    begin
      if (path >= 4'd9) path_split = {2'd3, path[1:0] - 2'd1};
      else if (path >= 4'd6) path_split = {2'd2, path[1:0] - 2'd2};
      else if (path >= 4'd3) path_split = {2'd1, path[1:0] - 2'd3};
      else path_split = {2'd0, path[1:0]};
    end
  endfunction

  // Decision alignment
  always @* begin
    delay_level_next[0] = dec_level;
    for (i = 1; i < RATE_DELAY; i = i + 1) begin
      delay_level_next[i] = delay_level_reg[i-1];
    end
    delay_valid_next = {delay_valid_reg[RATE_DELAY-2:0], dec_valid};
    prod_valid_next  = aligned_valid;
  end

  always @(posedge clk) begin
    for (j = 0; j < RATE_DELAY; j = j + 1) begin
      delay_level_reg[j] <= delay_level_next[j];
    end
  end

  always @(posedge clk) begin
    if (reset) begin
      delay_valid_reg <= {RATE_DELAY{1'b0}};
      prod_valid_reg  <= 1'b0;
    end else begin
      delay_valid_reg <= delay_valid_next;
      prod_valid_reg  <= prod_valid_next;
    end
  end

  assign aligned_valid = cfg_rate ? delay_valid_reg[RATE_DELAY-1] : dec_valid;
  assign aligned_level = cfg_rate ? delay_level_reg[RATE_DELAY-1] : dec_level;

  // Lag 4 products wait one cycle less than the chain at 200 MBd
  assign lag4_valid = cfg_rate ? delay_valid_reg[RATE_DELAY-2] : dec_valid;
  assign lag4_level = cfg_rate ? delay_level_reg[RATE_DELAY-2] : dec_level;

  // Swap wavefront
  //
  // Aligned decision m is present in cycle T0(m + PRE + 5) + 6 at both rates
  // (T0(m + PRE) + 11 straight from the slicer at 400 MBd, five cycles later
  // at 200 MBd). swap_mark is high in T0(S) + 1, so five cycles later it meets
  // aligned decision S - PRE - 5, which gets beat index 0. Chain tap k (lag
  // k + 2) exchanges at the end of the beat of decision M - k - 3, index
  // SWAP_SPAN + PRE + 2 - k, so its product with decision M - k - 2 is new.
  // Lags 3 and 4 exchange with the token at k = 2, in T0(M + PRE) + 6, and
  // lag 2 one cycle later, so their tables are new from T0(M + PRE) + 8 and
  // from T0(M + PRE) + 9.
  //
  // In the THP build every cycle above is one later. The lag 4 products then
  // exchange with the token at k = 2, after decision M - 1 formed its product
  // in T0(M + PRE) + 7, and lag 2 with them. Lag 3 is read one cycle ahead of
  // lag 4, so it exchanges with chain tap 3, one beat earlier.
  assign dec_mark = mark_reg[MARK_DELAY-1];

  always @* begin
    mark_next = {
      mark_reg[MARK_DELAY-2:0],
      swap_mark && ((swap_class == `SEC_SWAP_RX) || (swap_class == `SEC_SWAP_BOTH))
    };

    beat_index = dec_mark ? {COUNT_W{1'b0}} : count_reg;
    count_run_next = count_run_reg;
    count_next = count_reg;
    token_next = token_reg;

    if (aligned_valid) begin
      if (dec_mark || count_run_reg) begin
        count_next = beat_index + 1'b1;
        count_run_next = (beat_index != WAVE_START);
      end
      token_next = {
        (dec_mark || count_run_reg) && (beat_index == WAVE_START), token_reg[TAPS-1:TOKEN_LAST+1]
      };
    end

    lag2_exchange_next = (THP == 0) && exchange[TOKEN_LAST];
  end

  always @(posedge clk) begin
    if (reset) begin
      mark_reg          <= {MARK_DELAY{1'b0}};
      count_run_reg     <= 1'b0;
      count_reg         <= {COUNT_W{1'b0}};
      token_reg         <= {(TAPS - TOKEN_LAST) {1'b0}};
      lag2_exchange_reg <= 1'b0;
    end else begin
      mark_reg          <= mark_next;
      count_run_reg     <= count_run_next;
      count_reg         <= count_next;
      token_reg         <= token_next;
      lag2_exchange_reg <= lag2_exchange_next;
    end
  end

  assign exchange[TAPS-1:TOKEN_LAST] = aligned_valid ? token_reg : {(TAPS - TOKEN_LAST) {1'b0}};
  assign exchange[1] = (THP != 0) ? exchange[TOKEN_LAST+1] : exchange[TOKEN_LAST];
  assign exchange[0] = (THP != 0) ? exchange[TOKEN_LAST] : lag2_exchange_reg;

  // Coefficient bus decode
  always @* begin
    wr_offset = coef_wr_addr - `SEC_OFS_FEXT;
    wr_hit = coef_wr_valid && (coef_wr_addr >= `SEC_OFS_FEXT) && (wr_offset < WINDOW) &&
        ({1'b0, wr_offset[TAP_W-1:0]} < TAP_LIMIT);
    {wr_victim, wr_slot} = path_split(wr_offset[TAP_W+:4]);

    rd_offset = coef_rd_addr - `SEC_OFS_FEXT;
    rd_hit_next = coef_rd_valid && (coef_rd_addr >= `SEC_OFS_FEXT) && (rd_offset < WINDOW) &&
        ({1'b0, rd_offset[TAP_W-1:0]} < TAP_LIMIT);
    {rd_victim_next, rd_slot_next} = path_split(rd_offset[TAP_W+:4]);
    rd_bank_next = coef_rd_bank;
    rd_tap_next = rd_offset[TAP_W-1:0];

    rd_hit2_next = rd_hit_reg;
    rd_victim2_next = rd_victim_reg;
    rd_data_next = rd_hit2_reg ? victim_rd_data[COEF_W*rd_victim2_reg+:COEF_W] : {COEF_W{1'b0}};
  end

  always @(posedge clk) begin
    rd_bank_reg    <= rd_bank_next;
    rd_victim_reg  <= rd_victim_next;
    rd_slot_reg    <= rd_slot_next;
    rd_tap_reg     <= rd_tap_next;
    rd_victim2_reg <= rd_victim2_next;
  end

  always @(posedge clk) begin
    if (reset) begin
      rd_hit_reg  <= 1'b0;
      rd_hit2_reg <= 1'b0;
      rd_data_reg <= {COEF_W{1'b0}};
    end else begin
      rd_hit_reg  <= rd_hit_next;
      rd_hit2_reg <= rd_hit2_next;
      rd_data_reg <= rd_data_next;
    end
  end

  // Victims
  // The DFE build has no lag 4 products, its victims drive zeros here.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [PATHS*CHAIN_W-1:0] lag4_products;
  /* verilator lint_on UNUSEDSIGNAL */

  genvar gv;
  genvar gs;
  generate
    for (gv = 0; gv < PAIRS; gv = gv + 1) begin : g_victim
      wire [3*LEVEL_W-1:0] agg_level;
      wire [3*LEVEL_W-1:0] agg_lag4;

      // Slot s is the s-th other pair in increasing order
      for (gs = 0; gs < 3; gs = gs + 1) begin : g_slot
        assign agg_level[LEVEL_W*gs+:LEVEL_W] = aligned_level[LEVEL_W*((gs<gv)?gs : gs+1)+:LEVEL_W];
        assign agg_lag4[LEVEL_W*gs+:LEVEL_W] = lag4_level[LEVEL_W*((gs<gv)?gs : gs+1)+:LEVEL_W];
      end

      sec_fext_victim #(
          .TAPS   (TAPS),
          .TAP_W  (TAP_W),
          .LEVEL_W(LEVEL_W),
          .CHAIN_W(CHAIN_W),
          .SUM_W  (SUM_W),
          .REBUILT(THP)
      ) u_victim (
          .clk         (clk),
          .dec_valid   (aligned_valid),
          .agg_level   (agg_level),
          .prod_valid  (prod_valid_reg),
          .lag4_valid  (lag4_valid),
          .lag4_level  (agg_lag4),
          .exchange    (exchange),
          .grp_index   (grp_index),
          .grp_wr_en   (grp_wr_en[3*gv+:3]),
          .grp_wr_index(grp_wr_index),
          .grp_wr_data (grp_wr_data[3*2*LIVE_W*gv+:3*2*LIVE_W]),
          .wr_en       (wr_hit && (wr_victim == gv)),
          .wr_slot     (wr_slot),
          .wr_tap      (wr_offset[TAP_W-1:0]),
          .wr_data     (coef_wr_data),
          .wr_mask     (coef_wr_mask),
          .rd_bank     (rd_bank_reg),
          .rd_slot     (rd_slot_reg),
          .rd_tap      (rd_tap_reg),
          .rd_data     (victim_rd_data[COEF_W*gv+:COEF_W]),
          .grp_rd_data (grp_rd_data[3*2*LIVE_W*gv+:3*2*LIVE_W]),
          .tail        (fext_tail[SUM_W*gv+:SUM_W]),
          .lag4        (lag4_products[3*CHAIN_W*gv+:3*CHAIN_W]),
          .table_data  (fext_table[3*TABLE_W*gv+:3*TABLE_W])
      );
    end
  endgenerate

  assign coef_rd_data = rd_data_reg;

  generate
    if (THP != 0) begin : g_lag4
      assign fext_lag4 = lag4_products;
    end else begin : g_no_lag4
      assign fext_lag4 = {(PATHS * `SEC_THP_FEXT_PROD_W) {1'b0}};
    end
  endgenerate

  // The tail is sized so full-scale coefficients on full-scale decisions
  // cannot overflow. FEXT update saturation is flagged where the update adds.
  assign ovf_fext = 1'b0;

endmodule
