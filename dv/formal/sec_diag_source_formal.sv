// Formal harness for sec_diag_source: beat order, ready window and progress
`include "sec_defs.vh"

module sec_diag_source_formal (
    input wire clk
);

  localparam WORD_CNT_W = 3;
  localparam COEF_W = `SEC_COEF_W;
  localparam DATA_W = `SEC_DIAG_DATA_W;
  localparam EMPTY_W = `SEC_DIAG_EMPTY_W;
  localparam SYMBOL_W = 32;
  localparam STALL_MAX = 6;

  // Free inputs
  (* anyseq *) wire reset;
  (* anyseq *) wire start;
  (* anyseq *) wire m_diag_ready;
  (* anyseq *) wire [WORD_CNT_W-1:0] words;
  (* anyseq *) wire [EMPTY_W-1:0] empty;
  (* anyconst *) wire [63:0] header;
  (* anyconst *) wire [COEF_W-1:0] key;

  wire last_sent;
  wire rd_en;
  wire [WORD_CNT_W-1:0] rd_word;
  reg [71:0] rd_data;
  wire [DATA_W-1:0] m_diag_data;
  wire m_diag_valid;
  wire m_diag_startofpacket;
  wire m_diag_endofpacket;
  wire [EMPTY_W-1:0] m_diag_empty;

  sec_diag_source #(
      .WORD_CNT_W(WORD_CNT_W)
  ) dut (
      .clk                 (clk),
      .reset               (reset),
      .start               (start),
      .header              (header),
      .words               (words),
      .empty               (empty),
      .last_sent           (last_sent),
      .rd_en               (rd_en),
      .rd_word             (rd_word),
      .rd_data             (rd_data),
      .m_diag_data         (m_diag_data),
      .m_diag_valid        (m_diag_valid),
      .m_diag_ready        (m_diag_ready),
      .m_diag_startofpacket(m_diag_startofpacket),
      .m_diag_endofpacket  (m_diag_endofpacket),
      .m_diag_empty        (m_diag_empty)
  );

  // Slot s of buffer word w holds key ^ (4w + s), read one cycle after its address
  reg [WORD_CNT_W-1:0] rd_word_reg;
  integer slot;

  always @(posedge clk) rd_word_reg <= rd_word;

  always @(*)
    for (slot = 0; slot < 4; slot = slot + 1)
      rd_data[71-COEF_W*slot-:COEF_W] = key ^ ({rd_word_reg, 2'b00} + slot);

  // Packet in flight and the beat expected next
  reg started = 1'b0;
  reg reset_last = 1'b1;
  reg [2:0] ready_past = 3'b000;
  reg busy;
  reg [WORD_CNT_W:0] beat;
  reg [WORD_CNT_W-1:0] words_held;
  reg [EMPTY_W-1:0] empty_held;
  reg [3:0] stall;

  // sec_diag starts a packet with one word or more, once the last one has gone out
  always @(*) begin
    if (!started) assume (reset);
    if (start && !reset) assume (!busy);
    if (start) assume (words != 0);
  end

  always @(posedge clk) begin
    started <= 1'b1;
    reset_last <= reset;
    ready_past <= {ready_past[1:0], m_diag_ready};
    if (reset) begin
      busy  <= 1'b0;
      beat  <= 0;
      stall <= 0;
    end else begin
      if (start) begin
        busy <= 1'b1;
        beat <= 0;
        words_held <= words;
        empty_held <= empty;
      end
      if (m_diag_valid) begin
        beat <= beat + 1'b1;
        if (m_diag_endofpacket) busy <= 1'b0;
      end
      if (busy && !m_diag_valid && m_diag_ready && ready_past[0]) stall <= stall + 1'b1;
      else stall <= 0;
    end
  end

  // Expected beat
  reg [DATA_W-1:0] expected;
  reg [COEF_W-1:0] value;

  always @(*) begin
    expected = 0;
    value = 0;
    if (beat == 0) expected = {header, {(DATA_W - 64) {1'b0}}};
    else
      for (slot = 0; slot < 4; slot = slot + 1) begin
        value = key ^ ({beat[WORD_CNT_W-1:0] - 1'b1, 2'b00} + slot);
        expected[DATA_W-SYMBOL_W*slot-1-:SYMBOL_W] = {{(SYMBOL_W - COEF_W) {value[COEF_W-1]}}, value};
      end
  end

  always @(*)
    if (started && !reset && !reset_last) begin
      // a beat needs ready in one of the two cycles before it
      if (m_diag_valid) assert (ready_past[0] || ready_past[1]);

      // beats come only inside a packet, in order, with its framing
      if (m_diag_valid) begin
        assert (busy);
        assert (m_diag_data == expected);
        assert (m_diag_startofpacket == (beat == 0));
        assert (m_diag_endofpacket == (beat == {1'b0, words_held}));
        assert (m_diag_empty == (m_diag_endofpacket ? empty_held : {EMPTY_W{1'b0}}));
      end
      assert (last_sent == (m_diag_valid && m_diag_endofpacket));

      // a packet never stalls while the sink keeps ready high
      assert (stall < STALL_MAX);

      // a long packet ends with the sink pausing in the middle
      cover (m_diag_valid && m_diag_endofpacket && words_held > 2 && !ready_past[2]);
    end

endmodule
