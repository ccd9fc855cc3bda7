// Sampling-phase interpolator: phase_code to the far-end response phase
module sec_phase_interp_model (
    input  logic                    clk,
    input  logic                    reset,
    input  logic                    step,
    input  logic [`SEC_PHASE_W-1:0] phase_code,
    output logic [`SEC_PHASE_W-1:0] phase,
    output int                      slip
);

  localparam int PHASES = 1 << `SEC_PHASE_W;

  // Knobs
  int phase_offset = 0;
  int offset_ppm = 0;

  // Drift in 1/2^16 of a phase step, so 100 ppm moves 128 * 100e-6 phases a symbol
  longint drift = 0;

  // Steps of the sampling phase, taken at the next clock edge. The simulator
  // does not wake the comb block below on a write to phase_offset from another
  // module, so steps and offsets go through the clocked path.
  int step_request = 0;

  task automatic phase_step(int codes);
    step_request += codes;
  endtask

  always @(posedge clk) begin
    if (step_request != 0) begin
      phase_offset <= phase_offset + step_request;
      step_request = 0;
    end
  end

  // The code is followed unwrapped, so a step from 0 to 127 samples one code
  // earlier and slips a whole symbol, which the cable model takes as slip.
  int code_unwrapped = 0;
  logic [`SEC_PHASE_W-1:0] code_seen = '0;

  function automatic int code_delta(logic [`SEC_PHASE_W-1:0] now,
                                    logic [`SEC_PHASE_W-1:0] previous);
    int delta = int'(now) - int'(previous);
    if (delta >= PHASES / 2) delta -= PHASES;
    else if (delta < -PHASES / 2) delta += PHASES;
    return delta;
  endfunction

  always @(posedge clk) begin
    if (reset) begin
      code_unwrapped <= 0;
      code_seen <= '0;
    end else begin
      code_unwrapped <= code_unwrapped + code_delta(phase_code, code_seen);
      code_seen <= phase_code;
    end
  end

  always_comb begin
    int total;
    total = code_unwrapped + code_delta(phase_code, code_seen) + phase_offset + int'(drift >>> 16);
    phase = `SEC_PHASE_W'(((total % PHASES) + PHASES) % PHASES);
    slip  = (total - int'(phase)) / PHASES;
  end

  always @(posedge clk) begin
    if (step && offset_ppm != 0) drift <= drift + (longint'(offset_ppm) * PHASES * 65536) / 1000000;
  end

endmodule
