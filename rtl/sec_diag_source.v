// Diagnostics packet source. A start pulse sends the header beat and then one
// beat per snapshot word, read ahead from the buffer into a four-entry queue.
// Under readyLatency 1 and readyAllowance 2 a beat may go out in cycle c only
// if ready was high in c - 1 or c - 2, and the sink takes every beat driven,
// so the output register loads from the queue whenever that window is open.

`include "sec_defs.vh"

module sec_diag_source #(
    parameter WORD_CNT_W = 7
) (
    input wire clk,
    input wire reset,

    input  wire                  start,
    input  wire [          63:0] header,
    input  wire [WORD_CNT_W-1:0] words,
    input  wire [           1:0] empty,
    output wire                  last_sent,

    output wire                  rd_en,
    output wire [WORD_CNT_W-1:0] rd_word,
    input  wire [          71:0] rd_data,

    output wire [ `SEC_DIAG_DATA_W-1:0] m_diag_data,
    output wire                         m_diag_valid,
    input  wire                         m_diag_ready,
    output wire                         m_diag_startofpacket,
    output wire                         m_diag_endofpacket,
    output wire [`SEC_DIAG_EMPTY_W-1:0] m_diag_empty
);

  localparam COEF_W = `SEC_COEF_W;
  localparam SLOTS = 4;
  localparam WORD_W = SLOTS * COEF_W;
  localparam SYMBOL_W = 32;
  localparam DATA_W = `SEC_DIAG_DATA_W;
  localparam EMPTY_W = `SEC_DIAG_EMPTY_W;
  localparam QUEUE_DEPTH = 4;
  localparam PTR_W = 2;
  localparam FILL_W = 3;
  localparam ENTRY_W = WORD_W + 2;
  localparam [FILL_W-1:0] QUEUE_FULL = QUEUE_DEPTH;

  // Issue
  // Entry 0 of a packet is the header, entry i from 1 on is buffer word i - 1.
  reg active_reg;
  reg active_next;
  reg [WORD_CNT_W-1:0] issue_reg;
  reg [WORD_CNT_W-1:0] issue_next;
  reg [WORD_CNT_W-1:0] words_reg;
  reg [EMPTY_W-1:0] empty_reg;
  reg [63:0] header_reg;

  // Fetch stage, one cycle behind the issue
  reg fetch_valid_reg;
  reg fetch_header_reg;
  reg fetch_last_reg;

  // Queue
  reg [ENTRY_W-1:0] queue_reg[0:QUEUE_DEPTH-1];
  reg [PTR_W-1:0] write_ptr_reg;
  reg [PTR_W-1:0] write_ptr_next;
  reg [PTR_W-1:0] read_ptr_reg;
  reg [PTR_W-1:0] read_ptr_next;
  reg [FILL_W-1:0] count_reg;
  reg [FILL_W-1:0] count_next;
  reg [FILL_W-1:0] claimed_reg;
  reg [FILL_W-1:0] claimed_next;

  // Output beat
  reg ready_last_reg;
  reg out_valid_reg;
  reg out_valid_next;
  reg out_sop_reg;
  reg out_eop_reg;
  reg [EMPTY_W-1:0] out_empty_reg;
  reg [DATA_W-1:0] out_data_reg;

  wire issue = active_reg && (claimed_reg != QUEUE_FULL);
  wire issue_header = (issue_reg == {WORD_CNT_W{1'b0}});
  wire issue_last = (issue_reg == words_reg);
  wire [WORD_CNT_W-1:0] issue_word = issue_reg - 1'b1;

  // The window test reads the port ready directly into the load decision.
  wire ready_window = m_diag_ready || ready_last_reg;
  wire queue_ready = (count_reg != {FILL_W{1'b0}});
  wire load = ready_window && queue_ready;

  wire [ENTRY_W-1:0] head = queue_reg[read_ptr_reg];
  wire head_header = head[ENTRY_W-1];
  wire head_last = head[ENTRY_W-2];
  wire [WORD_W-1:0] head_word = head[WORD_W-1:0];

  wire [WORD_W-1:0] fetch_word = fetch_header_reg ? {8'd0, header_reg} : rd_data;

  // Issue control
  always @* begin
    active_next = active_reg;
    issue_next  = issue_reg;
    if (start) begin
      active_next = 1'b1;
      issue_next  = {WORD_CNT_W{1'b0}};
    end else if (issue) begin
      issue_next = issue_reg + 1'b1;
      if (issue_last) active_next = 1'b0;
    end
  end

  // Queue control
  always @* begin
    write_ptr_next = write_ptr_reg;
    read_ptr_next  = read_ptr_reg;
    if (fetch_valid_reg) write_ptr_next = write_ptr_reg + 1'b1;
    if (load) read_ptr_next = read_ptr_reg + 1'b1;

    count_next   = count_reg + {{(FILL_W - 1) {1'b0}}, fetch_valid_reg} -
        {{(FILL_W - 1) {1'b0}}, load};
    claimed_next = claimed_reg + {{(FILL_W - 1) {1'b0}}, issue} - {{(FILL_W - 1) {1'b0}}, load};
    out_valid_next = load;
  end

  always @(posedge clk) begin
    if (reset) begin
      active_reg <= 1'b0;
      issue_reg <= {WORD_CNT_W{1'b0}};
      fetch_valid_reg <= 1'b0;
      write_ptr_reg <= {PTR_W{1'b0}};
      read_ptr_reg <= {PTR_W{1'b0}};
      count_reg <= {FILL_W{1'b0}};
      claimed_reg <= {FILL_W{1'b0}};
      ready_last_reg <= 1'b0;
      out_valid_reg <= 1'b0;
      out_sop_reg <= 1'b0;
      out_eop_reg <= 1'b0;
      out_empty_reg <= {EMPTY_W{1'b0}};
    end else begin
      active_reg <= active_next;
      issue_reg <= issue_next;
      fetch_valid_reg <= issue;
      write_ptr_reg <= write_ptr_next;
      read_ptr_reg <= read_ptr_next;
      count_reg <= count_next;
      claimed_reg <= claimed_next;
      ready_last_reg <= m_diag_ready;
      out_valid_reg <= out_valid_next;
      if (load) begin
        out_sop_reg   <= head_header;
        out_eop_reg   <= head_last;
        out_empty_reg <= head_last ? empty_reg : {EMPTY_W{1'b0}};
      end
    end
  end

  // Packet fields and queue storage
  integer slot;

  always @(posedge clk) begin
    if (start) begin
      header_reg <= header;
      words_reg  <= words;
      empty_reg  <= empty;
    end

    fetch_header_reg <= issue_header;
    fetch_last_reg   <= issue_last;
    if (fetch_valid_reg) queue_reg[write_ptr_reg] <= {fetch_header_reg, fetch_last_reg, fetch_word};

    if (load) begin
      if (head_header) out_data_reg <= {head_word[63:0], {(DATA_W - 64) {1'b0}}};
      else
        for (slot = 0; slot < SLOTS; slot = slot + 1)
        out_data_reg[DATA_W-SYMBOL_W*slot-1-:SYMBOL_W] <= {
          {(SYMBOL_W - COEF_W) {head_word[WORD_W-COEF_W*slot-1]}},
          head_word[WORD_W-COEF_W*slot-1-:COEF_W]
        };
    end
  end

  assign last_sent = out_valid_reg && out_eop_reg;
  assign rd_en = issue && !issue_header;
  assign rd_word = issue_word;

  assign m_diag_valid = out_valid_reg;
  assign m_diag_data = out_data_reg;
  assign m_diag_startofpacket = out_sop_reg;
  assign m_diag_endofpacket = out_eop_reg;
  assign m_diag_empty = out_empty_reg;

endmodule
