// Bound checks for sec_adapt_step: the weight saturates exactly and never wraps

`include "sec_defs.vh"

module sec_adapt_step_chk (
    input logic                        clk,
    input logic                        reset,
    input logic [    `SEC_STATE_W-1:0] train_state,
    input logic                        add,
    input logic [`SEC_RULE_W_FRAC+8:0] increment,
    input logic [                31:0] cap,
    input logic [   `SEC_RULE_W_W-1:0] weight,
    input logic [   `SEC_RULE_S_W-1:0] cancel_power,
    input logic [   `SEC_RULE_S_W-1:0] error_power,
    input logic [                 4:0] table_echo,
    input logic [                 4:0] table_next,
    input logic                        scaled,
    input logic [                 5:0] echo_shift,
    input logic                        echo_stop,
    input logic [                 5:0] next_shift,
    input logic                        next_stop
);

  localparam W_W = `SEC_RULE_W_W;
  localparam WIDE_W = W_W + 2;
  localparam [5:0] SCALE = `SEC_RULE_MANTISSA_W;
  localparam [5:0] LAST = 31 + `SEC_RULE_MANTISSA_W - 1;

  logic [WIDE_W-1:0] sum;
  logic [WIDE_W-1:0] limit;
  logic [WIDE_W-1:0] expected;

  assign sum = WIDE_W'(weight) + WIDE_W'(increment);
  assign limit = WIDE_W'(cap) << `SEC_RULE_CAP_SHIFT;
  assign expected = (sum > limit) ? limit : sum;

  // Weight
  a_init_clear :
  assert property (@(posedge clk) disable iff (reset) train_state == `SEC_ST_INIT |=> weight == '0);
  a_add_saturates :
  assert property (@(posedge clk) disable iff (reset)
      train_state != `SEC_ST_INIT && add |=> WIDE_W'(weight) == $past(
      expected
  ));
  a_hold :
  assert property (@(posedge clk) disable iff (reset)
      train_state != `SEC_ST_INIT && !add |=> weight == $past(
      weight
  ));
  a_reset_clear :
  assert property (@(posedge clk) reset |=> weight == '0);

  // Error power and increment within their range
  a_power_range :
  assert property (@(posedge clk) disable iff (reset) $signed(
      cancel_power
  ) >= `SEC_RULE_S_MIN && $signed(
      cancel_power
  ) <= `SEC_RULE_S_MAX && $signed(
      error_power
  ) >= `SEC_RULE_S_MIN && $signed(
      error_power
  ) <= `SEC_RULE_S_MAX);
  a_increment_range :
  assert property (@(posedge clk) disable iff (reset)
      add |-> increment >= 256 && increment <= (1 << (`SEC_RULE_W_FRAC + 8)));

  // Shifts: the table shift of the update is the coarsest, a whole shift
  // from 31 stops the class, and only the rule stops one
  a_echo_shift :
  assert property (@(posedge clk) disable iff (reset) scaled && !echo_stop |-> echo_shift >= $past(
      table_echo
  ) + SCALE && echo_shift <= LAST);
  a_next_shift :
  assert property (@(posedge clk) disable iff (reset) scaled && !next_stop |-> next_shift >= $past(
      table_next
  ) + SCALE && next_shift <= LAST);
  a_stop_scaled :
  assert property (@(posedge clk) disable iff (reset) !scaled |-> !echo_stop && !next_stop);

endmodule

bind sec_adapt_step sec_adapt_step_chk u_step_chk (
    .clk         (clk),
    .reset       (reset),
    .train_state (train_state),
    .add         (add_reg),
    .increment   (inc_reg),
    .cap         (cfg_cap),
    .weight      (weight_reg),
    .cancel_power(cancel_power_reg),
    .error_power (error_power_reg),
    .table_echo  (table_echo),
    .table_next  (table_next),
    .scaled      (scaled),
    .echo_shift  (echo_shift),
    .echo_stop   (echo_stop),
    .next_shift  (next_shift),
    .next_stop   (next_stop)
);
