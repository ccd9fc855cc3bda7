// Live echo and NEXT sets of both ports, read back after a long TRACK run

  // With +coef_file=<path> the link runs on until the master has been
  // +coef_track=<beats> beats in TRACK, and then every live echo and NEXT word
  // of both ports is read over MM into that file. The line keeps running
  // during the reads, so the file gives the beats at which they start and end.
  string coef_file = "";
  int coef_track_beats = 50_000;
  longint unsigned master_track_beat = 0;

  initial begin
    void'($value$plusargs("coef_file=%s", coef_file));
    void'($value$plusargs("coef_track=%d", coef_track_beats));
  end

  always @(posedge clk)
    if (!reset && master_track_beat == 0 && train_state[MASTER] === `SEC_ST_TRACK)
      master_track_beat = beats_taken();

  logic [31:0] echo_read[PORTS][PAIRS][ECHO_TAPS];
  logic [31:0] next_read[PORTS][`SEC_PATHS][NEXT_TAPS];

  task automatic coefficients_read(int port);
    for (int p = 0; p < PAIRS; p++)
      for (int k = 0; k < ECHO_TAPS; k++)
        mm_read(port, `SEC_LIVE_BASE | (`SEC_OFS_ECHO + `SEC_ECHO_TAPS * p + k),
                echo_read[port][p][k]);
    for (int path = 0; path < `SEC_PATHS; path++)
      for (int k = 0; k < NEXT_TAPS; k++)
        mm_read(port, `SEC_LIVE_BASE | (`SEC_OFS_NEXT + `SEC_NEXT_TAPS * path + k),
                next_read[port][path][k]);
  endtask

  task automatic coefficients_write(string cable, int rate);
    longint unsigned read_start, read_end;
    int fd;
    if (coef_file == "") return;
    if (master_track_beat == 0) begin
      fail("master never in TRACK, no coefficients read");
      return;
    end
    while (beats_taken() < master_track_beat + coef_track_beats) @(posedge clk);

    // Decisions over the second half of the run, with the usual 1 % bound
    decisions_check(MASTER, coef_track_beats / 2);
    decisions_check(SLAVE, coef_track_beats / 2);

    read_start = beats_taken();
    fork
      coefficients_read(MASTER);
      coefficients_read(SLAVE);
    join
    read_end = beats_taken();
    $display("coefficients read from beat %0d to %0d, master in TRACK from beat %0d", read_start,
             read_end, master_track_beat);

    fd = $fopen(coef_file, "w");
    if (fd == 0) begin
      fail($sformatf("cannot write %s", coef_file));
      return;
    end
    $fwrite(fd, "cable %s %0d\ntaps %0d %0d\nbeats %0d %0d %0d\n", cable, rate, ECHO_TAPS,
            NEXT_TAPS, master_track_beat, read_start, read_end);
    for (int port = 0; port < PORTS; port++) begin
      for (int p = 0; p < PAIRS; p++)
        for (int k = 0; k < ECHO_TAPS; k++)
          $fwrite(fd, "%s echo %0d %0d %0d\n", port_name[port], p, k,
                  $signed(echo_read[port][p][k]));
      for (int path = 0; path < `SEC_PATHS; path++)
        for (int k = 0; k < NEXT_TAPS; k++)
          $fwrite(fd, "%s next %0d %0d %0d\n", port_name[port], path, k,
                  $signed(next_read[port][path][k]));
    end
    $fclose(fd);
  endtask
