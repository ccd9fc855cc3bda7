// Finest-gear steps: average change of dithered updates against 2^-s times the regressor
`timescale 1ns / 1ps
`include "sec_defs.vh"

module tb_step #(
    parameter THP = 0
);

  localparam int LIVE_W = `SEC_LIVE_W;
  localparam int FINEST = `SEC_STEP_FINEST;
  localparam int CANCEL_POINT = (THP != 0) ? `SEC_STEP_P_THP : `SEC_STEP_P_CANCEL;
  localparam int CANCEL_SYM_W = (THP != 0) ? `SEC_THP_W : `SEC_LEVEL_W;
  localparam int FEXT_SYM_W = (THP != 0) ? `SEC_FEXT_OPERAND_W : `SEC_LEVEL_W;
  localparam int FEXT_POINT = (THP != 0) ? `SEC_STEP_P_FEXT_THP : `SEC_STEP_P_FB;

  // In the THP build FEXT entry 0 is a level of +1 on a short lag, scaled by
  // 32 onto the operand's point, and entry 1 the operand -2^-5
  localparam int FEXT_LEVEL_SHIFT = (THP != 0) ? `SEC_THP_FRAC : 0;
  localparam int FEXT_FIRST_X = (THP != 0) ? 32 : 1;
  localparam int FEXT_FIRST_POINT = (THP != 0) ? `SEC_STEP_P_FB : FEXT_POINT;
  localparam int DFE_TAPS = `SEC_DFE_TAPS;

  // One full period of the dither word, so the average is the expectation
  localparam longint UPDATES = (longint'(1) << `SEC_DITHER_W) - 1;

  // The total change over the run may differ from UPDATES * x * 2^(P - s) by
  // at most this many live LSBs
  localparam longint TOLERANCE = 2;

  logic clk = 0;
  always #1.25 clk = ~clk;

  logic reset;
  logic run;
  logic init;
  int   errors = 0;

  task automatic fail(string what);
    errors++;
    $display("ERROR: %s", what);
  endtask

  // Canceller and FEXT groups, entry 0 with x = +1 and entry 1 with x = -1.
  // The read data is held at zero, so every write is the step itself.
  logic [2*LIVE_W-1:0] echo_write;
  logic [2*LIVE_W-1:0] fext_write;
  logic echo_write_en;
  logic fext_write_en;

  sec_adapt_group #(
      .ENTRIES   (2),
      .TAPS      (16),
      .SYM_W     (CANCEL_SYM_W),
      .STEP_POINT(CANCEL_POINT),
      .DITHER    (`SEC_DITHER_ECHO)
  ) u_echo (
      .level_entry(2'b00),
      .clk      (clk),
      .reset    (reset),
      .update   (run),
      .negative (1'b0),
      .shift    (5'(FINEST)),
      .group    (3'd0),
      .clear    (1'b0),
      .rd_data  ('0),
      .regressor({-CANCEL_SYM_W'(1), CANCEL_SYM_W'(1)}),
      .wr_en    (echo_write_en),
      .wr_data  (echo_write),
      .saturated()
  );

  sec_adapt_group #(
      .ENTRIES   (2),
      .TAPS      (16),
      .SYM_W      (FEXT_SYM_W),
      .STEP_POINT (FEXT_POINT),
      .DITHER     (`SEC_DITHER_FEXT),
      .LEVEL_SHIFT(FEXT_LEVEL_SHIFT)
  ) u_fext (
      .level_entry((THP != 0) ? 2'b01 : 2'b00),
      .clk      (clk),
      .reset    (reset),
      .update   (run),
      .negative (1'b0),
      .shift    (5'(FINEST)),
      .group    (3'd0),
      .clear    (1'b0),
      .rd_data  ('0),
      .regressor({-FEXT_SYM_W'(1), FEXT_SYM_W'(FEXT_FIRST_X)}),
      .wr_en    (fext_write_en),
      .wr_data  (fext_write),
      .saturated()
  );

  // FFE of two pairs with residuals of +1 and -1 LSB, a step formed every
  // cycle and tap 0 updated every cycle
  logic ffe_update;
  logic [1:0][`SEC_RES_W-1:0] residual = '{-`SEC_RES_W'(1), `SEC_RES_W'(1)};

  for (genvar p = 0; p < 2; p++) begin : g_ffe
    sec_ffe_pair #(
        .DITHER(`SEC_DITHER_FFE)
    ) u_pair (
        .clk         (clk),
        .reset       (reset),
        .res_valid   (1'b1),
        .res_data    (residual[p]),
        .bcast_valid (1'b1),
        .prod_valid  (1'b1),
        .hist_valid  (1'b1),
        .exchange    ('0),
        .upd_en      (ffe_update),
        .upd_negative(1'b0),
        .upd_shift   (5'(FINEST)),
        .hold_en     (1'b0),
        .hold_value  ('0),
        .init_en     (init),
        .init_value  ('0),
        .filt_shift  ('0),
        .wr_en       (1'b0),
        .wr_tap      ('0),
        .wr_data     ('0),
        .wr_mask     ('0),
        .rd_bank     (1'b0),
        .rd_tap      ('0),
        .rd_data     (),
        .out_data    (),
        .live_q      (),
        .out_sat     (),
        .upd_sat     ()
    );
  end

  // DFE with levels +1 and -1 on alternate taps
  logic [DFE_TAPS*`SEC_LEVEL_W-1:0] dfe_levels;
  for (genvar k = 0; k < DFE_TAPS; k++) begin : g_level
    assign dfe_levels[k*`SEC_LEVEL_W+:`SEC_LEVEL_W] = (k % 2 == 0) ? `SEC_LEVEL_W'(1) : -`SEC_LEVEL_W'(1);
  end

  // Live values of DFE taps 1 and 2, zero in the THP build
  logic [LIVE_W-1:0] dfe_live[2];

  if (THP == 0) begin : g_dfe
    assign dfe_live[0] = u_bank.live_reg[0+:LIVE_W];
    assign dfe_live[1] = u_bank.live_reg[LIVE_W+:LIVE_W];

    sec_slicer_bank u_bank (
        .clk         (clk),
        .reset       (reset),
        .cfg_rate    (1'b0),
        .chain_shift (1'b0),
        .decision    ('0),
        .upd_en      (run),
        .upd_negative(1'b0),
        .upd_shift   (5'(FINEST)),
        .upd_levels  (dfe_levels),
        .init        (init),
        .swap_tap    ('0),
        .wr_en       (1'b0),
        .wr_tap      ('0),
        .wr_data     ('0),
        .wr_mask     ('0),
        .rd_bank     (1'b0),
        .rd_tap      ('0),
        .rd_data_reg (),
        .table_reg   (),
        .tail        (),
        .saturated   ()
    );
  end else begin : g_no_dfe
    assign dfe_live = '{'0, '0};
  end

  // Totals of the writes
  longint echo_total  [2];
  longint fext_total  [2];
  longint echo_writes;
  longint fext_writes;

  always @(posedge clk) begin
    if (echo_write_en) begin
      echo_writes++;
      for (int e = 0; e < 2; e++) echo_total[e] += longint'($signed(echo_write[e*LIVE_W+:LIVE_W]));
    end
    if (fext_write_en) begin
      fext_writes++;
      for (int e = 0; e < 2; e++) fext_total[e] += longint'($signed(fext_write[e*LIVE_W+:LIVE_W]));
    end
  end

  // Total change of one updater against x * 2^(P - s) per update, and the
  // total that truncation, (x * 2^P) >>> s, would give
  task automatic judge(string what, int x, int point, longint count, longint total);
    int fine = FINEST - point;
    real ideal = real'(count) * real'(x) / real'(longint'(1) << fine);
    longint truncated = count * (longint'(x) >>> fine);
    real off = real'(total) - ideal;
    $display("%-6s x = %2d, P = %2d, s = %0d: %0d updates, total %0d, ideal %.2f, truncation %0d",
             what, x, point, FINEST, count, total, ideal, truncated);
    if (count != UPDATES) fail($sformatf("%s: %0d updates, expected %0d", what, count, UPDATES));
    if (off > TOLERANCE || off < -TOLERANCE)
      fail($sformatf("%s x = %0d: total %0d is %.2f LSB from the ideal", what, x, total, off));
    if (real'(truncated) - ideal <= TOLERANCE && real'(truncated) - ideal >= -TOLERANCE)
      fail($sformatf("%s x = %0d: truncation would also pass, the case shows nothing", what, x));
  endtask

  function automatic longint live_of(logic [LIVE_W-1:0] value);
    return longint'($signed(value));
  endfunction

  initial begin
    reset = 1;
    run = 0;
    init = 0;
    ffe_update = 0;
    echo_total = '{0, 0};
    fext_total = '{0, 0};
    echo_writes = 0;
    fext_writes = 0;
    repeat (4) @(negedge clk);
    reset = 0;
    init  = 1;
    @(negedge clk);
    init = 0;

    // Steps are formed from here on. Tap 0 of the FFE takes the step formed
    // seven cycles before, so its updates start and stop seven cycles later.
    run  = 1;
    repeat (7) @(negedge clk);
    ffe_update = 1;
    repeat (int'(UPDATES) - 7) @(negedge clk);
    run = 0;
    repeat (7) @(negedge clk);
    ffe_update = 0;
    repeat (4) @(negedge clk);

    judge("echo", 1, CANCEL_POINT, echo_writes, echo_total[0]);
    judge("echo", -1, CANCEL_POINT, echo_writes, echo_total[1]);
    judge("FEXT", 1, FEXT_FIRST_POINT, fext_writes, fext_total[0]);
    judge("FEXT", -1, FEXT_POINT, fext_writes, fext_total[1]);
    judge("FFE", 1, `SEC_STEP_P_FFE, UPDATES, live_of(g_ffe[0].u_pair.g_tap[0].live_reg));
    judge("FFE", -1, `SEC_STEP_P_FFE, UPDATES, live_of(g_ffe[1].u_pair.g_tap[0].live_reg));
    if (THP == 0) begin
      judge("DFE", 1, `SEC_STEP_P_FB, UPDATES, live_of(dfe_live[0]));
      judge("DFE", -1, `SEC_STEP_P_FB, UPDATES, live_of(dfe_live[1]));
    end

    if (errors == 0) $display("PASS");
    else $display("FAIL: %0d errors", errors);
    $finish;
  end

endmodule
