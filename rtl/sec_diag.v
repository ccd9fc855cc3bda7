// Echo snapshot capture and its packet. A capture command holds the chosen
// pair's echo updates, waits for the first group read that lands on FIRST mod
// 8, and takes one tap from each read after it, four coefficients to a buffer
// word. The hold has to cover the decision cycles of exactly the captured
// samples, which come two cycles before their reads, so sec_adapt marks each
// decision cycle one cycle ahead and we count the marks. sec_diag_source sends
// the packet once the last word is in.

`include "sec_defs.vh"

module sec_diag #(
    parameter ECHO_TAPS = `SEC_ECHO_TAPS
) (
    input wire clk,
    input wire reset,

    input wire [8:0] cfg_capture_first,
    input wire [8:0] cfg_capture_count,
    input wire [1:0] cfg_capture_pair,
    input wire       cmd_capture,

    input wire                                                           cap_ahead,
    input wire                                                           cap_valid,
    input wire [                                                   31:0] cap_index,
    // The guard bits of the live values are not part of a snapshot
    /* verilator lint_off UNUSEDSIGNAL */
    input wire [`SEC_PAIRS*ECHO_TAPS/`SEC_UPDATE_GROUPS*`SEC_LIVE_W-1:0] echo_grp_rd_data,
    /* verilator lint_on UNUSEDSIGNAL */

    output wire [`SEC_PAIRS-1:0] diag_hold,
    output wire                  capture_busy,
    output wire                  capture_done,

    output wire [ `SEC_DIAG_DATA_W-1:0] m_diag_data,
    output wire                         m_diag_valid,
    input  wire                         m_diag_ready,
    output wire                         m_diag_startofpacket,
    output wire                         m_diag_endofpacket,
    output wire [`SEC_DIAG_EMPTY_W-1:0] m_diag_empty
);

  localparam PAIRS = `SEC_PAIRS;
  localparam GROUPS = `SEC_UPDATE_GROUPS;
  localparam GROUP = ECHO_TAPS / GROUPS;
  localparam LIVE_W = `SEC_LIVE_W;
  localparam COEF_W = `SEC_COEF_W;
  localparam GUARD_W = `SEC_GUARD_W;
  localparam FIELD_W = 9;
  localparam INDEX_W = 32;
  localparam PAIR_W = 2;
  localparam ENTRY_W = $clog2(GROUP);
  localparam ENTRY_SPAN = 1 << ENTRY_W;
  localparam SELECT_W = PAIR_W + ENTRY_W;
  localparam SLOTS = 4;
  localparam WORD_W = SLOTS * COEF_W;
  localparam WORDS = (ECHO_TAPS + SLOTS - 1) / SLOTS;
  localparam WORD_CNT_W = FIELD_W - 2;

  // Snapshot buffer
  // The words alternate between two banks so that each array stays under
  // the 4,096-bit limit of synthesis (two 40 x 72 at full size). That holds
  // up to 448 taps.
  localparam BANK_DEPTH = (WORDS + 1) / 2;
  localparam BANK_ADDR_W = $clog2(BANK_DEPTH);

  // The first eligible read is presented SETTLE cycles after the command. We
  // judge each decision cycle one cycle early and its read comes one cycle
  // after it, so the search opens SETTLE - 2 cycles after the command.
  localparam SETTLE_LOAD = `SEC_CAPTURE_SETTLE - 3;

  // The first decision cycle after reset is that of sample -31
  localparam integer FIRST_SAMPLE = -`SEC_FFE_PRE - `SEC_EF_LEAD;
  localparam [INDEX_W-1:0] FIRST_SAMPLE_INDEX = FIRST_SAMPLE;
  localparam [2:0] FIRST_SAMPLE_GROUP = FIRST_SAMPLE_INDEX[2:0];

  localparam integer TAPS_LAST = ECHO_TAPS - 1;
  localparam integer TAPS_ALL = ECHO_TAPS;
  localparam [FIELD_W-1:0] LAST_TAP = TAPS_LAST[FIELD_W-1:0];
  localparam [FIELD_W-1:0] TAPS_FIELD = TAPS_ALL[FIELD_W-1:0];

  localparam STATE_W = 2;
  localparam [STATE_W-1:0] ST_IDLE = 2'd0;
  localparam [STATE_W-1:0] ST_ARM = 2'd1;
  localparam [STATE_W-1:0] ST_CAPTURE = 2'd2;
  localparam [STATE_W-1:0] ST_SEND = 2'd3;

  reg [STATE_W-1:0] state_reg;
  reg [STATE_W-1:0] state_next;
  reg busy_reg;
  reg busy_next;
  reg done_reg;
  reg [PAIRS-1:0] hold_reg;
  reg [PAIRS-1:0] hold_next;
  reg [FIELD_W-1:0] hold_left_reg;
  reg [FIELD_W-1:0] hold_left_next;
  reg hold_release_reg;
  reg [1:0] settle_reg;
  reg [1:0] settle_next;
  reg [2:0] start_pipe_reg;
  reg collect_reg;
  reg collect_next;
  reg [FIELD_W-1:0] collect_left_reg;
  reg [FIELD_W-1:0] collect_left_next;
  reg [FIELD_W-1:0] tap_reg;
  reg [FIELD_W-1:0] tap_next;
  reg [1:0] slot_reg;
  reg [1:0] slot_next;
  reg coef_valid_reg;
  reg coef_last_reg;
  reg [1:0] coef_slot_reg;
  reg [COEF_W-1:0] coef_reg;
  reg [WORD_W-1:0] pack_reg;
  reg [WORD_W-1:0] pack_next;
  reg [WORD_CNT_W-1:0] write_word_reg;
  reg [WORD_CNT_W-1:0] write_word_next;
  reg send_start_reg;

  // Snapshot settings as the command found them
  reg [FIELD_W-1:0] first_reg;
  reg [FIELD_W-1:0] count_reg;
  reg [PAIR_W-1:0] pair_reg;
  reg [INDEX_W-1:0] start_index_reg;

  // Group of the sample decided in the next marked cycle
  reg [2:0] ahead_group_reg;

  wire take_command = cmd_capture && (state_reg == ST_IDLE);
  wire last_sent;

  // Effective settings
  wire [FIELD_W-1:0] first_effective = (cfg_capture_first >= TAPS_FIELD) ?
      {FIELD_W{1'b0}} : cfg_capture_first;
  wire [FIELD_W-1:0] count_effective = (cfg_capture_count == {FIELD_W{1'b0}}) ?
      {{(FIELD_W - 1) {1'b0}}, 1'b1} :
      ((cfg_capture_count > TAPS_FIELD) ? TAPS_FIELD : cfg_capture_count);

  // Coming decision cycle
  wire search_open = (state_reg == ST_ARM) && (settle_reg == 2'd0);
  wire found = search_open && cap_ahead && (ahead_group_reg == first_reg[2:0]);

  // The marked cycle decides the last held sample
  wire hold_last = found ? (count_reg == {{(FIELD_W - 1) {1'b0}}, 1'b1}) :
      (cap_ahead && hold_left_reg == {{(FIELD_W - 1) {1'b0}}, 1'b1});

  wire take = collect_reg && cap_valid;
  wire take_last = take && (collect_left_reg == {FIELD_W{1'b0}});
  wire word_done = coef_valid_reg && (coef_slot_reg == 2'd3 || coef_last_reg);

  // Tap select
  // Entry i of pair p carries tap 8i + g of the group g that was read.
  wire [COEF_W-1:0] entry_coef[0:PAIRS*ENTRY_SPAN-1];

  genvar pair;
  genvar entry;
  generate
    for (pair = 0; pair < PAIRS; pair = pair + 1) begin : g_pair
      for (entry = 0; entry < ENTRY_SPAN; entry = entry + 1) begin : g_entry
        if (entry < GROUP) begin : g_live
          assign entry_coef[pair*ENTRY_SPAN+entry] =
              echo_grp_rd_data[(pair*GROUP+entry)*LIVE_W+GUARD_W+:COEF_W];
        end else begin : g_none
          assign entry_coef[pair*ENTRY_SPAN+entry] = {COEF_W{1'b0}};
        end
      end
    end
  endgenerate

  wire [SELECT_W-1:0] select = {pair_reg, tap_reg[3+:ENTRY_W]};
  wire [COEF_W-1:0] picked = entry_coef[select];

  // Word being packed, slot 0 in the high bits
  reg [WORD_W-1:0] word_data;
  integer slot;

  always @* begin
    word_data = pack_reg;
    for (slot = 0; slot < SLOTS; slot = slot + 1)
    if (coef_slot_reg == slot[1:0]) word_data[WORD_W-COEF_W*slot-1-:COEF_W] = coef_reg;
  end

  // Capture control
  always @* begin
    state_next = state_reg;
    busy_next = busy_reg;
    hold_next = hold_reg;
    hold_left_next = hold_left_reg;
    settle_next = settle_reg;
    collect_next = collect_reg;
    collect_left_next = collect_left_reg;
    tap_next = tap_reg;
    slot_next = slot_reg;
    write_word_next = write_word_reg;
    pack_next = pack_reg;

    // Command
    if (take_command) begin
      state_next = ST_ARM;
      busy_next = 1'b1;
      hold_next = {{(PAIRS - 1) {1'b0}}, 1'b1} << cfg_capture_pair;
      settle_next = SETTLE_LOAD[1:0];
      tap_next = first_effective;
    end else if (settle_reg != 2'd0) begin
      settle_next = settle_reg - 1'b1;
    end

    // First sample found
    if (found) begin
      state_next = ST_CAPTURE;
      hold_left_next = count_reg - 1'b1;
      collect_left_next = count_reg - 1'b1;
      slot_next = 2'd0;
      write_word_next = {WORD_CNT_W{1'b0}};
      pack_next = {WORD_W{1'b0}};
    end

    // Hold release after the decision cycle of the last sample
    if (cap_ahead && hold_left_reg != {FIELD_W{1'b0}}) begin
      hold_left_next = hold_left_reg - 1'b1;
    end
    if (hold_release_reg) hold_next = {PAIRS{1'b0}};

    // Reads
    if (start_pipe_reg[1]) collect_next = 1'b1;
    if (take) begin
      collect_left_next = collect_left_reg - 1'b1;
      tap_next = (tap_reg == LAST_TAP) ? {FIELD_W{1'b0}} : tap_reg + 1'b1;
      slot_next = slot_reg + 1'b1;
      if (take_last) collect_next = 1'b0;
    end

    // Packing
    if (coef_valid_reg) begin
      pack_next = word_data;
      if (word_done) begin
        pack_next = {WORD_W{1'b0}};
        write_word_next = write_word_reg + 1'b1;
      end
      if (coef_last_reg) state_next = ST_SEND;
    end

    // Packet sent
    if (last_sent) begin
      state_next = ST_IDLE;
      busy_next  = 1'b0;
    end
  end

  always @(posedge clk) begin
    if (reset) begin
      state_reg <= ST_IDLE;
      busy_reg <= 1'b0;
      done_reg <= 1'b0;
      hold_reg <= {PAIRS{1'b0}};
      hold_left_reg <= {FIELD_W{1'b0}};
      hold_release_reg <= 1'b0;
      settle_reg <= 2'd0;
      start_pipe_reg <= 3'd0;
      collect_reg <= 1'b0;
      collect_left_reg <= {FIELD_W{1'b0}};
      slot_reg <= 2'd0;
      coef_valid_reg <= 1'b0;
      write_word_reg <= {WORD_CNT_W{1'b0}};
      send_start_reg <= 1'b0;
      ahead_group_reg <= FIRST_SAMPLE_GROUP;
    end else begin
      state_reg <= state_next;
      busy_reg <= busy_next;
      done_reg <= last_sent;
      hold_reg <= hold_next;
      hold_left_reg <= hold_left_next;
      hold_release_reg <= hold_last;
      settle_reg <= settle_next;
      start_pipe_reg <= {start_pipe_reg[1:0], found};
      collect_reg <= collect_next;
      collect_left_reg <= collect_left_next;
      slot_reg <= slot_next;
      coef_valid_reg <= take;
      write_word_reg <= write_word_next;
      send_start_reg <= coef_valid_reg && coef_last_reg;
      if (cap_ahead) ahead_group_reg <= ahead_group_reg + 3'd1;
    end
  end

  // Settings, first index and packing data
  // The read in the third cycle after found is that of j0, and its index
  // goes into the header.
  always @(posedge clk) begin
    if (take_command) begin
      first_reg <= first_effective;
      count_reg <= count_effective;
      pair_reg  <= cfg_capture_pair;
    end
    if (start_pipe_reg[2]) start_index_reg <= cap_index;

    tap_reg <= tap_next;
    pack_reg <= pack_next;
    coef_reg <= picked;
    coef_slot_reg <= slot_reg;
    coef_last_reg <= take_last;
  end

  // Snapshot buffer banks
  wire buffer_read;
  // Below full size the high bits of a word number stay zero
  /* verilator lint_off UNUSEDSIGNAL */
  wire [WORD_CNT_W-1:0] buffer_read_word;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [WORD_W-1:0] bank_data[0:1];
  reg read_bank_reg;

  always @(posedge clk) read_bank_reg <= buffer_read_word[0];

  genvar bank;
  generate
    for (bank = 0; bank < 2; bank = bank + 1) begin : g_bank
      localparam [0:0] BANK_BIT = bank;

      sec_ram_1r1w #(
          .WIDTH (WORD_W),
          .DEPTH (BANK_DEPTH),
          .ADDR_W(BANK_ADDR_W)
      ) u_ram (
          .clk    (clk),
          .wr_en  (word_done && write_word_reg[0] == BANK_BIT),
          .wr_addr(write_word_reg[BANK_ADDR_W:1]),
          .wr_data(word_data),
          .rd_en  (buffer_read && buffer_read_word[0] == BANK_BIT),
          .rd_addr(buffer_read_word[BANK_ADDR_W:1]),
          .rd_data(bank_data[bank])
      );
    end
  endgenerate

  // Packet source
  wire [31:0] header_symbol0 = {2'd0, pair_reg, 3'd0, count_reg, 7'd0, first_reg};
  wire [WORD_CNT_W-1:0] packet_words = count_reg[FIELD_W-1:2] + {{(WORD_CNT_W - 1) {1'b0}}, count_reg[1:0] != 2'd0};
  wire [1:0] packet_empty = 2'd0 - count_reg[1:0];

  sec_diag_source #(
      .WORD_CNT_W(WORD_CNT_W)
  ) u_source (
      .clk                 (clk),
      .reset               (reset),
      .start               (send_start_reg),
      .header              ({header_symbol0, start_index_reg}),
      .words               (packet_words),
      .empty               (packet_empty),
      .last_sent           (last_sent),
      .rd_en               (buffer_read),
      .rd_word             (buffer_read_word),
      .rd_data             (bank_data[read_bank_reg]),
      .m_diag_data         (m_diag_data),
      .m_diag_valid        (m_diag_valid),
      .m_diag_ready        (m_diag_ready),
      .m_diag_startofpacket(m_diag_startofpacket),
      .m_diag_endofpacket  (m_diag_endofpacket),
      .m_diag_empty        (m_diag_empty)
  );

  assign diag_hold = hold_reg;
  assign capture_busy = busy_reg;
  assign capture_done = done_reg;

endmodule
