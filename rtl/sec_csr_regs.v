// Register file of the management port. Plain read-write registers sit in one
// table of slots with their reset values and field masks. Status is read live
// from the units, event bits are sticky until software writes a one, and the
// clip counters saturate. irq is the registered OR of the enabled status bits.

`include "sec_defs.vh"

module sec_csr_regs #(
    parameter THP       = 0,
    parameter ECHO_TAPS = `SEC_ECHO_TAPS,
    parameter NEXT_TAPS = `SEC_NEXT_TAPS,
    parameter FEXT_TAPS = `SEC_FEXT_TAPS,
    parameter FFE_TAPS  = `SEC_FFE_TAPS,
    parameter FFE_PRE   = `SEC_FFE_PRE,
    parameter DFE_TAPS  = `SEC_DFE_TAPS
) (
    input wire clk,
    input wire reset,

    input  wire        wr_valid,
    input  wire [ 7:0] wr_index,
    input  wire [31:0] wr_data,
    input  wire [ 3:0] wr_be,
    output wire        wr_error,

    input  wire [ 7:0] rd_index,
    output reg  [31:0] rd_data,
    output wire        rd_error,

    input wire                     swap_pending,
    input wire                     init_busy,
    input wire                     capture_busy,
    input wire                     timing_lock,
    input wire                     adapt_frozen,
    input wire [ `SEC_STATE_W-1:0] train_state,
    input wire [ `SEC_PHASE_W-1:0] phase_now,
    input wire [`SEC_PAIRS*16-1:0] snr,
    input wire [`SEC_PAIRS*24-1:0] mse,
    input wire [`SEC_ACQ_RETRIES_W-1:0] acq_retries,

    input wire                  swap_done,
    input wire                  ing_valid,
    input wire [`SEC_PAIRS-1:0] ing_clip,
    input wire                  cadence_err,
    input wire                  ovf_ingress,
    input wire                  ovf_cancel,
    input wire                  ovf_fext,
    input wire                  ovf_ffe,
    input wire                  ovf_slicer,
    input wire                  ovf_thp,
    input wire                  train_fail,
    input wire                  diverge,
    input wire                  train_done,
    input wire                  lock_lost,
    input wire                  capture_done,
    input wire                  ovf_timing,
    input wire                  set_ready,
    input wire                  set_ready_event,
    input wire                  precoder_armed,

    output wire irq,

    output wire                                cfg_rate,
    output wire                                cfg_master,
    output wire                                cfg_auto_start,
    output wire                                cfg_auto_retrain,
    output wire                                cfg_freeze,
    output wire                                cfg_quiet,
    output wire                                cfg_filtered,
    output wire [`SEC_PAIRS*`SEC_OFFSET_W-1:0] cfg_offset,
    output wire [  `SEC_PAIRS*`SEC_GAIN_W-1:0] cfg_gain,
    output wire [  `SEC_PAIRS*`SEC_BULK_W-1:0] cfg_bulk,
    output wire [ `SEC_PAIRS*`SEC_ALIGN_W-1:0] cfg_align,
    output wire [                         8:0] cfg_clip_level,
    output wire [                        15:0] cfg_clip_holdoff,
    output wire [                        19:0] cfg_cancel_len,
    output wire [                        19:0] cfg_equalize_len,
    output wire [                        59:0] cfg_gear_len,
    output wire [             `SEC_GEAR_W-1:0] cfg_gain_gears,
    output wire [                         4:0] cfg_cancel_check,
    output wire [                        23:0] cfg_mse_eq,
    output wire [                        23:0] cfg_mse_div,
    output wire [                        19:0] cfg_div_count,
    output wire [                         3:0] cfg_mse_leak,
    output wire [             `SEC_COEF_W-1:0] cfg_ffe_hold,
    output wire                                cfg_ffe_hold_en,
    output wire                                cfg_hold_source,
    output wire                                cfg_hold_drift,
    output wire [      `SEC_HOLD_RATIO_W-1:0] cfg_hold_ratio,
    output wire [             `SEC_COEF_W-1:0] cfg_ffe_init,
    output wire [       `SEC_FILT_SHIFT_W-1:0] cfg_filt_shift,
    output wire [              `SEC_PAIRS-1:0] cfg_timing_pairs,
    output wire [                         4:0] cfg_kp_shift,
    output wire [                         4:0] cfg_ki_shift,
    output wire [            `SEC_PHASE_W-1:0] cfg_phase_master,
    output wire [                        15:0] cfg_lock_window,
    output wire [                        19:0] cfg_lock_limit,
    output wire [                        23:0] cfg_lock_mse,
    output wire [        `SEC_ACQ_LIMIT_W-1:0] cfg_acq_limit,
    output wire [                         8:0] cfg_capture_first,
    output wire [                         8:0] cfg_capture_count,
    output wire [                         1:0] cfg_capture_pair,
    output wire [       `SEC_STEP_REGS*32-1:0] cfg_step,
    output wire                                cfg_rule_enable,
    output wire [         `SEC_RULE_OFS_W-1:0] cfg_rule_echo,
    output wire [         `SEC_RULE_OFS_W-1:0] cfg_rule_next,
    output wire [                        31:0] cfg_rule_cap,
    output wire [                        19:0] cfg_exchange_len,
    output wire                                partner_armed
);

  localparam PAIRS = `SEC_PAIRS;
  localparam IRQ_W = `SEC_IRQ_W;
  localparam [31:0] EXCHANGE_LEN_RESET = `SEC_EXCHANGE_LEN_RESET;
  localparam STEPS = `SEC_STEP_REGS;
  localparam FB_TAPS = (THP != 0) ? `SEC_THP_TAPS : DFE_TAPS;
  localparam [15:0] COUNT_MAX = 16'hFFFF;
  localparam [13:0] ADDR_TRIM0 = `SEC_REG_TRIM0;
  localparam [13:0] ADDR_DELAY0 = `SEC_REG_DELAY0;
  localparam [13:0] ADDR_COUNT0 = `SEC_REG_CLIP_COUNT0;
  localparam [13:0] ADDR_SNR0 = `SEC_REG_SNR0;
  localparam [13:0] ADDR_MSE0 = `SEC_REG_MSE0;
  localparam [13:0] ADDR_STEP0 = `SEC_REG_STEP0;
  localparam [13:0] ADDR_STEP_END = `SEC_REG_STEP0 + `SEC_STEP_REGS;

  // Read-write slots
  localparam SLOT_CTRL = 0;
  localparam SLOT_IRQ_ENABLE = 1;
  localparam SLOT_TRIM0 = 2;
  localparam SLOT_DELAY0 = 6;
  localparam SLOT_CLIP_CFG = 10;
  localparam SLOT_CANCEL_LEN = 11;
  localparam SLOT_EQUALIZE_LEN = 12;
  localparam SLOT_GEAR_LEN_0 = 13;
  localparam SLOT_CANCEL_CHECK = 14;
  localparam SLOT_MSE_EQ = 15;
  localparam SLOT_MSE_DIV = 16;
  localparam SLOT_DIV_COUNT = 17;
  localparam SLOT_MSE_CFG = 18;
  localparam SLOT_FFE_HOLD = 19;
  localparam SLOT_TIMING_CFG = 20;
  localparam SLOT_PHASE_CFG = 21;
  localparam SLOT_LOCK_CFG = 22;
  localparam SLOT_CAPTURE_CFG = 23;
  localparam SLOT_FFE_INIT = 24;
  localparam SLOT_FILT_CFG = 25;
  localparam SLOT_GEAR_LEN_1 = 26;
  localparam SLOT_GEAR_LEN_2 = 27;
  localparam SLOT_LOCK_LIMIT = 28;
  localparam SLOT_LOCK_MSE = 29;
  localparam SLOT_STEP0 = 30;
  localparam SLOT_STEP_RULE = SLOT_STEP0 + STEPS;
  localparam SLOT_STEP_OFFSET = SLOT_STEP_RULE + 1;
  localparam SLOT_W_CAP = SLOT_STEP_RULE + 2;
  localparam SLOTS = SLOT_STEP_RULE + 3;
  localparam SLOT_W = 6;
  localparam [SLOT_W-1:0] NO_SLOT = {SLOT_W{1'b1}};

  function [SLOT_W-1:0] slot_of;
    input [7:0] index;
    begin
      slot_of = NO_SLOT;
      case ({
        6'd0, index
      })
        `SEC_REG_CTRL:         slot_of = SLOT_CTRL;
        `SEC_REG_IRQ_ENABLE:   slot_of = SLOT_IRQ_ENABLE;
        `SEC_REG_CLIP_CFG:     slot_of = SLOT_CLIP_CFG;
        `SEC_REG_CANCEL_LEN:   slot_of = SLOT_CANCEL_LEN;
        `SEC_REG_EQUALIZE_LEN: slot_of = SLOT_EQUALIZE_LEN;
        `SEC_REG_GEAR_LEN_0:   slot_of = SLOT_GEAR_LEN_0;
        `SEC_REG_GEAR_LEN_1:   slot_of = SLOT_GEAR_LEN_1;
        `SEC_REG_GEAR_LEN_2:   slot_of = SLOT_GEAR_LEN_2;
        `SEC_REG_CANCEL_CHECK: slot_of = SLOT_CANCEL_CHECK;
        `SEC_REG_MSE_EQ:       slot_of = SLOT_MSE_EQ;
        `SEC_REG_MSE_DIV:      slot_of = SLOT_MSE_DIV;
        `SEC_REG_DIV_COUNT:    slot_of = SLOT_DIV_COUNT;
        `SEC_REG_MSE_CFG:      slot_of = SLOT_MSE_CFG;
        `SEC_REG_FFE_HOLD:     slot_of = SLOT_FFE_HOLD;
        `SEC_REG_FFE_INIT:     slot_of = SLOT_FFE_INIT;
        `SEC_REG_FILT_CFG:     slot_of = SLOT_FILT_CFG;
        `SEC_REG_TIMING_CFG:   slot_of = SLOT_TIMING_CFG;
        `SEC_REG_PHASE_CFG:    slot_of = SLOT_PHASE_CFG;
        `SEC_REG_LOCK_CFG:     slot_of = SLOT_LOCK_CFG;
        `SEC_REG_LOCK_LIMIT:   slot_of = SLOT_LOCK_LIMIT;
        `SEC_REG_LOCK_MSE:     slot_of = SLOT_LOCK_MSE;
        `SEC_REG_CAPTURE_CFG:  slot_of = SLOT_CAPTURE_CFG;
        `SEC_REG_STEP_RULE:    slot_of = SLOT_STEP_RULE;
        `SEC_REG_STEP_OFFSET:  slot_of = SLOT_STEP_OFFSET;
        `SEC_REG_W_CAP:        slot_of = SLOT_W_CAP;
        default: begin
          if (index[7:2] == ADDR_TRIM0[7:2]) slot_of = SLOT_TRIM0 + {4'd0, index[1:0]};
          if (index[7:2] == ADDR_DELAY0[7:2]) slot_of = SLOT_DELAY0 + {4'd0, index[1:0]};
          if (index >= ADDR_STEP0[7:0] && index < ADDR_STEP_END[7:0])
            slot_of = SLOT_STEP0 + index[SLOT_W-1:0] - ADDR_STEP0[SLOT_W-1:0];
        end
      endcase
    end
  endfunction

  function [31:0] step_reset;
    input integer number;
    begin
      case (number)
        0: step_reset = `SEC_STEP_RESET_0;
        1: step_reset = `SEC_STEP_RESET_1;
        2: step_reset = `SEC_STEP_RESET_2;
        3: step_reset = `SEC_STEP_RESET_3;
        4: step_reset = `SEC_STEP_RESET_4;
        5: step_reset = `SEC_STEP_RESET_5;
        6: step_reset = `SEC_STEP_RESET_6;
        7: step_reset = `SEC_STEP_RESET_7;
        8: step_reset = `SEC_STEP_RESET_8;
        9: step_reset = `SEC_STEP_RESET_9;
        10: step_reset = `SEC_STEP_RESET_10;
        11: step_reset = `SEC_STEP_RESET_11;
        12: step_reset = `SEC_STEP_RESET_12;
        13: step_reset = `SEC_STEP_RESET_13;
        14: step_reset = `SEC_STEP_RESET_14;
        15: step_reset = `SEC_STEP_RESET_15;
        16: step_reset = `SEC_STEP_RESET_16;
        17: step_reset = `SEC_STEP_RESET_17;
        18: step_reset = `SEC_STEP_RESET_18;
        19: step_reset = `SEC_STEP_RESET_19;
        20: step_reset = `SEC_STEP_RESET_20;
        21: step_reset = `SEC_STEP_RESET_21;
        22: step_reset = `SEC_STEP_RESET_22;
        23: step_reset = `SEC_STEP_RESET_23;
        24: step_reset = `SEC_STEP_RESET_24;
        25: step_reset = `SEC_STEP_RESET_25;
        26: step_reset = `SEC_STEP_RESET_26;
        27: step_reset = `SEC_STEP_RESET_27;
        28: step_reset = `SEC_STEP_RESET_28;
        default: step_reset = `SEC_STEP_RESET_29;
      endcase
    end
  endfunction

  function [31:0] slot_reset;
    input integer number;
    begin
      slot_reset = 32'h0;
      if (number == SLOT_CTRL) slot_reset = `SEC_CTRL_RESET;
      if (number >= SLOT_TRIM0 && number < SLOT_TRIM0 + PAIRS) slot_reset = 32'h0400_0000;
      if (number == SLOT_CLIP_CFG) slot_reset = 32'h0100_01FF;
      if (number == SLOT_CANCEL_LEN) slot_reset = `SEC_CANCEL_LEN_RESET;
      if (number == SLOT_EQUALIZE_LEN) slot_reset = `SEC_EQUALIZE_LEN_RESET;
      if (number == SLOT_GEAR_LEN_0) slot_reset = `SEC_GEAR_LEN_0_RESET;
      if (number == SLOT_GEAR_LEN_1) slot_reset = `SEC_GEAR_LEN_1_RESET;
      if (number == SLOT_GEAR_LEN_2) slot_reset = `SEC_GEAR_LEN_2_RESET;
      if (number == SLOT_CANCEL_CHECK) slot_reset = `SEC_CANCEL_CHECK_RESET;
      if (number == SLOT_MSE_EQ) slot_reset = `SEC_MSE_EQ_RESET;
      if (number == SLOT_MSE_DIV)
        slot_reset = (THP != 0) ? `SEC_MSE_DIV_THP_RESET : `SEC_MSE_DIV_RESET;
      if (number == SLOT_DIV_COUNT) slot_reset = `SEC_DIV_COUNT_RESET;
      if (number == SLOT_LOCK_LIMIT) slot_reset = `SEC_LOCK_LIMIT_RESET;
      if (number == SLOT_LOCK_MSE)
        slot_reset = (THP != 0) ? `SEC_LOCK_MSE_THP_RESET : `SEC_LOCK_MSE_RESET;
      if (number == SLOT_MSE_CFG) slot_reset = `SEC_MSE_CFG_RESET;
      if (number == SLOT_FFE_HOLD) slot_reset = `SEC_FFE_HOLD_RESET;
      if (number == SLOT_FFE_INIT) slot_reset = `SEC_FFE_INIT_RESET;
      if (number == SLOT_FILT_CFG) slot_reset = `SEC_FILT_CFG_RESET;
      if (number == SLOT_TIMING_CFG) slot_reset = 32'h0010_080F;
      if (number == SLOT_LOCK_CFG) slot_reset = 32'h0000_0100;
      if (number == SLOT_CAPTURE_CFG) slot_reset = 32'h0140_0000;
      if (number >= SLOT_STEP0 && number < SLOT_STEP_RULE)
        slot_reset = step_reset(number - SLOT_STEP0);
      if (number == SLOT_STEP_RULE) slot_reset = `SEC_STEP_RULE_RESET;
      if (number == SLOT_STEP_OFFSET) slot_reset = `SEC_STEP_OFFSET_RESET;
      if (number == SLOT_W_CAP) slot_reset = `SEC_W_CAP_RESET;
    end
  endfunction

  function [31:0] slot_mask;
    input integer number;
    begin
      slot_mask = 32'h0;
      if (number == SLOT_CTRL) slot_mask = 32'h0000_007F;
      if (number == SLOT_IRQ_ENABLE) slot_mask = {{(32 - IRQ_W) {1'b0}}, {IRQ_W{1'b1}}};
      if (number >= SLOT_TRIM0 && number < SLOT_TRIM0 + PAIRS) slot_mask = 32'h0FFF_03FF;
      if (number >= SLOT_DELAY0 && number < SLOT_DELAY0 + PAIRS) slot_mask = 32'h0000_3F1F;
      if (number == SLOT_CLIP_CFG) slot_mask = 32'hFFFF_01FF;
      if (number == SLOT_CANCEL_LEN || number == SLOT_EQUALIZE_LEN || number == SLOT_GEAR_LEN_0 ||
          number == SLOT_GEAR_LEN_2 || number == SLOT_DIV_COUNT || number == SLOT_LOCK_LIMIT)
        slot_mask = 32'h000F_FFFF;
      if (number == SLOT_GEAR_LEN_1) slot_mask = 32'h070F_FFFF;
      if (number == SLOT_CANCEL_CHECK) slot_mask = 32'h0000_001F;
      if (number == SLOT_MSE_EQ || number == SLOT_MSE_DIV || number == SLOT_LOCK_MSE)
        slot_mask = 32'h00FF_FFFF;
      if (number == SLOT_MSE_CFG) slot_mask = 32'h0000_000F;
      if (number == SLOT_FFE_HOLD) slot_mask = 32'hE3FF_FFFF;
      if (number == SLOT_FFE_INIT) slot_mask = 32'h0003_FFFF;
      if (number == SLOT_FILT_CFG) slot_mask = 32'h0000_000F;
      if (number == SLOT_TIMING_CFG) slot_mask = 32'h001F_1F0F;
      if (number == SLOT_PHASE_CFG) slot_mask = 32'h0000_007F;
      if (number == SLOT_LOCK_CFG) slot_mask = 32'h0000_FFFF;
      if (number == SLOT_CAPTURE_CFG) slot_mask = 32'h31FF_01FF;
      if (number >= SLOT_STEP0 && number < SLOT_STEP_RULE) slot_mask = 32'h1F1F_1F1F;
      if (number == SLOT_STEP_RULE) slot_mask = 32'h0000_0001;
      if (number == SLOT_STEP_OFFSET) slot_mask = 32'h03FF_03FF;
      if (number == SLOT_W_CAP) slot_mask = 32'hFFFF_FFFF;
    end
  endfunction

  function [31:0] lanes;
    input [3:0] be;
    begin
      lanes = {{8{be[3]}}, {8{be[2]}}, {8{be[1]}}, {8{be[0]}}};
    end
  endfunction

  // Write decode
  wire [SLOT_W-1:0] wr_slot = slot_of(wr_index);
  wire wr_is_cmd = ({6'd0, wr_index} == `SEC_REG_CMD);
  wire wr_is_irq_status = ({6'd0, wr_index} == `SEC_REG_IRQ_STATUS);
  wire wr_is_count = (wr_index[7:2] == ADDR_COUNT0[7:2]);
  wire wr_lanes = |wr_be;
  wire [31:0] wr_lane_mask = lanes(wr_be);

  wire wr_is_exchange = ({6'd0, wr_index} == `SEC_REG_EXCHANGE_LEN);
  wire wr_is_link = ({6'd0, wr_index} == `SEC_REG_LINK);
  wire wr_is_acq_try = ({6'd0, wr_index} == `SEC_REG_ACQ_TRY);

  assign wr_error = (wr_slot == NO_SLOT) && !wr_is_cmd && !wr_is_irq_status && !wr_is_count &&
      !wr_is_exchange && !wr_is_link && !wr_is_acq_try;

  // Read-write registers
  reg [31:0] rw_reg[0:SLOTS-1];
  reg [31:0] rw_next[0:SLOTS-1];
  integer slot;

  always @* begin
    for (slot = 0; slot < SLOTS; slot = slot + 1) begin
      rw_next[slot] = rw_reg[slot];
      if (wr_valid && wr_slot == slot[SLOT_W-1:0])
        rw_next[slot] = ((rw_reg[slot] & ~wr_lane_mask) | (wr_data & wr_lane_mask)) & slot_mask(
          slot
        );
    end
  end

  always @(posedge clk) begin
    for (slot = 0; slot < SLOTS; slot = slot + 1) begin
      if (reset) rw_reg[slot] <= slot_reset(slot);
      else rw_reg[slot] <= rw_next[slot];
    end
  end

  // Exchange length and link flags
  // INIT clears PARTNER_ARMED, and a write landing in an INIT cycle is lost.
  reg [19:0] exchange_len_reg;
  reg [19:0] exchange_len_next;
  reg        partner_reg;
  reg        partner_next;

  always @* begin
    exchange_len_next = exchange_len_reg;
    partner_next = partner_reg;
    if (wr_valid && wr_is_exchange)
      exchange_len_next = (exchange_len_reg & ~wr_lane_mask[19:0]) | (wr_data[19:0] & wr_lane_mask[19:0]);
    if (wr_valid && wr_is_link && wr_be[0]) partner_next = wr_data[0];
    if (train_state == `SEC_ST_INIT) partner_next = 1'b0;
  end

  always @(posedge clk) begin
    if (reset) begin
      exchange_len_reg <= EXCHANGE_LEN_RESET[19:0];
      partner_reg <= 1'b0;
    end else begin
      exchange_len_reg <= exchange_len_next;
      partner_reg <= partner_next;
    end
  end

  assign cfg_exchange_len = exchange_len_reg;
  assign partner_armed = partner_reg;

  // Acquisition deadline, held beside the slots because their index is full
  localparam ACQ_W = `SEC_ACQ_LIMIT_W;
  localparam [31:0] ACQ_TRY_RESET = `SEC_ACQ_TRY_RESET;

  reg [ACQ_W-1:0] acq_limit_reg;

  always @(posedge clk) begin
    if (reset) acq_limit_reg <= ACQ_TRY_RESET[ACQ_W-1:0];
    else if (wr_valid && wr_is_acq_try)
      acq_limit_reg <= (acq_limit_reg & ~wr_lane_mask[ACQ_W-1:0]) | (wr_data[ACQ_W-1:0] & wr_lane_mask[ACQ_W-1:0]);
  end

  assign cfg_acq_limit = acq_limit_reg;

  // Event bits
  wire [IRQ_W-1:0] events;

  assign events[`SEC_IRQ_SWAP_DONE] = swap_done;
  assign events[`SEC_IRQ_CADENCE] = cadence_err;
  assign events[`SEC_IRQ_CLIP_LSB+:PAIRS] = ing_clip & {PAIRS{ing_valid}};
  assign events[`SEC_IRQ_OVF_INGRESS] = ovf_ingress;
  assign events[`SEC_IRQ_OVF_CANCEL] = ovf_cancel;
  assign events[`SEC_IRQ_OVF_FEXT] = ovf_fext;
  assign events[`SEC_IRQ_OVF_FFE] = ovf_ffe;
  assign events[`SEC_IRQ_OVF_SLICER] = ovf_slicer;
  assign events[`SEC_IRQ_OVF_THP] = ovf_thp;
  assign events[`SEC_IRQ_TRAIN_FAIL] = train_fail;
  assign events[`SEC_IRQ_DIVERGE] = diverge;
  assign events[`SEC_IRQ_TRAIN_DONE] = train_done;
  assign events[`SEC_IRQ_LOCK_LOST] = lock_lost;
  assign events[`SEC_IRQ_CAPTURE_DONE] = capture_done;
  assign events[`SEC_IRQ_OVF_TIMING] = ovf_timing;
  assign events[`SEC_IRQ_SET_READY] = set_ready_event;

  reg [IRQ_W-1:0] irq_status_reg;
  reg [IRQ_W-1:0] irq_status_next;
  reg             irq_reg;
  reg             irq_next;

  // A cause that fires in the cycle it is cleared stays set
  always @* begin
    irq_status_next = irq_status_reg;
    if (wr_valid && wr_is_irq_status)
      irq_status_next = irq_status_reg & ~(wr_data[IRQ_W-1:0] & wr_lane_mask[IRQ_W-1:0]);
    irq_status_next = irq_status_next | events;
    irq_next = |(irq_status_reg & rw_reg[SLOT_IRQ_ENABLE][IRQ_W-1:0]);
  end

  always @(posedge clk) begin
    if (reset) begin
      irq_status_reg <= {IRQ_W{1'b0}};
      irq_reg <= 1'b0;
    end else begin
      irq_status_reg <= irq_status_next;
      irq_reg <= irq_next;
    end
  end

  assign irq = irq_reg;

  // Clip counters
  reg [15:0] count_reg[0:PAIRS-1];
  reg [15:0] count_next[0:PAIRS-1];
  integer pair;

  always @* begin
    for (pair = 0; pair < PAIRS; pair = pair + 1) begin
      count_next[pair] = count_reg[pair];
      if (wr_valid && wr_is_count && wr_index[1:0] == pair[1:0] && wr_lanes)
        count_next[pair] = 16'd0;
      else if (ing_valid && ing_clip[pair] && count_reg[pair] != COUNT_MAX)
        count_next[pair] = count_reg[pair] + 16'd1;
    end
  end

  always @(posedge clk) begin
    for (pair = 0; pair < PAIRS; pair = pair + 1) begin
      if (reset) count_reg[pair] <= 16'd0;
      else count_reg[pair] <= count_next[pair];
    end
  end

  // Read mux
  wire [SLOT_W-1:0] rd_slot = slot_of(rd_index);
  wire [31:0] status_word = {
    21'd0,
    train_state,
    1'd0,
    precoder_armed,
    set_ready,
    adapt_frozen,
    timing_lock,
    capture_busy,
    init_busy,
    swap_pending
  };
  reg rd_mapped;

  always @* begin
    rd_data   = 32'h0;
    rd_mapped = 1'b1;
    case ({
      6'd0, rd_index
    })
      `SEC_REG_ID:           rd_data = `SEC_ID_VALUE;
      `SEC_REG_BUILD:        rd_data = {ECHO_TAPS[15:0], 15'd0, THP != 0};
      `SEC_REG_TAPS:         rd_data = {FB_TAPS[7:0], FFE_TAPS[7:0], NEXT_TAPS[15:0]};
      `SEC_REG_TAPS2:        rd_data = {16'd0, FFE_PRE[7:0], FEXT_TAPS[7:0]};
      `SEC_REG_CMD:          rd_data = 32'h0;
      `SEC_REG_STATUS:       rd_data = status_word;
      `SEC_REG_IRQ_STATUS:   rd_data = {{(32 - IRQ_W) {1'b0}}, irq_status_reg};
      `SEC_REG_PHASE:        rd_data = {{(32 - `SEC_PHASE_W) {1'b0}}, phase_now};
      `SEC_REG_EXCHANGE_LEN: rd_data = {12'd0, exchange_len_reg};
      `SEC_REG_LINK:         rd_data = {31'd0, partner_reg};
      `SEC_REG_ACQ_TRY: begin
        rd_data = {{(32 - ACQ_W) {1'b0}}, acq_limit_reg};
        rd_data[`SEC_ACQ_RETRIES_LSB+:`SEC_ACQ_RETRIES_W] = acq_retries;
      end
      default: begin
        if (rd_slot != NO_SLOT) rd_data = rw_reg[rd_slot];
        else if (rd_index[7:2] == ADDR_COUNT0[7:2]) rd_data = {16'd0, count_reg[rd_index[1:0]]};
        else if (rd_index[7:2] == ADDR_SNR0[7:2]) rd_data = {16'd0, snr[16*rd_index[1:0]+:16]};
        else if (rd_index[7:2] == ADDR_MSE0[7:2]) rd_data = {8'd0, mse[24*rd_index[1:0]+:24]};
        else rd_mapped = 1'b0;
      end
    endcase
  end

  assign rd_error = !rd_mapped;

  // Configuration outputs
  assign cfg_rate = rw_reg[SLOT_CTRL][`SEC_CTRL_RATE];
  assign cfg_master = rw_reg[SLOT_CTRL][`SEC_CTRL_MASTER];
  assign cfg_auto_start = rw_reg[SLOT_CTRL][`SEC_CTRL_AUTO_START];
  assign cfg_auto_retrain = rw_reg[SLOT_CTRL][`SEC_CTRL_AUTO_RETRAIN];
  assign cfg_freeze = rw_reg[SLOT_CTRL][`SEC_CTRL_FREEZE];
  assign cfg_quiet = rw_reg[SLOT_CTRL][`SEC_CTRL_QUIET];
  assign cfg_filtered = rw_reg[SLOT_CTRL][`SEC_CTRL_FILTERED];

  genvar lane;
  generate
    for (lane = 0; lane < PAIRS; lane = lane + 1) begin : g_pair_cfg
      assign cfg_offset[`SEC_OFFSET_W*lane+:`SEC_OFFSET_W] =
          rw_reg[SLOT_TRIM0+lane][`SEC_OFFSET_W-1:0];
      assign cfg_gain[`SEC_GAIN_W*lane+:`SEC_GAIN_W] = rw_reg[SLOT_TRIM0+lane][16+:`SEC_GAIN_W];
      assign cfg_bulk[`SEC_BULK_W*lane+:`SEC_BULK_W] = rw_reg[SLOT_DELAY0+lane][`SEC_BULK_W-1:0];
      assign cfg_align[`SEC_ALIGN_W*lane+:`SEC_ALIGN_W] = rw_reg[SLOT_DELAY0+lane][8+:`SEC_ALIGN_W];
    end
    for (lane = 0; lane < STEPS; lane = lane + 1) begin : g_step_cfg
      assign cfg_step[32*lane+:32] = rw_reg[SLOT_STEP0+lane];
    end
  endgenerate

  assign cfg_clip_level = rw_reg[SLOT_CLIP_CFG][8:0];
  assign cfg_clip_holdoff = rw_reg[SLOT_CLIP_CFG][31:16];
  assign cfg_cancel_len = rw_reg[SLOT_CANCEL_LEN][19:0];
  assign cfg_equalize_len = rw_reg[SLOT_EQUALIZE_LEN][19:0];
  assign cfg_gear_len = {
    rw_reg[SLOT_GEAR_LEN_2][19:0], rw_reg[SLOT_GEAR_LEN_1][19:0], rw_reg[SLOT_GEAR_LEN_0][19:0]
  };
  assign cfg_gain_gears = rw_reg[SLOT_GEAR_LEN_1][`SEC_GAIN_GEARS_LSB+:`SEC_GEAR_W];
  assign cfg_cancel_check = rw_reg[SLOT_CANCEL_CHECK][4:0];
  assign cfg_mse_eq = rw_reg[SLOT_MSE_EQ][23:0];
  assign cfg_mse_div = rw_reg[SLOT_MSE_DIV][23:0];
  assign cfg_div_count = rw_reg[SLOT_DIV_COUNT][19:0];
  assign cfg_mse_leak = rw_reg[SLOT_MSE_CFG][3:0];
  assign cfg_ffe_hold = rw_reg[SLOT_FFE_HOLD][`SEC_COEF_W-1:0];
  assign cfg_ffe_hold_en = rw_reg[SLOT_FFE_HOLD][31];
  assign cfg_hold_source = rw_reg[SLOT_FFE_HOLD][30];
  assign cfg_hold_drift = rw_reg[SLOT_FFE_HOLD][29];
  assign cfg_hold_ratio = rw_reg[SLOT_FFE_HOLD][25:18];
  assign cfg_ffe_init = rw_reg[SLOT_FFE_INIT][`SEC_COEF_W-1:0];
  assign cfg_filt_shift = rw_reg[SLOT_FILT_CFG][`SEC_FILT_SHIFT_W-1:0];
  assign cfg_timing_pairs = rw_reg[SLOT_TIMING_CFG][PAIRS-1:0];
  assign cfg_kp_shift = rw_reg[SLOT_TIMING_CFG][12:8];
  assign cfg_ki_shift = rw_reg[SLOT_TIMING_CFG][20:16];
  assign cfg_phase_master = rw_reg[SLOT_PHASE_CFG][`SEC_PHASE_W-1:0];
  assign cfg_lock_window = rw_reg[SLOT_LOCK_CFG][15:0];
  assign cfg_lock_limit = rw_reg[SLOT_LOCK_LIMIT][19:0];
  assign cfg_lock_mse = rw_reg[SLOT_LOCK_MSE][23:0];
  assign cfg_capture_first = rw_reg[SLOT_CAPTURE_CFG][8:0];
  assign cfg_capture_count = rw_reg[SLOT_CAPTURE_CFG][24:16];
  assign cfg_capture_pair = rw_reg[SLOT_CAPTURE_CFG][29:28];
  assign cfg_rule_enable = rw_reg[SLOT_STEP_RULE][0];
  assign cfg_rule_echo = rw_reg[SLOT_STEP_OFFSET][`SEC_RULE_OFS_W-1:0];
  assign cfg_rule_next = rw_reg[SLOT_STEP_OFFSET][16+:`SEC_RULE_OFS_W];
  assign cfg_rule_cap = rw_reg[SLOT_W_CAP];

endmodule
