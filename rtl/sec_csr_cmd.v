// Write pipeline of the management transport. A write beat is decoded in its
// first stage. In the second it is judged and presented to the register file
// or, one register later, to coefficient storage, so a beat entering in cycle
// E takes effect in E + 3. The last beat of each write leaves the response of
// the whole write for the reply pipeline there.

`include "sec_defs.vh"

module sec_csr_cmd #(
    parameter THP       = 0,
    parameter ECHO_TAPS = `SEC_ECHO_TAPS,
    parameter NEXT_TAPS = `SEC_NEXT_TAPS,
    parameter FEXT_TAPS = `SEC_FEXT_TAPS,
    parameter FFE_TAPS  = `SEC_FFE_TAPS,
    parameter DFE_TAPS  = `SEC_DFE_TAPS
) (
    input wire clk,
    input wire reset,

    input wire                      enter_valid,
    input wire [`SEC_MM_ADDR_W-1:0] enter_addr,
    input wire [`SEC_MM_DATA_W-1:0] enter_data,
    input wire [  `SEC_MM_BE_W-1:0] enter_be,
    input wire                      enter_last,
    input wire                      enter_drain,
    input wire                      enter_locked,
    input wire                      enter_refused,
    input wire                      swap_pending,
    input wire                      swap_claim,
    input wire                      cfg_rate,
    input wire                      precoder_armed,

    output wire        reg_wr_valid,
    output wire [ 7:0] reg_wr_index,
    output wire [31:0] reg_wr_data,
    output wire [ 3:0] reg_wr_be,
    input  wire        reg_wr_error,

    output wire                      coef_wr_valid,
    output wire [`SEC_WIN_OFS_W-1:0] coef_wr_addr,
    output wire [   `SEC_COEF_W-1:0] coef_wr_data,
    output wire [               2:0] coef_wr_mask,

    output wire result_valid,
    output wire result_error
);

  localparam ADDR_W = `SEC_MM_ADDR_W;
  localparam DATA_W = `SEC_MM_DATA_W;
  localparam BE_W = `SEC_MM_BE_W;
  localparam OFS_W = `SEC_WIN_OFS_W;
  localparam COEF_W = `SEC_COEF_W;
  localparam CMD_W = ADDR_W + DATA_W + BE_W + 4;
  localparam WRITE_W = OFS_W + DATA_W + BE_W + 8;
  localparam COEF_WR_W = OFS_W + COEF_W + 3;

  // An armed precoder swap locks the shadow precoder window
  localparam [ADDR_W-1:0] PRECODER_LOW = `SEC_SHADOW_BASE + {2'b00, `SEC_OFS_THP};
  localparam [ADDR_W-1:0] PRECODER_HIGH = PRECODER_LOW + `SEC_PAIRS * `SEC_THP_TAPS;
  wire precoder_shadow = enter_addr >= PRECODER_LOW && enter_addr < PRECODER_HIGH;

  // Decode stage
  wire [CMD_W-1:0] enter_payload = {
    enter_addr,
    enter_data,
    enter_be,
    enter_last,
    enter_drain,
    enter_locked || swap_pending || (precoder_armed && precoder_shadow),
    enter_refused
  };
  wire cmd1_valid;
  wire [CMD_W-1:0] cmd1_payload;

  sec_csr_stage #(
      .DATA_W(CMD_W)
  ) u_cmd1 (
      .clk      (clk),
      .reset    (reset),
      .in_valid (enter_valid),
      .in_data  (enter_payload),
      .out_valid(cmd1_valid),
      .out_data (cmd1_payload)
  );

  wire [ADDR_W-1:0] cmd1_addr = cmd1_payload[CMD_W-1-:ADDR_W];
  wire [       2:0] cmd1_region;
  wire              cmd1_mapped;

  sec_csr_map #(
      .THP      (THP),
      .ECHO_TAPS(ECHO_TAPS),
      .NEXT_TAPS(NEXT_TAPS),
      .FEXT_TAPS(FEXT_TAPS),
      .FFE_TAPS (FFE_TAPS),
      .DFE_TAPS (DFE_TAPS)
  ) u_map (
      .address(cmd1_addr),
      .region (cmd1_region),
      .mapped (cmd1_mapped)
  );

  // Write stage
  wire               cmd2_valid;
  wire [WRITE_W-1:0] cmd2_payload;
  wire [  OFS_W-1:0] cmd2_addr;
  wire [ DATA_W-1:0] cmd2_data;
  wire [   BE_W-1:0] cmd2_be;
  wire               cmd2_last;
  wire               cmd2_drain;
  wire               cmd2_locked;
  wire               cmd2_refused;
  wire               cmd2_is_reg;
  wire               cmd2_is_live;
  wire               cmd2_is_shadow;
  wire               cmd2_mapped;

  sec_csr_stage #(
      .DATA_W(WRITE_W)
  ) u_cmd2 (
      .clk      (clk),
      .reset    (reset),
      .in_valid (cmd1_valid),
      .in_data  ({cmd1_payload[WRITE_W-5:0], cmd1_region, cmd1_mapped}),
      .out_valid(cmd2_valid),
      .out_data (cmd2_payload)
  );

  assign {cmd2_addr, cmd2_data, cmd2_be, cmd2_last, cmd2_drain, cmd2_locked,
          cmd2_refused, cmd2_is_shadow, cmd2_is_live, cmd2_is_reg, cmd2_mapped} = cmd2_payload;

  // A RATE change is refused while a swap runs or starts in this cycle (an
  // accepted SWAP or the armed precoder swap), judged here rather than at
  // entry so that every earlier write is in cfg_rate. A beat with no lane
  // enabled answers as if lane 0 were.
  localparam [ADDR_W-1:0] CTRL_ADDR = `SEC_REG_CTRL;
  wire cmd2_rate_lane = cmd2_be[0] || (cmd2_be == {BE_W{1'b0}});
  wire rate_refused = cmd2_is_reg && (cmd2_addr[7:0] == CTRL_ADDR[7:0]) && cmd2_rate_lane &&
      (cmd2_data[`SEC_CTRL_RATE] != cfg_rate) && swap_claim;

  // Write beat outcome
  wire shadow_ok = cmd2_is_shadow && cmd2_mapped && !cmd2_locked;
  reg beat_error;

  always @* begin
    if (cmd2_drain) beat_error = 1'b1;
    else if (cmd2_is_reg) beat_error = reg_wr_error || cmd2_refused || rate_refused;
    else if (cmd2_is_live) beat_error = 1'b1;
    else beat_error = !shadow_ok;
  end

  assign reg_wr_valid = cmd2_valid && cmd2_is_reg && !cmd2_drain && !cmd2_refused && !rate_refused;
  assign reg_wr_index = cmd2_addr[7:0];
  assign reg_wr_data = cmd2_data;
  assign reg_wr_be = cmd2_be;

  // Coefficient write
  wire coef_wr_next = cmd2_valid && !cmd2_drain && shadow_ok && |cmd2_be[2:0];
  wire [COEF_WR_W-1:0] coef_wr_payload;

  sec_csr_stage #(
      .DATA_W(COEF_WR_W)
  ) u_coef_wr (
      .clk      (clk),
      .reset    (reset),
      .in_valid (coef_wr_next),
      .in_data  ({cmd2_addr, cmd2_data[COEF_W-1:0], cmd2_be[2:0]}),
      .out_valid(coef_wr_valid),
      .out_data (coef_wr_payload)
  );

  assign {coef_wr_addr, coef_wr_data, coef_wr_mask} = coef_wr_payload;

  // A write burst answers SLAVEERROR if any of its beats does
  reg burst_error_reg;
  reg burst_error_next;

  always @* begin
    burst_error_next = burst_error_reg;
    if (cmd2_valid) burst_error_next = !cmd2_last && (burst_error_reg || beat_error);
  end

  always @(posedge clk) begin
    if (reset) burst_error_reg <= 1'b0;
    else burst_error_reg <= burst_error_next;
  end

  // Response of the whole write
  assign result_valid = cmd2_valid && cmd2_last;
  assign result_error = burst_error_reg || beat_error;

endmodule
