// Canceller step rule of one victim pair
`include "sec_defs.vh"

// We take the error power S and the weight W of the pair's echo and NEXT
// updates as quarter-bit logarithms (leading one and two bits below it) and
// turn their sum with a per-class offset into a shift, capped by the step
// table. The monitors and W are read three cycles before the decision cycle
// G, both error sources are carried to G and the state of G picks one, and
// the increment of an update made in G lands in W at the end of G + 1. The
// shift leaves here in G + 2, beside the table shift of the same update. An
// average that is not armed yet adds nothing and leaves the table shift.
module sec_adapt_step (
    input wire clk,
    input wire reset,

    input wire                       cfg_enable,
    input wire [`SEC_RULE_OFS_W-1:0] cfg_offset_echo,
    input wire [`SEC_RULE_OFS_W-1:0] cfg_offset_next,
    input wire [               31:0] cfg_cap,

    input wire [`SEC_STATE_W-1:0] train_state,
    input wire [`SEC_POWER_W-1:0] res_power,
    input wire [`SEC_POWER_W-1:0] error_power,
    input wire [ `SEC_COEF_W-1:0] main_tap,
    input wire                    res_armed,
    input wire                    error_armed,

    // adds in G, the table shifts of the same update in G + 1
    input wire       adds,
    input wire [4:0] table_echo,
    input wire [4:0] table_next,

    output wire       scaled,
    output wire [5:0] echo_shift,
    output wire [1:0] echo_mantissa,
    output wire       echo_stop,
    output wire [5:0] next_shift,
    output wire [1:0] next_mantissa,
    output wire       next_stop
);

  localparam POWER_W = `SEC_POWER_W;
  localparam COEF_W = `SEC_COEF_W;
  localparam W_W = `SEC_RULE_W_W;
  localparam S_W = `SEC_RULE_S_W;
  localparam OFFSET_W = `SEC_RULE_OFS_W;
  localparam R_W = `SEC_RULE_SHIFT_W + 1;
  localparam LOG_W = 8;
  localparam INC_W = `SEC_RULE_W_FRAC + 9;
  localparam [5:0] INC_TOP = `SEC_RULE_INC_TOP;
  localparam CAP_SHIFT = `SEC_RULE_CAP_SHIFT;
  localparam [R_W-1:0] W_BIAS = 4 * `SEC_RULE_W_FRAC;
  localparam signed [R_W-1:0] S_MIN = `SEC_RULE_S_MIN;
  localparam signed [R_W-1:0] S_MAX = `SEC_RULE_S_MAX;
  localparam signed [R_W-1:0] CANCEL_BIAS = `SEC_RULE_CANCEL_BIAS;
  localparam signed [R_W-1:0] MSE_BIAS = `SEC_RULE_MSE_BIAS;
  localparam signed [R_W-1:0] LAST_SHIFT = 4 * 31 - 1;
  localparam [5:0] SCALE_SHIFT = `SEC_RULE_MANTISSA_W;

  // lg(x) = 4 L + the two bits below the leading one L, 0 for x = 0
  function [LOG_W-1:0] quarter_log;
    input [63:0] value;
    reg [65:0] padded;
    integer b;
    begin
      padded = {value, 2'b00};
      quarter_log = {LOG_W{1'b0}};
      for (b = 0; b < 64; b = b + 1) begin
        if (value[b]) quarter_log = {b[5:0], padded[b+1], padded[b]};
      end
    end
  endfunction

  function signed [S_W-1:0] clamp;
    input signed [R_W-1:0] value;
    begin
      if (value < S_MIN) clamp = S_MIN[S_W-1:0];
      else if (value > S_MAX) clamp = S_MAX[S_W-1:0];
      else clamp = value[S_W-1:0];
    end
  endfunction

  // 2^(-S/4) in LSBs of W: 2^(-f/4) with 8 fraction bits, shifted by 20 - q
  function [INC_W-1:0] increment;
    input signed [S_W-1:0] power;
    reg [8:0] mantissa;
    reg [5:0] up;
    begin
      case (power[1:0])
        2'd0: mantissa = 9'd256;
        2'd1: mantissa = 9'd215;
        2'd2: mantissa = 9'd181;
        default: mantissa = 9'd152;
      endcase
      up = INC_TOP - power[S_W-1:2];
      increment = {{(INC_W - 9) {1'b0}}, mantissa} << up;
    end
  endfunction

  reg [W_W-1:0] weight_reg;
  reg [W_W-1:0] weight_next;

  // Logarithms of the values of G - 3
  wire [COEF_W-1:0] tap_size = main_tap[COEF_W-1] ? -main_tap : main_tap;

  reg [LOG_W-1:0] log_res_reg;
  reg [LOG_W-1:0] log_err_reg;
  reg [LOG_W-1:0] log_tap_reg;
  reg [LOG_W-1:0] log_weight_reg;
  reg res_zero_reg;
  reg err_zero_reg;
  reg weight_zero_reg;
  reg [2:0] res_armed_reg;
  reg [2:0] err_armed_reg;

  always @(posedge clk) begin
    log_res_reg    <= quarter_log({{(64 - POWER_W) {1'b0}}, res_power});
    log_err_reg    <= quarter_log({{(64 - POWER_W) {1'b0}}, error_power});
    log_tap_reg    <= quarter_log({{(64 - COEF_W) {1'b0}}, tap_size});
    log_weight_reg <= quarter_log({{(64 - W_W) {1'b0}}, weight_reg});
  end

  always @(posedge clk) begin
    if (reset) begin
      res_zero_reg    <= 1'b1;
      err_zero_reg    <= 1'b1;
      weight_zero_reg <= 1'b1;
      res_armed_reg   <= 3'b000;
      err_armed_reg   <= 3'b000;
    end else begin
      res_zero_reg    <= (res_power == {POWER_W{1'b0}});
      err_zero_reg    <= (error_power == {POWER_W{1'b0}});
      weight_zero_reg <= (weight_reg == {W_W{1'b0}});
      res_armed_reg   <= {res_armed_reg[1:0], res_armed};
      err_armed_reg   <= {err_armed_reg[1:0], error_armed};
    end
  end

  // Error power in G - 2
  wire signed [R_W-1:0] cancel_raw = $signed({{(R_W - LOG_W) {1'b0}}, log_res_reg}) - CANCEL_BIAS;
  wire signed [R_W-1:0] error_raw = $signed(
      {{(R_W - LOG_W) {1'b0}}, log_err_reg}
  ) - $signed(
      {{(R_W - LOG_W - 1) {1'b0}}, log_tap_reg, 1'b0}
  ) + MSE_BIAS;

  reg signed [S_W-1:0] cancel_power_reg;
  reg signed [S_W-1:0] error_power_reg;
  reg [LOG_W-1:0] log_weight_held_reg;
  reg weight_zero_held_reg;

  always @(posedge clk) begin
    cancel_power_reg <= res_zero_reg ? S_MIN[S_W-1:0] : clamp(cancel_raw);
    error_power_reg <= err_zero_reg ? S_MIN[S_W-1:0] : clamp(error_raw);
    log_weight_held_reg <= log_weight_reg;
  end

  always @(posedge clk) begin
    if (reset) weight_zero_held_reg <= 1'b1;
    else weight_zero_held_reg <= weight_zero_reg;
  end

  // Rule shifts and increments in G - 1, one per error source
  wire signed [R_W-1:0] log_weight = $signed(
      {{(R_W - LOG_W) {1'b0}}, log_weight_held_reg}
  ) - $signed(
      W_BIAS
  );
  wire signed [R_W-1:0] offset_echo = {
    {(R_W - OFFSET_W) {cfg_offset_echo[OFFSET_W-1]}}, cfg_offset_echo
  };
  wire signed [R_W-1:0] offset_next = {
    {(R_W - OFFSET_W) {cfg_offset_next[OFFSET_W-1]}}, cfg_offset_next
  };
  wire signed [R_W-1:0] cancel_half = {
    {(R_W - S_W + 1) {cancel_power_reg[S_W-1]}}, cancel_power_reg[S_W-1:1]
  };
  wire signed [R_W-1:0] error_half = {
    {(R_W - S_W + 1) {error_power_reg[S_W-1]}}, error_power_reg[S_W-1:1]
  };

  reg signed [R_W-1:0] cancel_echo_reg;
  reg signed [R_W-1:0] cancel_next_reg;
  reg signed [R_W-1:0] error_echo_reg;
  reg signed [R_W-1:0] error_next_reg;
  reg [INC_W-1:0] cancel_inc_reg;
  reg [INC_W-1:0] error_inc_reg;
  reg weight_zero_late_reg;

  always @(posedge clk) begin
    cancel_echo_reg <= cancel_half + log_weight + offset_echo;
    cancel_next_reg <= cancel_half + log_weight + offset_next;
    error_echo_reg  <= error_half + log_weight + offset_echo;
    error_next_reg  <= error_half + log_weight + offset_next;
    cancel_inc_reg  <= increment(cancel_power_reg);
    error_inc_reg   <= increment(error_power_reg);
  end

  always @(posedge clk) begin
    if (reset) weight_zero_late_reg <= 1'b1;
    else weight_zero_late_reg <= weight_zero_held_reg;
  end

  // Source picked by the state of G
  wire in_cancel = (train_state == `SEC_ST_CANCEL);
  wire armed = in_cancel ? res_armed_reg[2] : err_armed_reg[2];

  reg signed [R_W-1:0] rule_echo_reg;
  reg signed [R_W-1:0] rule_next_reg;
  reg [INC_W-1:0] inc_reg;
  reg add_reg;
  reg enable_reg;
  reg weight_zero_used_reg;

  always @(posedge clk) begin
    rule_echo_reg <= in_cancel ? cancel_echo_reg : error_echo_reg;
    rule_next_reg <= in_cancel ? cancel_next_reg : error_next_reg;
    inc_reg       <= in_cancel ? cancel_inc_reg : error_inc_reg;
  end

  always @(posedge clk) begin
    if (reset) begin
      add_reg <= 1'b0;
      enable_reg <= 1'b0;
      weight_zero_used_reg <= 1'b1;
    end else begin
      add_reg <= adds && armed;
      enable_reg <= cfg_enable;
      weight_zero_used_reg <= weight_zero_late_reg || !armed;
    end
  end

  // Weight in G + 1, saturating at the cap
  wire [W_W:0] weight_sum = {1'b0, weight_reg} + {{(W_W + 1 - INC_W) {1'b0}}, inc_reg};
  wire [W_W:0] weight_cap = {1'b0, cfg_cap, {CAP_SHIFT{1'b0}}};

  always @* begin
    weight_next = weight_reg;
    if (add_reg)
      weight_next = (weight_sum > weight_cap) ? weight_cap[W_W-1:0] : weight_sum[W_W-1:0];
    if (train_state == `SEC_ST_INIT) weight_next = {W_W{1'b0}};
  end

  always @(posedge clk) begin
    if (reset) weight_reg <= {W_W{1'b0}};
    else weight_reg <= weight_next;
  end

  // Shift in G + 1: the table caps the rule, and a whole shift from 31 stops
  wire signed [R_W-1:0] cap_echo = {{(R_W - 7) {1'b0}}, table_echo, 2'b00};
  wire signed [R_W-1:0] cap_next = {{(R_W - 7) {1'b0}}, table_next, 2'b00};
  wire signed [R_W-1:0] used_echo = (weight_zero_used_reg || rule_echo_reg < cap_echo) ? cap_echo :
      rule_echo_reg;
  wire signed [R_W-1:0] used_next = (weight_zero_used_reg || rule_next_reg < cap_next) ? cap_next :
      rule_next_reg;

  reg scaled_reg;
  reg echo_stop_reg;
  reg next_stop_reg;
  reg [5:0] echo_shift_reg;
  reg [5:0] next_shift_reg;
  reg [1:0] echo_mantissa_reg;
  reg [1:0] next_mantissa_reg;

  always @(posedge clk) begin
    if (reset) begin
      scaled_reg    <= 1'b0;
      echo_stop_reg <= 1'b0;
      next_stop_reg <= 1'b0;
    end else begin
      scaled_reg    <= enable_reg;
      echo_stop_reg <= enable_reg && (used_echo > LAST_SHIFT);
      next_stop_reg <= enable_reg && (used_next > LAST_SHIFT);
    end
  end

  always @(posedge clk) begin
    echo_shift_reg    <= used_echo[7:2] + SCALE_SHIFT;
    next_shift_reg    <= used_next[7:2] + SCALE_SHIFT;
    echo_mantissa_reg <= used_echo[1:0];
    next_mantissa_reg <= used_next[1:0];
  end

  assign scaled        = scaled_reg;
  assign echo_shift    = echo_shift_reg;
  assign echo_mantissa = echo_mantissa_reg;
  assign echo_stop     = echo_stop_reg;
  assign next_shift    = next_shift_reg;
  assign next_mantissa = next_mantissa_reg;
  assign next_stop     = next_stop_reg;

endmodule
