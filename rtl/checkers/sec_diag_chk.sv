// Bound checker for the snapshot capture and the diagnostics source

module sec_diag_chk (
    input logic       clk,
    input logic       reset,
    input logic [1:0] cfg_capture_pair,
    input logic       cmd_capture,
    input logic       cap_ahead,
    input logic       cap_valid,
    input logic [2:0] cap_group,
    input logic [2:0] ahead_group,
    input logic [3:0] diag_hold,
    input logic       capture_busy,
    input logic       capture_done,
    input logic       m_diag_valid,
    input logic       m_diag_ready,
    input logic       m_diag_startofpacket,
    input logic       m_diag_endofpacket,
    input logic [1:0] m_diag_empty,
    input logic       take,
    input logic       take_last,
    input logic [8:0] count,
    input logic [2:0] queue_count,
    input logic [2:0] queue_claimed,
    input logic       send_start,
    input logic [6:0] packet_words
);

  localparam logic [2:0] QUEUE_DEPTH = 3'd4;

  // Ready window
  // Avalon Interface Specifications, section Data Transfers Using
  // readyLatency and readyAllowance: with readyLatency 1 the cycle after a
  // ready cycle is a ready cycle, and readyAllowance 2 lets the sink take
  // beats for two cycles after ready falls. A beat in cycle c therefore needs
  // ready high in c - 1 or c - 2, and a source never drives valid outside.
  a_no_valid_in_reset :
  assert property (@(posedge clk) reset |=> !m_diag_valid);
  a_ready_window :
  assert property (@(posedge clk) disable iff (reset) m_diag_valid |-> $past(
      m_diag_ready, 1
  ) || $past(
      m_diag_ready, 2
  ));

  // Packet framing
  logic in_packet;
  logic [7:0] beats;

  always_ff @(posedge clk) begin
    if (reset) begin
      in_packet <= 1'b0;
      beats <= '0;
    end else if (m_diag_valid) begin
      in_packet <= !m_diag_endofpacket;
      beats <= m_diag_endofpacket ? '0 : beats + 1'b1;
    end
  end

  a_sop_first :
  assert property (@(posedge clk) disable iff (reset)
      m_diag_valid && !in_packet |-> m_diag_startofpacket);
  a_sop_once :
  assert property (@(posedge clk) disable iff (reset)
      m_diag_valid && in_packet |-> !m_diag_startofpacket);
  a_empty_on_eop :
  assert property (@(posedge clk) disable iff (reset)
      m_diag_valid && !m_diag_endofpacket |-> m_diag_empty == 2'd0);
  a_empty_value :
  assert property (@(posedge clk) disable iff (reset)
      m_diag_valid && m_diag_endofpacket |-> m_diag_empty == 2'(3'd4 - {1'b0, count[1:0]}));
  a_packet_length :
  assert property (@(posedge clk) disable iff (reset)
      m_diag_valid && m_diag_endofpacket |-> beats == 8'((count + 9'd3) >> 2));
  a_valid_in_busy :
  assert property (@(posedge clk) disable iff (reset) m_diag_valid |-> capture_busy);

  // Packet progress
  // The source proof allows at most six cycles without a beat while ready
  // stays high, so the n + 1 beats of a packet of n words end within
  // 7 * (n + 1) such cycles.
  logic sending;
  logic [6:0] words_held;
  logic [9:0] ready_run;

  always_ff @(posedge clk) begin
    if (reset) begin
      sending <= 1'b0;
      words_held <= '0;
      ready_run <= '0;
    end else begin
      if (send_start) begin
        sending <= 1'b1;
        words_held <= packet_words;
      end
      if (m_diag_valid && m_diag_endofpacket) sending <= 1'b0;
      if (sending && m_diag_ready && !(m_diag_valid && m_diag_endofpacket))
        ready_run <= ready_run + 1'b1;
      else ready_run <= '0;
    end
  end

  a_packet_progress :
  assert property (@(posedge clk) disable iff (reset)
      ready_run < 10'd7 * ({3'd0, words_held} + 10'd1));

  // Source queue
  a_queue_room :
  assert property (@(posedge clk) disable iff (reset)
      queue_count <= queue_claimed && queue_claimed <= QUEUE_DEPTH);

  // Busy and done
  // sec_csr refuses a capture while one runs, so a command never meets busy.
  a_command_idle :
  assert property (@(posedge clk) disable iff (reset) cmd_capture |-> !capture_busy);
  a_busy_after_command :
  assert property (@(posedge clk) disable iff (reset) $past(
      cmd_capture && !reset
  ) |-> capture_busy);
  a_busy_rise :
  assert property (@(posedge clk) disable iff (reset) capture_busy && !$past(
      capture_busy
  ) |-> $past(
      cmd_capture
  ));
  a_busy_end :
  assert property (@(posedge clk) disable iff (reset) $past(
      m_diag_valid && m_diag_endofpacket
  ) |-> !capture_busy);
  a_busy_fall :
  assert property (@(posedge clk) disable iff (reset) !capture_busy && $past(
      capture_busy && !reset
  ) |-> $past(
      m_diag_valid && m_diag_endofpacket
  ));
  a_done_event :
  assert property (@(posedge clk) disable iff (reset) $past(
      !reset
  ) |-> capture_done == $past(
      m_diag_valid && m_diag_endofpacket
  ));

  // Decision marks
  // A read arrives three cycles after the mark of its decision cycle, and
  // its sample is in the group that was counted for that mark.
  a_read_marked :
  assert property (@(posedge clk) disable iff (reset) $past(
      !reset, 1
  ) && $past(
      !reset, 2
  ) && $past(
      !reset, 3
  ) |-> cap_valid == $past(
      cap_ahead, 3
  ));
  a_read_group :
  assert property (@(posedge clk) disable iff (reset) cap_valid && $past(
      cap_ahead, 3
  ) |-> cap_group == $past(
      ahead_group, 3
  ));

  // Hold
  // Every read taken into the snapshot was decided under the hold, two cycles
  // before it arrived, and the read after the last one was decided without it.
  // A new command ends the second check, because its own hold may cover the
  // next read.
  logic after_last;

  always_ff @(posedge clk) begin
    if (reset) begin
      after_last <= 1'b0;
    end else begin
      if (take_last) after_last <= 1'b1;
      else if (cap_valid || cmd_capture) after_last <= 1'b0;
    end
  end

  a_hold_one_pair :
  assert property (@(posedge clk) disable iff (reset) $onehot0(diag_hold));
  a_hold_in_busy :
  assert property (@(posedge clk) disable iff (reset) diag_hold != 4'd0 |-> capture_busy);
  a_hold_from_command :
  assert property (@(posedge clk) disable iff (reset) $past(
      cmd_capture && !reset
  ) |-> diag_hold == 4'd1 << $past(
      cfg_capture_pair
  ));
  a_hold_rise :
  assert property (@(posedge clk) disable iff (reset) diag_hold != 4'd0 && $past(
      diag_hold == 4'd0
  ) |-> $past(
      cmd_capture
  ));
  a_hold_steady :
  assert property (@(posedge clk) disable iff (reset) diag_hold != 4'd0 && $past(
      diag_hold != 4'd0
  ) |-> diag_hold == $past(
      diag_hold
  ));
  a_hold_covers_read :
  assert property (@(posedge clk) disable iff (reset) take |-> $past(diag_hold != 4'd0, 2));
  a_hold_released :
  assert property (@(posedge clk) disable iff (reset) after_last && cap_valid |-> $past(
      diag_hold == 4'd0, 2
  ));

endmodule

bind sec_diag sec_diag_chk u_diag_chk (
    .clk                 (clk),
    .reset               (reset),
    .cfg_capture_pair    (cfg_capture_pair),
    .cmd_capture         (cmd_capture),
    .cap_ahead           (cap_ahead),
    .cap_valid           (cap_valid),
    .cap_group           (cap_index[2:0]),
    .ahead_group         (ahead_group_reg),
    .diag_hold           (diag_hold),
    .capture_busy        (capture_busy),
    .capture_done        (capture_done),
    .m_diag_valid        (m_diag_valid),
    .m_diag_ready        (m_diag_ready),
    .m_diag_startofpacket(m_diag_startofpacket),
    .m_diag_endofpacket  (m_diag_endofpacket),
    .m_diag_empty        (m_diag_empty),
    .take                (take),
    .take_last           (take_last),
    .count               (count_reg),
    .queue_count         (u_source.count_reg),
    .queue_claimed       (u_source.claimed_reg),
    .send_start          (send_start_reg),
    .packet_words        (packet_words)
);
