// Bound checker for the management port
`include "sec_defs.vh"

module sec_csr_chk #(
    parameter ECHO_TAPS = `SEC_ECHO_TAPS,
    parameter FFE_PRE   = `SEC_FFE_PRE
) (
    input logic        clk,
    input logic        reset,
    input logic        reset_req,
    input logic        s_mm_read,
    input logic        s_mm_write,
    input logic [ 7:0] s_mm_burstcount,
    input logic        s_mm_waitrequest,
    input logic [31:0] s_mm_readdata,
    input logic [ 1:0] s_mm_response,
    input logic        s_mm_readdatavalid,
    input logic        s_mm_writeresponsevalid,
    input logic        irq,
    input logic        sym_valid,
    input logic        coef_wr_valid,
    input logic [11:0] coef_wr_addr,
    input logic        coef_rd_valid,
    input logic        swap_mark,
    input logic        swap_pending,
    input logic [ 1:0] swap_class,
    input logic        cmd_start,
    input logic        cmd_halt,
    input logic        cmd_capture,
    input logic [ 2:0] pending_reads,
    input logic [ 3:0] tokens,
    input logic [ 3:0] queued,
    input logic [ 1:0] used,
    input logic        waitrequest_state,
    input logic        burst_open,
    input logic        burst_drain,
    input logic        irq_cause,
    input logic [ 3:0] held,
    input logic        take,
    input logic        take_read,
    input logic        take_write,
    input logic        enter_valid,
    input logic        reg_wr_valid,
    input logic        write_stage,
    input logic        read_last,
    input logic [13:0] take_addr,
    input logic        slot_read,
    input logic [13:0] slot_addr,
    input logic        slot_last,
    input logic        result_wanted,
    input logic        result_ready,
    input logic [ 4:0] results,
    input logic [ 4:0] read_seq,
    input logic [ 4:0] near_seq,
    input logic [ 7:0] beats_taken,
    input logic [ 7:0] beats_entered,
    input logic        start_taken,
    input logic        halt_taken,
    input logic        swap_taken,
    input logic        swap_armed_start,
    input logic [ 1:0] swap_class_taken,
    input logic        capture_taken,
    input logic        init_busy,
    input logic        capture_busy,
    input logic        swap_done,
    input logic        start_claim,
    input logic        cfg_rate,

    input logic        ing_valid,
    input logic [ 3:0] ing_clip,
    input logic [63:0] clip_count,
    input logic [ 3:0] clip_cleared,
    input logic [ 5:0] overflow,
    input logic [ 5:0] overflow_sticky
);

  localparam logic [2:0] MAX_PENDING = 3'd4;
  localparam logic [3:0] TOKENS = 4'd8;
  localparam logic [1:0] ALLOWANCE = 2'd2;
  localparam logic [3:0] HOLD_DEPTH = 4'd8;
  localparam logic [4:0] RESULTS = 5'd16;

  // Reset
  // The outputs are registered, so they go idle in the cycle after reset is
  // sampled and stay idle through the first cycle after it falls.
  a_wait_in_reset :
  assert property (@(posedge clk) reset |=> s_mm_waitrequest);
  a_quiet_in_reset :
  assert property (@(posedge clk) reset |=> !s_mm_readdatavalid && !s_mm_writeresponsevalid && !irq);

  // Master's view of the port
  // Commands taken by the allowance rule seen at the port, the burst they
  // belong to, and the answers each still owes, in command order.
  typedef struct {
    logic read;
    logic drain;
    int unsigned answers;
    longint unsigned last_beat;
  } owed_t;

  owed_t owed[$];
  logic [1:0] port_used;
  logic port_open;
  logic port_open_drain;
  int unsigned port_left;
  logic port_take;
  logic port_first;
  logic port_drain;
  logic owed_any;
  logic owed_read;
  logic owed_drain;
  int unsigned owed_reads;
  int unsigned reads_pending;
  logic [4:0] writes_now;
  logic [4:0] answer_stall;
  logic write_acted;
  logic reset_req_seen;

  // Write beats in the order taken, followed from entry to where they act
  logic beat_drain[$];
  longint unsigned beats_port;
  longint unsigned beats_in;
  longint unsigned beats_in_history[0:2];
  logic [2:0] stage_valid;
  logic [2:0] stage_drain;

  assign port_take  = (s_mm_read || s_mm_write) && (!s_mm_waitrequest || port_used < ALLOWANCE);
  assign port_first = !port_open;
  assign port_drain = port_first ? reset_req : port_open_drain;

  always_comb begin
    owed_any   = owed.size() != 0;
    owed_read  = owed_any && owed[0].read;
    owed_drain = owed_any && owed[0].drain;
    owed_reads = 0;
    foreach (owed[index]) if (owed[index].read) owed_reads++;

    // A read counts from the cycle it is taken through its last beat
    reads_pending = owed_reads + int'(port_take && s_mm_read);

    // A write counts from its first beat, and still in the cycle it is answered
    writes_now = 5'(port_open) + 5'(port_take && s_mm_write && port_first);
    foreach (owed[index]) if (!owed[index].read) writes_now = writes_now + 5'd1;
    write_acted = owed_any && beats_in_history[2] > owed[0].last_beat;
  end

  always_ff @(posedge clk) begin
    int unsigned count;
    owed_t head;
    if (reset) begin
      port_used <= '0;
      port_open <= 1'b0;
      port_open_drain <= 1'b0;
      port_left <= 0;
      owed.delete();
      answer_stall   <= '0;
      reset_req_seen <= 1'b0;
      beat_drain.delete();
      beats_port <= 0;
      beats_in <= 0;
      beats_in_history <= '{default: 0};
      stage_valid <= '0;
      stage_drain <= '0;
    end else begin
      reset_req_seen <= reset_req;
      port_used <= s_mm_waitrequest ? port_used + 2'(port_take) : 2'd0;
      count = (s_mm_burstcount == 0) ? 1 : int'(s_mm_burstcount);

      // answers
      if (owed_any && s_mm_writeresponsevalid) void'(owed.pop_front());
      else if (owed_any && s_mm_readdatavalid) begin
        head = owed.pop_front();
        head.answers = head.answers - 1;
        if (head.answers != 0) owed.push_front(head);
      end
      if (owed_any && !s_mm_readdatavalid && !s_mm_writeresponsevalid)
        answer_stall <= answer_stall + 5'd1;
      else answer_stall <= '0;

      // commands
      if (port_take && s_mm_read)
        owed.push_back('{read: 1'b1, drain: reset_req, answers: count, last_beat: 0});
      if (port_take && s_mm_write) begin
        beat_drain.push_back(port_drain);
        beats_port <= beats_port + 1;
        if (port_first ? count == 1 : port_left == 1)
          owed.push_back('{read: 1'b0, drain: port_drain, answers: 1, last_beat: beats_port});
        port_open <= port_first ? count != 1 : port_left != 1;
        port_left <= port_first ? count - 1 : port_left - 1;
        port_open_drain <= port_drain;
      end

      // write beats entering the write pipeline
      stage_valid <= {stage_valid[1:0], enter_valid};
      stage_drain <= {stage_drain[1:0], enter_valid && beat_drain.size() != 0 && beat_drain[0]};
      if (enter_valid && beat_drain.size() != 0) void'(beat_drain.pop_front());
      beats_in <= beats_in + longint'(enter_valid);
      beats_in_history <= '{
          beats_in + longint'(enter_valid),
          beats_in_history[0],
          beats_in_history[1]
      };
    end
  end

  // Every command within the allowance is taken and none beyond it
  a_take_rule :
  assert property (@(posedge clk) disable iff (reset) take == port_take);
  a_two_after_rise :
  assert property (@(posedge clk) disable iff (reset)
      s_mm_waitrequest && port_used == ALLOWANCE |-> !take);

  // Answers in command order, each command exactly once
  a_answer_owed :
  assert property (@(posedge clk) disable iff (reset)
      s_mm_readdatavalid || s_mm_writeresponsevalid |-> owed_any);
  a_read_in_order :
  assert property (@(posedge clk) disable iff (reset) s_mm_readdatavalid |-> owed_read);
  a_write_in_order :
  assert property (@(posedge clk) disable iff (reset) s_mm_writeresponsevalid |-> !owed_read);
  a_answer_stall :
  assert property (@(posedge clk) disable iff (reset) answer_stall < 5'd16);
  a_pending_port :
  assert property (@(posedge clk) disable iff (reset) reads_pending <= int'(MAX_PENDING));
  a_pending_answer :
  assert property (@(posedge clk) disable iff (reset) s_mm_readdatavalid |-> owed_reads != 0);
  a_pending_writes :
  assert property (@(posedge clk) disable iff (reset) writes_now <= 5'(MAX_PENDING));
  a_write_after_act :
  assert property (@(posedge clk) disable iff (reset) s_mm_writeresponsevalid |-> write_acted);

  // Commands taken under reset_req answer SLAVEERROR, reads zero, and
  // none of their write beats acts
  a_drain_answer :
  assert property (@(posedge clk) disable iff (reset)
      (s_mm_readdatavalid || s_mm_writeresponsevalid) && owed_drain |->
      s_mm_response == `SEC_RESP_SLVERR);
  a_drain_zero :
  assert property (@(posedge clk) disable iff (reset)
      s_mm_readdatavalid && owed_drain |-> s_mm_readdata == '0);
  a_drain_no_register :
  assert property (@(posedge clk) disable iff (reset)
      reg_wr_valid |-> stage_valid[1] && !stage_drain[1]);
  a_drain_no_coefficient :
  assert property (@(posedge clk) disable iff (reset)
      coef_wr_valid |-> stage_valid[2] && !stage_drain[2]);
  a_drain_waits :
  assert property (@(posedge clk) disable iff (reset)
      reset_req_seen && !(port_open && !port_open_drain) |-> s_mm_waitrequest);

  // Answers
  a_one_answer :
  assert property (@(posedge clk) disable iff (reset) !(s_mm_readdatavalid && s_mm_writeresponsevalid));
  a_pending_limit :
  assert property (@(posedge clk) disable iff (reset) pending_reads <= MAX_PENDING);
  a_token_room :
  assert property (@(posedge clk) disable iff (reset) tokens <= TOKENS && queued <= tokens);
  a_allowance :
  assert property (@(posedge clk) disable iff (reset) used <= ALLOWANCE);

  // A drained burst never gets waitrequest low while reset_req holds
  a_drain_holds :
  assert property (@(posedge clk) disable iff (reset)
      reset_req && burst_open && burst_drain |=> waitrequest_state);

  // Between commands under reset_req, waitrequest stays high
  a_drain_no_start :
  assert property (@(posedge clk) disable iff (reset) reset_req && $past(
      reset_req
  ) && !$past(
      burst_open
  ) && !burst_open |-> waitrequest_state);

  // Hold queue
  a_hold_room :
  assert property (@(posedge clk) disable iff (reset) held <= HOLD_DEPTH);

  // A write beat reaches its last pipeline stage, one cycle before it acts,
  // no earlier than the last readdatavalid of every read taken before it.
  longint unsigned reads_taken;
  longint unsigned reads_done;
  longint unsigned reads_before[$];

  always_ff @(posedge clk) begin
    longint unsigned done_now;
    if (reset) begin
      reads_taken <= 0;
      reads_done  <= 0;
      reads_before.delete();
    end else begin
      done_now = reads_done + longint'(s_mm_readdatavalid && read_last);
      if (write_stage) begin
        if (reads_before.size() == 0) $error("sec_csr_chk: write stage without a write beat taken");
        else begin
          a_write_after_reads :
          assert (done_now >= reads_before[0])
          else
            $error(
                "sec_csr_chk: write acts before %0d earlier reads returned",
                reads_before[0] - done_now
            );
          void'(reads_before.pop_front());
        end
      end
      if (take_write) reads_before.push_back(reads_taken);
      reads_taken <= reads_taken + longint'(take_read);
      reads_done  <= done_now;
    end
  end

  // A read beat takes its word only after every write beat taken before the
  // read, to the same word, has passed the write stage in an earlier cycle.
  longint unsigned beats_done;
  logic [13:0] beats_waiting[$];
  longint unsigned beats_before_read[$];
  longint unsigned beats_so_far;

  always_ff @(posedge clk) begin
    logic ahead;
    if (reset) begin
      beats_done   <= 0;
      beats_so_far <= 0;
      beats_waiting.delete();
      beats_before_read.delete();
    end else begin
      if (slot_read) begin
        if (beats_before_read.size() == 0) $error("sec_csr_chk: read beat without a read taken");
        else begin
          ahead = 1'b0;
          foreach (beats_waiting[index]) begin
            if (beats_done + longint'(index) < beats_before_read[0] &&
                beats_waiting[index] == slot_addr)
              ahead = 1'b1;
          end
          a_read_after_write :
          assert (!ahead)
          else $error("sec_csr_chk: read of %h ahead of an earlier write to it", slot_addr);
          if (slot_last) void'(beats_before_read.pop_front());
        end
      end
      if (write_stage) begin
        void'(beats_waiting.pop_front());
        beats_done <= beats_done + 1;
      end
      if (take_write) begin
        beats_waiting.push_back(take_addr);
        beats_so_far <= beats_so_far + 1;
      end
      if (take_read) beats_before_read.push_back(beats_so_far);
    end
  end

  // Write responses and the order counters
  a_result_ready :
  assert property (@(posedge clk) disable iff (reset) result_wanted |-> result_ready);
  a_result_room :
  assert property (@(posedge clk) disable iff (reset) results <= RESULTS);
  a_reads_near :
  assert property (@(posedge clk) disable iff (reset) read_seq - near_seq <= 5'(MAX_PENDING));
  a_beats_held :
  assert property (@(posedge clk) disable iff (reset)
      beats_taken - beats_entered <= 8'(HOLD_DEPTH));

  // Swap
  a_mark_pulse :
  assert property (@(posedge clk) disable iff (reset) swap_mark |=> !swap_mark);
  a_mark_in_swap :
  assert property (@(posedge clk) disable iff (reset) swap_mark |-> swap_pending);
  a_class_held :
  assert property (@(posedge clk) disable iff (reset) swap_pending && $past(
      swap_pending
  ) |-> swap_class == $past(
      swap_class
  ));
  a_class_named :
  assert property (@(posedge clk) disable iff (reset) swap_pending |-> swap_class != 2'd0);

  // No RATE change lands in a swap or in the cycle it ends
  a_rate_outside_swap :
  assert property (@(posedge clk) disable iff (reset) $past(
      !reset
  ) && cfg_rate != $past(
      cfg_rate
  ) |-> !swap_pending && !$past(
      swap_pending
  ));

  // No shadow write judged while a swap runs reaches storage, even once the
  // swap has ended. A write judged before the swap started still lands in
  // its first cycles, three cycles after it was judged: the beats ahead of
  // the CMD beat, and at TRACK entry any window write up to T0(L), because
  // the armed precoder swap starts with no CMD beat behind them. sec_thp
  // stores a write in the cycle it arrives, and a precoder write must arrive
  // before the mark of a precoder swap. In the mark cycle the exchange
  // drops it, and later it would land in a bank already exchanged.
  logic swap_armed;
  logic write_precoder;
  logic precoder_mark;
  logic precoder_marked;

  always_ff @(posedge clk) begin
    if (reset) swap_armed <= 1'b0;
    else if (swap_armed_start) swap_armed <= 1'b1;
    else if (!swap_pending) swap_armed <= 1'b0;
  end

  assign precoder_mark = swap_mark && (swap_class == `SEC_SWAP_TX || swap_class == `SEC_SWAP_BOTH);

  always_ff @(posedge clk) begin
    if (reset) precoder_marked <= 1'b0;
    else if (precoder_mark) precoder_marked <= 1'b1;
    else if (!swap_pending) precoder_marked <= 1'b0;
  end

  assign write_precoder = coef_wr_addr >= `SEC_OFS_THP &&
      coef_wr_addr < `SEC_OFS_THP + `SEC_PAIRS * `SEC_THP_TAPS;

  a_no_write_in_swap :
  assert property (@(posedge clk) disable iff (reset) coef_wr_valid |-> !$past(
      swap_pending, 3
  ) && !(write_precoder && (precoder_mark || precoder_marked)));

  // Commands act three cycles after they are judged, a deferred START as
  // the swap ends. Two commands judged back to back pulse back to back.
  a_start_pulse :
  assert property (@(posedge clk) disable iff (reset) cmd_start |-> $past(
      start_taken, 3
  ) || $past(
      swap_done
  ));
  a_halt_pulse :
  assert property (@(posedge clk) disable iff (reset) cmd_halt |-> $past(halt_taken, 3));
  a_capture_pulse :
  assert property (@(posedge clk) disable iff (reset) cmd_capture |=> !cmd_capture);
  a_start_not_in_swap :
  assert property (@(posedge clk) disable iff (reset) cmd_start |-> !swap_pending);
  // A CAPTURE judged before the armed swap starts may act inside it
  a_capture_not_in_swap :
  assert property (@(posedge clk) disable iff (reset) cmd_capture && swap_pending |->
      swap_armed && !$past(
      swap_pending, 3
  ));

  // Commands accepted but not yet acted
  logic [2:0] start_flight;
  logic [2:0] capture_flight;

  always_ff @(posedge clk) begin
    if (reset) begin
      start_flight   <= '0;
      capture_flight <= '0;
    end else begin
      start_flight   <= {start_flight[1:0], start_taken};
      capture_flight <= {capture_flight[1:0], capture_taken};
    end
  end

  // An accepted swap or capture never meets an earlier one still to act, so
  // nothing answered OKAY is dropped. A waiting START acts with cmd_start.
  a_swap_alone :
  assert property (@(posedge clk) disable iff (reset) swap_taken |->
      !swap_pending && !init_busy && !capture_busy && !cmd_start && start_flight == '0 &&
      capture_flight == '0);
  a_capture_alone :
  assert property (@(posedge clk) disable iff (reset) capture_taken |->
      !swap_pending && !capture_busy && capture_flight == '0);
  a_capture_lands :
  assert property (@(posedge clk) disable iff (reset) cmd_capture |-> !capture_busy);

  // A START claims storage while in flight, in its pulse, and in the cycle
  // after a pulse that enters INIT. A HALT beside the pulse gives IDLE.
  a_start_claim_ends :
  assert property (@(posedge clk) disable iff (reset) $past(
      !reset
  ) && start_claim |-> start_flight[1:0] != '0 || cmd_start || $past(
      cmd_start && !cmd_halt
  ));

  // Clip counters count clipped beats up to all ones and never wrap, and
  // a write clears them
  for (genvar p = 0; p < 4; p++) begin : g_clip
    a_clip_count :
    assert property (@(posedge clk) disable iff (reset) !clip_cleared[p] |=>
        clip_count[p*16+:16] == (($past(
        clip_count[p*16+:16]
    ) == 16'hFFFF) ? 16'hFFFF : $past(
        clip_count[p*16+:16]
    ) + 16'($past(
        ing_valid && ing_clip[p]
    ))));
  end

  // A sticky overflow bit sets in the cycle after its event, and only then
  a_sticky_set :
  assert property (@(posedge clk) disable iff (reset) 1'b1 |=> (overflow_sticky & $past(
      overflow
  )) == $past(
      overflow
  ));
  a_sticky_cause :
  assert property (@(posedge clk) disable iff (reset) 1'b1 |=> (overflow_sticky & ~$past(
      overflow_sticky
  ) & ~$past(
      overflow
  )) == 6'd0);

  // Swap timeline from the cycle w its CMD beat is judged. Beats count from
  // the first one at least two cycles after w, swap_mark follows beat S and
  // the swap stays pending until decision M is presented.
  localparam int SWAP_MARK = `SEC_SWAP_DRAIN;
  localparam int SWAP_END = `SEC_SWAP_DRAIN + ECHO_TAPS + `SEC_SWAP_LEAD + FFE_PRE;

  logic swap_running;
  logic swap_tx_only;
  logic [1:0] swap_settle;
  int unsigned swap_beat;
  int unsigned swap_tail;
  logic swap_in_tail;
  logic swap_mark_due;
  logic swap_beat_now;
  logic [2:0] halt_flight;
  logic start_waiting;
  logic start_due;

  assign swap_beat_now = swap_running && swap_settle == 0 && !swap_in_tail && sym_valid;

  always_ff @(posedge clk) begin
    if (reset) begin
      swap_running <= 1'b0;
      swap_in_tail <= 1'b0;
      swap_mark_due <= 1'b0;
      halt_flight <= '0;
      start_waiting <= 1'b0;
      start_due <= 1'b0;
    end else begin
      swap_mark_due <= swap_beat_now && swap_beat == SWAP_MARK;
      if (swap_armed_start && !swap_running) begin
        // the armed precoder swap acts from the next beat
        swap_running <= 1'b1;
        swap_tx_only <= 1'b1;
        swap_settle <= 2'd0;
        swap_beat <= SWAP_MARK;
      end else if (swap_taken) begin
        swap_running <= 1'b1;
        swap_tx_only <= swap_class_taken == `SEC_SWAP_TX;
        swap_settle <= 2'd1;
        swap_beat <= 0;
      end else if (swap_running) begin
        if (swap_settle != 0) swap_settle <= swap_settle - 2'd1;
        else if (swap_beat_now) begin
          swap_beat <= swap_beat + 1;
          if (swap_beat == (swap_tx_only ? SWAP_MARK : SWAP_END)) begin
            swap_in_tail <= 1'b1;
            swap_tail <= 1;
          end
        end else if (swap_in_tail) begin
          swap_tail <= swap_tail + 1;
          if (swap_tail + 1 == (swap_tx_only ? `SEC_TXDAC_LAT : `SEC_LAT_CYCLES)) begin
            swap_running <= 1'b0;
            swap_in_tail <= 1'b0;
          end
        end
      end

      halt_flight <= {halt_flight[1:0], halt_taken};
      // the armed swap runs from the cycle after its start
      start_due <= (start_flight[1] && (!(swap_pending || swap_armed_start) || swap_done)) ||
          (start_waiting && swap_done);
      if (start_flight[1] && (swap_pending || swap_armed_start) && !swap_done) start_waiting <= 1'b1;
      if (swap_done || halt_flight[1]) start_waiting <= 1'b0;
    end
  end

  a_swap_mark_at_s :
  assert property (@(posedge clk) disable iff (reset) $past(!reset) |-> swap_mark == swap_mark_due);
  a_swap_pending_window :
  assert property (@(posedge clk) disable iff (reset) $past(
      !reset
  ) |-> swap_pending == swap_running);
  a_capture_acts :
  assert property (@(posedge clk) disable iff (reset) $past(
      !reset
  ) |-> cmd_capture == capture_flight[2]);
  a_start_acts :
  assert property (@(posedge clk) disable iff (reset) $past(!reset) |-> cmd_start == start_due);

  // irq follows the enabled causes by one cycle
  a_irq_registered :
  assert property (@(posedge clk) disable iff (reset) $past(!reset) |-> irq == $past(irq_cause));

endmodule

bind sec_csr sec_csr_chk #(
    .ECHO_TAPS(ECHO_TAPS),
    .FFE_PRE  (FFE_PRE)
) u_csr_chk (
    .clk                     (clk),
    .reset                   (reset),
    .reset_req               (reset_req),
    .s_mm_read               (s_mm_read),
    .s_mm_write              (s_mm_write),
    .s_mm_burstcount         (s_mm_burstcount),
    .s_mm_waitrequest        (s_mm_waitrequest),
    .s_mm_readdata           (s_mm_readdata),
    .s_mm_response           (s_mm_response),
    .s_mm_readdatavalid      (s_mm_readdatavalid),
    .s_mm_writeresponsevalid (s_mm_writeresponsevalid),
    .irq                     (irq),
    .sym_valid               (sym_valid),
    .coef_wr_valid           (coef_wr_valid),
    .coef_wr_addr            (coef_wr_addr),
    .coef_rd_valid           (coef_rd_valid),
    .swap_mark               (swap_mark),
    .swap_pending            (swap_pending),
    .swap_class              (swap_class),
    .cmd_start               (cmd_start),
    .cmd_halt                (cmd_halt),
    .cmd_capture             (cmd_capture),
    .pending_reads           (u_mm.pending_reg),
    .tokens                  (u_mm.tokens_reg),
    .queued                  (u_mm.u_reply.queued),
    .used                    (u_mm.used_reg),
    .waitrequest_state       (u_mm.waitrequest_reg),
    .burst_open              (u_mm.burst_open_reg),
    .burst_drain             (u_mm.burst_drain_reg),
    .irq_cause               (|(u_regs.irq_status_reg & u_regs.rw_reg[1][`SEC_IRQ_W-1:0])),
    .held                    (u_mm.u_hold.held_reg),
    .take                    (u_mm.take),
    .take_read               (u_mm.take_read),
    .enter_valid             (u_mm.enter_valid),
    .reg_wr_valid            (u_mm.reg_wr_valid),
    .take_write              (u_mm.take_write),
    .write_stage             (u_mm.u_cmd.cmd2_valid),
    .read_last               (u_mm.u_reply.answer_last),
    .take_addr               (u_mm.beat_addr),
    .slot_read               (u_mm.u_reply.slot_valid && u_mm.u_reply.slot_read),
    .slot_addr               (u_mm.u_reply.slot_addr),
    .slot_last               (u_mm.u_reply.slot_last),
    .result_wanted           (u_mm.u_reply.end_write),
    .result_ready            (!u_mm.u_reply.results_empty || u_mm.result_valid),
    .results                 (u_mm.u_reply.results),
    .read_seq                (u_mm.reads_taken_reg),
    .near_seq                (u_mm.reads_near_reg),
    .beats_taken             (u_mm.beats_taken_reg),
    .beats_entered           (u_mm.beats_entered_reg),
    .start_taken             (u_ctl.accept && u_ctl.field_start),
    .halt_taken              (u_ctl.accept && u_ctl.field_halt),
    .swap_taken              (u_ctl.accept && u_ctl.field_swap),
    .swap_armed_start        (u_ctl.exchange_pass),
    .swap_class_taken        (u_ctl.field_class),
    .capture_taken           (u_ctl.accept && u_ctl.field_capture),
    .init_busy               (init_busy),
    .capture_busy            (capture_busy),
    .swap_done               (u_ctl.swap_done),
    .start_claim             (u_ctl.start_claim),
    .cfg_rate                (cfg_rate),
    .ing_valid               (ing_valid),
    .ing_clip                (ing_clip),
    .clip_count              ({
      u_regs.count_reg[3], u_regs.count_reg[2], u_regs.count_reg[1], u_regs.count_reg[0]
    }),
    .clip_cleared           ({4{u_regs.wr_valid && u_regs.wr_is_count && |u_regs.wr_be}} &
                             (4'd1 << u_regs.wr_index[1:0])),
    .overflow                ({ovf_timing, ovf_slicer, ovf_ffe, ovf_fext, ovf_cancel, ovf_ingress}),
    .overflow_sticky         ({
      u_regs.irq_status_reg[`SEC_IRQ_OVF_TIMING],
      u_regs.irq_status_reg[`SEC_IRQ_OVF_SLICER],
      u_regs.irq_status_reg[`SEC_IRQ_OVF_FFE],
      u_regs.irq_status_reg[`SEC_IRQ_OVF_FEXT],
      u_regs.irq_status_reg[`SEC_IRQ_OVF_CANCEL],
      u_regs.irq_status_reg[`SEC_IRQ_OVF_INGRESS]
    })
);
