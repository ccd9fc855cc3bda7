// PCS transmit side: random level indices on every beat, PAM16 or PAM2
module sec_pcs_model #(
    parameter int SEED = 11
) (
    input  logic                                 clk,
    input  logic                                 step,
    input  logic [             `SEC_STATE_W-1:0] train_state,
    output logic [`SEC_PAIRS*`SEC_SYM_IDX_W-1:0] symbols
);

  // Knobs. With follow_state set the PCS sends PAM2 while train_state is
  // EQUALIZE or EXCHANGE, as the partner does.
  bit                                              hold = 1'b0;
  logic            [`SEC_PAIRS*`SEC_SYM_IDX_W-1:0] hold_symbols = '0;
  bit                                              follow_state = 1'b0;

  int unsigned                                     state = SEED;
  longint unsigned                                 beats = 0;

  function automatic int unsigned next_state(int unsigned value);
    value ^= value << 13;
    value ^= value >> 17;
    value ^= value << 5;
    return value;
  endfunction

  task automatic reseed(int unsigned seed);
    state = (seed == 0) ? 32'h1 : seed;
  endtask

  always_comb begin
    if (hold) symbols = hold_symbols;
    else if (follow_state && (train_state == `SEC_ST_EQUALIZE || train_state == `SEC_ST_EXCHANGE))
      for (int p = 0; p < `SEC_PAIRS; p++)
      symbols[`SEC_SYM_IDX_W*p+:`SEC_SYM_IDX_W] = state[8*p+4] ?
          `SEC_SYM_IDX_W'(`SEC_PAM2_HIGH_IDX) : `SEC_SYM_IDX_W'(`SEC_PAM2_LOW_IDX);
    else symbols = state[`SEC_PAIRS*`SEC_SYM_IDX_W-1:0];
  end

  always @(posedge clk) begin
    if (step) begin
      state <= next_state(state);
      beats <= beats + 1;
    end
  end

endmodule
