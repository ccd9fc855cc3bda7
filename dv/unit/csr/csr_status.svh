// Status inputs and training events as the specification places them

  // IRQ_STATUS bits of the events, from the register table
  localparam int BIT_OVF_CANCEL = 7;
  localparam int BIT_OVF_FEXT = 8;
  localparam int BIT_OVF_THP = 11;
  localparam int BIT_TRAIN_FAIL = 12;
  localparam int BIT_DIVERGE = 13;
  localparam int BIT_TRAIN_DONE = 14;
  localparam int BIT_CAPTURE_DONE = 16;

  // An event raised by sec_train pulses in the first cycle of the state that
  // follows it, and the state changes in that same cycle.
  task automatic event_with_state(int signal, logic [2:0] state, output longint unsigned when);
    @(posedge clk);
    event_bits[signal] <= 1'b1;
    train_state <= state;
    @(posedge clk);
    when = cycle;
    event_bits[signal] <= 1'b0;
  endtask

  // irq rises two cycles after the event, so the bit reads 1 from the second
  // cycle of the new state.
  task automatic check_event(int signal, int status_bit, logic [2:0] state, string what);
    longint unsigned when;
    clear_records();
    event_with_state(signal, state, when);
    ref_irq_status[status_bit] = 1'b1;
    wait_cycles(4);
    if (irq_rise.size() != 1 || irq_rise[0] != when + 2)
      fail($sformatf("%s in cycle %0d: irq rose in %p, expected %0d", what, when, irq_rise, when + 2));
    expect_read(REG_IRQ_STATUS, what);
    expect_read(REG_STATUS, what);
    expect_write(REG_IRQ_STATUS, 32'(1) << status_bit, 4'hF, what);
    wait_cycles(3);
    if (irq) fail($sformatf("%s: irq high after the clear", what));
    expect_read(REG_IRQ_STATUS, what);
  endtask

  // An event at a fixed distance from the cycle a W1C write of IRQ_STATUS
  // takes effect, three cycles after it is taken on an idle port
  bit race_armed = 1'b0;
  bit race_seen = 1'b0;
  int race_offset = 0;
  longint unsigned race_taken = 0;

  always @(posedge clk) begin
    if (race_armed && !race_seen && s_mm_write && !s_mm_waitrequest &&
        s_mm_address == ADDR_W'(REG_IRQ_STATUS)) begin
      race_seen = 1'b1;
      race_taken = cycle;
    end
    if (race_seen) begin
      if (longint'(cycle) == longint'(race_taken) + 2 + race_offset)
        event_bits[`SEC_IRQ_TRAIN_DONE] <= 1'b1;
      if (longint'(cycle) == longint'(race_taken) + 3 + race_offset) begin
        event_bits[`SEC_IRQ_TRAIN_DONE] <= 1'b0;
        race_armed = 1'b0;
        race_seen  = 1'b0;
      end
    end
  end

  task automatic clear_race(int offset);
    race_offset = offset;
    wait_cycles(2);
    race_armed = 1'b1;
    expect_write(REG_IRQ_STATUS, 32'(1) << BIT_TRAIN_DONE, 4'hF, "clear racing TRAIN_DONE");
    while (race_armed) @(posedge clk);
    wait_cycles(2);
    ref_irq_status[BIT_TRAIN_DONE] = (offset >= -1);
    expect_read(REG_IRQ_STATUS, $sformatf("TRAIN_DONE %0d cycles from the clear", offset));
  endtask

  task automatic case_status();
    logic [31:0] data;
    logic [ 1:0] resp;

    // STATUS follows its inputs, field by field
    for (int round = 0; round < 64; round++) begin
      force_init_busy = pick(2);
      capture_busy = pick(2);
      timing_lock = pick(2);
      adapt_frozen = pick(2);
      train_state = 3'(round < 8 ? round : pick(8));
      wait_cycles(1 + pick(3));
      expect_read(REG_STATUS, "STATUS");
    end
    force_init_busy = 1'b0;
    capture_busy = 1'b0;
    timing_lock = 1'b0;
    adapt_frozen = 1'b0;
    train_state = `SEC_ST_IDLE;

    // SNR, MSE and PHASE in their own words and widths
    for (int round = 0; round < 16; round++) begin
      for (int pair = 0; pair < PAIRS; pair++) begin
        snr[16*pair+:16] = (round == 0) ? 16'hFFFF : 16'($urandom());
        mse[24*pair+:24] = (round == 0) ? 24'hFF_FFFF : 24'($urandom());
      end
      phase_now = 7'($urandom());
      acq_retries = (round == 0) ? '1 : `SEC_ACQ_RETRIES_W'($urandom());
      wait_cycles(2);
      for (int index = 'h024; index < 'h02C; index++) expect_read(index, "SNR and MSE");
      expect_read('h053, "PHASE");
      expect_read('h056, "ACQ_TRY");
      queue_read('h024, 8);
      check_scoreboard();
    end

    // Training events land in their own bits
    expect_write(REG_IRQ_ENABLE, 32'h1_FFFF, 4'hF, "enable all");
    train_state = `SEC_ST_CANCEL;
    check_event(`SEC_IRQ_TRAIN_FAIL, BIT_TRAIN_FAIL, `SEC_ST_INIT, "TRAIN_FAIL");
    train_state = `SEC_ST_TRACK;
    check_event(`SEC_IRQ_DIVERGE, BIT_DIVERGE, `SEC_ST_IDLE, "DIVERGE");
    train_state = `SEC_ST_EQUALIZE;
    check_event(`SEC_IRQ_TRAIN_DONE, BIT_TRAIN_DONE, `SEC_ST_TRACK, "TRAIN_DONE");
    check_event(`SEC_IRQ_OVF_CANCEL, BIT_OVF_CANCEL, `SEC_ST_TRACK, "OVF_CANCEL");
    check_event(`SEC_IRQ_OVF_FEXT, BIT_OVF_FEXT, `SEC_ST_TRACK, "OVF_FEXT");
    check_event(`SEC_IRQ_OVF_THP, BIT_OVF_THP, `SEC_ST_TRACK, "OVF_THP");
    check_event(`SEC_IRQ_CAPTURE_DONE, BIT_CAPTURE_DONE, `SEC_ST_TRACK, "CAPTURE_DONE");

    // Events in one cycle all land
    @(posedge clk);
    event_bits[`SEC_IRQ_TRAIN_FAIL] <= 1'b1;
    event_bits[`SEC_IRQ_DIVERGE] <= 1'b1;
    event_bits[`SEC_IRQ_OVF_CANCEL] <= 1'b1;
    event_bits[`SEC_IRQ_CAPTURE_DONE] <= 1'b1;
    @(posedge clk);
    event_bits <= '0;
    ref_irq_status[BIT_TRAIN_FAIL] = 1'b1;
    ref_irq_status[BIT_DIVERGE] = 1'b1;
    ref_irq_status[BIT_OVF_CANCEL] = 1'b1;
    ref_irq_status[BIT_CAPTURE_DONE] = 1'b1;
    wait_cycles(2);
    expect_read(REG_IRQ_STATUS, "events in one cycle");
    expect_write(REG_IRQ_STATUS, 32'h1_FFFF, 4'hF, "clear all");
    expect_read(REG_IRQ_STATUS, "cleared");

    // Against a clear: an event that would read 1 from the cycle the clear
    // takes effect, or later, stays set, and an earlier one is cleared
    clear_race(-2);
    clear_race(-1);
    clear_race(0);
    expect_write(REG_IRQ_STATUS, 32'h1_FFFF, 4'hF, "clear all");
    wait_cycles(3);
    if (irq) fail("irq high with every cause cleared");
    read_raw(REG_IRQ_STATUS, data, resp);
    if (data !== 32'h0 || resp !== OKAY) fail($sformatf("IRQ_STATUS %h/%b after the last clear", data, resp));
    train_state = `SEC_ST_IDLE;
  endtask
