// Four-pair cable: insertion loss, FEXT, echo and NEXT, in ADC units
module sec_cable_model #(
    parameter int MAX_IL_TAPS   = 64,
    parameter int MAX_ECHO_TAPS = 512,
    parameter int MAX_NEXT_TAPS = 256,
    parameter int HISTORY       = 1024
) (
    input  logic                                      clk,
    input  logic                                      step,
    input  logic signed [           `SEC_TXDAC_W-1:0] far_words  [`SEC_PAIRS],
    input  logic        [           `SEC_PHASE_W-1:0] phase,
    input  int                                        slip,
    input  logic                                      tx_valid,
    input  logic        [`SEC_PAIRS*`SEC_TXDAC_W-1:0] tx_data,
    output longint                                    line_signal[`SEC_PAIRS]
);

  localparam int PAIRS = `SEC_PAIRS;
  localparam int PHASES = 1 << `SEC_PHASE_W;

  // Responses in ADC LSB per level unit, scaled by 2^shift
  int shift = 0;
  int il_taps = 0;
  int echo_taps = 0;
  int next_taps = 0;
  int round_trip = 8;

  // Flat dynamic arrays, so that loading and clearing are not unrolled
  int il[];
  int fext[];
  int echo[];
  int next[];

  function automatic int il_index(int p, int ph, int k);
    return (p * PHASES + ph) * MAX_IL_TAPS + k;
  endfunction

  function automatic int fext_index(int q, int p, int ph, int k);
    return ((q * PAIRS + p) * PHASES + ph) * MAX_IL_TAPS + k;
  endfunction

  function automatic int echo_index(int p, int k);
    return p * MAX_ECHO_TAPS + k;
  endfunction

  function automatic int next_index(int q, int p, int k);
    return (q * PAIRS + p) * MAX_NEXT_TAPS + k;
  endfunction

  // Knobs
  bit use_far = 1'b1;
  bit use_fext = 1'b1;
  bit use_echo = 1'b1;
  bit use_next = 1'b1;

  int far_history[];
  int line_history[];
  int line_word[PAIRS];

  initial begin
    il = new[PAIRS * PHASES * MAX_IL_TAPS];
    fext = new[PAIRS * PAIRS * PHASES * MAX_IL_TAPS];
    echo = new[PAIRS * MAX_ECHO_TAPS];
    next = new[PAIRS * PAIRS * MAX_NEXT_TAPS];
    far_history = new[PAIRS * HISTORY];
    line_history = new[PAIRS * HISTORY];
  end
  longint unsigned beats = 0;

  // Response file
  task automatic load(string path);
    int fd, code, a, b, c, d, e, v, line_number;
    string line, kind;
    il = new[PAIRS * PHASES * MAX_IL_TAPS];
    fext = new[PAIRS * PAIRS * PHASES * MAX_IL_TAPS];
    echo = new[PAIRS * MAX_ECHO_TAPS];
    next = new[PAIRS * PAIRS * MAX_NEXT_TAPS];
    il_taps = 0;
    echo_taps = 0;
    next_taps = 0;
    fd = $fopen(path, "r");
    if (fd == 0) $fatal(1, "cable model: cannot open %s", path);
    line_number = 0;
    while ($fgets(
        line, fd
    ) != 0) begin
      line_number++;
      if (line.len() == 0 || line[0] == "#" || line[0] == "\n") continue;
      code = $sscanf(line, "%s", kind);
      case (kind)
        "shift": code = $sscanf(line, "%s %d", kind, shift) - 1;
        "round_trip": code = $sscanf(line, "%s %d", kind, round_trip) - 1;
        "il": begin
          code = $sscanf(line, "%s %d %d %d %d", kind, a, b, c, v) - 4;
          if (code == 1 && c < MAX_IL_TAPS) begin
            il[il_index(a, b, c)] = v;
            if (c >= il_taps) il_taps = c + 1;
          end else code = 0;
        end
        "fext": begin
          code = $sscanf(line, "%s %d %d %d %d %d", kind, a, b, c, d, v) - 5;
          if (code == 1 && d < MAX_IL_TAPS) begin
            fext[fext_index(a, b, c, d)] = v;
            if (d >= il_taps) il_taps = d + 1;
          end else code = 0;
        end
        "echo": begin
          code = $sscanf(line, "%s %d %d %d", kind, a, b, v) - 3;
          if (code == 1 && b < MAX_ECHO_TAPS) begin
            echo[echo_index(a, b)] = v;
            if (b >= echo_taps) echo_taps = b + 1;
          end else code = 0;
        end
        "next": begin
          code = $sscanf(line, "%s %d %d %d %d", kind, a, b, c, v) - 4;
          if (code == 1 && c < MAX_NEXT_TAPS) begin
            next[next_index(a, b, c)] = v;
            if (c >= next_taps) next_taps = c + 1;
          end else code = 0;
        end
        default: code = 0;
      endcase
      if (code != 1) $fatal(1, "cable model: %s line %0d not understood", path, line_number);
    end
    $fclose(fd);
    if (round_trip + echo_taps > HISTORY || round_trip + next_taps > HISTORY)
      $fatal(1, "cable model: responses longer than the history");
  endtask

  // Drops echo and NEXT past the given tap counts, so a build with fewer
  // taps sees a line it can cancel completely
  task automatic truncate(int echo_count, int next_count);
    for (int p = 0; p < PAIRS; p++) begin
      for (int k = echo_count; k < MAX_ECHO_TAPS; k++) echo[echo_index(p, k)] = 0;
      for (int q = 0; q < PAIRS; q++)
      for (int k = next_count; k < MAX_NEXT_TAPS; k++) next[next_index(q, p, k)] = 0;
    end
    if (echo_taps > echo_count) echo_taps = echo_count;
    if (next_taps > next_count) next_taps = next_count;
  endtask

  // Replaces the far-end response by one tap of the same value at every phase
  task automatic far_single_tap(int tap, int value);
    il = new[PAIRS * PHASES * MAX_IL_TAPS];
    for (int p = 0; p < PAIRS; p++)
      for (int ph = 0; ph < PHASES; ph++) il[il_index(p, ph, tap)] = value;
    il_taps = tap + 1;
  endtask

  task automatic clear_history();
    far_history  = new[PAIRS * HISTORY];
    line_history = new[PAIRS * HISTORY];
    foreach (line_word[p]) line_word[p] = 0;
  endtask

  function automatic int slot(int p, longint unsigned beat, int back);
    return p * HISTORY + int'((beat + HISTORY - back) % HISTORY);
  endfunction

  // Sum for the beat now being sent, the far-end level of this beat included.
  // A slip of s symbols samples the far end s symbols later, and a later
  // sample than the newest far-end level cannot be formed.
  function automatic longint sum_pair(int p);
    longint total;
    total = 0;
    if (slip > 0 && (use_far || use_fext))
      $fatal(1, "cable model: sampling phase slipped %0d symbols past the far end", slip);
    for (int k = 0; k < il_taps; k++) begin
      if (use_far)
        total += longint'(il[il_index(p, phase, k)]) * far_history[slot(p, beats, k-slip)];
      if (use_fext)
        for (int q = 0; q < PAIRS; q++)
        if (q != p) begin
          longint coupling = longint'(fext[fext_index(q, p, phase, k)]);
          total += coupling * far_history[slot(q, beats, k-slip)];
        end
    end
    if (use_echo)
      for (int k = 0; k < echo_taps; k++)
      total += longint'(echo[echo_index(p, k)]) * line_history[slot(p, beats, round_trip+k)];
    if (use_next)
      for (int q = 0; q < PAIRS; q++)
      if (q != p)
        for (int k = 0; k < next_taps; k++)
        total += longint'(next[next_index(q, p, k)]) * line_history[slot(q, beats, round_trip+k)];
    return total;
  endfunction

  // Line-driver words arrive on m_txdac; a beat without one leaves the line silent.
  always @(posedge clk) begin
    if (tx_valid)
      for (int p = 0; p < PAIRS; p++)
      line_word[p] <= int'($signed(tx_data[`SEC_TXDAC_W*p+:`SEC_TXDAC_W]));

    if (step) begin
      for (int p = 0; p < PAIRS; p++) begin
        far_history[slot(p, beats, 0)] = int'(far_words[p]);
        line_history[slot(p, beats, 0)] = tx_valid ?
            int'($signed(tx_data[`SEC_TXDAC_W*p+:`SEC_TXDAC_W])) : line_word[p];
        line_word[p] <= 0;
      end
      for (int p = 0; p < PAIRS; p++) line_signal[p] <= sum_pair(p);
      beats <= beats + 1;
    end
  end

endmodule
