// Bound assertions for sec_thp

`include "sec_defs.vh"

module sec_thp_chk (
    input logic                             clk,
    input logic                             reset,
    input logic                             sym_valid,
    input logic                             sym_quiet,
    input logic                             thp_init,
    input logic                             exchange,
    input logic                             write_hit,
    input logic                             coef_rd_valid,
    input logic [          `SEC_COEF_W-1:0] coef_rd_data,
    input logic                             thp_valid,
    input logic [`SEC_PAIRS*`SEC_THP_W-1:0] thp_value
);

  localparam int LATENCY = `SEC_TXDAC_LAT;
  localparam int RD_LAT = `SEC_COEF_RD_LAT;

  logic [2:0] settled;

  always_ff @(posedge clk) begin
    if (reset) settled <= '0;
    else if (settled != '1) settled <= settled + 3'd1;
  end

  // Precoded words leave exactly three cycles after their beat
  a_latency :
  assert property (@(posedge clk) disable iff (reset)
      int'(settled) >= LATENCY |-> thp_valid == $past(
      sym_valid, LATENCY
  ));

  a_quiet_zero :
  assert property (@(posedge clk) disable iff (reset) thp_valid && $past(
      sym_quiet, LATENCY
  ) |-> thp_value == '0);

  // The swap has the banks to itself
  a_no_init_in_exchange :
  assert property (@(posedge clk) disable iff (reset) exchange |-> !thp_init);

  a_no_write_in_exchange :
  assert property (@(posedge clk) disable iff (reset) exchange |-> !write_hit);

  // Nothing is driven on the bus without a read RD_LAT cycles earlier
  a_read_idle :
  assert property (@(posedge clk) disable iff (reset) int'(settled) >= RD_LAT && !$past(
      coef_rd_valid, RD_LAT
  ) |-> coef_rd_data == '0);

endmodule

bind sec_thp sec_thp_chk u_thp_chk (
    .clk          (clk),
    .reset        (reset),
    .sym_valid    (sym_valid),
    .sym_quiet    (sym_quiet),
    .thp_init     (thp_init),
    .exchange     (exchange),
    .write_hit    (write_hit),
    .coef_rd_valid(coef_rd_valid),
    .coef_rd_data (coef_rd_data),
    .thp_valid    (thp_valid),
    .thp_value    (thp_value)
);
