// Formal harness for the management transport: order, answers, allowance and the reset_req drain
`include "sec_defs.vh"

module sec_csr_mm_formal #(
    parameter DRAIN = 0,
    parameter MAX_BURST = 8,
    parameter BOUNDED = 0,
    parameter STRENGTHEN = 1
) (
    input wire clk
);

  localparam ADDR_W = `SEC_MM_ADDR_W;
  localparam DATA_W = `SEC_MM_DATA_W;
  localparam BE_W = `SEC_MM_BE_W;
  localparam COUNT_W = `SEC_MM_BURST_W;
  localparam OFS_W = `SEC_WIN_OFS_W;
  localparam COEF_W = `SEC_COEF_W;
  localparam LEFT_W = 4;
  localparam STALL_MAX = 10;
  localparam [1:0] SLVERR = `SEC_RESP_SLVERR;

  // Free inputs. The register file, the windows and the command unit are
  // cut away, so their answers may be anything in any cycle.
  (* anyseq *) wire reset;
  (* anyseq *) wire reset_req_free;
  (* anyseq *) wire [1:0] address_region;
  (* anyseq *) wire [2:0] address_word;
  (* anyseq *) wire s_mm_read;
  (* anyseq *) wire s_mm_write;
  (* anyseq *) wire [DATA_W-1:0] writedata_free;
  (* anyseq *) wire [COUNT_W-1:0] s_mm_burstcount;
  (* anyseq *) wire probe_error;
  (* anyseq *) wire swap_pending;
  (* anyseq *) wire reg_wr_error;
  (* anyseq *) wire [31:0] reg_rd_data;
  (* anyseq *) wire reg_rd_error;
  (* anyseq *) wire [COEF_W-1:0] coef_rd_data;

  wire reset_req = (DRAIN != 0) && reset_req_free;

  // A few words in each region: the registers around CMD, the start of each
  // window and the top of the address space, where bursts wrap to zero.
  reg [ADDR_W-1:0] region_base;

  always @(*)
    case (address_region)
      2'd0: region_base = `SEC_REG_CMD - 2;
      2'd1: region_base = `SEC_LIVE_BASE;
      2'd2: region_base = `SEC_SHADOW_BASE;
      default: region_base = {ADDR_W{1'b1}} - 3'd3;
    endcase

  wire [ADDR_W-1:0] s_mm_address = region_base + address_word;
  wire [DATA_W-1:0] s_mm_writedata = (DRAIN != 0) ? writedata_free : {DATA_W{1'b0}};
  wire [BE_W-1:0] s_mm_byteenable = {BE_W{1'b1}};

  wire s_mm_waitrequest;
  wire [DATA_W-1:0] s_mm_readdata;
  wire s_mm_readdatavalid;
  wire [1:0] s_mm_response;
  wire s_mm_writeresponsevalid;
  wire probe_valid;
  wire [6:0] probe_fields;
  wire reg_wr_valid;
  wire [7:0] reg_wr_index;
  wire [31:0] reg_wr_data;
  wire [3:0] reg_wr_be;
  wire [7:0] reg_rd_index;
  wire coef_wr_valid;
  wire [OFS_W-1:0] coef_wr_addr;
  wire [COEF_W-1:0] coef_wr_data;
  wire [2:0] coef_wr_mask;
  wire coef_rd_valid;
  wire coef_rd_bank;
  wire [OFS_W-1:0] coef_rd_addr;

  sec_csr_mm #(
      .THP      (0),
      .ECHO_TAPS(4),
      .NEXT_TAPS(4),
      .FEXT_TAPS(4),
      .FFE_TAPS (4),
      .DFE_TAPS (4)
  ) dut (
      .clk                    (clk),
      .reset                  (reset),
      .reset_req              (reset_req),
      .s_mm_address           (s_mm_address),
      .s_mm_read              (s_mm_read),
      .s_mm_write             (s_mm_write),
      .s_mm_writedata         (s_mm_writedata),
      .s_mm_byteenable        (s_mm_byteenable),
      .s_mm_burstcount        (s_mm_burstcount),
      .s_mm_waitrequest       (s_mm_waitrequest),
      .s_mm_readdata          (s_mm_readdata),
      .s_mm_readdatavalid     (s_mm_readdatavalid),
      .s_mm_response          (s_mm_response),
      .s_mm_writeresponsevalid(s_mm_writeresponsevalid),
      .probe_valid            (probe_valid),
      .probe_fields           (probe_fields),
      .probe_error            (probe_error),
      .swap_pending           (swap_pending),
      .reg_wr_valid           (reg_wr_valid),
      .reg_wr_index           (reg_wr_index),
      .reg_wr_data            (reg_wr_data),
      .reg_wr_be              (reg_wr_be),
      .reg_wr_error           (reg_wr_error),
      .reg_rd_index           (reg_rd_index),
      .reg_rd_data            (reg_rd_data),
      .reg_rd_error           (reg_rd_error),
      .coef_wr_valid          (coef_wr_valid),
      .coef_wr_addr           (coef_wr_addr),
      .coef_wr_data           (coef_wr_data),
      .coef_wr_mask           (coef_wr_mask),
      .coef_rd_valid          (coef_rd_valid),
      .coef_rd_bank           (coef_rd_bank),
      .coef_rd_addr           (coef_rd_addr),
      .coef_rd_data           (coef_rd_data)
  );

  // Master
  // One command at a time, bursts of MAX_BURST beats at most, and only
  // write beats while a write burst is open. The master may present a
  // command beyond the allowance, and it is then not taken.
  reg started = 1'b0;
  reg reset_req_last;
  reg [1:0] used;
  reg burst_open;
  reg burst_drain;
  reg [COUNT_W-1:0] burst_left;
  reg [ADDR_W-1:0] burst_addr;

  wire command = s_mm_read || s_mm_write;
  wire take = command && (!s_mm_waitrequest || used < 2'd2);
  wire [COUNT_W-1:0] count = (s_mm_burstcount == 0) ? 1 : s_mm_burstcount;
  wire first_beat = !burst_open;
  wire beat_last = first_beat ? (count == 1) : (burst_left == 1);
  wire beat_drain = first_beat ? reset_req : burst_drain;
  wire [ADDR_W-1:0] beat_addr = first_beat ? s_mm_address : burst_addr;
  wire take_read = take && s_mm_read;
  wire take_write = take && s_mm_write;

  always @(*) begin
    if (!started) assume (reset);
    assume (!(s_mm_read && s_mm_write));
    assume (s_mm_burstcount <= MAX_BURST);
    if (burst_open) assume (!s_mm_read);
  end

  always @(posedge clk) begin
    started <= 1'b1;
    reset_req_last <= reset_req && !reset;
    if (reset) begin
      used <= 2'd0;
      burst_open <= 1'b0;
      burst_drain <= 1'b0;
      burst_left <= 0;
      burst_addr <= 0;
    end else begin
      used <= s_mm_waitrequest ? used + {1'b0, take} : 2'd0;
      if (take_write) begin
        burst_open <= !beat_last;
        burst_drain <= beat_drain;
        burst_left <= first_beat ? count - 1'b1 : burst_left - 1'b1;
        burst_addr <= beat_addr + 1'b1;
      end
    end
  end

  // Answers outstanding
  // Each read owes one answer a beat, each write one. We follow one command
  // of free choice and check that its answers come after exactly those
  // owed before it, are of its kind, and that no more than three reads are
  // taken while it waits, the cycle of its last answer included.
  (* anyseq *) wire pick_command;
  (* anyseq *) wire pick_beat;

  reg [6:0] owed;
  reg [4:0] stall;
  reg command_picked;
  reg command_open;
  reg command_read;
  reg command_drain;
  reg [6:0] command_ahead;
  reg [LEFT_W-1:0] command_left;
  reg [2:0] reads_after;
  reg [3:0] writes_open;

  wire push = take_read || (take_write && beat_last);
  wire write_start = take_write && first_beat;
  wire [LEFT_W-1:0] push_answers = take_read ? count[LEFT_W-1:0] : 1;
  wire answer = s_mm_readdatavalid || s_mm_writeresponsevalid;
  wire pick_now = push && !command_picked && pick_command;
  wire command_turn = command_open && command_ahead == 0 && answer;

  always @(posedge clk) begin
    if (reset) begin
      owed <= 0;
      stall <= 0;
      command_picked <= 1'b0;
      command_open <= 1'b0;
      reads_after <= 0;
      writes_open <= 0;
    end else begin
      owed <= owed + (push ? push_answers : 0) - answer;
      writes_open <= writes_open + write_start - s_mm_writeresponsevalid;
      if (owed != 0 && !answer) stall <= stall + 1'b1;
      else stall <= 0;

      if (pick_now) begin
        command_picked <= 1'b1;
        command_open <= 1'b1;
        command_read <= take_read;
        command_drain <= beat_drain;
        command_left <= push_answers;
        command_ahead <= owed - answer;
        reads_after <= 0;
      end else if (command_open) begin
        if (answer && command_ahead != 0) command_ahead <= command_ahead - 1'b1;
        if (command_turn) begin
          command_left <= command_left - 1'b1;
          if (command_left == 1) command_open <= 1'b0;
        end
        if (take_read) reads_after <= reads_after + 1'b1;
      end
    end
  end

  // Write beats waiting to enter the write pipeline. We follow one beat of
  // free choice to its entry and through the register file and coefficient
  // stages. Picked as the last beat of the picked command, it must have
  // acted before that command is answered.
  reg [4:0] beats_waiting;
  reg beat_picked;
  reg beat_waiting;
  reg beat_drain_mark;
  reg beat_of_command;
  reg [ADDR_W-1:0] beat_addr_mark;
  reg [4:0] beat_ahead;
  reg [2:0] beat_stage;
  reg [2:0] stage_valid;

  wire enter = dut.enter_valid;
  wire beat_pick_now = take_write && !beat_picked && (pick_beat || (pick_now && !take_read));
  wire beat_enters_now = beat_pick_now && enter && beats_waiting == 0;
  wire beat_turn = beat_waiting && beat_ahead == 0 && enter;

  always @(posedge clk) begin
    if (reset) begin
      beats_waiting <= 0;
      beat_picked <= 1'b0;
      beat_waiting <= 1'b0;
      beat_stage <= 0;
      stage_valid <= 0;
    end else begin
      beats_waiting <= beats_waiting + take_write - enter;
      stage_valid <= {stage_valid[1:0], enter};
      beat_stage <= {beat_stage[1:0], beat_enters_now || beat_turn};
      if (beat_pick_now) begin
        beat_picked <= 1'b1;
        beat_waiting <= !beat_enters_now;
        beat_drain_mark <= beat_drain;
        beat_of_command <= pick_now;
        beat_addr_mark <= beat_addr;
        beat_ahead <= beats_waiting - enter;
      end else if (beat_waiting && enter) begin
        if (beat_ahead == 0) beat_waiting <= 1'b0;
        else beat_ahead <= beat_ahead - 1'b1;
      end
    end
  end

  // Commands the allowance may still bring, and the tokens and reads among them
  wire [1:0] allowance_left = 2'd2 - used;
  wire [1:0] allowance_after = (burst_open && burst_left >= allowance_left) ? 2'd0 :
      (burst_open ? allowance_left - burst_left[1:0] : allowance_left);
  wire [1:0] allowance_tokens = allowance_after + (burst_open && burst_left <= allowance_left);
  wire [1:0] allowance_reads = allowance_after;

  // Answers still owed inside the transport, oldest first: the answer
  // register, the wait stages and the slot (one each), the issue stage and
  // the token queue. The followed command must own exactly its run of them.
  localparam SEGMENTS = 16;
  localparam DELAY = `SEC_COEF_RD_LAT + 2;
  localparam WAIT_W = 4 + DATA_W;
  localparam TOKEN_W = 1 + ADDR_W + COUNT_W + 1 + 5 + 8 + 1;

  reg segment_valid[0:SEGMENTS-1];
  reg segment_read[0:SEGMENTS-1];
  reg segment_drain[0:SEGMENTS-1];
  reg segment_queued[0:SEGMENTS-1];
  reg segment_last[0:SEGMENTS-1];
  reg segment_quiet[0:SEGMENTS-1];
  reg [3:0] reads_held;
  reg [3:0] reads_behind;
  reg [3:0] writes_held;
  reg [1:0] reads_ending;
  reg [1:0] writes_ending;
  reg [7:0] segment_size[0:SEGMENTS-1];
  reg [7:0] segment_start[0:SEGMENTS-1];
  reg [7:0] held_answers;
  reg [TOKEN_W-1:0] token;
  reg [2:0] token_place;
  reg [COUNT_W-1:0] token_count;
  reg command_found;
  reg command_kind_ok;
  integer segment;

  always @(*) begin
    segment_valid[0] = dut.u_reply.answer_read || dut.u_reply.answer_write;
    segment_read[0] = dut.u_reply.answer_read;
    segment_drain[0] = 1'b0;
    segment_queued[0] = 1'b0;
    segment_size[0] = 1;
    segment_last[0] = dut.u_reply.answer_last;
    for (segment = 1; segment <= DELAY + 1; segment = segment + 1) begin
      segment_valid[segment] = dut.u_reply.wait_valid[DELAY+1-segment];
      segment_read[segment] = dut.u_reply.wait_payload[WAIT_W*(DELAY+1-segment)+WAIT_W-1];
      segment_drain[segment] = 1'b0;
      segment_queued[segment] = 1'b0;
      segment_size[segment] = 1;
      segment_last[segment] = dut.u_reply.wait_payload[WAIT_W*(DELAY+1-segment)+DATA_W];
      segment_quiet[segment] =
          dut.u_reply.wait_payload[WAIT_W*(DELAY+1-segment)+:WAIT_W] ==? {1'b1, 2'b01, 1'bx, {DATA_W{1'b0}}};
    end
    segment_last[DELAY+2] = 1'b1;
    segment_valid[DELAY+2] = dut.u_reply.issue_valid_reg;
    segment_read[DELAY+2] = dut.u_reply.issue_read_reg;
    segment_drain[DELAY+2] = dut.u_reply.issue_drain_reg;
    segment_queued[DELAY+2] = 1'b0;
    segment_size[DELAY+2] = dut.u_reply.issue_read_reg ? dut.u_reply.issue_left_reg : 1;
    for (segment = DELAY + 3; segment < SEGMENTS; segment = segment + 1) begin
      token_place = dut.u_reply.u_tokens.head_reg + segment[2:0] - 3'(DELAY + 3);
      token = dut.u_reply.u_tokens.mem_reg[token_place];
      token_count = token[22:15];
      segment_valid[segment] = (segment - DELAY - 3) < dut.u_reply.u_tokens.count_reg;
      segment_read[segment] = token[TOKEN_W-1];
      segment_drain[segment] = token[14];
      segment_queued[segment] = 1'b1;
      segment_size[segment] = token[TOKEN_W-1] ? token_count : 1;
      segment_last[segment] = 1'b1;
    end

    held_answers = 0;
    reads_held = 0;
    reads_behind = 0;
    writes_held = 0;
    reads_ending = 0;
    writes_ending = 0;
    command_found = 1'b0;
    command_kind_ok = 1'b1;
    for (segment = 0; segment < SEGMENTS; segment = segment + 1) begin
      segment_start[segment] = held_answers;
      if (segment_valid[segment]) begin
        // a run of single answers may hold part of the followed command
        if (segment_read[segment] && segment_last[segment]) begin
          reads_held = reads_held + 1'b1;
          if (held_answers >= command_ahead + command_left) reads_behind = reads_behind + 1'b1;
          if (segment <= 1) reads_ending = reads_ending + 1'b1;
        end
        if (!segment_read[segment]) begin
          writes_held = writes_held + 1'b1;
          if (segment <= 1) writes_ending = writes_ending + 1'b1;
        end
        if (command_open && held_answers >= command_ahead &&
            held_answers < command_ahead + command_left) begin
          if (segment_read[segment] != command_read) command_kind_ok = 1'b0;
          if (segment <= DELAY + 1 && command_read &&
              segment_last[segment] != (held_answers == command_ahead + command_left - 1))
            command_kind_ok = 1'b0;
          if (segment_queued[segment] && (held_answers != command_ahead ||
              segment_size[segment] != command_left || segment_drain[segment] != command_drain))
            command_kind_ok = 1'b0;
          if (segment == DELAY + 2 && (held_answers + segment_size[segment] !=
              command_ahead + command_left || segment_drain[segment] != command_drain))
            command_kind_ok = 1'b0;
          if (segment == DELAY + 1 && command_read &&
              dut.u_reply.slot_drain != command_drain)
            command_kind_ok = 1'b0;
          if (segment >= 1 && segment <= DELAY && command_read && command_drain &&
              !segment_quiet[segment])
            command_kind_ok = 1'b0;
          command_found = 1'b1;
        end
        held_answers = held_answers + segment_size[segment];
      end
    end
  end

  always @(*)
    if (STRENGTHEN && started && !reset) begin
      // Induction strengthening: the master's view matches the acceptance
      // state, and the answers owed match the ones the transport holds
      assert (dut.used_reg == used);
      assert (dut.burst_open_reg == burst_open);
      if (burst_open) begin
        assert (dut.burst_left_reg == burst_left);
        assert (dut.burst_addr_reg == burst_addr);
        assert (dut.burst_drain_reg == burst_drain);
        assert (burst_left != 0 && burst_left < MAX_BURST);
      end
      assert (held_answers == owed);
      assert (dut.pending_reg == reads_held);
      assert (dut.writes_reg == writes_open && writes_open == writes_held + burst_open);

      // room: while waitrequest is low the transport can take two more
      // commands, and once it is high what the allowance may still bring
      // fits the token queue, the hold queue and the pending reads and
      // writes, less those answered by then
      if (!s_mm_waitrequest)
        assert (dut.u_hold.held_reg <= 5 &&
            ((dut.pending_reg - reads_ending <= 1 && dut.writes_reg - writes_ending <= 1 &&
              dut.tokens_reg <= 5) || (burst_open && burst_left >= 4)));
      if (burst_open) assert (dut.tokens_reg <= 7);
      if (s_mm_waitrequest) begin
        assert (dut.tokens_reg + allowance_tokens <= 8);
        assert (dut.u_hold.held_reg + allowance_left <= 8);
        assert (dut.pending_reg - dut.read_done + allowance_reads <= 4);
        assert (dut.writes_reg - s_mm_writeresponsevalid + allowance_reads <= 4);
        if (allowance_reads != 0) assert (dut.pending_reg <= 3 && dut.writes_reg <= 3);
      end
      assert (dut.tokens_reg == dut.u_reply.u_tokens.count_reg + dut.u_reply.issue_valid_reg);
      assert (dut.u_reply.u_tokens.count_reg <= 8);
      assert (dut.u_reply.u_tokens.tail_reg ==
          dut.u_reply.u_tokens.head_reg + dut.u_reply.u_tokens.count_reg[2:0]);
      if (dut.u_reply.issue_valid_reg && dut.u_reply.issue_read_reg)
        assert (dut.u_reply.issue_left_reg != 0 && dut.u_reply.issue_left_reg <= MAX_BURST);
      for (segment = DELAY + 3; segment < SEGMENTS; segment = segment + 1)
        if (segment_valid[segment] && segment_read[segment])
          assert (segment_size[segment] != 0 && segment_size[segment] <= MAX_BURST);
      assert (dut.pending_reg <= 4);
      if (command_open) begin
        assert (command_found && command_kind_ok);
        assert (command_ahead + command_left <= owed);
        assert (reads_after == reads_behind);
        assert (command_read ? command_left <= MAX_BURST : command_left == 1);
        assert (command_left != 0);
      end
    end

  always @(*)
    if (started && !reset) begin
      // allowance: every command within it is taken, none beyond
      assert (dut.take == take);

      // answers in command order, each command once, and none owed for long
      assert (!(s_mm_readdatavalid && s_mm_writeresponsevalid));
      if (answer) assert (owed != 0);
      if (command_turn && s_mm_readdatavalid) assert (command_read);
      if (command_turn && s_mm_writeresponsevalid) assert (!command_read);
      if (BOUNDED) assert (stall < STALL_MAX);

      // pending reads, a burst counting until its last beat, and pending
      // writes, a burst counting from its first beat until its answer
      if (command_open && command_read) assert (reads_after + take_read <= 3);
      assert (writes_open + write_start <= 4);

      // write beats enter in order, each once, at their burst addresses
      if (enter) assert (beats_waiting != 0 || take_write);
      if (beat_enters_now) assert (dut.enter_addr == beat_addr);
      if (beat_turn) assert (dut.enter_addr == beat_addr_mark);

      // a write is answered no earlier than the cycle its last beat acts in
      if (BOUNDED && command_turn && beat_picked && beat_of_command)
        assert (!beat_waiting && beat_stage[1:0] == 2'b00);

      // the register file and coefficient storage see only entered beats
      if (reg_wr_valid) assert (stage_valid[1]);
      if (coef_wr_valid) assert (stage_valid[2]);

      if (STRENGTHEN) begin
        // Induction strengthening: the hold queue holds exactly the beats
        // waiting, and the followed beat sits at its place in it
        assert (dut.u_hold.held_reg == beats_waiting);
        assert (dut.u_hold.tail_reg == dut.u_hold.head_reg + beats_waiting[2:0]);
        assert (beats_waiting <= 8);
        if (beat_waiting) begin
          assert (beat_ahead < beats_waiting);
          assert (dut.u_hold.addr_reg[dut.u_hold.head_reg+beat_ahead[2:0]] == beat_addr_mark);
          assert (dut.u_hold.entry_reg[dut.u_hold.head_reg+beat_ahead[2:0]][1] == beat_drain_mark);
        end
        if (!beat_picked) assert (!beat_waiting && beat_stage == 0);
        assert (stage_valid[0] == dut.u_cmd.cmd1_valid && stage_valid[1] == dut.u_cmd.cmd2_valid);
        if (beat_stage[0]) assert (dut.u_cmd.cmd1_valid && dut.u_cmd.cmd1_payload[2] == beat_drain_mark);
        if (beat_stage[1]) assert (dut.u_cmd.cmd2_valid && dut.u_cmd.cmd2_drain == beat_drain_mark);
      end

      if (DRAIN != 0) begin
        // commands taken under reset_req answer SLAVEERROR, reads zero, and
        // none of their write beats acts
        if (command_turn && command_drain && (BOUNDED || command_read))
          assert (s_mm_response == SLVERR);
        if (command_turn && command_drain && s_mm_readdatavalid) assert (s_mm_readdata == 0);
        if (beat_stage[1] && beat_drain_mark) assert (!reg_wr_valid);
        if (beat_stage[2] && beat_drain_mark) assert (!coef_wr_valid);

        // no new command starts once reset_req is seen
        if (reset_req_last && !(burst_open && !burst_drain)) assert (s_mm_waitrequest);
      end
    end

endmodule
