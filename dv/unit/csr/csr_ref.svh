// Reference of the register map and coefficient windows, written from the specification

  typedef enum int {
    KIND_NONE,
    KIND_RO,
    KIND_RW,
    KIND_CMD,
    KIND_W1C,
    KIND_WC
  } kind_t;

  localparam logic [1:0] OKAY = 2'b00;
  localparam logic [1:0] SLVERR = 2'b10;

  logic [31:0] ref_rw[0:255];
  logic [17:0] ref_live[0:WINDOW-1];
  logic [17:0] ref_shadow[0:WINDOW-1];
  logic [`SEC_IRQ_W-1:0] ref_irq_status = '0;
  logic [15:0] ref_clip_count[0:PAIRS-1];
  bit ref_swap_pending = 1'b0;
  bit ref_armed = 1'b0;

  function automatic kind_t ref_kind(int index);
    if (index inside {'h000, 'h001, 'h002, 'h003, 'h006, 'h053}) return KIND_RO;
    if (index inside {['h024 : 'h02B]}) return KIND_RO;
    if (index == 'h005) return KIND_CMD;
    if (index == 'h008) return KIND_W1C;
    if (index inside {['h020 : 'h023]}) return KIND_WC;
    if (index inside {'h004, 'h009, ['h010 : 'h018], ['h040 : 'h04E], ['h050 : 'h052], 'h054, 'h055, 'h056, 'h058})
      return KIND_RW;
    if (index inside {['h060 : 'h07D], ['h080 : 'h082]}) return KIND_RW;
    return KIND_NONE;
  endfunction

  // Field masks and reset values, field by field from the register table
  function automatic logic [31:0] ref_mask(int index);
    case (index)
      'h004: return 32'h7F;
      'h009: return 32'h7FFFF;
      'h04D: return 32'hFFFFF;
      'h04E: return 32'h1;
      'h018: return {16'hFFFF, 7'd0, 9'h1FF};
      'h040, 'h041, 'h042, 'h046, 'h04C, 'h054, 'h056: return 32'hFFFFF;
      'h04B: return 32'h070F_FFFF;
      'h043: return 32'h1F;
      'h044, 'h045, 'h055: return 32'hFFFFFF;
      'h047: return 32'hF;
      'h048: return {3'b111, 3'd0, 8'hFF, 18'h3FFFF};
      'h049: return 32'h3FFFF;
      'h04A: return 32'hF;
      'h050: return {11'd0, 5'h1F, 3'd0, 5'h1F, 4'd0, 4'hF};
      'h051: return 32'h7F;
      'h052: return 32'hFFFF;
      'h058: return {2'd0, 2'h3, 3'd0, 9'h1FF, 7'd0, 9'h1FF};
      'h080: return 32'h1;
      'h081: return {6'd0, 10'h3FF, 6'd0, 10'h3FF};
      'h082: return 32'hFFFF_FFFF;
      default: begin
        if (index inside {['h010 : 'h013]}) return {4'd0, 12'hFFF, 6'd0, 10'h3FF};
        if (index inside {['h014 : 'h017]}) return {18'd0, 6'h3F, 3'd0, 5'h1F};
        if (index inside {['h060 : 'h07D]}) return {3'd0, 5'h1F, 3'd0, 5'h1F, 3'd0, 5'h1F, 3'd0, 5'h1F};
        return 32'h0;
      end
    endcase
  endfunction

  // Reset values that the start-up tuning moves come from the shared definitions,
  // which regs_header holds against the register tables
  function automatic logic [31:0] ref_step_reset(int index);
    case (index)
      0: return `SEC_STEP_RESET_0;
      1: return `SEC_STEP_RESET_1;
      2: return `SEC_STEP_RESET_2;
      3: return `SEC_STEP_RESET_3;
      4: return `SEC_STEP_RESET_4;
      5: return `SEC_STEP_RESET_5;
      6: return `SEC_STEP_RESET_6;
      7: return `SEC_STEP_RESET_7;
      8: return `SEC_STEP_RESET_8;
      9: return `SEC_STEP_RESET_9;
      10: return `SEC_STEP_RESET_10;
      11: return `SEC_STEP_RESET_11;
      12: return `SEC_STEP_RESET_12;
      13: return `SEC_STEP_RESET_13;
      14: return `SEC_STEP_RESET_14;
      15: return `SEC_STEP_RESET_15;
      16: return `SEC_STEP_RESET_16;
      17: return `SEC_STEP_RESET_17;
      18: return `SEC_STEP_RESET_18;
      19: return `SEC_STEP_RESET_19;
      20: return `SEC_STEP_RESET_20;
      21: return `SEC_STEP_RESET_21;
      22: return `SEC_STEP_RESET_22;
      23: return `SEC_STEP_RESET_23;
      24: return `SEC_STEP_RESET_24;
      25: return `SEC_STEP_RESET_25;
      26: return `SEC_STEP_RESET_26;
      27: return `SEC_STEP_RESET_27;
      28: return `SEC_STEP_RESET_28;
      default: return `SEC_STEP_RESET_29;
    endcase
  endfunction

  function automatic logic [31:0] ref_reset(int index);
    case (index)
      'h004: return 32'h4C;
      'h018: return {16'h0100, 16'h01FF};
      'h040: return `SEC_CANCEL_LEN_RESET;
      'h041: return `SEC_EQUALIZE_LEN_RESET;
      'h042: return `SEC_GEAR_LEN_0_RESET;
      'h04B: return `SEC_GEAR_LEN_1_RESET;
      'h04C: return `SEC_GEAR_LEN_2_RESET;
      'h043: return `SEC_CANCEL_CHECK_RESET;
      'h044: return `SEC_MSE_EQ_RESET;
      'h045: return (THP != 0) ? `SEC_MSE_DIV_THP_RESET : `SEC_MSE_DIV_RESET;
      'h055: return (THP != 0) ? `SEC_LOCK_MSE_THP_RESET : `SEC_LOCK_MSE_RESET;
      'h046: return `SEC_DIV_COUNT_RESET;
      'h047: return `SEC_MSE_CFG_RESET;
      'h048: return `SEC_FFE_HOLD_RESET;
      'h049: return `SEC_FFE_INIT_RESET;
      'h04A: return `SEC_FILT_CFG_RESET;
      'h04D: return 32'h2000;
      'h050: return {16'h0010, 8'h08, 8'h0F};
      'h052: return 32'h0100;
      'h054: return `SEC_LOCK_LIMIT_RESET;
      'h056: return `SEC_ACQ_TRY_RESET;
      'h058: return {16'h0140, 16'h0000};
      'h080: return `SEC_STEP_RULE_RESET;
      'h081: return `SEC_STEP_OFFSET_RESET;
      'h082: return `SEC_W_CAP_RESET;
      default: begin
        if (index inside {['h010 : 'h013]}) return {16'h0400, 16'h0000};
        if (index inside {['h060 : 'h07D]}) return ref_step_reset(index - 'h060);
        return 32'h0;
      end
    endcase
  endfunction

  function automatic logic [31:0] ref_ro_value(int index);
    int fb_taps = (THP != 0) ? 24 : DFE_TAPS;
    case (index)
      'h000: return 32'h5345_4301;
      'h001: return {16'(ECHO_TAPS), 15'd0, 1'(THP != 0)};
      'h002: return {8'(fb_taps), 8'(FFE_TAPS), 16'(NEXT_TAPS)};
      'h003: return {16'd0, 8'(FFE_PRE), 8'(FEXT_TAPS)};
      'h006:
      return {21'd0, train_state, 1'b0, ref_armed, set_ready, adapt_frozen, timing_lock, capture_busy,
              init_busy, ref_swap_pending};
      'h053: return {25'd0, phase_now};
      default: begin
        if (index inside {['h024 : 'h027]}) return {16'd0, snr[16*(index-'h024)+:16]};
        if (index inside {['h028 : 'h02B]}) return {8'd0, mse[24*(index-'h028)+:24]};
        return 32'h0;
      end
    endcase
  endfunction

  function automatic void ref_reset_registers();
    for (int index = 0; index < 256; index++) ref_rw[index] = ref_reset(index);
    ref_irq_status = '0;
    for (int pair = 0; pair < PAIRS; pair++) ref_clip_count[pair] = 16'd0;
    ref_swap_pending = 1'b0;
    ref_armed = 1'b0;
  endfunction

  // Which filter owns a window offset, by index arithmetic on the address map.
  // The training feedback set of the THP build has a live bank only.
  function automatic bit ref_window_mapped(int offset, bit live = 1'b0);
    if (offset < 'h500) return (offset % 320) < ECHO_TAPS;
    if (offset < 'hB00) return ((offset - 'h500) % 128) < NEXT_TAPS;
    if (offset < 'hBC0) return ((offset - 'hB00) % 16) < FEXT_TAPS;
    if (offset < 'hC00) return 1'b0;
    if (offset < 'hC80) return ((offset - 'hC00) % 32) < FFE_TAPS;
    if (offset < 'hCE0) return THP == 0 && ((offset - 'hC80) % 24) < DFE_TAPS;
    if (offset < 'hD00) return 1'b0;
    if (offset < 'hD60) return THP != 0;
    if (offset < 'hD80) return 1'b0;
    if (offset < 'hDE0) return THP != 0 && live;
    return 1'b0;
  endfunction

  function automatic logic [31:0] lane_bits(logic [3:0] be);
    return {{8{be[3]}}, {8{be[2]}}, {8{be[1]}}, {8{be[0]}}};
  endfunction

  function automatic logic [31:0] sext18(logic [17:0] word);
    return {{14{word[17]}}, word};
  endfunction

  // One read beat: expected data and response
  function automatic void ref_read(input int address, output logic [31:0] data, output logic [1:0] resp);
    int offset = address % WINDOW;
    data = 32'h0;
    resp = OKAY;
    if (address < 'h100) begin
      case (ref_kind(address))
        KIND_NONE: resp = SLVERR;
        KIND_RO: data = ref_ro_value(address);
        // ACQ_TRY carries the read-only retry count beside its limit
        KIND_RW:
        data = ref_rw[address] | ((address == 'h056) ? 32'(acq_retries) << `SEC_ACQ_RETRIES_LSB : 32'h0);
        KIND_CMD: data = 32'h0;
        KIND_W1C: data = 32'(ref_irq_status);
        KIND_WC: data = {16'd0, ref_clip_count[address-'h020]};
        default: resp = SLVERR;
      endcase
    end else if (address >= 'h1000 && address < 'h3000 && ref_window_mapped(offset, address < 'h2000)) begin
      data = sext18(address < 'h2000 ? ref_live[offset] : ref_shadow[offset]);
    end else resp = SLVERR;
  endfunction

  // One write beat: its response, and its effect on the reference state
  function automatic logic [1:0] ref_write(int address, logic [31:0] data, logic [3:0] be);
    int offset = address % WINDOW;
    logic [31:0] lanes = lane_bits(be);
    logic [17:0] coef_lanes = lanes[17:0];
    if (address < 'h100) begin
      case (ref_kind(address))
        KIND_RW: begin
          // A RATE change is refused while a swap runs, lane 0 or no lane enabled
          if (address == 'h004 && ref_swap_pending && (be[0] || be == 4'd0) &&
              data[0] != ref_rw['h004][0])
            return SLVERR;
          ref_rw[address] = ((ref_rw[address] & ~lanes) | (data & lanes)) & ref_mask(address);
          return OKAY;
        end
        KIND_W1C: begin
          ref_irq_status = ref_irq_status & ~(data[`SEC_IRQ_W-1:0] & lanes[`SEC_IRQ_W-1:0]);
          return OKAY;
        end
        KIND_WC: begin
          if (be != 4'd0) ref_clip_count[address-'h020] = 16'd0;
          return OKAY;
        end
        KIND_CMD: begin
          logic [7:0] fields = data[7:0] & {8{be[0]}};
          if (int'(fields[0]) + int'(fields[1]) + int'(fields[2]) + int'(fields[6]) + int'(fields[7]) > 1)
            return SLVERR;
          if (fields[2] && (fields[5:4] == 2'd0 || ref_armed)) return SLVERR;
          if (fields[7] && (THP == 0 || train_state != `SEC_ST_EXCHANGE || ref_swap_pending))
            return SLVERR;
          if (fields[7]) ref_armed = 1'b1;
          return OKAY;
        end
        default: return SLVERR;
      endcase
    end
    if (address >= 'h2000 && address < 'h3000 && ref_window_mapped(offset) && !ref_swap_pending &&
        !(ref_armed && offset >= 'hD00 && offset < 'hD60)) begin
      ref_shadow[offset] = (ref_shadow[offset] & ~coef_lanes) | (data[17:0] & coef_lanes);
      return OKAY;
    end
    return SLVERR;
  endfunction
