// Adaptation control
`include "sec_defs.vh"

// We decide every update from the controls of its decision cycle: the state
// row and gear pick a shift per class, and the freeze sources, the clip hold
// count and diag_hold gate it. In the gain gears of EQUALIZE only the FFE
// main tap adapts, so FEXT and DFE stop and the FFE update is marked for the
// main tap. FEXT, FFE and DFE decide in the cycle the slicer error arrives
// and the cancellers three cycles later. The INIT schedule, the FFE hold and
// the capture index are kept here too. With REBUILD set (THP build) the FEXT
// regressors of lags from 4 on are the rebuilt operand o and lags 2 and 3
// take 32 u on the same point.
module sec_adapt_ctl #(
    parameter DEC_W   = `SEC_LEVEL_W,
    parameter REBUILD = 0
) (
    input wire clk,
    input wire reset,

    input wire                         cfg_rate,
    input wire                         cfg_freeze,
    input wire                         cfg_master,
    input wire                         cfg_ffe_hold_en,
    input wire                         cfg_hold_source,
    input wire                         cfg_hold_drift,
    input wire                         timing_settled,
    input wire                         timing_lock,
    input wire [                 15:0] cfg_clip_holdoff,
    input wire [`SEC_STEP_REGS*32-1:0] cfg_step,

    input wire                  swap_pending,
    input wire                  mm_drain,
    input wire [`SEC_PAIRS-1:0] diag_hold,

    input wire [`SEC_STATE_W-1:0] train_state,
    input wire [ `SEC_GEAR_W-1:0] train_gear,
    input wire [ `SEC_GEAR_W-1:0] cfg_gain_gears,
    input wire                    init_start,

    input wire                  ing_valid,
    input wire [`SEC_PAIRS-1:0] ing_clip,

    input wire                        dec_valid,
    input wire [`SEC_PAIRS*DEC_W-1:0] dec_level,

    // Only the THP build rebuilds the operand
    /* verilator lint_off UNUSEDSIGNAL */
    input wire                                      operand_valid,
    input wire [`SEC_PAIRS*`SEC_FEXT_OPERAND_W-1:0] operand,
    /* verilator lint_on UNUSEDSIGNAL */

    input wire                  slc_valid,
    input wire [`SEC_PAIRS-1:0] slc_negative,

    // Canceller pipeline
    output wire [           2:0] cancel_index,
    output wire [           2:0] cancel_group,
    output wire [`SEC_PAIRS-1:0] echo_update,
    output wire [`SEC_PAIRS-1:0] next_update,
    output wire [           4:0] echo_shift,
    output wire [           4:0] next_shift,
    output wire [           2:0] cancel_wr_index,
    output wire [           5:0] rgr_lag,

    // Step rule: the weight adds in G, the table shifts follow in G + 1
    output wire       cancel_adds,
    output wire [4:0] echo_table,
    output wire [4:0] next_table,

    // FEXT pipeline
    output wire [                                                            2:0] fext_index,
    output wire [                                                            2:0] fext_group,
    output wire [                                                 `SEC_PAIRS-1:0] fext_update,
    output wire [                                                 `SEC_PAIRS-1:0] fext_negative,
    output wire [                                                            4:0] fext_shift,
    output wire [`SEC_PAIRS*2*((REBUILD != 0) ? `SEC_FEXT_OPERAND_W : DEC_W)-1:0] fext_regressor,
    output wire [                                                            2:0] fext_wr_index,

    // INIT
    output wire init_clear,
    output wire init_pulse,

    // FFE and DFE
    output wire [`SEC_PAIRS-1:0] ffe_upd_en,
    output wire                  ffe_upd_main,
    output wire [`SEC_PAIRS-1:0] ffe_upd_negative,
    output wire [           4:0] ffe_shift,
    output wire                  ffe_hold_en,
    output wire                  ffe_hold_keep,
    output wire                  ffe_hold_drift,
    output wire [`SEC_PAIRS-1:0] dfe_upd_en,
    output wire [`SEC_PAIRS-1:0] dfe_upd_negative,
    output wire [           4:0] dfe_upd_shift,

    // Capture and status
    output wire        cap_ahead,
    output wire        cap_valid,
    output wire [31:0] cap_index,
    output wire        frozen
);

  localparam PAIRS = `SEC_PAIRS;
  localparam GROUPS = `SEC_UPDATE_GROUPS;
  localparam [4:0] STOP = `SEC_STEP_STOP;

  // Step classes
  localparam CLASS_ECHO = 0;
  localparam CLASS_NEXT = 1;
  localparam CLASS_FEXT = 2;
  localparam CLASS_FFE = 3;
  localparam CLASS_DFE = 4;
  localparam CLASSES = 5;

  // The first error after reset belongs to decision -8, whose canceller
  // sample is -31 (decision index less SEC_EF_LEAD).
  localparam integer FIRST_DECISION = -`SEC_FFE_PRE;
  localparam integer FIRST_SAMPLE = FIRST_DECISION - `SEC_EF_LEAD;
  localparam [31:0] FIRST_DECISION_INDEX = FIRST_DECISION;
  localparam [31:0] FIRST_SAMPLE_INDEX = FIRST_SAMPLE;
  localparam [2:0] FIRST_DECISION_GROUP = FIRST_DECISION_INDEX[2:0];
  localparam [2:0] FIRST_SAMPLE_GROUP = FIRST_SAMPLE_INDEX[2:0];

  // The regressor read for sample j is presented in T0(j + 31) + 16, the
  // cycle of chain input j + 49 at 400 MBd and of j + 40 at 200 MBd.
  localparam [5:0] LAG_FULL = 6'd49;
  localparam [5:0] LAG_HALF = 6'd40;

  // FEXT lags of entry 0 and 1 of group g are g + 2 and g + 10
  localparam FIRST_LAG = `SEC_FEXT_FIRST_LAG;
  localparam LAST_LAG = FIRST_LAG + 2 * GROUPS - 1;
  localparam REBUILT_LAG = `SEC_FEXT_REBUILT_LAG;
  localparam OPERAND_W = `SEC_FEXT_OPERAND_W;
  localparam RGR_W = (REBUILD != 0) ? OPERAND_W : DEC_W;
  localparam DEC_DEPTH = (REBUILD != 0) ? REBUILT_LAG : LAST_LAG + 1;
  localparam OPERAND_DEPTH = LAST_LAG;

  // INIT writes are registered, so the schedule runs one cycle ahead
  localparam INIT_W = 4;
  localparam [INIT_W-1:0] INIT_FIRST = `SEC_INIT_WRITE - 1;
  localparam [INIT_W-1:0] INIT_LAST = `SEC_INIT_WRITE + `SEC_INIT_BEATS - 2;

  // Canceller decision cycle, three cycles after the slicer error
  localparam CANCEL_STAGE = `SEC_CANCEL_DECIDE - `SEC_FB_DECIDE;

  integer p;
  integer c;

  // Step shifts
  reg [1:0] row;
  reg row_valid;
  reg [31:0] step_word;
  reg [CLASSES*5-1:0] class_shift;
  reg [CLASSES-1:0] class_run;

  // Gain gears
  wire gain_gear = (train_state == `SEC_ST_EQUALIZE) && (train_gear < cfg_gain_gears);

  // Freeze
  reg [15:0] clip_count_reg;
  reg [15:0] clip_count_next;
  wire freeze_now = cfg_freeze || swap_pending || mm_drain || (clip_count_reg != 16'd0);
  wire adapting = row_valid && !freeze_now;

  always @* begin
    row = 2'd0;
    row_valid = 1'b1;
    case (train_state)
      `SEC_ST_CANCEL: row = 2'd0;
      `SEC_ST_EQUALIZE: row = 2'd1;
      `SEC_ST_TRACK: row = 2'd2;
      default: row_valid = 1'b0;
    endcase

    // Gears 0 to 3 sit in the first word of a class and row, 4 to 7 in the second
    for (c = 0; c < CLASSES; c = c + 1) begin
      step_word = cfg_step[32*(2*(3*c+{30'd0, row})+{31'd0, train_gear[2]})+:32];
      class_shift[5*c+:5] = row_valid ? step_word[8*train_gear[1:0]+:5] : STOP;
      class_run[c] = adapting && (class_shift[5*c+:5] != STOP);
    end
    if (gain_gear) begin
      class_run[CLASS_FEXT] = 1'b0;
      class_run[CLASS_DFE]  = 1'b0;
    end
  end

  // Clip hold count
  always @* begin
    clip_count_next = clip_count_reg;
    if (ing_valid && (|ing_clip)) clip_count_next = cfg_clip_holdoff;
    else if (ing_valid && (clip_count_reg != 16'd0)) clip_count_next = clip_count_reg - 16'd1;
  end

  // Error beats, delayed to the canceller stages
  reg [CANCEL_STAGE+1:1] beat_reg;
  wire cancel_decide = beat_reg[CANCEL_STAGE];
  wire cancel_read = beat_reg[CANCEL_STAGE+1];

  // Indices
  reg [2:0] decision_group_reg;
  reg [2:0] sample_group_reg;
  reg [31:0] sample_count_reg;
  reg [31:0] cap_index_reg;
  reg cap_valid_reg;

  // Canceller stages
  reg [2:0] cancel_index_reg;
  reg [2:0] cancel_group_reg;
  reg [2:0] cancel_wr_index_reg;
  reg [5:0] rgr_lag_reg;
  reg [PAIRS-1:0] echo_decided_reg;
  reg [PAIRS-1:0] next_decided_reg;
  reg [PAIRS-1:0] echo_update_reg;
  reg [PAIRS-1:0] next_update_reg;
  reg [4:0] echo_shift_decided_reg;
  reg [4:0] next_shift_decided_reg;
  reg [4:0] echo_shift_reg;
  reg [4:0] next_shift_reg;

  // FEXT stages
  reg [DEC_DEPTH*PAIRS*DEC_W-1:0] decision_reg;
  reg [DEC_DEPTH*PAIRS*DEC_W-1:0] decision_next;
  reg [PAIRS*2*RGR_W-1:0] fext_pick;
  reg [PAIRS*2*RGR_W-1:0] fext_regressor_decided_reg;
  reg [PAIRS*2*RGR_W-1:0] fext_regressor_reg;
  reg [2:0] fext_index_reg;
  reg [2:0] fext_group_reg;
  reg [2:0] fext_wr_index_reg;
  reg [PAIRS-1:0] fext_decided_reg;
  reg [PAIRS-1:0] fext_update_reg;
  reg [PAIRS-1:0] fext_negative_decided_reg;
  reg [PAIRS-1:0] fext_negative_reg;
  reg [4:0] fext_shift_decided_reg;
  reg [4:0] fext_shift_reg;

  // INIT
  reg [INIT_W-1:0] init_count_reg;
  reg [INIT_W-1:0] init_count_next;
  reg [2:0] init_group;
  reg init_clear_now;
  reg init_pulse_reg;

  // FFE and DFE
  reg [PAIRS-1:0] ffe_upd_en_reg;
  reg ffe_upd_main_reg;
  reg [PAIRS-1:0] ffe_upd_negative_reg;
  reg [4:0] ffe_shift_reg;
  reg ffe_hold_en_reg;
  reg ffe_hold_keep_reg;
  reg ffe_hold_drift_reg;
  reg [PAIRS-1:0] dfe_upd_en_reg;
  reg [PAIRS-1:0] dfe_upd_negative_reg;
  reg [4:0] dfe_upd_shift_reg;

  // Decision history for the FEXT regressors
  // Decision n arrives one cycle before its error, so in the error cycle the
  // decision of lag l sits at depth l at both rates. The rebuilt operand of
  // decision n comes with the error, so its lag l sits at depth l - 1.
  always @* begin
    decision_next = decision_reg;
    if (dec_valid) decision_next = {decision_reg[(DEC_DEPTH-1)*PAIRS*DEC_W-1:0], dec_level};

  end

  generate
    if (REBUILD != 0) begin : g_rebuilt
      reg [OPERAND_DEPTH*PAIRS*OPERAND_W-1:0] operand_reg;
      reg [OPERAND_DEPTH*PAIRS*OPERAND_W-1:0] operand_next;
      integer pair;
      integer lag;

      always @(posedge clk) begin
        if (reset) operand_reg <= {(OPERAND_DEPTH * PAIRS * OPERAND_W) {1'b0}};
        else operand_reg <= operand_next;
      end

      always @* begin
        operand_next = operand_reg;
        if (operand_valid) begin
          operand_next = {operand_reg[(OPERAND_DEPTH-1)*PAIRS*OPERAND_W-1:0], operand};
        end

        // Groups 0 and 1 hold lags 2 and 3 in entry 0
        for (pair = 0; pair < PAIRS; pair = pair + 1) begin
          lag = FIRST_LAG + {29'd0, decision_group_reg};
          if (lag < REBUILT_LAG) begin
            fext_pick[(2*pair)*RGR_W+:RGR_W] = {
              decision_reg[((FIRST_LAG+{31'd0, decision_group_reg[0]})*PAIRS+pair)*DEC_W+:DEC_W],
              {(RGR_W - DEC_W) {1'b0}}
            };
          end else begin
            fext_pick[(2*pair)*RGR_W+:RGR_W] =
                operand_reg[((lag-1)*PAIRS+pair)*OPERAND_W+:OPERAND_W];
          end
          lag = lag + GROUPS;
          fext_pick[(2*pair+1)*RGR_W+:RGR_W] = operand_reg[((lag-1)*PAIRS+pair)*OPERAND_W+:OPERAND_W];
        end
      end
    end else begin : g_level
      integer pair;

      always @* begin
        for (pair = 0; pair < PAIRS; pair = pair + 1) begin
          fext_pick[(2*pair)*RGR_W+:RGR_W] =
              decision_reg[((FIRST_LAG+{29'd0, decision_group_reg})*PAIRS+pair)*DEC_W+:DEC_W];
          fext_pick[(2*pair+1)*RGR_W+:RGR_W] =
              decision_reg[((FIRST_LAG+GROUPS+{29'd0, decision_group_reg})*PAIRS+pair)*DEC_W+:DEC_W];
        end
      end
    end
  endgenerate

  // INIT schedule
  // A new init_start drops what is left of the previous schedule.
  always @* begin
    init_count_next = init_count_reg;
    if (init_start) init_count_next = {{(INIT_W - 1) {1'b0}}, 1'b1};
    else if (init_count_reg == INIT_LAST) init_count_next = {INIT_W{1'b0}};
    else if (init_count_reg != {INIT_W{1'b0}}) init_count_next = init_count_reg + 1'b1;

    init_clear_now = !init_start && (init_count_reg >= INIT_FIRST) && (init_count_reg <= INIT_LAST);
    init_group = init_count_reg[2:0] - INIT_FIRST[2:0];
  end

  // Control state
  always @(posedge clk) begin
    if (reset) begin
      clip_count_reg     <= 16'd0;
      beat_reg           <= {(CANCEL_STAGE + 1) {1'b0}};
      decision_group_reg <= FIRST_DECISION_GROUP;
      sample_group_reg   <= FIRST_SAMPLE_GROUP;
      sample_count_reg   <= FIRST_SAMPLE_INDEX;
      cap_valid_reg      <= 1'b0;
      init_count_reg     <= {INIT_W{1'b0}};
      init_pulse_reg     <= 1'b0;
      echo_decided_reg   <= {PAIRS{1'b0}};
      next_decided_reg   <= {PAIRS{1'b0}};
      echo_update_reg    <= {PAIRS{1'b0}};
      next_update_reg    <= {PAIRS{1'b0}};
      fext_decided_reg   <= {PAIRS{1'b0}};
      fext_update_reg    <= {PAIRS{1'b0}};
      ffe_upd_en_reg     <= {PAIRS{1'b0}};
      ffe_upd_main_reg   <= 1'b0;
      dfe_upd_en_reg     <= {PAIRS{1'b0}};
      ffe_hold_en_reg    <= 1'b0;
      ffe_hold_keep_reg  <= 1'b0;
      ffe_hold_drift_reg <= 1'b0;
      decision_reg       <= {(DEC_DEPTH * PAIRS * DEC_W) {1'b0}};
    end else begin
      clip_count_reg <= clip_count_next;
      beat_reg       <= {beat_reg[CANCEL_STAGE:1], slc_valid};
      if (slc_valid) decision_group_reg <= decision_group_reg + 3'd1;
      if (cancel_decide) sample_group_reg <= sample_group_reg + 3'd1;
      if (cancel_read) sample_count_reg <= sample_count_reg + 32'd1;
      cap_valid_reg  <= cancel_read;
      init_count_reg <= init_count_next;
      init_pulse_reg <= init_clear_now && (init_count_reg == INIT_FIRST);

      // Canceller decisions
      for (p = 0; p < PAIRS; p = p + 1) begin
        echo_decided_reg[p] <= cancel_decide && class_run[CLASS_ECHO] && !diag_hold[p];
        next_decided_reg[p] <= cancel_decide && class_run[CLASS_NEXT];
      end
      echo_update_reg <= echo_decided_reg;
      next_update_reg <= next_decided_reg;

      // FEXT, FFE and DFE decisions
      fext_decided_reg <= {PAIRS{slc_valid && class_run[CLASS_FEXT]}};
      fext_update_reg <= fext_decided_reg;
      ffe_upd_en_reg <= {PAIRS{slc_valid && class_run[CLASS_FFE]}};
      ffe_upd_main_reg <= gain_gear;
      dfe_upd_en_reg <= {PAIRS{slc_valid && class_run[CLASS_DFE]}};

      // With SOURCE set the tap adapts until the loop settles
      ffe_hold_en_reg <= ((train_state == `SEC_ST_EQUALIZE) || (train_state == `SEC_ST_EXCHANGE) ||
                          (train_state == `SEC_ST_TRACK)) && !cfg_master && cfg_ffe_hold_en &&
          (!cfg_hold_source || timing_settled);
      ffe_hold_keep_reg <= cfg_hold_source;
      ffe_hold_drift_reg <= cfg_hold_drift && timing_lock;

      decision_reg <= decision_next;
    end
  end

  // Pipeline data
  always @(posedge clk) begin
    if (cancel_read) cap_index_reg <= sample_count_reg;

    if (cancel_decide) cancel_index_reg <= sample_group_reg;
    cancel_group_reg <= cancel_index_reg;
    cancel_wr_index_reg <= init_clear_now ? init_group : cancel_group_reg;
    rgr_lag_reg <= cfg_rate ? LAG_HALF : LAG_FULL;
    echo_shift_decided_reg <= class_shift[5*CLASS_ECHO+:5];
    next_shift_decided_reg <= class_shift[5*CLASS_NEXT+:5];
    echo_shift_reg <= echo_shift_decided_reg;
    next_shift_reg <= next_shift_decided_reg;

    if (slc_valid) begin
      fext_index_reg <= decision_group_reg;
      fext_regressor_decided_reg <= fext_pick;
    end
    fext_group_reg <= fext_index_reg;
    fext_regressor_reg <= fext_regressor_decided_reg;
    fext_wr_index_reg <= init_clear_now ? init_group : fext_group_reg;
    fext_negative_decided_reg <= slc_negative;
    fext_negative_reg <= fext_negative_decided_reg;
    fext_shift_decided_reg <= class_shift[5*CLASS_FEXT+:5];
    fext_shift_reg <= fext_shift_decided_reg;

    ffe_upd_negative_reg <= ~slc_negative;
    ffe_shift_reg <= class_shift[5*CLASS_FFE+:5];
    dfe_upd_negative_reg <= slc_negative;
    dfe_upd_shift_reg <= class_shift[5*CLASS_DFE+:5];
  end

  assign cancel_index     = cancel_index_reg;
  assign cancel_group     = cancel_group_reg;
  assign echo_update      = echo_update_reg;
  assign next_update      = next_update_reg;
  assign echo_shift       = echo_shift_reg;
  assign next_shift       = next_shift_reg;
  assign cancel_wr_index  = cancel_wr_index_reg;
  assign cancel_adds      = cancel_decide && class_run[CLASS_ECHO];
  assign echo_table       = echo_shift_decided_reg;
  assign next_table       = next_shift_decided_reg;
  assign rgr_lag          = rgr_lag_reg;

  assign fext_index       = fext_index_reg;
  assign fext_group       = fext_group_reg;
  assign fext_update      = fext_update_reg;
  assign fext_negative    = fext_negative_reg;
  assign fext_shift       = fext_shift_reg;
  assign fext_regressor   = fext_regressor_reg;
  assign fext_wr_index    = fext_wr_index_reg;

  assign init_clear       = init_clear_now;
  assign init_pulse       = init_pulse_reg;

  assign ffe_upd_en       = ffe_upd_en_reg;
  assign ffe_upd_main     = ffe_upd_main_reg;
  assign ffe_upd_negative = ffe_upd_negative_reg;
  assign ffe_shift        = ffe_shift_reg;
  assign ffe_hold_en      = ffe_hold_en_reg;
  assign ffe_hold_keep    = ffe_hold_keep_reg;
  assign ffe_hold_drift   = ffe_hold_drift_reg;
  assign dfe_upd_en       = dfe_upd_en_reg;
  assign dfe_upd_negative = dfe_upd_negative_reg;
  assign dfe_upd_shift    = dfe_upd_shift_reg;

  assign cap_ahead        = beat_reg[CANCEL_STAGE-1];
  assign cap_valid        = cap_valid_reg;
  assign cap_index        = cap_index_reg;
  assign frozen           = freeze_now;

endmodule
