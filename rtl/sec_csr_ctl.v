// Command register and swap sequencer. A CMD beat is judged in the cycle w it
// enters the transport pipeline, which is the cycle it is taken unless it was
// held behind earlier reads. The swap is timed from w, and a command that
// conflicts with a running swap, INIT or capture is refused there, counting
// an accepted START or CAPTURE as running before it has acted. START,
// HALT and CAPTURE pulse in w + 3, in step with ordinary register writes, and
// a START that meets a swap waits for its end. In the THP build an ARM in
// EXCHANGE holds a precoder swap until TRACK is entered, which starts it.

`include "sec_defs.vh"

module sec_csr_ctl #(
    parameter THP       = 0,
    parameter ECHO_TAPS = `SEC_ECHO_TAPS,
    parameter FFE_PRE   = `SEC_FFE_PRE
) (
    input wire clk,
    input wire reset,
    input wire sym_valid,

    input  wire                      probe_valid,
    // Bit 3 of CMD is reserved and reads zero
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [`SEC_COMMAND_W-1:0] probe_fields,
    /* verilator lint_on UNUSEDSIGNAL */
    output wire                      probe_error,

    input wire                    init_busy,
    input wire                    init_due,
    input wire                    capture_busy,
    input wire [`SEC_STATE_W-1:0] train_state,
    input wire                    exchange_pass,

    output wire precoder_armed,

    output wire       swap_mark,
    output wire [1:0] swap_class,
    output wire       swap_pending,
    output wire       swap_claim,
    output wire       swap_done,
    output wire       cmd_start,
    output wire       cmd_halt,
    output wire       cmd_capture
);

  localparam COUNT_W = 10;
  localparam [COUNT_W-1:0] MARK_BEAT = `SEC_SWAP_DRAIN;
  localparam integer RX_END = `SEC_SWAP_DRAIN + ECHO_TAPS + `SEC_SWAP_LEAD + FFE_PRE;
  localparam [COUNT_W-1:0] RX_END_BEAT = RX_END[COUNT_W-1:0];
  localparam TIMER_W = 4;
  localparam [TIMER_W-1:0] RX_END_WAIT = `SEC_LAT_CYCLES - 1;
  localparam [TIMER_W-1:0] TX_END_WAIT = `SEC_TXDAC_LAT - 1;

  localparam STATE_W = 2;
  localparam [STATE_W-1:0] ST_IDLE = 2'd0;
  localparam [STATE_W-1:0] ST_ARM = 2'd1;
  localparam [STATE_W-1:0] ST_COUNT = 2'd2;
  localparam [STATE_W-1:0] ST_END = 2'd3;

  // Command fields
  wire field_start = probe_fields[`SEC_CMD_START];
  wire field_halt = probe_fields[`SEC_CMD_HALT];
  wire field_swap = probe_fields[`SEC_CMD_SWAP];
  wire field_capture = probe_fields[`SEC_CMD_CAPTURE];
  wire [1:0] field_class = probe_fields[`SEC_CMD_CLASS_LSB+:2];
  wire field_arm = probe_fields[`SEC_CMD_ARM];

  reg [STATE_W-1:0] state_reg;
  reg [STATE_W-1:0] state_next;
  reg [COUNT_W-1:0] beat_reg;
  reg [COUNT_W-1:0] beat_next;
  reg [TIMER_W-1:0] timer_reg;
  reg [TIMER_W-1:0] timer_next;
  reg [1:0] class_reg;
  reg [1:0] class_next;
  reg pending_reg;
  reg pending_next;
  reg mark_reg;
  reg mark_next;
  reg done_event;

  reg [1:0] start_pipe_reg;
  reg [1:0] start_pipe_next;
  reg [1:0] halt_pipe_reg;
  reg [1:0] halt_pipe_next;
  reg [1:0] capture_pipe_reg;
  reg [1:0] capture_pipe_next;
  reg start_reg;
  reg start_next;
  reg halt_reg;
  reg halt_next;
  reg capture_reg;
  reg capture_next;
  reg deferred_reg;
  reg deferred_next;
  reg start_after_reg;
  reg capture_after_reg;

  // A START or CAPTURE claims storage from the cycle it enters until the
  // cycle after its pulse, when init_busy or capture_busy takes over. A HALT
  // pulsing beside a waiting START leaves IDLE, so that START claims nothing
  // after its pulse.
  wire start_claim = |start_pipe_reg | start_reg | start_after_reg;
  wire capture_claim = |capture_pipe_reg | capture_reg | capture_after_reg;

  wire several = ({1'b0, field_start} + field_halt + field_swap + field_capture + field_arm) > 3'd1;

  reg armed_reg;
  reg armed_next;

  // init_due is high in a cycle after which INIT shows without a command (a
  // restart, or AUTO_START right after reset), and while a restart waits for
  // the swap. A SWAP or ARM taken then would run beside the initialization.
  wire swap_refused = field_swap &&
      (field_class == 2'd0 || pending_reg || init_busy || init_due || capture_busy || start_claim ||
       capture_claim || armed_reg);
  wire capture_refused = field_capture && (pending_reg || capture_busy || capture_claim);
  wire arm_refused = field_arm && (THP == 0 || train_state != `SEC_ST_EXCHANGE || pending_reg ||
                                   init_busy || init_due || start_claim);

  assign probe_error = probe_valid && (several || swap_refused || capture_refused || arm_refused);

  wire accept = probe_valid && !probe_error;
  wire tx_only = (class_reg == `SEC_SWAP_TX);

  // The armed precoder swap starts with exchange_pass, a cycle before
  // pending_reg shows it. A START or rate change landing in that next cycle
  // must see it as running already.
  wire swap_ahead = pending_reg || exchange_pass;

  // Swap sequencer
  always @* begin
    state_next = state_reg;
    beat_next = beat_reg;
    timer_next = timer_reg;
    class_next = class_reg;
    pending_next = pending_reg;
    mark_next = 1'b0;
    done_event = 1'b0;

    case (state_reg)
      ST_IDLE: begin
        if (exchange_pass) begin
          state_next = ST_COUNT;
          class_next = `SEC_SWAP_TX;
          pending_next = 1'b1;
          beat_next = MARK_BEAT;
        end else if (accept && field_swap) begin
          state_next = ST_ARM;
          class_next = field_class;
          pending_next = 1'b1;
          beat_next = {COUNT_W{1'b0}};
        end
      end

      // Beat i0 is the first one at least two cycles after w
      ST_ARM: state_next = ST_COUNT;

      ST_COUNT: begin
        if (sym_valid) begin
          beat_next = beat_reg + 1'b1;
          if (beat_reg == MARK_BEAT) mark_next = 1'b1;
          if (tx_only && beat_reg == MARK_BEAT) begin
            state_next = ST_END;
            timer_next = TX_END_WAIT;
          end
          if (!tx_only && beat_reg == RX_END_BEAT) begin
            state_next = ST_END;
            timer_next = RX_END_WAIT;
          end
        end
      end

      default: begin
        timer_next = timer_reg - 1'b1;
        if (timer_reg == 1) begin
          state_next   = ST_IDLE;
          pending_next = 1'b0;
          class_next   = 2'd0;
          done_event   = 1'b1;
        end
      end
    endcase
  end

  // Armed precoder swap
  // INIT and IDLE cancel it, and the start of the swap ends it
  always @* begin
    armed_next = armed_reg || (accept && field_arm);
    if (train_state == `SEC_ST_INIT || train_state == `SEC_ST_IDLE || exchange_pass)
      armed_next = 1'b0;
  end

  // Command pulses
  always @* begin
    start_pipe_next = {start_pipe_reg[0], accept && field_start};
    halt_pipe_next = {halt_pipe_reg[0], accept && field_halt};
    capture_pipe_next = {capture_pipe_reg[0], accept && field_capture};

    start_next = (start_pipe_reg[1] && (!swap_ahead || done_event)) || (deferred_reg && done_event);
    deferred_next = deferred_reg;
    if (start_pipe_reg[1] && swap_ahead && !done_event) deferred_next = 1'b1;
    if (done_event || halt_pipe_reg[1]) deferred_next = 1'b0;
    halt_next = halt_pipe_reg[1];
    capture_next = capture_pipe_reg[1];
  end

  always @(posedge clk) begin
    if (reset) begin
      state_reg <= ST_IDLE;
      beat_reg <= {COUNT_W{1'b0}};
      timer_reg <= {TIMER_W{1'b0}};
      class_reg <= 2'd0;
      pending_reg <= 1'b0;
      mark_reg <= 1'b0;
      start_pipe_reg <= 2'd0;
      halt_pipe_reg <= 2'd0;
      capture_pipe_reg <= 2'd0;
      start_after_reg <= 1'b0;
      capture_after_reg <= 1'b0;
      start_reg <= 1'b0;
      halt_reg <= 1'b0;
      capture_reg <= 1'b0;
      deferred_reg <= 1'b0;
      armed_reg <= 1'b0;
    end else begin
      state_reg <= state_next;
      beat_reg <= beat_next;
      timer_reg <= timer_next;
      class_reg <= class_next;
      pending_reg <= pending_next;
      mark_reg <= mark_next;
      start_pipe_reg <= start_pipe_next;
      halt_pipe_reg <= halt_pipe_next;
      capture_pipe_reg <= capture_pipe_next;
      start_reg <= start_next;
      halt_reg <= halt_next;
      capture_reg <= capture_next;
      deferred_reg <= deferred_next;
      armed_reg <= armed_next;
      start_after_reg <= start_reg && !halt_reg;
      capture_after_reg <= capture_reg;
    end
  end

  assign swap_mark = mark_reg;
  assign swap_class = class_reg;
  assign swap_pending = pending_reg;
  assign swap_claim = swap_ahead || (accept && field_swap);
  assign swap_done = done_event;
  assign cmd_start = start_reg;
  assign cmd_halt = halt_reg;
  assign cmd_capture = capture_reg;
  assign precoder_armed = armed_reg;

endmodule
