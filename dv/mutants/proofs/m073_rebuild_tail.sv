// Unchanged and mutated rebuild side by side under the specified cadence
`include "sec_defs.vh"

module sec_rebuild_miter #(
    parameter TAPS = 2
) (
    input wire clk
);

  localparam OPERAND_BITS = `SEC_PAIRS * `SEC_FEXT_OPERAND_W;

  (* anyseq *) wire reset;
  (* anyseq *) wire cfg_rate;
  (* anyseq *) wire track_state;
  (* anyseq *) wire dec_valid;
  (* anyseq *) wire [`SEC_PAIRS*`SEC_UNFOLD_W-1:0] dec_level;
  (* anyseq *) wire [`SEC_PAIRS*TAPS*`SEC_COEF_W-1:0] partner_set;

  wire gold_valid;
  wire gate_valid;
  wire [OPERAND_BITS-1:0] gold_operand;
  wire [OPERAND_BITS-1:0] gate_operand;

  sec_fext_rebuild_gold gold (
      .clk          (clk),
      .reset        (reset),
      .cfg_rate     (cfg_rate),
      .track_state  (track_state),
      .dec_valid    (dec_valid),
      .dec_level    (dec_level),
      .partner_set  (partner_set),
      .operand_valid(gold_valid),
      .operand      (gold_operand)
  );

  sec_fext_rebuild gate (
      .clk          (clk),
      .reset        (reset),
      .cfg_rate     (cfg_rate),
      .track_state  (track_state),
      .dec_valid    (dec_valid),
      .dec_level    (dec_level),
      .partner_set  (partner_set),
      .operand_valid(gate_valid),
      .operand      (gate_operand)
  );

  // Reset in the first cycle, then one rate and, from the first decision
  // after reset, decisions in every symbol cycle. A decision off that
  // cadence leaves the recursion undefined, and the mutant differs only there.
  // The first decision comes within eight cycles of reset, so that induction
  // never starts from an idle state that holds a history no reset cleared.
  reg started = 1'b0;
  reg last_rate = 1'b0;
  reg last_valid = 1'b0;
  reg last_reset = 1'b1;
  reg running = 1'b0;
  reg [3:0] idle = 4'd0;

  always @(posedge clk) begin
    started    <= 1'b1;
    last_rate  <= cfg_rate;
    last_valid <= dec_valid;
    last_reset <= reset;
    if (reset) running <= 1'b0;
    else if (dec_valid) running <= 1'b1;
    if (reset || dec_valid) idle <= 4'd0;
    else if (idle != 4'd15) idle <= idle + 4'd1;
  end

  always @(*) begin
    if (!started) assume (reset);
    if (started) assume (cfg_rate == last_rate);
    if (reset || last_reset) assume (!dec_valid);
    if (!reset && running) assume (dec_valid == (cfg_rate ? !last_valid : 1'b1));
    if (cfg_rate && last_valid) assume (!dec_valid);
    assume (running || idle < 4'd8);
    if (started) assert (gold_valid == gate_valid);
    if (started && gold_valid) assert (gold_operand == gate_operand);
  end

endmodule
