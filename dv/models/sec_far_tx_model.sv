// Far-end transmitter: PAM16, PAM2 (levels +9 and -9) or silence, PAM16 optionally precoded
module sec_far_tx_model #(
    parameter int SEED = 23
) (
    input  logic                           clk,
    input  logic                           step,
    input  logic        [`SEC_STATE_W-1:0] train_state,
    output logic signed [`SEC_LEVEL_W-1:0] levels     [`SEC_PAIRS],
    output logic signed [`SEC_TXDAC_W-1:0] words      [`SEC_PAIRS]
);

  typedef enum int {
    FAR_PAM16,
    FAR_PAM2,
    FAR_SILENT
  } far_mode_t;

  // Knobs. With follow_state set the partner runs the start-up timeline
  // against our train_state and mode is ignored.
  far_mode_t mode = FAR_PAM16;
  bit follow_state = 1'b0;

  int unsigned state = SEED;
  longint unsigned beats = 0;
  far_mode_t mode_now;

  // Partner precoder, in the formats of our own: Q4.14 taps on Q5.5 values.
  // It precodes PAM16 only, and a silent beat puts 0 into its history.
  localparam int TAPS = `SEC_THP_TAPS;
  bit precode = 1'b0;
  int precoder_taps[`SEC_PAIRS][TAPS];
  int history[`SEC_PAIRS][TAPS];
  int fold_count[`SEC_PAIRS];

  function automatic int unsigned next_state(int unsigned value);
    value ^= value << 13;
    value ^= value >> 17;
    value ^= value << 5;
    return value;
  endfunction

  task automatic reseed(int unsigned seed);
    state = (seed == 0) ? 32'h1 : seed;
  endtask

  // Lines of <pair> <tap 1 to 24> <Q4.14 code>, decimal
  task automatic load_precoder(string path);
    int fd, pair, tap, value, line_number;
    string line;
    foreach (precoder_taps[p, k]) precoder_taps[p][k] = 0;
    fd = $fopen(path, "r");
    if (fd == 0) $fatal(1, "far-end model: cannot open %s", path);
    line_number = 0;
    while ($fgets(
        line, fd
    ) != 0) begin
      line_number++;
      if (line.len() < 2 || line[0] == "#") continue;
      if ($sscanf(
              line, "%d %d %d", pair, tap, value
          ) != 3 || pair < 0 || pair >= `SEC_PAIRS || tap < 1 || tap > TAPS)
        $fatal(1, "far-end model: %s line %0d not understood", path, line_number);
      precoder_taps[pair][tap-1] = value;
    end
    $fclose(fd);
    clear_precoder();
  endtask

  task automatic clear_precoder();
    foreach (history[p, k]) history[p][k] = 0;
  endtask

  // The partner is silent in our CANCEL turn and transmits in our QUIET turn
  function automatic far_mode_t partner_mode(logic [`SEC_STATE_W-1:0] ours);
    case (ours)
      `SEC_ST_CANCEL:   return FAR_SILENT;
      `SEC_ST_EQUALIZE: return FAR_PAM2;
      `SEC_ST_EXCHANGE: return FAR_PAM2;
      default:          return FAR_PAM16;
    endcase
  endfunction

  always_comb begin
    mode_now = follow_state ? partner_mode(train_state) : mode;
    for (int p = 0; p < `SEC_PAIRS; p++) begin
      case (mode_now)
        FAR_PAM16: levels[p] = `SEC_LEVEL_W'(2 * int'(state[8*p+:4]) - 15);
        FAR_PAM2:  levels[p] = state[8*p+4] ? `SEC_LEVEL_W'(9) : -`SEC_LEVEL_W'(9);
        default:   levels[p] = '0;
      endcase
    end
  end

  // v = mod32(a - sum P v), and the modulo count k with u = a + 32 k
  always_comb begin
    for (int p = 0; p < `SEC_PAIRS; p++) begin
      longint total, exact;
      total = longint'(levels[p]) <<< (`SEC_FB_COEF_FRAC + `SEC_THP_FRAC);
      for (int k = 0; k < TAPS; k++) total -= longint'(precoder_taps[p][k]) * history[p][k];
      exact = total >>> `SEC_FB_COEF_FRAC;
      if (precode && mode_now == FAR_PAM16) begin
        words[p] = `SEC_TXDAC_W'(exact);
        fold_count[p] = int'((longint'(words[p]) - exact) >>> `SEC_TXDAC_W);
      end else begin
        words[p] = `SEC_TXDAC_W'(longint'(levels[p]) <<< `SEC_THP_FRAC);
        fold_count[p] = 0;
      end
    end
  end

  always @(posedge clk) begin
    if (step) begin
      state <= next_state(state);
      beats <= beats + 1;
      for (int p = 0; p < `SEC_PAIRS; p++) begin
        for (int k = TAPS - 1; k > 0; k--) history[p][k] <= history[p][k-1];
        history[p][0] <= int'(words[p]);
      end
    end
  end

endmodule
