// Bound checks for sec_adapt

`include "sec_defs.vh"

module sec_adapt_chk #(
    parameter ECHO_TAPS = `SEC_ECHO_TAPS,
    parameter NEXT_TAPS = `SEC_NEXT_TAPS,
    parameter FEXT_TAPS = `SEC_FEXT_TAPS,
    parameter FFE_TAPS  = `SEC_FFE_TAPS,
    parameter FFE_PRE   = `SEC_FFE_PRE
) (
    input logic                    clk,
    input logic                    reset,
    input logic [`SEC_STATE_W-1:0] train_state,
    input logic [ `SEC_GEAR_W-1:0] train_gear,
    input logic [ `SEC_GEAR_W-1:0] cfg_gain_gears,
    input logic                    swap_pending,
    input logic                    adapt_frozen,
    input logic                    init_start,
    input logic                    slc_valid,

    input logic [                                   2:0] echo_grp_index,
    input logic [                        `SEC_PAIRS-1:0] echo_grp_wr_en,
    input logic [                                   2:0] echo_grp_wr_index,
    input logic [`SEC_PAIRS*ECHO_TAPS/8*`SEC_LIVE_W-1:0] echo_grp_wr_data,
    input logic [                                   2:0] next_grp_index,
    input logic [                        `SEC_PATHS-1:0] next_grp_wr_en,
    input logic [                                   2:0] next_grp_wr_index,
    input logic [`SEC_PATHS*NEXT_TAPS/8*`SEC_LIVE_W-1:0] next_grp_wr_data,
    input logic [                                   2:0] fext_grp_index,
    input logic [                        `SEC_PATHS-1:0] fext_grp_wr_en,
    input logic [                                   2:0] fext_grp_wr_index,
    input logic [          `SEC_PATHS*2*`SEC_LIVE_W-1:0] fext_grp_wr_data,

    input logic [           2:0] rgr_group,
    input logic [           5:0] rgr_lag,
    input logic [`SEC_PAIRS-1:0] ffe_upd_en,
    input logic                  ffe_upd_main,
    input logic [`SEC_PAIRS-1:0] ffe_upd_negative,
    input logic [           4:0] ffe_shift,
    input logic                  ffe_hold_en,
    input logic                  ffe_init,
    input logic                  acq_retry,
    input logic                  retry_clear,
    input logic [`SEC_PAIRS-1:0] dfe_upd_en,
    input logic [`SEC_PAIRS-1:0] dfe_upd_negative,
    input logic [           4:0] dfe_upd_shift,
    input logic                  dfe_init,
    input logic                  cap_valid,
    input logic [          31:0] cap_index,
    input logic                  ovf_cancel,
    input logic                  ovf_fext
);

  // Cycles from the error beat to the group writes
  localparam CANCEL_WRITE = `SEC_CANCEL_DECIDE - `SEC_FB_DECIDE + `SEC_GROUP_LAND;
  localparam GROUP_LAND = `SEC_GROUP_LAND;
  localparam FEXT_WRITE = GROUP_LAND;

  // Parameters
  initial begin
    if (ECHO_TAPS % `SEC_UPDATE_GROUPS != 0 || NEXT_TAPS % `SEC_UPDATE_GROUPS != 0)
      $fatal(1, "canceller tap counts %0d and %0d are not whole groups", ECHO_TAPS, NEXT_TAPS);
    if (FEXT_TAPS > 2 * `SEC_UPDATE_GROUPS)
      $fatal(1, "%0d FEXT taps do not fit two entries per group", FEXT_TAPS);
    // The filtered error window must lie within the 32 errors the decision
    // cycle of a sample has seen.
    if (FFE_TAPS > `SEC_EF_TAPS || FFE_PRE > `SEC_EF_TAPS - 1 - `SEC_EF_LEAD ||
        FFE_TAPS - FFE_PRE - 1 > `SEC_EF_LEAD)
      $fatal(
          1,
          "FFE of %0d taps and %0d precursors outside the filtered error window",
          FFE_TAPS,
          FFE_PRE
      );
  end

  // Properties that look back across reset wait until the pipeline has refilled
  logic [3:0] settled;

  always_ff @(posedge clk) begin
    if (reset) settled <= 4'd0;
    else if (settled != 4'd15) settled <= settled + 4'd1;
  end

  // States that adapt
  logic adapting;
  assign adapting = !adapt_frozen && (train_state == `SEC_ST_CANCEL ||
      train_state == `SEC_ST_EQUALIZE || train_state == `SEC_ST_TRACK);

  // Gain gears of EQUALIZE
  logic gain_gear;
  assign gain_gear = train_state == `SEC_ST_EQUALIZE && train_gear < cfg_gain_gears;

  // Cycles since the last init_start, held at 15 when long past
  logic [3:0] since_init;
  logic init_write;
  logic init_pulse_due;

  always_ff @(posedge clk) begin
    if (reset) since_init <= 4'd15;
    else if (init_start) since_init <= 4'd1;
    else if (since_init != 4'd15) since_init <= since_init + 4'd1;
  end

  assign init_write = since_init >= `SEC_INIT_WRITE &&
      since_init < `SEC_INIT_WRITE + `SEC_INIT_BEATS;
  assign init_pulse_due = since_init == `SEC_INIT_WRITE;

  logic [2:0] init_group;
  assign init_group = 3'(since_init - `SEC_INIT_WRITE);

  logic cancel_write;
  logic fext_write;
  assign cancel_write = (|echo_grp_wr_en) || (|next_grp_wr_en);
  assign fext_write   = |fext_grp_wr_en;

  // History of the decision-cycle signals
  logic [CANCEL_WRITE:1] beat_past;
  logic [GROUP_LAND:1] adapting_past;
  logic [GROUP_LAND:1] gain_past;
  logic [GROUP_LAND:1] swap_past;
  logic [GROUP_LAND:1] init_state_past;
  logic [2:0] echo_index_past[1:2];
  logic [2:0] next_index_past[1:2];
  logic [2:0] fext_index_past[1:2];
  logic [31:0] cap_index_past;
  logic cap_valid_past;

  always_ff @(posedge clk) begin
    beat_past          <= {beat_past[CANCEL_WRITE-1:1], slc_valid};
    adapting_past      <= {adapting_past[GROUP_LAND-1:1], adapting};
    gain_past          <= {gain_past[GROUP_LAND-1:1], gain_gear};
    swap_past          <= {swap_past[GROUP_LAND-1:1], swap_pending};
    init_state_past    <= {init_state_past[GROUP_LAND-1:1], train_state == `SEC_ST_INIT};
    echo_index_past[1] <= echo_grp_index;
    echo_index_past[2] <= echo_index_past[1];
    next_index_past[1] <= next_grp_index;
    next_index_past[2] <= next_index_past[1];
    fext_index_past[1] <= fext_grp_index;
    fext_index_past[2] <= fext_index_past[1];
    cap_index_past     <= cap_index;
    cap_valid_past     <= cap_valid;
  end

  logic cancel_update;
  logic fext_update;
  logic inplace_update;
  assign cancel_update  = cancel_write && !init_write;
  assign fext_update    = fext_write && !init_write;
  assign inplace_update = (|ffe_upd_en) || (|dfe_upd_en);

  // Group read-modify-write
  // The read is presented one cycle after the decision cycle and the write
  // two cycles later, before the next read of the same group.
  a_cancel_write_after_read :
  assert property (@(posedge clk) disable iff (reset)
      cancel_update |-> beat_past[CANCEL_WRITE] && echo_index_past[2] == echo_grp_wr_index &&
      next_index_past[2] == next_grp_wr_index && echo_grp_wr_index == next_grp_wr_index)
  else $error("canceller group write without its read two cycles before");

  a_cancel_write_before_reread :
  assert property (@(posedge clk) disable iff (reset)
      cancel_update |-> !(beat_past[CANCEL_WRITE-1] && echo_index_past[1] == echo_grp_wr_index) &&
      !(beat_past[CANCEL_WRITE-2] && echo_grp_index == echo_grp_wr_index))
  else $error("canceller group read again before its write");

  a_fext_write_after_read :
  assert property (@(posedge clk) disable iff (reset)
      fext_update |-> beat_past[FEXT_WRITE] && fext_index_past[2] == fext_grp_wr_index)
  else $error("FEXT group write without its read two cycles before");

  // Updates only from a decision cycle that adapts
  a_cancel_write_adapting :
  assert property (@(posedge clk) disable iff (reset) cancel_update |-> adapting_past[GROUP_LAND])
  else $error("canceller update decided while frozen or in a state that does not adapt");

  a_fext_write_adapting :
  assert property (@(posedge clk) disable iff (reset) fext_update |-> adapting_past[GROUP_LAND])
  else $error("FEXT update decided while frozen or in a state that does not adapt");

  a_inplace_adapting :
  assert property (@(posedge clk) disable iff (reset)
      inplace_update |-> adapting_past[1] && beat_past[1])
  else $error("FFE or DFE update decided while frozen, idle or off its beat");

  // Only the FFE main tap adapts in the gain gears
  a_gain_no_fext :
  assert property (@(posedge clk) disable iff (reset) fext_update |-> !gain_past[GROUP_LAND])
  else $error("FEXT update decided in a gain gear");

  a_gain_no_dfe :
  assert property (@(posedge clk) disable iff (reset) (|dfe_upd_en) |-> !gain_past[1])
  else $error("DFE or training feedback update decided in a gain gear");

  a_gain_main_only :
  assert property (@(posedge clk) disable iff (reset)
      (|ffe_upd_en) |-> ffe_upd_main == gain_past[1])
  else $error("FFE update mask off the gain gear of its decision cycle");

  a_no_update_in_init :
  assert property (@(posedge clk) disable iff (reset)
      init_state_past[GROUP_LAND] |-> !(cancel_update || fext_update))
  else $error("group update decided in INIT");

  // The update pipeline is empty once a swap has been pending three cycles
  a_drained_in_swap :
  assert property (@(posedge clk) disable iff (reset)
      (swap_pending && (&swap_past)) |-> !(cancel_update || fext_update || inplace_update))
  else $error("update write while a swap is pending");

  // INIT writes zero to groups 0 to 7 of every chain in I + 4 to I + 11
  a_init_writes :
  assert property (@(posedge clk) disable iff (reset)
      init_write |-> (&echo_grp_wr_en) && (&next_grp_wr_en) && (&fext_grp_wr_en) &&
      echo_grp_wr_index == init_group && next_grp_wr_index == init_group &&
      fext_grp_wr_index == init_group && echo_grp_wr_data == '0 && next_grp_wr_data == '0 &&
      fext_grp_wr_data == '0)
  else $error("INIT write missing or not zero");

  // A slave's acquisition retry clears the FFE and DFE, not the precoder, in the cycle after it
  a_init_pulses :
  assert property (@(posedge clk) disable iff (reset)
      ffe_init == (init_pulse_due || retry_clear) && dfe_init == (init_pulse_due || retry_clear))
  else $error("ffe_init or dfe_init off I + 4 (%0d cycles after init_start)", since_init);

  a_retry_clear :
  assert property (@(posedge clk) disable iff (reset) acq_retry |=> retry_clear);

  a_retry_clear_source :
  assert property (@(posedge clk) disable iff (reset) !acq_retry |=> !retry_clear);

  a_init_alone :
  assert property (@(posedge clk) disable iff (reset) init_pulse_due |-> !inplace_update)
  else $error("FFE or DFE update in the cycle of its initialization");

  // Capture stream follows the canceller reads
  a_capture_after_read :
  assert property (@(posedge clk) disable iff (reset)
      settled > CANCEL_WRITE |-> cap_valid == beat_past[CANCEL_WRITE-1])
  else $error("cap_valid off the canceller read");

  a_capture_count :
  assert property (@(posedge clk) disable iff (reset)
      (cap_valid && cap_valid_past) |-> cap_index == cap_index_past + 32'd1)
  else $error("cap_index did not count by one");

  // Known controls
  a_known :
  assert property (@(posedge clk) disable iff (reset) !$isunknown(
      {
        echo_grp_wr_en,
        next_grp_wr_en,
        fext_grp_wr_en,
        ffe_upd_en,
        dfe_upd_en,
        ffe_init,
        dfe_init,
        ffe_hold_en,
        cap_valid,
        ovf_cancel,
        ovf_fext,
        adapt_frozen,
        echo_grp_index,
        next_grp_index,
        fext_grp_index,
        rgr_group,
        rgr_lag
      }
  ))
  else $error("unknown adapter control");

  a_known_write :
  assert property (@(posedge clk) disable iff (reset) (cancel_write || fext_write) |-> !$isunknown(
      {echo_grp_wr_index, fext_grp_wr_index}
  ))
  else $error("unknown group write index");

  a_known_update :
  assert property (@(posedge clk) disable iff (reset)
      ((|ffe_upd_en) || (|dfe_upd_en)) |->
      !$isunknown(
      {ffe_upd_negative, dfe_upd_negative, dfe_upd_shift, ffe_shift}
  ))
  else $error("unknown FFE or DFE update sign or shift");

  // Only the first reset cycle may land what was registered before it. The
  // first clock edge has no cycle before it, so reset_before starts low there.
  logic reset_before;

  initial reset_before = 1'b0;

  always @(posedge clk) reset_before <= reset;

  a_quiet_in_reset :
  assert property (@(posedge clk) (reset && reset_before) |->
      !(cancel_write || fext_write || (|ffe_upd_en) || (|dfe_upd_en) || ffe_init || dfe_init))
  else $error("write, update or init after the first reset cycle");

  a_no_capture_in_reset :
  assert property (@(posedge clk) reset |-> !cap_valid)
  else $error("capture while reset is high");

endmodule

bind sec_adapt sec_adapt_chk #(
    .ECHO_TAPS(ECHO_TAPS),
    .NEXT_TAPS(NEXT_TAPS),
    .FEXT_TAPS(FEXT_TAPS),
    .FFE_TAPS (FFE_TAPS),
    .FFE_PRE  (FFE_PRE)
) u_chk (
    .clk              (clk),
    .reset            (reset),
    .train_state      (train_state),
    .train_gear       (train_gear),
    .cfg_gain_gears   (cfg_gain_gears),
    .swap_pending     (swap_pending),
    .adapt_frozen     (adapt_frozen),
    .init_start       (init_start),
    .slc_valid        (slc_valid),
    .echo_grp_index   (echo_grp_index),
    .echo_grp_wr_en   (echo_grp_wr_en),
    .echo_grp_wr_index(echo_grp_wr_index),
    .echo_grp_wr_data (echo_grp_wr_data),
    .next_grp_index   (next_grp_index),
    .next_grp_wr_en   (next_grp_wr_en),
    .next_grp_wr_index(next_grp_wr_index),
    .next_grp_wr_data (next_grp_wr_data),
    .fext_grp_index   (fext_grp_index),
    .fext_grp_wr_en   (fext_grp_wr_en),
    .fext_grp_wr_index(fext_grp_wr_index),
    .fext_grp_wr_data (fext_grp_wr_data),
    .rgr_group        (rgr_group),
    .rgr_lag          (rgr_lag),
    .ffe_upd_en       (ffe_upd_en),
    .ffe_upd_main     (ffe_upd_main),
    .ffe_upd_negative (ffe_upd_negative),
    .ffe_shift        (ffe_shift),
    .ffe_hold_en      (ffe_hold_en),
    .ffe_init         (ffe_init),
    .acq_retry        (acq_retry),
    .retry_clear      (retry_clear_reg),
    .dfe_upd_en       (dfe_upd_en),
    .dfe_upd_negative (dfe_upd_negative),
    .dfe_upd_shift    (dfe_upd_shift),
    .dfe_init         (dfe_init),
    .cap_valid        (cap_valid),
    .cap_index        (cap_index),
    .ovf_cancel       (ovf_cancel),
    .ovf_fext         (ovf_fext)
);
