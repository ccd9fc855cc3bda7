// Avalon-ST packet sink with ready, readyLatency 1 and readyAllowance 2
module sec_avst_ready_sink #(
    parameter int DATA_W  = 128,
    parameter int EMPTY_W = 2,
    parameter int SEED    = 7
) (
    input  logic               clk,
    input  logic               reset,
    input  logic [ DATA_W-1:0] data,
    input  logic               valid,
    output logic               ready,
    input  logic               startofpacket,
    input  logic               endofpacket,
    input  logic [EMPTY_W-1:0] empty
);

  localparam int READY_LATENCY = 1;
  localparam int READY_ALLOWANCE = 2;
  localparam int SYMBOLS = 4;
  localparam int SYMBOL_W = DATA_W / SYMBOLS;

  // Knobs
  // ready_pattern 0 draws ready at random with backpressure_percent, 1 toggles
  // it every cycle, 2 raises it for one cycle in every four.
  int unsigned backpressure_percent = 30;
  int unsigned ready_pattern = 0;
  int unsigned packets_expected = 0;

  // Headers the next packets must carry, in order, when the test gives them
  logic [SYMBOL_W-1:0] expected_headers[$];

  // Results
  int unsigned errors = 0;
  int unsigned beats = 0;
  int unsigned packets = 0;
  logic [DATA_W-1:0] packet_data[$];
  int unsigned packet_empty[$];
  int unsigned packet_length[$];
  logic [SYMBOL_W-1:0] packet_header[$];
  longint unsigned packet_end_cycle[$];

  longint unsigned cycle = 0;
  logic [READY_ALLOWANCE:1] ready_history = '0;
  logic reset_before = 1'b0;
  bit in_packet = 1'b0;
  int unsigned open_length = 0;
  int unsigned open_count = 0;
  int unsigned lfsr = SEED;

  function automatic bit next_ready();
    case (ready_pattern)
      1: return !ready;
      2: return cycle % 4 == 0;
      default: return !coin(backpressure_percent);
    endcase
  endfunction

  function automatic bit coin(int unsigned percent);
    lfsr ^= lfsr << 13;
    lfsr ^= lfsr >> 17;
    lfsr ^= lfsr << 5;
    return (lfsr % 100) < percent;
  endfunction

  function automatic logic [SYMBOL_W-1:0] symbol(logic [DATA_W-1:0] word, int index);
    return word[DATA_W-1-SYMBOL_W*index-:SYMBOL_W];
  endfunction

  // Beats of a snapshot packet with COUNT symbols of payload
  function automatic int unsigned packet_beats(int unsigned count);
    return 1 + (count + SYMBOLS - 1) / SYMBOLS;
  endfunction

  task automatic fail(string what);
    errors++;
    $error("m_diag sink, cycle %0d: %s", cycle, what);
  endtask

  task automatic clear();
    packet_data.delete();
    packet_empty.delete();
    packet_length.delete();
    packet_header.delete();
    packet_end_cycle.delete();
  endtask

  // Header of a snapshot: symbol 0 holds PAIR, COUNT and FIRST, symbol 1
  // the first sample, symbols 2 and 3 zero
  task automatic header_check(logic [DATA_W-1:0] word);
    logic [SYMBOL_W-1:0] header = symbol(word, 0);
    if ((header & ~32'h3_1FF_01FF) != 0) fail($sformatf("header %h sets reserved bits", header));
    if (symbol(word, 2) != 0 || symbol(word, 3) != 0)
      fail($sformatf("header symbols 2 and 3 read %h %h", symbol(word, 2), symbol(word, 3)));
    if (header[24:16] == 0) fail("header carries a COUNT of 0");
    if (expected_headers.size() != 0) begin
      logic [SYMBOL_W-1:0] expected = expected_headers.pop_front();
      if (header !== expected) fail($sformatf("header %h, expected %h", header, expected));
    end
  endtask

  // The last beat carries exactly the symbols left over and zero after them
  task automatic last_beat_check(logic [DATA_W-1:0] word, int unsigned length, int unsigned count,
                                 logic [EMPTY_W-1:0] empty_seen);
    int unsigned expected_empty = (SYMBOLS - count % SYMBOLS) % SYMBOLS;
    if (length != packet_beats(count))
      fail($sformatf("packet of %0d beats for COUNT %0d, expected %0d", length, count,
                     packet_beats(count)));
    if (length < 2) return;
    if (empty_seen != expected_empty)
      fail($sformatf("empty %0d on the last beat for COUNT %0d, expected %0d", empty_seen, count,
                     expected_empty));
    for (int s = SYMBOLS - expected_empty; s < SYMBOLS; s++)
      if (symbol(word, s) != 0) fail($sformatf("unused symbol %0d reads %h", s, symbol(word, s)));
  endtask

  initial ready = 1'b0;

  // A beat in cycle c is legal when c is a ready cycle (ready high in
  // c - READY_LATENCY) or one of the READY_ALLOWANCE cycles from the one in
  // which ready fell. With latency 1 and allowance 2 both come to ready high
  // in c - 1 or c - 2.
  always @(posedge clk) begin
    cycle <= cycle + 1;
    ready_history <= {ready_history[READY_ALLOWANCE-1:1], ready};
    ready <= !reset && next_ready();
    reset_before <= reset;

    // The source's valid is registered and shows reset from the cycle after
    // it is sampled. A beat in the first reset cycle is dropped.
    if (reset) begin
      in_packet   <= 1'b0;
      open_length <= 0;
      if (valid && reset_before) fail("valid during reset");
    end else if ($isunknown(valid)) begin
      fail("valid unknown");
    end else if (valid) begin
      beats <= beats + 1;
      if ($isunknown({data, startofpacket, endofpacket, empty})) fail("beat carries unknown bits");
      if (ready_history == '0) fail("beat outside the ready cycles and the allowance");
      if (!in_packet && !startofpacket) fail("beat outside a packet");
      if (in_packet && startofpacket) fail("startofpacket inside a packet");
      if (!endofpacket && empty != '0) fail("empty set on a beat that is not the last");
      if (!in_packet && startofpacket && packets_expected == 0)
        fail("packet sent without a request");
      packet_data.push_back(data);
      if (startofpacket && !in_packet) begin
        if (packets_expected != 0) packets_expected--;
        header_check(data);
        packet_header.push_back(symbol(data, 0));
        open_count = symbol(data, 0) >> 16 & 32'h1FF;
      end
      if (endofpacket) begin
        last_beat_check(data, open_length + 1, open_count, empty);
        in_packet <= 1'b0;
        packets   <= packets + 1;
        packet_empty.push_back(empty);
        packet_length.push_back(open_length + 1);
        packet_end_cycle.push_back(cycle);
        open_length <= 0;
      end else begin
        in_packet   <= 1'b1;
        open_length <= open_length + 1;
        if (open_length + 1 >= packet_beats(open_count)) fail("packet runs past its COUNT");
      end
    end
  end

endmodule
