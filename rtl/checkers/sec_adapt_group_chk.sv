// Bound checks for sec_adapt_group: each entry saturates to its exact value

`include "sec_defs.vh"

module sec_adapt_group_chk #(
    parameter ENTRIES    = 40,
    parameter TAPS       = 320,
    parameter SYM_W      = 5,
    parameter STEP_POINT = 17
) (
    input logic                           clk,
    input logic                           reset,
    input logic                           update,
    input logic                           clear,
    input logic                           negative,
    input logic [                    2:0] group,
    input logic [ENTRIES*`SEC_LIVE_W-1:0] rd_data,
    input logic [ENTRIES*`SEC_LIVE_W-1:0] entry_sum,
    input logic [ENTRIES*`SEC_LIVE_W-1:0] wr_data,
    input logic                           saturated
);

  localparam LIVE_W = `SEC_LIVE_W;
  localparam STEP_W = SYM_W + STEP_POINT;
  localparam WIDE_W = ((STEP_W > LIVE_W) ? STEP_W : LIVE_W) + 2;
  localparam logic signed [WIDE_W-1:0] HIGH = (WIDE_W'(1) <<< (LIVE_W - 1)) - 1;
  localparam logic signed [WIDE_W-1:0] LOW = -(WIDE_W'(1) <<< (LIVE_W - 1));

  logic [ENTRIES*LIVE_W-1:0] expected;
  logic [ENTRIES-1:0] saturates;

  // The step and its dither carry are taken where they enter the adder, so
  // their forming may change
  for (genvar i = 0; i < ENTRIES; i++) begin : g_entry
    logic signed [WIDE_W-1:0] coefficient;
    logic signed [WIDE_W-1:0] addend;
    logic signed [WIDE_W-1:0] exact;

    assign coefficient = WIDE_W'($signed(rd_data[i*LIVE_W+:LIVE_W]));
    assign addend = WIDE_W'($signed(
        sec_adapt_group.g_entry[i].step
    )) + WIDE_W'(sec_adapt_group.g_entry[i].carry);
    assign exact = negative ? coefficient - addend : coefficient + addend;
    assign saturates[i] = ((exact > HIGH) || (exact < LOW)) && (`SEC_UPDATE_GROUPS * i + int'(group) < TAPS);
    assign expected[i*LIVE_W+:LIVE_W] = (exact > HIGH) ? HIGH[LIVE_W-1:0] :
        ((exact < LOW) ? LOW[LIVE_W-1:0] : exact[LIVE_W-1:0]);
  end

  a_exact_sum :
  assert property (@(posedge clk) entry_sum == expected);
  a_write_saturated :
  assert property (@(posedge clk) disable iff (reset) !clear |=> wr_data == $past(expected));
  a_flag_exact :
  assert property (@(posedge clk) disable iff (reset) 1'b1 |=> saturated == $past(
      update && !clear && |saturates
  ));

endmodule

bind sec_adapt_group sec_adapt_group_chk #(
    .ENTRIES   (ENTRIES),
    .TAPS      (TAPS),
    .SYM_W     (SYM_W),
    .STEP_POINT(STEP_POINT)
) u_group_chk (
    .clk      (clk),
    .reset    (reset),
    .update   (update),
    .clear    (clear),
    .negative (negative),
    .group    (group),
    .rd_data  (rd_data),
    .entry_sum(entry_sum),
    .wr_data  (wr_data),
    .saturated(saturated)
);
