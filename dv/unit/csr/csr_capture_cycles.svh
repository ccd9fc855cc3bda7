// Commands judged in every cycle around an accepted CAPTURE

  // Short snapshot, busy from the cycle after the pulse for CAPTURE_BUSY_CYCLES
  localparam int CAPTURE_BUSY_CYCLES = 8;

  bit model_short_capture = 1'b0;
  int short_capture_left = 0;

  always @(posedge clk) begin
    if (model_short_capture) begin
      if (reset) short_capture_left <= 0;
      else if (cmd_capture) short_capture_left <= CAPTURE_BUSY_CYCLES;
      else if (short_capture_left != 0) short_capture_left <= short_capture_left - 1;
      capture_busy <= !reset && (cmd_capture || short_capture_left > 1);
    end
  end

  // A capture judged in w pulses in w + 3 and runs through the last busy cycle
  function automatic bit capture_runs(longint unsigned w, longint unsigned judged);
    return judged > w && judged <= w + 3 + CAPTURE_BUSY_CYCLES;
  endfunction

  task automatic case_capture_cycles();
    string names[3] = '{"CAPTURE", "SWAP", "START"};
    logic [31:0] words[3] = '{CMD_CAPTURE, CMD_SWAP | 32'h10, CMD_START};
    int first_id;
    int second_id;
    int last_gap = 3 + CAPTURE_BUSY_CYCLES + 3;
    longint unsigned w;
    longint unsigned judged;
    bit refused;
    string what;

    stream_on = 1'b1;
    model_short_capture = 1'b1;
    wait_cycles(20);

    for (int kind = 0; kind < 3; kind++) begin
      for (int gap = 1; gap <= last_gap; gap++) begin
        what = $sformatf("%s %0d cycles after a CAPTURE", names[kind], gap);
        clear_records();
        issue_pair(CMD_CAPTURE, words[kind], gap, first_id, second_id);
        expect_response(first_id, OKAY, $sformatf("CAPTURE ahead of %s", what));
        w = u_bfm.taken_cycle[first_id];
        judged = u_bfm.taken_cycle[second_id];

        // Expected response
        refused = (kind != 2) && capture_runs(w, judged);
        expect_response(second_id, refused ? SLVERR : OKAY, what);

        // Let everything that was accepted finish
        wait_cycles(8);
        while (capture_busy || init_busy) @(posedge clk);
        if (kind == 1 && !refused) begin
          while (pending_fall.size() == 0) @(posedge clk);
          ref_swap(2'd1);
        end
        wait_cycles(4);

        // Actions seen at the ports
        if (kind == 0 && !refused) begin
          if (capture_cycles.size() != 2 || capture_cycles[0] != w + 3 || capture_cycles[1] != judged + 3)
            fail($sformatf("%s: CAPTURE pulses %p, expected %0d and %0d", what, capture_cycles, w + 3,
                           judged + 3));
        end else if (capture_cycles.size() != 1 || capture_cycles[0] != w + 3)
          fail($sformatf("%s: CAPTURE pulses %p, expected %0d", what, capture_cycles, w + 3));
        if (pending_rise.size() != ((kind == 1 && !refused) ? 1 : 0))
          fail($sformatf("%s: swaps started in %p", what, pending_rise));
        if (kind == 2 && (start_cycles.size() != 1 || start_cycles[0] != judged + 3))
          fail($sformatf("%s: START pulses %p, expected %0d", what, start_cycles, judged + 3));
        if (kind != 2 && start_cycles.size() != 0)
          fail($sformatf("%s: START pulses %p", what, start_cycles));
      end
    end

    model_short_capture = 1'b0;
    stream_on = 1'b0;
  endtask
