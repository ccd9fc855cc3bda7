// Bound checker for the management port
`include "sec_defs.vh"

module sec_csr_chk (
    input logic        clk,
    input logic        reset,
    input logic        reset_req,
    input logic        s_mm_read,
    input logic        s_mm_write,
    input logic        s_mm_waitrequest,
    input logic        s_mm_readdatavalid,
    input logic        s_mm_writeresponsevalid,
    input logic        irq,
    input logic        sym_valid,
    input logic        coef_wr_valid,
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
    input logic        take_read,
    input logic        take_write,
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
    input logic        capture_taken,
    input logic        init_busy,
    input logic        capture_busy,
    input logic        swap_done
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

  // No shadow write reaches storage once the wavefront has started
  logic wavefront;

  always_ff @(posedge clk) begin
    if (reset || !swap_pending) wavefront <= 1'b0;
    else if (swap_mark) wavefront <= 1'b1;
  end

  a_no_write_in_wavefront :
  assert property (@(posedge clk) disable iff (reset) wavefront |-> !coef_wr_valid);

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
  a_capture_not_in_swap :
  assert property (@(posedge clk) disable iff (reset) cmd_capture |-> !swap_pending);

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

  // irq follows the enabled causes by one cycle
  a_irq_registered :
  assert property (@(posedge clk) disable iff (reset) $past(!reset) |-> irq == $past(irq_cause));

endmodule

bind sec_csr sec_csr_chk u_csr_chk (
    .clk                    (clk),
    .reset                  (reset),
    .reset_req              (reset_req),
    .s_mm_read              (s_mm_read),
    .s_mm_write             (s_mm_write),
    .s_mm_waitrequest       (s_mm_waitrequest),
    .s_mm_readdatavalid     (s_mm_readdatavalid),
    .s_mm_writeresponsevalid(s_mm_writeresponsevalid),
    .irq                    (irq),
    .sym_valid              (sym_valid),
    .coef_wr_valid          (coef_wr_valid),
    .coef_rd_valid          (coef_rd_valid),
    .swap_mark              (swap_mark),
    .swap_pending           (swap_pending),
    .swap_class             (swap_class),
    .cmd_start              (cmd_start),
    .cmd_halt               (cmd_halt),
    .cmd_capture            (cmd_capture),
    .pending_reads          (u_mm.pending_reg),
    .tokens                 (u_mm.tokens_reg),
    .queued                 (u_mm.u_reply.queued),
    .used                   (u_mm.used_reg),
    .waitrequest_state      (u_mm.waitrequest_reg),
    .burst_open             (u_mm.burst_open_reg),
    .burst_drain            (u_mm.burst_drain_reg),
    .irq_cause              (|(u_regs.irq_status_reg & u_regs.rw_reg[1][`SEC_IRQ_W-1:0])),
    .held                   (u_mm.u_hold.held_reg),
    .take_read              (u_mm.take_read),
    .take_write             (u_mm.take_write),
    .write_stage            (u_mm.u_cmd.cmd2_valid),
    .read_last              (u_mm.u_reply.answer_last),
    .take_addr              (u_mm.beat_addr),
    .slot_read              (u_mm.u_reply.slot_valid && u_mm.u_reply.slot_read),
    .slot_addr              (u_mm.u_reply.slot_addr),
    .slot_last              (u_mm.u_reply.slot_last),
    .result_wanted          (u_mm.u_reply.end_write),
    .result_ready           (!u_mm.u_reply.results_empty || u_mm.result_valid),
    .results                (u_mm.u_reply.results),
    .read_seq               (u_mm.reads_taken_reg),
    .near_seq               (u_mm.reads_near_reg),
    .beats_taken            (u_mm.beats_taken_reg),
    .beats_entered          (u_mm.beats_entered_reg),
    .start_taken            (u_ctl.accept && u_ctl.field_start),
    .halt_taken             (u_ctl.accept && u_ctl.field_halt),
    .swap_taken             (u_ctl.accept && u_ctl.field_swap),
    .capture_taken          (u_ctl.accept && u_ctl.field_capture),
    .init_busy              (init_busy),
    .capture_busy           (capture_busy),
    .swap_done              (u_ctl.swap_done)
);
