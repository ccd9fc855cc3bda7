// Commands judged while an earlier accepted command is still to act

  // Snapshot busy as the diagnostics unit raises it, from the cycle after the pulse
  bit model_capture = 1'b0;
  int capture_left = 0;

  always @(posedge clk) begin
    if (model_capture) begin
      if (reset) capture_left <= 0;
      else if (cmd_capture) capture_left <= 30;
      else if (capture_left != 0) capture_left <= capture_left - 1;
      capture_busy <= !reset && (cmd_capture || capture_left > 1);
    end
  end

  // Two CMD beats taken exactly gap cycles apart, with register writes between
  task automatic issue_pair(logic [31:0] first, logic [31:0] second, int gap, output int first_id,
                            output int second_id);
    int filler_id;
    u_bfm.issue_write(ADDR_W'(REG_CMD), first, 4'hF, first_id);
    for (int slot = 1; slot < gap; slot++) begin
      void'(ref_write(`SEC_REG_CAPTURE_CFG, 32'(slot), 4'hF));
      u_bfm.issue_write(ADDR_W'(`SEC_REG_CAPTURE_CFG), 32'(slot), 4'hF, filler_id);
    end
    u_bfm.issue_write(ADDR_W'(REG_CMD), second, 4'hF, second_id);
    u_bfm.wait_done(second_id);
    if (u_bfm.taken_cycle[second_id] - u_bfm.taken_cycle[first_id] != longint'(gap))
      fail($sformatf("commands taken in cycles %0d and %0d, wanted %0d apart", u_bfm.taken_cycle[first_id],
                     u_bfm.taken_cycle[second_id], gap));
  endtask

  task automatic wait_swap_end();
    while (pending_fall.size() == 0) @(posedge clk);
    wait_cycles(4);
  endtask

  task automatic wait_capture_end();
    wait_cycles(4);
    while (capture_busy) @(posedge clk);
  endtask

  // SWAP beats taken one a cycle across the end of a running swap. Returns
  // the cycle the swap ended and the first SWAP beat accepted after it (0 if
  // none), and fails unless beats were taken in each of the cycles around it.
  task automatic swaps_across_end(longint unsigned w, output longint unsigned fall,
                                  output longint unsigned accepted);
    int ids[$];
    int id;
    bit covered[3];
    while (cycle < w + ECHO_TAPS + FFE_PRE + 20) @(posedge clk);
    while (pending_fall.size() == 0 || cycle < pending_fall[0] + 8) begin
      if (u_bfm.commands.size() < 2) begin
        u_bfm.issue_write(ADDR_W'(REG_CMD), CMD_SWAP | 32'h10, 4'hF, id);
        ids.push_back(id);
      end
      @(posedge clk);
    end
    foreach (ids[index]) u_bfm.wait_done(ids[index]);
    fall = pending_fall[0];
    accepted = 0;
    foreach (ids[index]) begin
      longint unsigned taken = u_bfm.taken_cycle[ids[index]];
      if (taken >= fall && taken < fall + 3) covered[taken-fall] = 1'b1;
      if (u_bfm.result_resp[ids[index]][0] == OKAY) begin
        if (accepted != 0 || taken < fall)
          fail($sformatf("SWAP taken in cycle %0d answered OKAY, swap ended in cycle %0d", taken, fall));
        accepted = taken;
      end
    end
    foreach (covered[offset])
    if (!covered[offset]) fail($sformatf("no SWAP taken in cycle %0d after the swap end", offset));
  endtask

  task automatic case_back_to_back();
    int first_id;
    int second_id;
    int halt_id;
    longint unsigned w;
    longint unsigned fall;
    longint unsigned accepted;

    stream_on = 1'b1;
    model_capture = 1'b1;
    wait_cycles(20);

    // CAPTURE after CAPTURE, the fifth cycle seeing capture_busy only
    for (int gap = 1; gap <= 5; gap++) begin
      clear_records();
      issue_pair(CMD_CAPTURE, CMD_CAPTURE, gap, first_id, second_id);
      expect_response(first_id, OKAY, $sformatf("CAPTURE (gap %0d)", gap));
      expect_response(second_id, SLVERR, $sformatf("CAPTURE %0d cycles after a CAPTURE", gap));
      wait_capture_end();
      if (capture_cycles.size() != 1 || capture_cycles[0] != u_bfm.taken_cycle[first_id] + 3)
        fail($sformatf("gap %0d: CAPTURE pulses %p, first taken in cycle %0d", gap, capture_cycles,
                       u_bfm.taken_cycle[first_id]));
    end
    expect_cmd(CMD_CAPTURE, OKAY, "CAPTURE once the capture ended");
    wait_capture_end();

    // SWAP after CAPTURE and after START
    for (int gap = 1; gap <= 5; gap++) begin
      clear_records();
      issue_pair(CMD_CAPTURE, CMD_SWAP | 32'h10, gap, first_id, second_id);
      expect_response(first_id, OKAY, "CAPTURE");
      expect_response(second_id, SLVERR, $sformatf("SWAP %0d cycles after a CAPTURE", gap));
      wait_capture_end();
      clear_records();
      issue_pair(CMD_START, CMD_SWAP | 32'h10, gap, first_id, second_id);
      expect_response(first_id, OKAY, "START");
      expect_response(second_id, SLVERR, $sformatf("SWAP %0d cycles after a START", gap));
      wait_cycles(6);
      while (init_busy) @(posedge clk);
      wait_cycles(2);
      if (pending_rise.size() != 0) fail($sformatf("gap %0d: a refused swap started", gap));
      if (start_cycles.size() != 1 || capture_cycles.size() != 0)
        fail($sformatf("gap %0d: START pulses %p, CAPTURE pulses %p", gap, start_cycles, capture_cycles));
    end

    // SWAP and CAPTURE after SWAP
    for (int gap = 1; gap <= 2; gap++) begin
      clear_records();
      issue_pair(CMD_SWAP | 32'h10, CMD_SWAP | 32'h10, gap, first_id, second_id);
      expect_response(first_id, OKAY, "SWAP");
      expect_response(second_id, SLVERR, $sformatf("SWAP %0d cycles after a SWAP", gap));
      wait_swap_end();
      ref_swap(2'd1);
      clear_records();
      issue_pair(CMD_SWAP | 32'h10, CMD_CAPTURE, gap, first_id, second_id);
      expect_response(first_id, OKAY, "SWAP");
      expect_response(second_id, SLVERR, $sformatf("CAPTURE %0d cycles after a SWAP", gap));
      wait_swap_end();
      ref_swap(2'd1);
      if (pending_rise.size() != 1 || capture_cycles.size() != 0)
        fail($sformatf("gap %0d: swaps started %p, CAPTURE pulses %p", gap, pending_rise, capture_cycles));
    end

    // The first SWAP judged after a swap ends is taken
    clear_records();
    u_bfm.issue_write(ADDR_W'(REG_CMD), CMD_SWAP | 32'h10, 4'hF, first_id);
    expect_response(first_id, OKAY, "SWAP");
    w = u_bfm.taken_cycle[first_id];
    swaps_across_end(w, fall, accepted);
    if (accepted != fall) fail($sformatf("swap ended in cycle %0d, next SWAP accepted in %0d", fall, accepted));
    ref_swap(2'd1);
    clear_records();
    wait_swap_end();
    ref_swap(2'd1);

    // A START waiting for the swap claims storage until INIT shows
    clear_records();
    issue_pair(CMD_SWAP | 32'h10, CMD_START, 1, first_id, second_id);
    expect_response(first_id, OKAY, "SWAP");
    expect_response(second_id, OKAY, "START during a swap");
    swaps_across_end(u_bfm.taken_cycle[first_id], fall, accepted);
    if (accepted != 0) fail($sformatf("SWAP taken in cycle %0d beside a waiting START", accepted));
    if (start_cycles.size() != 1 || start_cycles[0] != fall)
      fail($sformatf("START pulses %p, swap ended in cycle %0d", start_cycles, fall));
    ref_swap(2'd1);
    while (init_busy) @(posedge clk);

    // A HALT cancels the waiting START and its claim
    clear_records();
    issue_pair(CMD_SWAP | 32'h10, CMD_START, 1, first_id, second_id);
    u_bfm.issue_write(ADDR_W'(REG_CMD), CMD_HALT, 4'hF, halt_id);
    expect_response(first_id, OKAY, "SWAP");
    expect_response(second_id, OKAY, "START during a swap");
    expect_response(halt_id, OKAY, "HALT during a swap");
    swaps_across_end(u_bfm.taken_cycle[first_id], fall, accepted);
    if (accepted != fall) fail($sformatf("swap ended in cycle %0d, next SWAP accepted in %0d", fall, accepted));
    if (start_cycles.size() != 0) fail($sformatf("a cancelled START pulsed in %p", start_cycles));
    ref_swap(2'd1);
    clear_records();
    wait_swap_end();
    ref_swap(2'd1);
    model_capture = 1'b0;
  endtask

  // CTRL.RATE changes refused around a swap
  task automatic case_rate_swap();
    int ctrl_id;
    int swap_id;
    int filler_id;
    logic [31:0] ctrl_now;
    logic [1:0] resp;
    longint unsigned ctrl_w;
    longint unsigned swap_w;
    bit refused;

    stream_on = 1'b1;
    wait_cycles(20);

    // While a swap runs only a write that keeps RATE is taken
    clear_records();
    u_bfm.issue_write(ADDR_W'(REG_CMD), CMD_SWAP | 32'h10, 4'hF, swap_id);
    expect_response(swap_id, OKAY, "SWAP");
    ref_swap_pending = 1'b1;
    ctrl_now = ref_rw[REG_CTRL];
    write_raw(REG_CTRL, ctrl_now ^ 32'h11, resp);
    if (resp !== SLVERR) fail("RATE change during a swap answered OKAY");
    expect_read(REG_CTRL, "CTRL after a refused RATE change");
    if (cfg_rate !== ctrl_now[0] || cfg_freeze !== ctrl_now[4]) fail("refused CTRL write changed a field");
    expect_write(REG_CTRL, ctrl_now ^ 32'h10, 4'hF, "FREEZE during a swap");
    expect_write(REG_CTRL, ctrl_now ^ 32'h01, 4'hE, "RATE in a disabled lane during a swap");
    write_raw(REG_CTRL, ref_rw[REG_CTRL] ^ 32'h01, resp);
    if (resp !== SLVERR) fail("RATE change with no lane enabled during a swap answered OKAY");
    expect_write(REG_CTRL, ctrl_now, 4'hF, "CTRL back during a swap");
    expect_read(REG_CTRL, "CTRL during a swap");
    wait_swap_end();
    ref_swap_pending = 1'b0;
    ref_swap(2'd1);
    expect_write(REG_CTRL, ctrl_now ^ 32'h01, 4'hF, "RATE change after the swap");
    if (cfg_rate === ctrl_now[0]) fail("RATE change after the swap not taken");
    expect_write(REG_CTRL, ctrl_now, 4'hF, "RATE back");

    // A SWAP taken right behind a RATE change refuses it when the swap is
    // pending in the cycle before the write takes effect or in that cycle
    for (int gap = 1; gap <= 4; gap++) begin
      clear_records();
      ctrl_now = ref_rw[REG_CTRL];
      u_bfm.issue_write(ADDR_W'(REG_CTRL), ctrl_now ^ 32'h01, 4'hF, ctrl_id);
      for (int slot = 1; slot < gap; slot++) begin
        void'(ref_write(`SEC_REG_CAPTURE_CFG, 32'(slot), 4'hF));
        u_bfm.issue_write(ADDR_W'(`SEC_REG_CAPTURE_CFG), 32'(slot), 4'hF, filler_id);
      end
      u_bfm.issue_write(ADDR_W'(REG_CMD), CMD_SWAP | 32'h10, 4'hF, swap_id);
      u_bfm.wait_done(swap_id);
      ctrl_w = u_bfm.taken_cycle[ctrl_id];
      swap_w = u_bfm.taken_cycle[swap_id];
      if (swap_w - ctrl_w != longint'(gap))
        fail($sformatf("CTRL and SWAP taken in cycles %0d and %0d, wanted %0d apart", ctrl_w, swap_w,
                       gap));
      refused = (swap_w + 1 <= ctrl_w + 3);
      expect_response(swap_id, OKAY, $sformatf("SWAP %0d cycles after a RATE change", gap));
      expect_response(ctrl_id, refused ? SLVERR : OKAY,
                      $sformatf("RATE change %0d cycles ahead of a SWAP", gap));
      if (!refused) void'(ref_write(REG_CTRL, ctrl_now ^ 32'h01, 4'hF));
      expect_read(REG_CTRL, $sformatf("CTRL with a SWAP %0d cycles later", gap));
      wait_swap_end();
      ref_swap(2'd1);
      expect_write(REG_CTRL, ctrl_now, 4'hF, "RATE back");
    end
    stream_on = 1'b0;
  endtask
