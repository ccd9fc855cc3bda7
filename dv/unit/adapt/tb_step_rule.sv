// Canceller step rule of one pair: replays a case from step_rule_case.py cycle by cycle
`timescale 1ns / 1ps
`include "sec_defs.vh"

module tb_step_rule;

  localparam int POWER_W = `SEC_POWER_W;
  localparam int COEF_W = `SEC_COEF_W;
  localparam int OFS_W = `SEC_RULE_OFS_W;
  localparam int W_W = `SEC_RULE_W_W;

  logic clk = 1'b0;
  always #1.25 clk = ~clk;

  // Stimulus
  logic                    reset = 1'b1;
  logic [`SEC_STATE_W-1:0] train_state = '0;
  logic [     POWER_W-1:0] res_power = '0;
  logic [     POWER_W-1:0] error_power = '0;
  logic [      COEF_W-1:0] main_tap = '0;
  logic                    res_armed = 1'b0;
  logic                    error_armed = 1'b0;
  logic                    adds = 1'b0;
  logic [             4:0] table_echo = '0;
  logic [             4:0] table_next = '0;
  logic                    cfg_enable = 1'b0;
  logic [       OFS_W-1:0] cfg_offset_echo = '0;
  logic [       OFS_W-1:0] cfg_offset_next = '0;
  logic [            31:0] cfg_cap = '0;

  logic                    scaled;
  logic [             5:0] echo_shift;
  logic [             1:0] echo_mantissa;
  logic                    echo_stop;
  logic [             5:0] next_shift;
  logic [             1:0] next_mantissa;
  logic                    next_stop;

  sec_adapt_step dut (
      .clk            (clk),
      .reset          (reset),
      .cfg_enable     (cfg_enable),
      .cfg_offset_echo(cfg_offset_echo),
      .cfg_offset_next(cfg_offset_next),
      .cfg_cap        (cfg_cap),
      .train_state    (train_state),
      .res_power      (res_power),
      .error_power    (error_power),
      .main_tap       (main_tap),
      .res_armed      (res_armed),
      .error_armed    (error_armed),
      .adds           (adds),
      .table_echo     (table_echo),
      .table_next     (table_next),
      .scaled         (scaled),
      .echo_shift     (echo_shift),
      .echo_mantissa  (echo_mantissa),
      .echo_stop      (echo_stop),
      .next_shift     (next_shift),
      .next_mantissa  (next_mantissa),
      .next_stop      (next_stop)
  );

  // The weight is internal, so it is compared through the hierarchy
  wire [W_W-1:0] weight = dut.weight_reg;

  string case_file;
  string header;
  int fd;
  int cycle = 0;
  int errors = 0;
  int compared = 0;
  int stopped = 0;
  int ruled = 0;

  task automatic fail(input string what);
    errors++;
    if (errors <= 20) $display("ERROR cycle %0d: %s", cycle, what);
  endtask

  // One class: a stopped update carries no shift, and without the rule nothing stops
  task automatic judge(input string name, input logic stop, input logic [5:0] shift,
                       input logic [1:0] mantissa, input logic [63:0] expect_stop,
                       input logic [63:0] expect_shift, input logic [63:0] expect_mantissa);
    if (stop !== expect_stop[0])
      fail($sformatf("%s stop %b, expected %0d", name, stop, expect_stop));
    else if (scaled && !stop && (shift !== expect_shift[5:0] || mantissa !== expect_mantissa[1:0]))
      fail(
          $sformatf(
          "%s shift %0d.%0d, expected %0d.%0d", name, shift, mantissa, expect_shift, expect_mantissa
          ));
    stopped += int'(stop);
    ruled += int'(scaled && !stop && shift > 0);
  endtask

  initial begin
    logic [63:0] in_reset, in_state, in_ares, in_mse, in_tap, in_res_armed, in_error_armed;
    logic [63:0] in_adds, in_echo, in_next;
    logic [63:0] in_enable, in_offset_echo, in_offset_next, in_cap;
    logic [63:0] check, expect_scaled, expect_echo_stop, expect_echo_shift, expect_echo_mantissa;
    logic [63:0] expect_next_stop, expect_next_shift, expect_next_mantissa;
    logic [127:0] expect_weight;
    int got;

    if (!$value$plusargs("case=%s", case_file)) $fatal(1, "no +case=<file>");
    fd = $fopen(case_file, "r");
    if (fd == 0) $fatal(1, "cannot open %s", case_file);
    void'($fgets(header, fd));

    forever begin
      @(negedge clk);
      got = $fscanf(
          fd,
          "%h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h",
          in_reset,
          in_state,
          in_ares,
          in_mse,
          in_tap,
          in_res_armed,
          in_error_armed,
          in_adds,
          in_echo,
          in_next,
          in_enable,
          in_offset_echo,
          in_offset_next,
          in_cap,
          check,
          expect_weight,
          expect_scaled,
          expect_echo_stop,
          expect_echo_shift,
          expect_echo_mantissa,
          expect_next_stop,
          expect_next_shift,
          expect_next_mantissa
      );
      if (got <= 0) break;
      if (got != 23) $fatal(1, "case line of cycle %0d has %0d fields", cycle, got);

      // Registers of this cycle against the reference
      if (weight !== expect_weight[W_W-1:0])
        fail($sformatf("weight %h, expected %h", weight, expect_weight));
      if (check[0]) begin
        compared++;
        if (scaled !== expect_scaled[0])
          fail($sformatf("scaled %b, expected %0d", scaled, expect_scaled));
        judge("echo", echo_stop, echo_shift, echo_mantissa, expect_echo_stop, expect_echo_shift,
              expect_echo_mantissa);
        judge("NEXT", next_stop, next_shift, next_mantissa, expect_next_stop, expect_next_shift,
              expect_next_mantissa);
      end

      // Inputs of this cycle
      reset = in_reset[0];
      train_state = in_state[`SEC_STATE_W-1:0];
      res_power = in_ares[POWER_W-1:0];
      error_power = in_mse[POWER_W-1:0];
      main_tap = in_tap[COEF_W-1:0];
      res_armed = in_res_armed[0];
      error_armed = in_error_armed[0];
      adds = in_adds[0];
      table_echo = in_echo[4:0];
      table_next = in_next[4:0];
      cfg_enable = in_enable[0];
      cfg_offset_echo = in_offset_echo[OFS_W-1:0];
      cfg_offset_next = in_offset_next[OFS_W-1:0];
      cfg_cap = in_cap[31:0];
      cycle++;
    end

    if (compared < 400 || stopped == 0 || ruled < 100) begin
      errors++;
      $display("ERROR: only %0d cycles compared, %0d stops, %0d rule shifts", compared, stopped,
               ruled);
    end
    $display("%0d cycles, %0d shifts compared, %0d stops, %0d errors", cycle, compared, stopped,
             errors);
    if (errors == 0) $display("PASS");
    else $display("FAIL");
    $finish;
  end

endmodule
