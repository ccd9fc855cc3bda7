// DFE, short-lag FEXT and slicer for all four pairs
//
// Each pair subtracts its DFE and FEXT terms from the FFE output in three
// stages, the last of which resolves tap 1 by speculation, and slices on
// PAM16 or PAM2. The decision histories of all pairs sit here because the
// FEXT table muxes of every pair need the other pairs' decisions. A bank
// swap runs as a wavefront across the tail chain and ends with the table
// taps, so decision M is the first to see the new set. The THP build has no
// DFE: its lanes fold z modulo 32 and keep unfolded decisions in the history,
// and a training feedback filter per pair serves the PAM2 decisions.

`include "sec_defs.vh"

module sec_slicer #(
    parameter THP       = 0,
    parameter DFE_TAPS  = `SEC_DFE_TAPS,
    parameter FEXT_TAPS = `SEC_FEXT_TAPS,
    parameter SWAP_SPAN = `SEC_ECHO_TAPS + `SEC_SWAP_LEAD,
    parameter FLUSH     = `SEC_ECHO_TAPS + `SEC_FLUSH_EXTRA
) (
    input wire clk,
    input wire reset,
    input wire cfg_rate,
    input wire cfg_pam2,
    // The DFE build has no training feedback filter
    /* verilator lint_off UNUSEDSIGNAL */
    input wire train_equalize,
    /* verilator lint_on UNUSEDSIGNAL */

    input wire                                                                 ffe_valid,
    input wire [                                `SEC_PAIRS*`SEC_FFE_OUT_W-1:0] ffe_out,
    input wire [`SEC_PAIRS*((THP != 0) ? `SEC_THP_SLICE_W : `SEC_SLICE_W)-1:0] fext_tail,
    input wire [         `SEC_PATHS*`SEC_FEXT_TABLE_LAGS*8*`SEC_FB_PROD_W-1:0] fext_table,
    // The DFE build takes lag 4 from the tables
    /* verilator lint_off UNUSEDSIGNAL */
    input wire [                          `SEC_PATHS*`SEC_THP_FEXT_PROD_W-1:0] fext_lag4,
    /* verilator lint_on UNUSEDSIGNAL */

    input wire       swap_mark,
    input wire [1:0] swap_class,

    input  wire                      coef_wr_valid,
    input  wire [`SEC_WIN_OFS_W-1:0] coef_wr_addr,
    input  wire [   `SEC_COEF_W-1:0] coef_wr_data,
    input  wire [               2:0] coef_wr_mask,
    input  wire                      coef_rd_valid,
    input  wire                      coef_rd_bank,
    input  wire [`SEC_WIN_OFS_W-1:0] coef_rd_addr,
    output reg  [   `SEC_COEF_W-1:0] coef_rd_data,

    input wire [`SEC_PAIRS-1:0] upd_en,
    input wire [`SEC_PAIRS-1:0] upd_negative,
    input wire [           4:0] upd_shift,
    input wire                  dfe_init,

    output wire                                                              dec_valid,
    output wire [`SEC_PAIRS*((THP != 0) ? `SEC_UNFOLD_W : `SEC_LEVEL_W)-1:0] dec_level,
    output wire                                                              m_decision_valid,
    output wire [                                 `SEC_PAIRS*`SEC_DEC_W-1:0] m_decision_data,
    output wire [                                 `SEC_PAIRS*`SEC_ERR_W-1:0] slc_error,
    output wire [                  `SEC_PAIRS*`SEC_THP_TAPS*`SEC_COEF_W-1:0] train_set,
    output reg                                                               ovf_slicer,
    output reg                                                               ovf_train
);

  localparam PAIRS = `SEC_PAIRS;
  localparam LEVEL_W = (THP != 0) ? `SEC_UNFOLD_W : `SEC_LEVEL_W;
  localparam TAIL_W = (THP != 0) ? `SEC_THP_SLICE_W : `SEC_SLICE_W;
  localparam COEF_W = `SEC_COEF_W;
  localparam PROD_W = `SEC_FB_PROD_W;
  localparam TABLE_TAPS = `SEC_DFE_TABLE_TAPS;
  localparam DFE_TABLE_W = TABLE_TAPS * 8 * PROD_W;
  localparam PAIR_FEXT_W = 3 * `SEC_FEXT_TABLE_LAGS * 8 * PROD_W;
  localparam HIST_DEPTH = (THP != 0) ? 3 : DFE_TAPS + 3;
  localparam STRIDE = `SEC_DFE_TAPS;
  localparam MARK_DELAY = `SEC_FFE_OUT_LAT - 1;
  localparam COUNT_START = SWAP_SPAN + `SEC_FFE_PRE - 1;
  localparam COUNT_W = $clog2(COUNT_START + 1);
  localparam FEEDBACK_TAPS = (THP != 0) ? `SEC_THP_TAPS : DFE_TAPS;
  localparam REACH = (FEEDBACK_TAPS > FEXT_TAPS + 1) ? FEEDBACK_TAPS : FEXT_TAPS + 1;
  localparam integer HOLD_BEATS = FLUSH + `SEC_FFE_PRE + 1;
  localparam HOLD_W = $clog2(HOLD_BEATS + 1);
  localparam [HOLD_W-1:0] HOLD_LAST = HOLD_BEATS[HOLD_W-1:0];
  localparam integer FEED_BEATS = FLUSH + `SEC_FFE_PRE - REACH;
  localparam [HOLD_W-1:0] FEED_FIRST = FEED_BEATS[HOLD_W-1:0];

  // Window decode: {hit, pair, tap}
  // Pairs keep the full-size stride when the build has fewer taps.
  function automatic [7:0] locate;
    input [`SEC_WIN_OFS_W-1:0] address;
    reg [`SEC_WIN_OFS_W-1:0] offset;
    reg [1:0] pair;
    reg [`SEC_WIN_OFS_W-1:0] tap;
    reg in_window;
    begin
      offset = address - `SEC_OFS_DFE;
      in_window = address >= `SEC_OFS_DFE && offset < PAIRS * STRIDE;
      if (offset < STRIDE) pair = 2'd0;
      else if (offset < 2 * STRIDE) pair = 2'd1;
      else if (offset < 3 * STRIDE) pair = 2'd2;
      else pair = 2'd3;
      tap = offset - pair * STRIDE;
      locate = {
        THP == 0 && in_window && {{(32 - `SEC_WIN_OFS_W) {1'b0}}, tap} < DFE_TAPS, pair, tap[4:0]
      };
    end
  endfunction

  // The training feedback set is read-only and has no shadow
  function automatic [7:0] locate_train;
    input [`SEC_WIN_OFS_W-1:0] address;
    input bank;
    reg [`SEC_WIN_OFS_W-1:0] offset;
    reg [1:0] pair;
    /* verilator lint_off UNUSEDSIGNAL */
    reg [`SEC_WIN_OFS_W-1:0] tap;
    /* verilator lint_on UNUSEDSIGNAL */
    reg in_window;
    begin
      offset = address - `SEC_OFS_TRAINING;
      in_window = !bank && address >= `SEC_OFS_TRAINING && offset < PAIRS * `SEC_THP_TAPS;
      if (offset < `SEC_THP_TAPS) pair = 2'd0;
      else if (offset < 2 * `SEC_THP_TAPS) pair = 2'd1;
      else if (offset < 3 * `SEC_THP_TAPS) pair = 2'd2;
      else pair = 2'd3;
      tap = offset - pair * `SEC_THP_TAPS;
      locate_train = {THP != 0 && in_window, pair, tap[4:0]};
    end
  endfunction

  // Beats
  wire ffe_beat = ffe_valid;
  reg  s1_valid_reg;
  reg  s2_valid_reg;
  reg  dec_valid_reg;
  reg  out_valid_reg;

  always @(posedge clk) begin
    if (reset) begin
      s1_valid_reg  <= 1'b0;
      s2_valid_reg  <= 1'b0;
      dec_valid_reg <= 1'b0;
      out_valid_reg <= 1'b0;
    end else begin
      s1_valid_reg  <= ffe_beat;
      s2_valid_reg  <= s1_valid_reg;
      dec_valid_reg <= s2_valid_reg;
      out_valid_reg <= dec_valid_reg;
    end
  end

  // Post-reset hold
  // Beats are counted in S3. The lanes keep level 0 until REACH decisions
  // before the flush, because earlier ones are sliced from unreset chain
  // registers. In gates a zero coefficient times an unknown level stays
  // unknown, so such a decision would circulate in the DFE and FEXT loops.
  reg [HOLD_W-1:0] hold_count_reg;
  reg [HOLD_W-1:0] hold_count_next;
  reg feed_reg;

  always @* begin
    hold_count_next = hold_count_reg;
    if (s2_valid_reg && (hold_count_reg != HOLD_LAST)) begin
      hold_count_next = hold_count_reg + 1'b1;
    end
  end

  always @(posedge clk) begin
    if (reset) begin
      hold_count_reg <= {HOLD_W{1'b0}};
      feed_reg       <= 1'b0;
    end else begin
      hold_count_reg <= hold_count_next;
      feed_reg       <= hold_count_next >= FEED_FIRST;
    end
  end

  wire decide = s2_valid_reg & feed_reg;

  // Decision histories
  // Entry 0 is each lane's decision register, entries 1 and up live here.
  // All shift when a decision is made.
  wire [PAIRS*LEVEL_W-1:0] lane_level;
  reg [PAIRS*(HIST_DEPTH-1)*LEVEL_W-1:0] history_reg;
  reg [PAIRS*(HIST_DEPTH-1)*LEVEL_W-1:0] history_next;
  wire [HIST_DEPTH*LEVEL_W-1:0] history[0:PAIRS-1];

  integer p;
  always @* begin
    history_next = history_reg;
    if (s2_valid_reg) begin
      for (p = 0; p < PAIRS; p = p + 1) begin
        history_next[p*(HIST_DEPTH-1)*LEVEL_W+:(HIST_DEPTH-1)*LEVEL_W] = {
          history_reg[p*(HIST_DEPTH-1)*LEVEL_W+:(HIST_DEPTH-2)*LEVEL_W],
          lane_level[p*LEVEL_W+:LEVEL_W]
        };
      end
    end
  end

  always @(posedge clk) begin
    if (reset) begin
      history_reg <= {PAIRS * (HIST_DEPTH - 1) * LEVEL_W{1'b0}};
    end else begin
      history_reg <= history_next;
    end
  end

  // Swap wavefront
  // The mark is delayed onto the FFE beat of decision S - FFE_PRE, which
  // falls on the same cycle at both rates, and beats are counted from
  // there. The front starts at the tail tap farthest from the slicer when
  // decision M - 1 - DFE_TAPS is absorbed and moves one tap per decision.
  // Taps 3 and 4 swap in the S1 cycle of decision M - 1, tap 2 in its S2
  // cycle and tap 1 in its S3 cycle, each after its last use by the old set.
  wire swap_receive = THP == 0 && (swap_class == `SEC_SWAP_RX || swap_class == `SEC_SWAP_BOTH);

  reg [MARK_DELAY-1:0] mark_reg;
  reg [MARK_DELAY-1:0] mark_next;
  reg armed_reg;
  reg armed_next;
  reg [COUNT_W-1:0] count_reg;
  reg [COUNT_W-1:0] count_next;
  reg [COUNT_W-1:0] count;
  reg front_tag;
  reg table_tag;
  reg front_s1_reg;
  reg front_s2_reg;
  reg front_dec_reg;
  reg table_s1_reg;
  reg table_s2_reg;
  reg [DFE_TAPS-1:0] front_reg;
  reg [DFE_TAPS-1:0] front_next;
  // Only the DFE banks read the exchange taps and the bus registers, which
  // the THP build leaves unread.
  /* verilator lint_off UNUSEDSIGNAL */
  reg [DFE_TAPS-1:0] swap_tap;
  /* verilator lint_on UNUSEDSIGNAL */
  wire mark_start = mark_reg[MARK_DELAY-1];

  integer t;
  always @* begin
    mark_next  = {mark_reg[MARK_DELAY-2:0], swap_mark & swap_receive};
    count      = mark_start ? COUNT_START[COUNT_W-1:0] : count_reg;
    armed_next = armed_reg | mark_start;
    count_next = count;
    front_tag  = 1'b0;
    table_tag  = 1'b0;
    if (ffe_beat && (armed_reg || mark_start)) begin
      front_tag  = {{(32 - COUNT_W) {1'b0}}, count} == DFE_TAPS;
      table_tag  = count == 0;
      armed_next = count != 0;
      count_next = count - 1'b1;
    end

    front_next = front_reg;
    swap_tap = {DFE_TAPS{1'b0}};
    swap_tap[0] = table_s2_reg;
    swap_tap[1] = table_s1_reg;
    swap_tap[2] = table_tag;
    swap_tap[3] = table_tag;
    swap_tap[DFE_TAPS-1] = dec_valid_reg & front_dec_reg;
    for (t = TABLE_TAPS; t < DFE_TAPS - 1; t = t + 1) begin
      swap_tap[t] = dec_valid_reg & front_reg[t];
      if (dec_valid_reg) begin
        front_next[t] = (t == DFE_TAPS - 2) ? front_dec_reg : front_reg[t+1];
      end
    end
  end

  always @(posedge clk) begin
    if (reset) begin
      mark_reg      <= {MARK_DELAY{1'b0}};
      armed_reg     <= 1'b0;
      count_reg     <= {COUNT_W{1'b0}};
      front_s1_reg  <= 1'b0;
      front_s2_reg  <= 1'b0;
      front_dec_reg <= 1'b0;
      table_s1_reg  <= 1'b0;
      table_s2_reg  <= 1'b0;
      front_reg     <= {DFE_TAPS{1'b0}};
    end else begin
      mark_reg      <= mark_next;
      armed_reg     <= armed_next;
      count_reg     <= count_next;
      front_s1_reg  <= front_tag;
      front_s2_reg  <= front_s1_reg;
      front_dec_reg <= front_s2_reg;
      table_s1_reg  <= table_tag;
      table_s2_reg  <= table_s1_reg;
      front_reg     <= front_next;
    end
  end

  // Coefficient bus
  // A write lands one cycle after it is presented. A read is decoded, then
  // muxed inside each pair's bank, then muxed across pairs.
  wire [7:0] write_place = locate(coef_wr_addr);
  wire [7:0] read_place = (THP != 0) ? locate_train(
      coef_rd_addr, coef_rd_bank
  ) : locate(
      coef_rd_addr
  );

  /* verilator lint_off UNUSEDSIGNAL */
  reg wr_valid_reg;
  reg [1:0] wr_pair_reg;
  reg [4:0] wr_tap_reg;
  reg [COEF_W-1:0] wr_data_reg;
  reg [2:0] wr_mask_reg;
  reg rd_bank_reg;
  reg [4:0] rd_tap_reg;
  /* verilator lint_on UNUSEDSIGNAL */
  reg rd_hit_reg;
  reg [1:0] rd_pair_reg;
  reg rd_hit2_reg;
  reg [1:0] rd_pair2_reg;
  reg [COEF_W-1:0] coef_rd_next;
  wire [PAIRS*COEF_W-1:0] bank_rd_data;

  always @* begin
    if (rd_hit2_reg) coef_rd_next = bank_rd_data[rd_pair2_reg*COEF_W+:COEF_W];
    else coef_rd_next = {COEF_W{1'b0}};
  end

  always @(posedge clk) begin
    if (reset) begin
      wr_valid_reg <= 1'b0;
      rd_hit_reg   <= 1'b0;
      rd_hit2_reg  <= 1'b0;
      coef_rd_data <= {COEF_W{1'b0}};
    end else begin
      wr_valid_reg <= coef_wr_valid & write_place[7];
      rd_hit_reg   <= coef_rd_valid & read_place[7];
      rd_hit2_reg  <= rd_hit_reg;
      coef_rd_data <= coef_rd_next;
    end
  end

  always @(posedge clk) begin
    wr_pair_reg  <= write_place[6:5];
    wr_tap_reg   <= write_place[4:0];
    wr_data_reg  <= coef_wr_data;
    wr_mask_reg  <= coef_wr_mask;
    rd_bank_reg  <= coef_rd_bank;
    rd_pair_reg  <= read_place[6:5];
    rd_tap_reg   <= read_place[4:0];
    rd_pair2_reg <= rd_pair_reg;
  end

  // Pairs
  wire [               PAIRS-1:0] bank_saturated;
  wire [               PAIRS-1:0] train_saturated;
  wire [               PAIRS-1:0] lane_saturate;
  wire [PAIRS*`SEC_SYM_IDX_W-1:0] lane_index;
  wire [   PAIRS*`SEC_SOFT_W-1:0] lane_soft;
  wire [    PAIRS*`SEC_ERR_W-1:0] lane_error;

  genvar g;
  genvar s;
  genvar k;
  generate
    for (g = 0; g < PAIRS; g = g + 1) begin : g_pair
      wire [3*LEVEL_W-1:0] other_lag2;
      wire [3*LEVEL_W-1:0] other_lag3;
      // The THP build takes lag 4 as products on the rebuilt operand
      /* verilator lint_off UNUSEDSIGNAL */
      wire [3*LEVEL_W-1:0] other_lag4;
      /* verilator lint_on UNUSEDSIGNAL */

      assign history[g] = {
        history_reg[g*(HIST_DEPTH-1)*LEVEL_W+:(HIST_DEPTH-1)*LEVEL_W],
        lane_level[g*LEVEL_W+:LEVEL_W]
      };

      // Aggressor slot s of victim g
      for (s = 0; s < 3; s = s + 1) begin : g_slot
        localparam Q = (s < g) ? s : s + 1;
        assign other_lag2[s*LEVEL_W+:LEVEL_W] =
            cfg_rate ? history[Q][1*LEVEL_W+:LEVEL_W] : history[Q][0+:LEVEL_W];
        assign other_lag3[s*LEVEL_W+:LEVEL_W] =
            cfg_rate ? history[Q][1*LEVEL_W+:LEVEL_W] : history[Q][0+:LEVEL_W];
        assign other_lag4[s*LEVEL_W+:LEVEL_W] =
            cfg_rate ? history[Q][2*LEVEL_W+:LEVEL_W] : history[Q][1*LEVEL_W+:LEVEL_W];
      end

      if (THP == 0) begin : g_feedback
        wire [DFE_TAPS*LEVEL_W-1:0] upd_levels;
        wire [     DFE_TABLE_W-1:0] dfe_table;
        wire [    `SEC_SLICE_W-1:0] dfe_tail;

        // Decision n - k for the update of decision n, taken four cycles
        // after its slicer output
        for (k = 1; k <= DFE_TAPS; k = k + 1) begin : g_regressor
          assign upd_levels[(k-1)*LEVEL_W+:LEVEL_W] =
              cfg_rate ? history[g][(k+1)*LEVEL_W+:LEVEL_W] : history[g][(k+2)*LEVEL_W+:LEVEL_W];
        end

        sec_slicer_bank #(
            .DFE_TAPS(DFE_TAPS),
            .DITHER  (`SEC_DITHER_DFE + g)
        ) u_bank (
            .clk         (clk),
            .reset       (reset),
            .cfg_rate    (cfg_rate),
            .chain_shift (out_valid_reg),
            .decision    (lane_level[g*LEVEL_W+:LEVEL_W]),
            .upd_en      (upd_en[g]),
            .upd_negative(upd_negative[g]),
            .upd_shift   (upd_shift),
            .upd_levels  (upd_levels),
            .init        (dfe_init),
            .swap_tap    (swap_tap),
            .wr_en       (wr_valid_reg && wr_pair_reg == g),
            .wr_tap      (wr_tap_reg),
            .wr_data     (wr_data_reg),
            .wr_mask     (wr_mask_reg),
            .rd_bank     (rd_bank_reg),
            .rd_tap      (rd_tap_reg),
            .rd_data_reg (bank_rd_data[g*COEF_W+:COEF_W]),
            .table_reg   (dfe_table),
            .tail        (dfe_tail),
            .saturated   (bank_saturated[g])
        );

        assign train_saturated[g] = 1'b0;
        assign train_set[g*`SEC_THP_TAPS*COEF_W+:`SEC_THP_TAPS*COEF_W] = {(`SEC_THP_TAPS * COEF_W) {1'b0}};

        sec_slicer_lane u_lane (
            .clk(clk),
            .reset(reset),
            .cfg_pam2(cfg_pam2),
            .y(ffe_out[g*`SEC_FFE_OUT_W+:`SEC_FFE_OUT_W]),
            .fext_tail(fext_tail[g*TAIL_W+:TAIL_W]),
            .dfe_tail(dfe_tail),
            .dfe_table(dfe_table),
            .fext_table(fext_table[g*PAIR_FEXT_W+:PAIR_FEXT_W]),
            .own_lag2(cfg_rate ? history[g][1*LEVEL_W+:LEVEL_W] : history[g][0+:LEVEL_W]),
            .own_lag3(cfg_rate ? history[g][1*LEVEL_W+:LEVEL_W] : history[g][0+:LEVEL_W]),
            .own_lag4(cfg_rate ? history[g][2*LEVEL_W+:LEVEL_W] : history[g][1*LEVEL_W+:LEVEL_W]),
            .other_lag2(other_lag2),
            .other_lag3(other_lag3),
            .other_lag4(other_lag4),
            .decide(decide),
            .level_reg(lane_level[g*LEVEL_W+:LEVEL_W]),
            .index_out_reg(lane_index[g*`SEC_SYM_IDX_W+:`SEC_SYM_IDX_W]),
            .soft_reg(lane_soft[g*`SEC_SOFT_W+:`SEC_SOFT_W]),
            .error_reg(lane_error[g*`SEC_ERR_W+:`SEC_ERR_W]),
            .saturate(lane_saturate[g])
        );
      end else begin : g_modulo
        wire [`SEC_DFE_TABLE_TAPS*`SEC_TFB_NINE_W-1:0] fb_nine;
        wire [`SEC_SLICE_W-1:0] fb_tail;

        sec_train_fb #(
            .PAIR(g)
        ) u_train (
            .clk              (clk),
            .reset            (reset),
            .cfg_rate         (cfg_rate),
            .chain_shift      (out_valid_reg),
            .decide           (s2_valid_reg),
            .decision_negative(lane_level[g*LEVEL_W+LEVEL_W-1]),
            .in_equalize      (train_equalize),
            .upd_en           (upd_en[g]),
            .upd_negative     (upd_negative[g]),
            .upd_shift        (upd_shift),
            .init             (dfe_init),
            .rd_tap           (rd_tap_reg),
            .rd_data_reg      (bank_rd_data[g*COEF_W+:COEF_W]),
            .nine_reg         (fb_nine),
            .tail             (fb_tail),
            .live_set         (train_set[g*`SEC_THP_TAPS*COEF_W+:`SEC_THP_TAPS*COEF_W]),
            .saturated        (train_saturated[g])
        );

        sec_slicer_modulo u_lane (
            .clk              (clk),
            .reset            (reset),
            .cfg_pam2         (cfg_pam2),
            .y                (ffe_out[g*`SEC_FFE_OUT_W+:`SEC_FFE_OUT_W]),
            .fext_tail        (fext_tail[g*TAIL_W+:TAIL_W]),
            .fext_lag4        (fext_lag4[g*3*`SEC_THP_FEXT_PROD_W+:3*`SEC_THP_FEXT_PROD_W]),
            .fext_table       (fext_table[g*PAIR_FEXT_W+:PAIR_FEXT_W]),
            .other_lag2       (other_lag2),
            .other_lag3       (other_lag3),
            .fb_nine          (fb_nine),
            .fb_tail          (fb_tail),
            .own_lag2_negative(cfg_rate ? history[g][2*LEVEL_W-1] : history[g][LEVEL_W-1]),
            .own_lag3_negative(cfg_rate ? history[g][2*LEVEL_W-1] : history[g][LEVEL_W-1]),
            .own_lag4_negative(cfg_rate ? history[g][3*LEVEL_W-1] : history[g][2*LEVEL_W-1]),
            .decide           (decide),
            .level_reg        (lane_level[g*LEVEL_W+:LEVEL_W]),
            .index_out_reg    (lane_index[g*`SEC_SYM_IDX_W+:`SEC_SYM_IDX_W]),
            .soft_reg         (lane_soft[g*`SEC_SOFT_W+:`SEC_SOFT_W]),
            .error_reg        (lane_error[g*`SEC_ERR_W+:`SEC_ERR_W]),
            .saturate         (lane_saturate[g])
        );

        assign bank_saturated[g] = 1'b0;
      end

      assign m_decision_data[g*`SEC_DEC_W+:`SEC_DEC_W] = {
        lane_index[g*`SEC_SYM_IDX_W+:`SEC_SYM_IDX_W], lane_soft[g*`SEC_SOFT_W+:`SEC_SOFT_W]
      };
    end
  endgenerate

  // Outputs
  //
  // Decisions below FLUSH come from unreset chains and may saturate on
  // power-up contents, so their soft value and error raise no event. The
  // first PRE decision beats after reset carry no decision. The hold count
  // is a beat ahead of this stage, so it holds the flush plus one here.
  reg ovf_next;

  always @* begin
    ovf_next = (dec_valid_reg & (hold_count_reg == HOLD_LAST) & |lane_saturate) | |bank_saturated;
  end

  always @(posedge clk) begin
    if (reset) begin
      ovf_slicer <= 1'b0;
      ovf_train  <= 1'b0;
    end else begin
      ovf_slicer <= ovf_next;
      ovf_train  <= |train_saturated;
    end
  end

  assign dec_valid        = dec_valid_reg;
  assign dec_level        = lane_level;
  assign m_decision_valid = out_valid_reg;
  assign slc_error        = lane_error;

endmodule
