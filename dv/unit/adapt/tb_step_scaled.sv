// Scaled canceller steps of one group against the rule's step formula and dither word
`timescale 1ns / 1ps
`include "sec_defs.vh"

module tb_step_scaled #(
    parameter THP = 0
);

  localparam int SYM_W = (THP != 0) ? `SEC_THP_W : `SEC_LEVEL_W;
  localparam int POINT = (THP != 0) ? `SEC_STEP_P_THP : `SEC_STEP_P_CANCEL;
  localparam int LIVE_W = `SEC_LIVE_W;
  localparam int ENTRIES = 4;
  localparam int DITHER = `SEC_DITHER_ECHO + 2;
  localparam int UPDATES = 200000;

  logic clk = 1'b0;
  always #1.25 clk = ~clk;

  logic                     reset = 1'b1;
  logic                     update = 1'b0;
  logic                     negative = 1'b0;
  logic [              5:0] rule_shift = '0;
  logic [              1:0] mantissa = '0;
  logic [ENTRIES*SYM_W-1:0] regressor = '0;
  logic [ENTRIES*LIVE_W-1:0] wr_data;
  logic                      wr_en;
  logic                      saturated;

  // Read data held at zero, so every write is the step itself
  sec_adapt_group #(
      .ENTRIES   (ENTRIES),
      .TAPS      (8 * ENTRIES),
      .SYM_W     (SYM_W),
      .STEP_POINT(POINT),
      .DITHER    (DITHER),
      .RULE      (1)
  ) dut (
      .clk        (clk),
      .reset      (reset),
      .update     (update),
      .negative   (negative),
      .shift      (5'd0),
      .group      (3'd0),
      .clear      (1'b0),
      .scaled     (1'b1),
      .rule_shift (rule_shift),
      .mantissa   (mantissa),
      .rd_data    ('0),
      .regressor  (regressor),
      .level_entry('0),
      .wr_en      (wr_en),
      .wr_data    (wr_data),
      .saturated  (saturated)
  );

  // The dither word of the updater, stepped 19 times per use
  function automatic logic [19:0] advance(logic [19:0] word);
    for (int i = 0; i < `SEC_DITHER_STEPS; i++) word = {word[18:0], word[19] ^ word[16]};
    return word;
  endfunction

  int errors = 0;
  int dithered = 0;

  task automatic fail(input string what);
    errors++;
    if (errors <= 20) $display("ERROR: %s", what);
  endtask

  initial begin
    logic [19:0] rho;
    longint expected[ENTRIES];
    int whole;
    int k;

    rho = 20'((40503 * (DITHER + 1)) % (1 << 20));
    repeat (3) @(negedge clk);
    reset = 1'b0;

    for (int n = 0; n < UPDATES; n++) begin
      @(negedge clk);

      // si from 0 to 30 as the rule gives it, si + 3 on the wire
      whole = $urandom_range(0, 30);
      rule_shift = 6'(whole + 3);
      mantissa = 2'($urandom);
      negative = 1'($urandom);
      update = 1'b1;
      for (int e = 0; e < ENTRIES; e++) regressor[e*SYM_W+:SYM_W] = SYM_W'($urandom);

      // Delta(x) = (x m_f + (rho mod 2^k)) >>> k with k = si + 3 - P, or a plain scale
      k = whole + 3 - POINT;
      for (int e = 0; e < ENTRIES; e++) begin
        longint x;
        x = longint'($signed(regressor[e*SYM_W+:SYM_W])) * (8 - longint'(mantissa));
        if (k <= 0) expected[e] = x <<< -k;
        else expected[e] = (x + (longint'(rho) & ((longint'(1) << k) - 1))) >>> k;
        if (negative) expected[e] = -expected[e];
        if (expected[e] > (longint'(1) << (LIVE_W - 1)) - 1) expected[e] = (longint'(1) << (LIVE_W - 1)) - 1;
        if (expected[e] < -(longint'(1) << (LIVE_W - 1))) expected[e] = -(longint'(1) << (LIVE_W - 1));
      end
      if (k > 0) begin
        rho = advance(rho);
        dithered++;
      end

      @(negedge clk);
      update = 1'b0;
      if (!wr_en) fail($sformatf("update %0d wrote nothing", n));
      for (int e = 0; e < ENTRIES; e++) begin
        if (longint'($signed(wr_data[e*LIVE_W+:LIVE_W])) != expected[e])
          fail($sformatf(
               "update %0d entry %0d: si %0d f %0d x %0d gave %0d, expected %0d",
               n,
               e,
               whole,
               mantissa,
               $signed(
                   regressor[e*SYM_W+:SYM_W]
               ),
               $signed(
                   wr_data[e*LIVE_W+:LIVE_W]
               ),
               expected[e]
               ));
      end
    end

    if (dithered < UPDATES / 4) fail($sformatf("only %0d dithered updates", dithered));
    $display("%0d updates, %0d dithered, %0d errors", UPDATES, dithered, errors);
    if (errors == 0) $display("PASS");
    else $display("FAIL");
    $finish;
  end

endmodule
