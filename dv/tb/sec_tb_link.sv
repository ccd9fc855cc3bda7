// Two linked ports, a master and a slave, training against each other
`timescale 1ns / 1ps
`include "sec_defs.vh"

module sec_tb_link #(
    parameter int THP       = 0,
    parameter int ECHO_TAPS = `SEC_ECHO_TAPS,
    parameter int NEXT_TAPS = `SEC_NEXT_TAPS
);

  localparam int PAIRS = `SEC_PAIRS;
  localparam int PORTS = 2;
  localparam int MASTER = 0;
  localparam int SLAVE = 1;
  localparam int SAMPLE_W = `SEC_PAIRS * `SEC_SAMPLE_W;
  localparam int TXSYM_W = `SEC_PAIRS * `SEC_SYM_IDX_W;
  localparam int TXDAC_W = `SEC_PAIRS * `SEC_TXDAC_W;
  localparam int DECISION_W = `SEC_PAIRS * `SEC_DEC_W;
  localparam int FLUSH = ECHO_TAPS + `SEC_FLUSH_EXTRA;

  // Clock and reset
  logic clk = 1'b0;
  logic reset = 1'b1;
  longint unsigned cycle = 0;

  always #1.25 clk = ~clk;
  always @(posedge clk) cycle <= cycle + 1;

  // Both ports run from one symbol clock, at 400 MBd or every other cycle
  bit stream_on = 1'b0;
  bit half_rate = 1'b0;
  bit cadence_odd = 1'b0;
  logic beat_next;

  assign beat_next = stream_on && !(half_rate && cadence_odd);

  always @(posedge clk) cadence_odd <= stream_on && half_rate && !cadence_odd;

  // Port signals
  logic [`SEC_PHASE_W-1:0] phase_code[PORTS];
  logic [`SEC_STATE_W-1:0] train_state[PORTS];
  logic retrain_req[PORTS];
  logic m_txdac_valid[PORTS];
  logic [TXDAC_W-1:0] m_txdac_data[PORTS];
  logic [SAMPLE_W-1:0] adc_sample[PORTS];
  longint line_signal[PORTS][PAIRS];

  // Sampling phases, by role. The slave's code moves its whole sampling and
  // transmit clock, the master's moves its ADC alone, so the master samples
  // the slave's symbols at its own code less the slave's, plus the fraction
  // of a symbol that the round trip leaves (+round_trip_codes, see
  // link_start). The echo and NEXT responses are symbol-spaced and do not
  // follow the master's ADC phase. That is exact only while the master's
  // code stays constant, as PHASE_CFG.MASTER_CODE keeps it today.
  logic [`SEC_PHASE_W-1:0] master_view_code;
  logic [`SEC_PHASE_W-1:0] master_phase, slave_phase;
  int master_slip, slave_slip;

  assign master_view_code = phase_code[MASTER] - phase_code[SLAVE];

  sec_phase_interp_model u_master_interp (
      .clk       (clk),
      .reset     (reset),
      .step      (beat_next),
      .phase_code(master_view_code),
      .phase     (master_phase),
      .slip      (master_slip)
  );

  sec_phase_interp_model u_slave_interp (
      .clk       (clk),
      .reset     (reset),
      .step      (beat_next),
      .phase_code(phase_code[SLAVE]),
      .phase     (slave_phase),
      .slip      (slave_slip)
  );

  longint master_line[PAIRS];
  longint slave_line [PAIRS];

  sec_link_cable_model u_link (
      .clk            (clk),
      .step           (beat_next),
      .master_phase   (master_phase),
      .master_slip    (master_slip),
      .slave_phase    (slave_phase),
      .slave_slip     (slave_slip),
      .master_tx_valid(m_txdac_valid[MASTER]),
      .master_tx_data (m_txdac_data[MASTER]),
      .slave_tx_valid (m_txdac_valid[SLAVE]),
      .slave_tx_data  (m_txdac_data[SLAVE]),
      .master_line    (master_line),
      .slave_line     (slave_line)
  );

  always_comb begin
    line_signal[MASTER] = master_line;
    line_signal[SLAVE]  = slave_line;
  end

  // Front end. The round trip from an s_txsym beat to the s_sample beat with
  // the echo of tap 0 is SEC_ALIGN_OFFSET symbols at both rates, which is what
  // DELAY_p.ALIGN fits at its reset value. The cable keeps what the m_txdac
  // latency, its own output register and the ADC leave of it.
  localparam int FRONT_END_ROUND_TRIP = `SEC_ALIGN_OFFSET;

  function automatic int line_word_beats(int rate);
    int cycles_per_beat = (rate == 200) ? 2 : 1;
    return (`SEC_TXDAC_LAT + cycles_per_beat) / cycles_per_beat;
  endfunction

  task automatic front_end_set(int rate);
    u_link.round_trip_set(FRONT_END_ROUND_TRIP - line_word_beats(rate) - 1 -
                          side[MASTER].u_adc.LATENCY);
  endtask

  // PCS levels each port sent on s_txsym, by beat since reset
  logic [PAIRS*`SEC_LEVEL_W-1:0] levels_sent[PORTS][$];

  // Per port: PCS, ADC, streaming and management BFMs, the port and its trace
  for (genvar port = 0; port < PORTS; port++) begin : side
    logic [TXSYM_W-1:0] pcs_symbols;
    logic s_sample_valid;
    logic [SAMPLE_W-1:0] s_sample_data;
    logic s_txsym_valid;
    logic [TXSYM_W-1:0] s_txsym_data;
    logic m_decision_valid;
    logic [DECISION_W-1:0] m_decision_data;
    logic [`SEC_MM_ADDR_W-1:0] s_mm_address;
    logic s_mm_read;
    logic s_mm_write;
    logic [`SEC_MM_DATA_W-1:0] s_mm_writedata;
    logic [`SEC_MM_BE_W-1:0] s_mm_byteenable;
    logic [`SEC_MM_BURST_W-1:0] s_mm_burstcount;
    logic s_mm_waitrequest;
    logic [`SEC_MM_DATA_W-1:0] s_mm_readdata;
    logic s_mm_readdatavalid;
    logic [1:0] s_mm_response;
    logic s_mm_writeresponsevalid;
    logic irq;
    logic [`SEC_DIAG_DATA_W-1:0] m_diag_data;
    logic m_diag_valid;
    logic m_diag_ready;
    logic m_diag_startofpacket;
    logic m_diag_endofpacket;
    logic [`SEC_DIAG_EMPTY_W-1:0] m_diag_empty;

    sec_pcs_model #(
        .SEED(11 + 40 * port)
    ) u_pcs (
        .clk        (clk),
        .step       (beat_next),
        .train_state(train_state[port]),
        .symbols    (pcs_symbols)
    );

    sec_adc_model #(
        .SEED(5 + 40 * port)
    ) u_adc (
        .clk        (clk),
        .step       (beat_next),
        .line_signal(line_signal[port]),
        .sample     (adc_sample[port])
    );

    sec_avst_source #(
        .DATA_W(SAMPLE_W),
        .SEED  (101 + port)
    ) u_sample_source (
        .clk      (clk),
        .send     (beat_next),
        .send_data(adc_sample[port]),
        .valid    (s_sample_valid),
        .data     (s_sample_data)
    );

    sec_avst_source #(
        .DATA_W(TXSYM_W),
        .SEED  (202 + port)
    ) u_txsym_source (
        .clk      (clk),
        .send     (beat_next),
        .send_data(pcs_symbols),
        .valid    (s_txsym_valid),
        .data     (s_txsym_data)
    );

    sec_avst_sink #(
        .DATA_W(DECISION_W)
    ) u_decision_sink (
        .clk  (clk),
        .valid(m_decision_valid),
        .data (m_decision_data)
    );

    sec_avmm_master_bfm #(
        .ADDR_W(`SEC_MM_ADDR_W),
        .SEED  (303 + port)
    ) u_mm (
        .clk                 (clk),
        .reset               (reset),
        .m_address           (s_mm_address),
        .m_read              (s_mm_read),
        .m_write             (s_mm_write),
        .m_writedata         (s_mm_writedata),
        .m_byteenable        (s_mm_byteenable),
        .m_burstcount        (s_mm_burstcount),
        .m_waitrequest       (s_mm_waitrequest),
        .m_readdata          (s_mm_readdata),
        .m_readdatavalid     (s_mm_readdatavalid),
        .m_response          (s_mm_response),
        .m_writeresponsevalid(s_mm_writeresponsevalid)
    );

    sec_avmm_monitor #(
        .ADDR_W     (`SEC_MM_ADDR_W),
        .MAX_PENDING(`SEC_MM_MAX_PENDING),
        .ALLOWANCE  (`SEC_MM_ALLOWANCE),
        .MAX_BURST  (`SEC_MM_MAX_BURST)
    ) u_mm_monitor (
        .clk               (clk),
        .reset             (reset),
        .address           (s_mm_address),
        .read              (s_mm_read),
        .write             (s_mm_write),
        .writedata         (s_mm_writedata),
        .byteenable        (s_mm_byteenable),
        .burstcount        (s_mm_burstcount),
        .waitrequest       (s_mm_waitrequest),
        .readdata          (s_mm_readdata),
        .readdatavalid     (s_mm_readdatavalid),
        .response          (s_mm_response),
        .writeresponsevalid(s_mm_writeresponsevalid)
    );

    sec_avst_ready_sink #(
        .DATA_W (`SEC_DIAG_DATA_W),
        .EMPTY_W(`SEC_DIAG_EMPTY_W),
        .SEED   (404 + port)
    ) u_diag_sink (
        .clk          (clk),
        .reset        (reset),
        .data         (m_diag_data),
        .valid        (m_diag_valid),
        .ready        (m_diag_ready),
        .startofpacket(m_diag_startofpacket),
        .endofpacket  (m_diag_endofpacket),
        .empty        (m_diag_empty)
    );

    sec_top #(
        .THP      (THP),
        .ECHO_TAPS(ECHO_TAPS),
        .NEXT_TAPS(NEXT_TAPS)
    ) dut (
        .clk                    (clk),
        .reset                  (reset),
        .reset_req              (1'b0),
        .s_sample_valid         (s_sample_valid),
        .s_sample_data          (s_sample_data),
        .s_txsym_valid          (s_txsym_valid),
        .s_txsym_data           (s_txsym_data),
        .m_txdac_valid          (m_txdac_valid[port]),
        .m_txdac_data           (m_txdac_data[port]),
        .m_decision_valid       (m_decision_valid),
        .m_decision_data        (m_decision_data),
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
        .irq                    (irq),
        .m_diag_data            (m_diag_data),
        .m_diag_valid           (m_diag_valid),
        .m_diag_ready           (m_diag_ready),
        .m_diag_startofpacket   (m_diag_startofpacket),
        .m_diag_endofpacket     (m_diag_endofpacket),
        .m_diag_empty           (m_diag_empty),
        .phase_code             (phase_code[port]),
        .train_state            (train_state[port]),
        .retrain_req            (retrain_req[port])
    );

    always @(posedge clk) begin
      if (reset) levels_sent[port].delete();
      else if (s_txsym_valid) begin
        logic [PAIRS*`SEC_LEVEL_W-1:0] word;
        for (int p = 0; p < PAIRS; p++)
          word[`SEC_LEVEL_W*p+:`SEC_LEVEL_W] = `SEC_LEVEL_W'(
              2 * int'(s_txsym_data[`SEC_SYM_IDX_W*p+:`SEC_SYM_IDX_W]) - 15);
        levels_sent[port].push_back(word);
      end
    end

    // Trace in the format of sec_tb, one file per port
    int trace_fd = 0;
    logic irq_traced = 1'b0;
    logic reset_traced = 1'b1;
    logic [`SEC_STATE_W-1:0] state_traced = '0;
    logic [`SEC_PHASE_W-1:0] phase_traced = '0;

    always @(posedge clk) begin
      if (trace_fd != 0) begin
        if (reset) $fwrite(trace_fd, "R %0d\n", cycle);
        if (s_sample_valid || s_txsym_valid)
          $fwrite(trace_fd, "I %0d %0d %h %0d %h\n", cycle, s_sample_valid, s_sample_data,
                  s_txsym_valid, s_txsym_data);
        if (m_decision_valid) $fwrite(trace_fd, "O %0d %h\n", cycle, m_decision_data);
        if (m_txdac_valid[port]) $fwrite(trace_fd, "X %0d %h\n", cycle, m_txdac_data[port]);
        if (irq !== irq_traced) $fwrite(trace_fd, "Q %0d %0d\n", cycle, irq);
        if (!reset && (reset_traced || train_state[port] !== state_traced))
          $fwrite(trace_fd, "T %0d %h\n", cycle, train_state[port]);
        if (retrain_req[port]) $fwrite(trace_fd, "Y %0d\n", cycle);
        if (!reset && (reset_traced || phase_code[port] !== phase_traced))
          $fwrite(trace_fd, "H %0d %h\n", cycle, phase_code[port]);
        if (!reset && m_diag_valid)
          $fwrite(trace_fd, "G %0d %h %0d %0d %0d\n", cycle, m_diag_data, m_diag_startofpacket,
                  m_diag_endofpacket, m_diag_empty);
      end
      irq_traced <= irq;
      reset_traced <= reset;
      state_traced <= train_state[port];
      phase_traced <= phase_code[port];
    end
  end

  int errors = 0;
  string cases_dir = "dv/tests/cases";
  string port_name[PORTS] = '{"master", "slave"};

  task automatic fail(string what);
    errors++;
    if (errors <= 20) $display("ERROR cycle %0d: %s", cycle, what);
  endtask

  // Management access per port
  task automatic mm_write(int port, logic [`SEC_MM_ADDR_W-1:0] address, logic [31:0] data);
    logic [1:0] response;
    if (port == MASTER) side[MASTER].u_mm.write(address, data, 4'hf, response);
    else side[SLAVE].u_mm.write(address, data, 4'hf, response);
    if (response !== `SEC_RESP_OKAY)
      fail($sformatf("%s: write %h = %h answered %b", port_name[port], address, data, response));
  endtask

  task automatic mm_read(int port, logic [`SEC_MM_ADDR_W-1:0] address, output logic [31:0] data);
    logic [1:0] response;
    if (port == MASTER) side[MASTER].u_mm.read(address, data, response);
    else side[SLAVE].u_mm.read(address, data, response);
    if (response !== `SEC_RESP_OKAY)
      fail($sformatf("%s: read %h answered %b", port_name[port], address, response));
  endtask

  function automatic longint unsigned beats_taken();
    return side[MASTER].u_sample_source.beats;
  endfunction

  task automatic wait_beats(int count);
    longint unsigned target = beats_taken() + count;
    while (beats_taken() < target) @(posedge clk);
  endtask

  function automatic string state_name(logic [`SEC_STATE_W-1:0] state);
    case (state)
      `SEC_ST_IDLE:     return "IDLE";
      `SEC_ST_INIT:     return "INIT";
      `SEC_ST_CANCEL:   return "CANCEL";
      `SEC_ST_QUIET:    return "QUIET";
      `SEC_ST_EQUALIZE: return "EQUALIZE";
      `SEC_ST_TRACK:    return "TRACK";
      default:          return $sformatf("state %0d", state);
    endcase
  endfunction

  // PCS of the link: a port that restarts itself with retrain_req takes its
  // partner along. The block has no PCS input, so the model writes the
  // partner's CMD as its software would, START for a restart to INIT and
  // HALT for one to IDLE. The write is presented in the cycle after
  // retrain_req, taken there and acts three cycles later, so the partner's
  // new state shows PCS_SKEW cycles after the requester's. Both ports asking
  // in the same cycle need nothing.
  localparam int PCS_SKEW = 5;

  typedef struct {
    int port;
    longint unsigned cycle;
    logic [`SEC_STATE_W-1:0] state;
    int id;
  } pcs_request_t;

  bit pcs_on = 1'b1;
  pcs_request_t pcs_requests[$];
  longint unsigned init_cycles[PORTS][$];
  logic [`SEC_STATE_W-1:0] pcs_state_before[PORTS];

  always @(posedge clk) begin
    for (int port = 0; port < PORTS; port++) begin
      if (!reset && train_state[port] === `SEC_ST_INIT && pcs_state_before[port] !== `SEC_ST_INIT)
        init_cycles[port].push_back(cycle);
      pcs_state_before[port] = reset ? `SEC_ST_IDLE : train_state[port];
    end
    if (!reset && pcs_on)
      for (int port = 0; port < PORTS; port++)
        if (retrain_req[port] === 1'b1 && retrain_req[PORTS-1-port] !== 1'b1) begin
          int partner, command, id;
          partner = PORTS - 1 - port;
          command = (train_state[port] === `SEC_ST_INIT) ? `SEC_CMD_START : `SEC_CMD_HALT;
          if (partner == MASTER) side[MASTER].u_mm.issue_write(`SEC_REG_CMD, 32'd1 << command,
                                                               4'hf, id);
          else side[SLAVE].u_mm.issue_write(`SEC_REG_CMD, 32'd1 << command, 4'hf, id);
          pcs_requests.push_back('{port, cycle, train_state[port], id});
          $display("PCS: %s restarts to %s in cycle %0d, %s taken along", port_name[port],
                   state_name(train_state[port]), cycle, port_name[partner]);
        end
  end

  // Every write of the PCS answered OKAY
  task automatic pcs_answers_check();
    foreach (pcs_requests[i]) begin
      int partner = PORTS - 1 - pcs_requests[i].port;
      int id = pcs_requests[i].id;
      logic [1:0] response = 2'bxx;
      bit done;
      if (partner == MASTER) begin
        done = side[MASTER].u_mm.result_done.exists(id);
        if (done) response = side[MASTER].u_mm.result_resp[id][0];
      end else begin
        done = side[SLAVE].u_mm.result_done.exists(id);
        if (done) response = side[SLAVE].u_mm.result_resp[id][0];
      end
      if (!done || response !== `SEC_RESP_OKAY)
        fail($sformatf("PCS: CMD write to the %s after cycle %0d %s", port_name[partner],
                       pcs_requests[i].cycle, done ? $sformatf("answered %b", response) :
                                                     "not answered"));
    end
  endtask

  // Trace files, opened before reset so the R records are in them
  task automatic traces_open(string name);
    int fd[PORTS];
    foreach (fd[port]) begin
      string path = $sformatf("%s_%s.trace", name, port_name[port]);
      fd[port] = $fopen(path, "w");
      if (fd[port] == 0) $fatal(1, "cannot write trace %s", path);
      $fwrite(fd[port], "P THP %0d\nP WRITE_RESPONSES 1\nP ECHO_TAPS %0h\nP NEXT_TAPS %0h\n", THP,
              ECHO_TAPS, NEXT_TAPS);
    end
    side[MASTER].trace_fd = fd[MASTER];
    side[SLAVE].trace_fd = fd[SLAVE];
    side[MASTER].u_mm.trace_fd = fd[MASTER];
    side[SLAVE].u_mm.trace_fd = fd[SLAVE];
  endtask

  task automatic traces_close();
    #0.1;
    $fwrite(side[MASTER].trace_fd, "E %0d\n", cycle - 1);
    $fwrite(side[SLAVE].trace_fd, "E %0d\n", cycle - 1);
    $fclose(side[MASTER].trace_fd);
    $fclose(side[SLAVE].trace_fd);
    side[MASTER].trace_fd = 0;
    side[SLAVE].trace_fd = 0;
    side[MASTER].u_mm.trace_fd = 0;
    side[SLAVE].u_mm.trace_fd = 0;
  endtask

  // Start-up settings, written during INIT as software would. The phases keep
  // their reset lengths unless +phase_beats is given, because the reset step
  // table is geared for them. At 8,192 beats neither port opens its eye.
  // With plain_setup every other register keeps its reset value.
  int phase_beats = 0;
  bit plain_setup = 1'b0;

  // GEAR_LEN_1 carries GAIN_GEARS, so a write of the gear length keeps it at
  // its reset value, or at +gain_gears=<n> when the run gives one
  localparam logic [31:0] GAIN_GEARS_MASK = 32'h7 << `SEC_GAIN_GEARS_LSB;
  int gain_gears_arg = -1;

  initial if (!$value$plusargs("gain_gears=%d", gain_gears_arg)) gain_gears_arg = -1;

  function automatic logic [31:0] gear_len_1_word(logic [31:0] len);
    logic [31:0] gain = `SEC_GEAR_LEN_1_RESET & GAIN_GEARS_MASK;
    if (gain_gears_arg >= 0)
      gain = (32'(gain_gears_arg) << `SEC_GAIN_GEARS_LSB) & GAIN_GEARS_MASK;
    return (len & ~GAIN_GEARS_MASK) | gain;
  endfunction
  int line_rate = 400;
  localparam int TRACK_BEATS = 8192;

  // How early each side samples the far end, in codes (see link_start)
  localparam int MARGIN_SYMBOLS = 4;
  int margin_codes = MARGIN_SYMBOLS * (1 << `SEC_PHASE_W);

  function automatic int cancel_beats();
    return phase_beats != 0 ? phase_beats : `SEC_CANCEL_LEN_RESET;
  endfunction

  function automatic int equalize_beats();
    return phase_beats != 0 ? phase_beats : `SEC_EQUALIZE_LEN_RESET;
  endfunction

  // +startup_limit=<beats> lets a start-up restart within that many beats,
  // as the start-phase sweep allows
  int startup_limit = 0;

  function automatic int startup_wait();
    return startup_limit > startup_beats() ? startup_limit : startup_beats();
  endfunction

  function automatic int startup_beats();
    return 8 + FLUSH + 2 * cancel_beats() + equalize_beats() +
        (THP != 0 ? `SEC_EXCHANGE_LEN_RESET : 0) + 200;
  endfunction

  task automatic port_setup(int port);
    logic [31:0] ctrl = `SEC_CTRL_RESET;
    int round_trip = line_word_beats(line_rate) + u_link.round_trip() + 1 +
        side[MASTER].u_adc.LATENCY;
    if (gain_gears_arg >= 0)
      mm_write(port, `SEC_REG_GEAR_LEN_1, gear_len_1_word(`SEC_GEAR_LEN_1_RESET));
    ctrl[`SEC_CTRL_RATE] = (line_rate == 200);
    ctrl[`SEC_CTRL_MASTER] = (port == MASTER);
    if ($test$plusargs("step_rule")) mm_write(port, `SEC_REG_STEP_RULE, 32'h1);
    if (plain_setup) begin
      mm_write(port, `SEC_REG_CTRL, ctrl);
      return;
    end
    ctrl[`SEC_CTRL_AUTO_START] = 1'b0;
    ctrl[`SEC_CTRL_AUTO_RETRAIN] = 1'b0;
    ctrl[`SEC_CTRL_FILTERED] = 1'b1;
    for (int p = 0; p < PAIRS; p++)
      mm_write(port, `SEC_REG_DELAY0 + p, (round_trip - `SEC_ALIGN_OFFSET) << 8);
    if (phase_beats != 0) begin
      mm_write(port, `SEC_REG_CANCEL_LEN, phase_beats);
      mm_write(port, `SEC_REG_EQUALIZE_LEN, phase_beats);
      mm_write(port, `SEC_REG_GEAR_LEN_0, phase_beats / 4);
      mm_write(port, `SEC_REG_GEAR_LEN_1, gear_len_1_word(phase_beats / 4));
      mm_write(port, `SEC_REG_GEAR_LEN_2, phase_beats / 4);
    end
    mm_write(port, `SEC_REG_CANCEL_CHECK, 32'h0);
    mm_write(port, `SEC_REG_MSE_EQ, 32'h00ff_ffff);
    mm_write(port, `SEC_REG_MSE_DIV, 32'h00ff_ffff);
    mm_write(port, `SEC_REG_CTRL, ctrl);
  endtask

  // Lock of the slave, polled over MM through TRACK
  //
  // EQUALIZE may lose a lock on a closed PAM2 eye, so the sticky LOCK_LOST is
  // cleared first and only a loss in TRACK counts.
  task automatic slave_lock_watch(int beats, output int lock_beats);
    longint unsigned start = beats_taken();
    logic [31:0] status, irq_status;
    bit reported = 1'b0;
    lock_beats = -1;
    mm_write(SLAVE, `SEC_REG_IRQ_STATUS, 32'(1) << `SEC_IRQ_LOCK_LOST);
    while (beats_taken() < start + beats) begin
      wait_beats(128);
      mm_read(SLAVE, `SEC_REG_STATUS, status);
      mm_read(SLAVE, `SEC_REG_IRQ_STATUS, irq_status);
      if (status[`SEC_STAT_LOCK] && lock_beats < 0) lock_beats = int'(beats_taken() - start);
      if (!reported && lock_beats >= 0 && (!status[`SEC_STAT_LOCK] ||
                                           irq_status[`SEC_IRQ_LOCK_LOST])) begin
        fail($sformatf("slave lost lock %0d beats into TRACK", beats_taken() - start));
        reported = 1'b1;
      end
    end
    if (lock_beats < 0) fail("slave loop never locked in TRACK");
    $display("slave lock read %0d beats into TRACK", lock_beats);
  endtask

  // Decisions of one port against the levels the other sent. Each pair has
  // its own delay, because the cable skews the pairs and an unaided FFE may
  // settle on a different cursor per pair. The delay is found over the first
  // half of the window and held for the rest, where a pair may have at most
  // 1 % symbol errors, as the ADC noise makes a few. The search widens by
  // the flight time that a clock offset adds to the line.
  localparam int MAX_DELAY = 64;

  function automatic int delay_limit();
    return MAX_DELAY + 2 * (margin_codes / (1 << `SEC_PHASE_W) - MARGIN_SYMBOLS);
  endfunction

  task automatic decisions_check(int port, int beats);
    int other = PORTS - 1 - port;
    int last = (port == MASTER) ? side[MASTER].u_decision_sink.beat_data.size() :
        side[SLAVE].u_decision_sink.beat_data.size();
    int first = last - beats;
    int middle = first + beats / 2;
    int errors_seen = 0;
    string text = "";
    for (int p = 0; p < PAIRS; p++) begin
      int best_delay = 0, best_errors = beats + 1, count;
      for (int delay = 0; delay < delay_limit(); delay++) begin
        count = symbol_errors(port, other, p, first, middle, delay);
        if (count < best_errors) begin
          best_errors = count;
          best_delay  = delay;
        end
      end
      count = symbol_errors(port, other, p, middle, last, best_delay);
      if (count * 100 > last - middle) errors_seen += count;
      text = {text, $sformatf(" pair %0d: %0d errors at delay %0d,", p, count, best_delay)};
    end
    $display("%s decisions against the %s levels over %0d beats:%s", port_name[port],
             port_name[other], last - middle, text);
    if (errors_seen != 0)
      fail($sformatf("%s: %0d symbol errors on pairs above 1 %% after alignment", port_name[port],
                     errors_seen));
  endtask

  // Decision output beat b carries decision b - FFE_PRE, compared with the
  // level the other port sent delay beats before it
  function automatic int symbol_errors(int port, int other, int pair, int first, int last,
                                       int delay);
    int count = 0;
    for (int b = first; b < last; b++) begin
      logic [DECISION_W-1:0] data;
      int n = b - `SEC_FFE_PRE - delay;
      int index;
      if (n < 0 || n >= levels_sent[other].size()) begin
        count++;
        continue;
      end
      data = (port == MASTER) ? side[MASTER].u_decision_sink.beat_data[b] :
          side[SLAVE].u_decision_sink.beat_data[b];
      index = int'(data[`SEC_DEC_W*pair+`SEC_SOFT_W+:`SEC_SYM_IDX_W]);
      if (2 * index - 15 != int'($signed(levels_sent[other][n][`SEC_LEVEL_W*pair+:`SEC_LEVEL_W])))
        count++;
    end
    return count;
  endfunction

  task automatic wait_track(int port, int max_beats);
    longint unsigned limit = beats_taken() + max_beats;
    while (train_state[port] !== `SEC_ST_TRACK) begin
      if (beats_taken() >= limit) begin
        fail($sformatf("%s: no TRACK within %0d beats, train_state %s", port_name[port], max_beats,
                       state_name(train_state[port])));
        return;
      end
      @(posedge clk);
    end
    $display("%s in TRACK at beat %0d", port_name[port], beats_taken());
  endtask

  task automatic monitors_read(int port);
    logic [31:0] mse, status, irq_status;
    for (int p = 0; p < PAIRS; p++) begin
      mm_read(port, `SEC_REG_MSE0 + p, mse);
      $display("%s pair %0d: MSE %0.5f", port_name[port], p, real'(mse) / 65536.0);
    end
    mm_read(port, `SEC_REG_STATUS, status);
    mm_read(port, `SEC_REG_IRQ_STATUS, irq_status);
    $display("%s STATUS %h, IRQ_STATUS %h", port_name[port], status, irq_status);
    if (!irq_status[`SEC_IRQ_TRAIN_DONE]) fail($sformatf("%s: TRAIN_DONE not set", port_name[port]));
  endtask

  // The slave's loop running away shows as its code moving by symbols. We stop
  // the run with a failure before a sampling phase slips past the far end.
  // With a clock offset a locked loop cancels the drift, so the code may move
  // by the drift on top.
  localparam int RUNAWAY_CODES = 3 * (1 << `SEC_PHASE_W);

  function automatic int runaway_limit();
    longint drift_codes = u_slave_interp.drift >>> 16;
    return RUNAWAY_CODES + int'(drift_codes < 0 ? -drift_codes : drift_codes);
  endfunction

  task automatic runaway_watch(string name);
    forever begin
      @(posedge clk);
      if (u_slave_interp.code_unwrapped > runaway_limit() ||
          u_slave_interp.code_unwrapped < -runaway_limit()) begin
        fail($sformatf("slave phase_code moved %0d codes, slave in %s",
                       u_slave_interp.code_unwrapped, state_name(train_state[SLAVE])));
        link_end(name);
      end
    end
  endtask

  task automatic link_end(string name);
    pcs_answers_check();
    if (side[MASTER].u_mm.errors + side[SLAVE].u_mm.errors != 0) fail("MM master errors");
    if (side[MASTER].u_mm_monitor.errors + side[SLAVE].u_mm_monitor.errors != 0)
      fail("MM monitor errors");
    traces_close();
    if (errors == 0) begin
      $display("PASS %s", name);
      $finish;
    end else begin
      $display("FAIL %s: %0d errors", name, errors);
      $fatal(1, "%s failed", name);
    end
  endtask

  // Both ports leave reset together with AUTO_START, so their timelines line
  // up. Each side samples the far end four symbols early, which the receiver
  // does not notice and which leaves room for the code to move either way.
  //
  // Both ports run from one clock, so a clock offset is the far end's
  // timeline resampled at a drifting phase. Sampling later than the far end
  // has sent cannot be formed, so with an offset the line gets a flight time
  // that covers twice the drift of the whole run (a start-up may take twice
  // its nominal length before a wait fails). Up to second order in the
  // offset this is the line between two free clocks, whose far end has sent
  // that much more by then.
  function automatic int flight_codes(int startups, int ppm);
    longint run_beats = 2 * longint'(startups) * startup_wait() + TRACK_BEATS;
    longint drift = (run_beats * (ppm < 0 ? -ppm : ppm) + 999_999) / 1_000_000;
    return int'(MARGIN_SYMBOLS + 2 * drift) * (1 << `SEC_PHASE_W);
  endfunction

  bit detector_from_track = 1'b0;
  bit hold_from_live = 1'b0;
  logic [3:0] track_pairs = 4'hf;
  logic [31:0] slave_ffe_hold;

  // How late the slave starts to sample the far end, in codes
  // (+slave_offset=<codes>). The restart tests' second start-up begins 33
  // codes earlier than their first, because a slave keeps its phase through
  // INIT, and top_link_thp_early starts its only start-up there.
  int slave_offset = 10;
  localparam int EARLY_OFFSET = 10 - 33;

  // The fraction of a symbol that the cable's round trip leaves, in codes
  // (+round_trip_codes=<0 to 127>). The master samples the slave's symbols
  // that many codes later than on a line of whole symbols.
  int round_trip_codes = 0;

  // FFE_HOLD from the mean of the slave's own first precursor taps, so the
  // loop starts from the FFE that EQUALIZE left
  task automatic slave_hold_from_live();
    logic [31:0] value;
    longint total = 0;
    for (int p = 0; p < PAIRS; p++) begin
      mm_read(SLAVE, `SEC_LIVE_BASE | (`SEC_OFS_FFE + `SEC_FFE_TAPS * p + `SEC_FFE_PRE - 1), value);
      total += longint'($signed(value));
    end
    value = 32'(total / PAIRS);
    $display("slave FFE_HOLD.VALUE set to %0d from the live FFE", $signed(value));
    mm_write(SLAVE, `SEC_REG_FFE_HOLD, (32'd1 << 31) | (value & ((32'd1 << `SEC_COEF_W) - 1)));
  endtask

  // Line, models and both ports from reset to the first beat
  task automatic link_start(string name, string cable, int rate, int slave_offset, int ppm,
                            int startups);
    string trace_name = name;
    logic [31:0] timing_cfg;
    line_rate = rate;
    half_rate = (rate == 200);
    max_cycles = 8 * (startups * startup_wait() + TRACK_BEATS);
    void'($value$plusargs("trace_name=%s", trace_name));
    traces_open(trace_name);
    line_load(cable, rate);
    side[MASTER].u_adc.noise = 1;
    side[SLAVE].u_adc.noise = 1;
    side[MASTER].u_pcs.follow_state = 1'b1;
    side[SLAVE].u_pcs.follow_state = 1'b1;
    margin_codes = flight_codes(startups, ppm);
    if (ppm != 0)
      $display("clocks %0d ppm apart, far end sampled %0d symbols late", ppm,
               margin_codes / (1 << `SEC_PHASE_W));
    if (round_trip_codes != 0)
      $display("round trip %0d/%0d of a symbol over whole symbols", round_trip_codes,
               1 << `SEC_PHASE_W);
    u_slave_interp.phase_step(slave_offset - margin_codes);
    u_slave_interp.offset_ppm = ppm;
    u_master_interp.phase_step(round_trip_codes - slave_offset - margin_codes);
    u_master_interp.offset_ppm = -ppm;

    repeat (16) @(posedge clk);
    reset <= 1'b0;
    #0.1;
    fork
      port_setup(MASTER);
      port_setup(SLAVE);
    join
    // +slave_timing_cfg=<hex> replaces the slave's loop gains and pairs
    if ($value$plusargs("slave_timing_cfg=%h", timing_cfg))
      mm_write(SLAVE, `SEC_REG_TIMING_CFG, timing_cfg);
    @(posedge clk);
    stream_on <= 1'b1;

    fork
      runaway_watch(name);
      equalize_report(MASTER);
      equalize_report(SLAVE);
    join_none
  endtask

  // MSE of each pair shortly before the first EQUALIZE check, against its
  // threshold, so that a failed check shows by how much
  localparam int REPORT_LEAD_BEATS = 256;

  task automatic equalize_report(int port);
    logic [31:0] mse, threshold;
    string text = "";
    while (train_state[port] !== `SEC_ST_EQUALIZE) @(posedge clk);
    wait_beats(equalize_beats() > 2 * REPORT_LEAD_BEATS ? equalize_beats() - REPORT_LEAD_BEATS :
                                                          equalize_beats() / 2);
    for (int p = 0; p < PAIRS; p++) begin
      mm_read(port, `SEC_REG_MSE0 + p, mse);
      text = {text, $sformatf(" %0.4f", real'(mse) / 65536.0)};
    end
    mm_read(port, `SEC_REG_MSE_EQ, threshold);
    $display("%s MSE near the end of EQUALIZE:%s, MSE_EQ_THRESH %0.4f, phase_code moved %0d codes",
             port_name[port], text, real'(threshold) / 65536.0, u_slave_interp.code_unwrapped);
  endtask

  string line_cable = "mid";

  task automatic line_load(string cable, int rate);
    line_cable = cable;
    u_link.load($sformatf("%s/cable_%s_%0d.txt", cases_dir, cable, rate), ECHO_TAPS, NEXT_TAPS);
    front_end_set(rate);
    side[MASTER].u_adc.scale_shift = u_link.shift() + `SEC_TXDAC_FRAC;
    side[SLAVE].u_adc.scale_shift = u_link.shift() + `SEC_TXDAC_FRAC;
  endtask

  // Lock, decisions and monitors once both ports are in TRACK
  task automatic track_checks();
    int lock_beats;
    slave_lock_watch(TRACK_BEATS, lock_beats);
    $display("slave sampling position %0d codes, phase_code moved %0d codes",
             slave_slip * (1 << `SEC_PHASE_W) + int'(slave_phase) + margin_codes,
             u_slave_interp.code_unwrapped);
    $display("master samples the slave at phase %0d of the %s cable at %0d MBd, round trip %0d codes",
             master_phase, line_cable, line_rate, round_trip_codes);
    decisions_check(MASTER, TRACK_BEATS / 2);
    decisions_check(SLAVE, TRACK_BEATS / 2);
    monitors_read(MASTER);
    monitors_read(SLAVE);
  endtask

  `include "sec_tb_link_coef.svh"

  task automatic test_link(string name, string cable, int rate, int slave_offset, int ppm);
    link_start(name, cable, rate, slave_offset, ppm, 1);
    // With +detector_from_track the slave's detector takes no pair until
    // TRACK and then the pairs of +track_pairs, which separates the start-up
    // from acquisition in EQUALIZE. +slave_ffe_hold=<hex> overrides FFE_HOLD.
    // +hold_from_live also frees the first precursor until TRACK and then
    // holds it where EQUALIZE left it.
    if (hold_from_live) detector_from_track = 1'b1;
    if (detector_from_track) mm_write(SLAVE, `SEC_REG_TIMING_CFG, 32'h0010_0800);
    if (hold_from_live) mm_write(SLAVE, `SEC_REG_FFE_HOLD, 32'h0);
    else if ($value$plusargs("slave_ffe_hold=%h", slave_ffe_hold))
      mm_write(SLAVE, `SEC_REG_FFE_HOLD, slave_ffe_hold);
    fork
      wait_track(MASTER, startup_wait());
      wait_track(SLAVE, startup_wait());
    join
    if (hold_from_live) slave_hold_from_live();
    if (detector_from_track) mm_write(SLAVE, `SEC_REG_TIMING_CFG, 32'h0010_0800 | track_pairs);
    track_checks();
    coefficients_write(cable, rate);
    link_end(name);
  endtask

  // THP build: the exchange of precoder sets

  // Ends of EXCHANGE per port: the cycle of the next state, that state, the
  // beats EXCHANGE took and the cycle of its last beat. retrain_req cycles
  // are kept alongside.
  typedef struct {
    longint unsigned cycle;
    logic [`SEC_STATE_W-1:0] next_state;
    int beats;
    longint unsigned last_beat;
  } exchange_end_t;

  exchange_end_t exchange_ends[PORTS][$];
  longint unsigned retrain_cycles[PORTS][$];
  int exchange_beats[PORTS] = '{0, 0};
  longint unsigned exchange_last[PORTS] = '{0, 0};
  logic [`SEC_STATE_W-1:0] state_before[PORTS];

  always @(posedge clk) begin
    for (int port = 0; port < PORTS; port++) begin
      if (!reset && train_state[port] === `SEC_ST_EXCHANGE) begin
        if (state_before[port] !== `SEC_ST_EXCHANGE) exchange_beats[port] = 0;
        if (beat_valid(port)) begin
          exchange_beats[port]++;
          exchange_last[port] = cycle;
        end
      end
      if (!reset && state_before[port] === `SEC_ST_EXCHANGE &&
          train_state[port] !== `SEC_ST_EXCHANGE)
        exchange_ends[port].push_back('{cycle, train_state[port], exchange_beats[port],
                                        exchange_last[port]});
      if (!reset && retrain_req[port]) retrain_cycles[port].push_back(cycle);
      state_before[port] = train_state[port];
    end
  end

  function automatic bit beat_valid(int port);
    return (port == MASTER) ? side[MASTER].s_sample_valid : side[SLAVE].s_sample_valid;
  endfunction

  // Register access that returns the response instead of failing on it
  task automatic mm_write_answer(int port, logic [`SEC_MM_ADDR_W-1:0] address, logic [31:0] data,
                                 output logic [1:0] response);
    if (port == MASTER) side[MASTER].u_mm.write(address, data, 4'hf, response);
    else side[SLAVE].u_mm.write(address, data, 4'hf, response);
  endtask

  task automatic wait_state(int port, logic [`SEC_STATE_W-1:0] state, int max_beats);
    longint unsigned limit = beats_taken() + max_beats;
    while (train_state[port] !== state) begin
      if (beats_taken() >= limit) begin
        fail($sformatf("%s: no %s within %0d beats, train_state %s", port_name[port],
                       state_name(state), max_beats, state_name(train_state[port])));
        return;
      end
      @(posedge clk);
    end
  endtask

  localparam int SET_WORDS = PAIRS * `SEC_THP_TAPS;
  localparam int LINK_PARTNER_ARMED = 0;
  localparam int ARM_POLLS = 64;
  logic [31:0] set_read[PORTS][SET_WORDS];

  typedef enum int {
    ARM_ON_TIME,
    ARM_LATE
  } arm_t;

  // The software of port from on SET_READY: its set goes into the shadow
  // precoder bank of port to, whose software arms the swap, and port from
  // learns of that arm through LINK. A late arm is issued once port to has
  // left EXCHANGE, so it must answer SLAVEERROR and arm nothing.
  task automatic set_carry(int from, arm_t arm);
    int to = PORTS - 1 - from;
    logic [31:0] status, irq_status;
    logic [1:0] response;
    bit nonzero = 1'b0;
    fork
      wait_state(from, `SEC_ST_EXCHANGE, startup_wait());
      wait_state(to, `SEC_ST_EXCHANGE, startup_wait());
    join
    if (errors != 0) return;
    mm_read(from, `SEC_REG_STATUS, status);
    mm_read(from, `SEC_REG_IRQ_STATUS, irq_status);
    if (!status[`SEC_STAT_SET_READY] || !irq_status[`SEC_IRQ_SET_READY])
      fail($sformatf("%s in EXCHANGE: STATUS %h, IRQ_STATUS %h without SET_READY",
                     port_name[from], status, irq_status));
    for (int i = 0; i < SET_WORDS; i++) begin
      mm_read(from, `SEC_LIVE_BASE + `SEC_OFS_TRAINING + i, set_read[from][i]);
      if (set_read[from][i] != 0) nonzero = 1'b1;
    end
    if (!nonzero) fail($sformatf("%s: training feedback set all zero", port_name[from]));
    for (int i = 0; i < SET_WORDS; i++)
      mm_write(to, `SEC_SHADOW_BASE + `SEC_OFS_THP + i, set_read[from][i]);

    if (arm == ARM_LATE) begin
      while (train_state[to] === `SEC_ST_EXCHANGE) @(posedge clk);
      mm_write_answer(to, `SEC_REG_CMD, 32'd1 << `SEC_CMD_ARM, response);
      if (response !== `SEC_RESP_SLVERR)
        fail($sformatf("%s: ARM in %s answered %b", port_name[to], state_name(train_state[to]),
                       response));
      $display("%s: ARM after EXCHANGE answered %b", port_name[to], response);
      return;
    end

    mm_write(to, `SEC_REG_CMD, 32'd1 << `SEC_CMD_ARM);
    for (int poll = 0; poll < ARM_POLLS; poll++) begin
      mm_read(to, `SEC_REG_STATUS, status);
      if (status[`SEC_STAT_PRECODER_ARMED]) break;
    end
    if (!status[`SEC_STAT_PRECODER_ARMED]) begin
      fail($sformatf("%s: PRECODER_ARMED not set after ARM (STATUS %h)", port_name[to], status));
      return;
    end
    mm_write(from, `SEC_REG_LINK, 32'h1 << LINK_PARTNER_ARMED);
    $display("%s set carried to %s and armed at beat %0d", port_name[from], port_name[to],
             beats_taken());
  endtask

  // Both ports must leave EXCHANGE at the same symbol, one cycle after their
  // last EXCHANGE beat, after EXCHANGE_LEN beats, to the state expected
  task automatic exchange_end_check(int round, logic [`SEC_STATE_W-1:0] expected);
    exchange_end_t ends[PORTS];
    repeat (2) @(posedge clk);
    for (int port = 0; port < PORTS; port++) begin
      if (exchange_ends[port].size() != round + 1) begin
        fail($sformatf("%s: %0d ends of EXCHANGE, expected %0d", port_name[port],
                       exchange_ends[port].size(), round + 1));
        return;
      end
      ends[port] = exchange_ends[port][round];
      $display("%s: EXCHANGE %0d took %0d beats and ended in cycle %0d with %s", port_name[port],
               round, ends[port].beats, ends[port].cycle, state_name(ends[port].next_state));
      if (ends[port].next_state !== expected)
        fail($sformatf("%s: EXCHANGE %0d went to %s, expected %s", port_name[port], round,
                       state_name(ends[port].next_state), state_name(expected)));
      if (ends[port].beats != `SEC_EXCHANGE_LEN_RESET)
        fail($sformatf("%s: EXCHANGE %0d took %0d beats", port_name[port], round,
                       ends[port].beats));
      if (ends[port].cycle != ends[port].last_beat + 1)
        fail($sformatf("%s: EXCHANGE %0d ended in cycle %0d, last beat in %0d", port_name[port],
                       round, ends[port].cycle, ends[port].last_beat));
    end
    if (ends[MASTER].cycle != ends[SLAVE].cycle)
      fail($sformatf("EXCHANGE %0d ended in cycle %0d at the master and %0d at the slave", round,
                     ends[MASTER].cycle, ends[SLAVE].cycle));
  endtask

  // Port to took the set of port from with its armed swap at TRACK entry
  task automatic swap_check(int to);
    int from = PORTS - 1 - to;
    logic [31:0] status, irq_status, word;
    int wrong = 0;
    mm_read(to, `SEC_REG_STATUS, status);
    mm_read(to, `SEC_REG_IRQ_STATUS, irq_status);
    if (status[`SEC_STAT_PRECODER_ARMED] || status[`SEC_STAT_SWAP_PENDING])
      fail($sformatf("%s in TRACK: STATUS %h still armed or pending", port_name[to], status));
    if (!irq_status[`SEC_IRQ_SWAP_DONE] || !irq_status[`SEC_IRQ_TRAIN_DONE] ||
        irq_status[`SEC_IRQ_TRAIN_FAIL] || irq_status[`SEC_IRQ_DIVERGE])
      fail($sformatf("%s in TRACK: IRQ_STATUS %h", port_name[to], irq_status));
    for (int i = 0; i < SET_WORDS; i++) begin
      mm_read(to, `SEC_LIVE_BASE + `SEC_OFS_THP + i, word);
      if (word !== set_read[from][i]) wrong++;
    end
    if (wrong != 0)
      fail($sformatf("%s: %0d live precoder words differ from the %s set", port_name[to], wrong,
                     port_name[from]));
  endtask

  // After a restart in or at the end of EXCHANGE: nothing armed, no swap,
  // the live precoder cleared and the shadow precoder window writable
  //
  // The reads come after INIT's 208 beats, so the second start-up may show
  // QUIET or CANCEL already. The restart itself is checked at the end of
  // EXCHANGE.
  task automatic cancelled_check(int port, bit train_fail);
    logic [31:0] status, irq_status, link, word;
    logic [1:0] response;
    int nonzero = 0;
    mm_read(port, `SEC_REG_STATUS, status);
    mm_read(port, `SEC_REG_IRQ_STATUS, irq_status);
    mm_read(port, `SEC_REG_LINK, link);
    $display("%s after the restart: STATUS %h, IRQ_STATUS %h, LINK %h", port_name[port], status,
             irq_status, link);
    if (!(status[`SEC_STAT_STATE_LSB+:`SEC_STATE_W] inside {`SEC_ST_INIT, `SEC_ST_QUIET,
                                                             `SEC_ST_CANCEL}))
      fail($sformatf("%s: TRAIN_STATE %0d after the restart", port_name[port],
                     status[`SEC_STAT_STATE_LSB+:`SEC_STATE_W]));
    if (status[`SEC_STAT_PRECODER_ARMED] || status[`SEC_STAT_SWAP_PENDING] ||
        status[`SEC_STAT_SET_READY])
      fail($sformatf("%s: STATUS %h after the restart", port_name[port], status));
    if (link[LINK_PARTNER_ARMED])
      fail($sformatf("%s: LINK.PARTNER_ARMED still set after the restart", port_name[port]));
    if (irq_status[`SEC_IRQ_SWAP_DONE] || irq_status[`SEC_IRQ_TRAIN_DONE])
      fail($sformatf("%s: IRQ_STATUS %h shows a swap or TRACK", port_name[port], irq_status));
    if (irq_status[`SEC_IRQ_TRAIN_FAIL] != train_fail)
      fail($sformatf("%s: IRQ_STATUS.TRAIN_FAIL %0d, expected %0d", port_name[port],
                     irq_status[`SEC_IRQ_TRAIN_FAIL], train_fail));
    for (int i = 0; i < SET_WORDS; i++) begin
      mm_read(port, `SEC_LIVE_BASE + `SEC_OFS_THP + i, word);
      if (word != 0) nonzero++;
    end
    if (nonzero != 0)
      fail($sformatf("%s: %0d live precoder words nonzero after INIT", port_name[port], nonzero));
    mm_write_answer(port, `SEC_SHADOW_BASE + `SEC_OFS_THP, 32'h0, response);
    if (response !== `SEC_RESP_OKAY)
      fail($sformatf("%s: shadow precoder write after the restart answered %b", port_name[port],
                     response));
    mm_write(port, `SEC_REG_IRQ_STATUS, (32'd1 << `SEC_IRQ_W) - 1);
  endtask

  task automatic retrain_check(longint unsigned restart_cycle, int expected);
    for (int port = 0; port < PORTS; port++) begin
      int count = 0;
      foreach (retrain_cycles[port][i]) if (retrain_cycles[port][i] == restart_cycle) count++;
      if (retrain_cycles[port].size() != expected || count != expected)
        fail($sformatf("%s: retrain_req in %0d cycles, %0d of them in cycle %0d, expected %0d",
                       port_name[port], retrain_cycles[port].size(), count, restart_cycle,
                       expected));
      retrain_cycles[port].delete();
    end
  endtask

  task automatic exchange_both(arm_t master_arm, arm_t slave_arm);
    fork
      set_carry(SLAVE, master_arm);
      set_carry(MASTER, slave_arm);
    join
  endtask

  // From reset to TRACK with the sets exchanged on time
  task automatic test_link_thp(string name, string cable, int rate, int ppm);
    link_start(name, cable, rate, slave_offset, ppm, 1);
    // At 200 MBd the CTRL.RATE write restarts each port out of its first
    // INIT with one retrain_req, which is not the exchange under test
    repeat (4) @(posedge clk);
    for (int port = 0; port < PORTS; port++) retrain_cycles[port].delete();
    exchange_both(ARM_ON_TIME, ARM_ON_TIME);
    fork
      wait_track(MASTER, startup_wait());
      wait_track(SLAVE, startup_wait());
    join
    exchange_end_check(0, `SEC_ST_TRACK);
    retrain_check(0, 0);
    swap_check(MASTER);
    swap_check(SLAVE);
    track_checks();
    link_end(name);
  endtask

  // The slave's swap is armed only after EXCHANGE, so the slave fails for
  // want of its own arm and the master for want of PARTNER_ARMED, at the
  // same symbol. The second start-up exchanges on time.
  task automatic test_link_thp_late_arm(string name);
    link_start(name, "mid", 400, 10, 0, 2);
    exchange_both(ARM_ON_TIME, ARM_LATE);
    exchange_end_check(0, `SEC_ST_INIT);
    retrain_check(exchange_ends[MASTER][0].cycle, 1);
    fork
      cancelled_check(MASTER, 1'b1);
      cancelled_check(SLAVE, 1'b1);
    join
    exchange_both(ARM_ON_TIME, ARM_ON_TIME);
    fork
      wait_track(MASTER, startup_beats());
      wait_track(SLAVE, startup_beats());
    join
    exchange_end_check(1, `SEC_ST_TRACK);
    retrain_check(0, 0);
    swap_check(MASTER);
    swap_check(SLAVE);
    track_checks();
    link_end(name);
  endtask

  // Both swaps armed, then a restart before the end of EXCHANGE: a START
  // written to both ports, or a CTRL.RATE change with the line stopped
  // while it takes effect. Either cancels both armed swaps.
  task automatic test_link_thp_armed_restart(string name, bit rate_change);
    logic [31:0] status;
    logic [1:0] response;
    longint unsigned restart_cycle;
    link_start(name, "mid", 400, 10, 0, 2);
    exchange_both(ARM_ON_TIME, ARM_ON_TIME);
    for (int port = 0; port < PORTS; port++) begin
      mm_read(port, `SEC_REG_STATUS, status);
      if (!status[`SEC_STAT_PRECODER_ARMED] || status[`SEC_STAT_SWAP_PENDING])
        fail($sformatf("%s armed: STATUS %h", port_name[port], status));
      mm_write_answer(port, `SEC_SHADOW_BASE + `SEC_OFS_THP, 32'h0, response);
      if (response !== `SEC_RESP_SLVERR)
        fail($sformatf("%s: shadow precoder write while armed answered %b", port_name[port],
                       response));
    end
    if (train_state[MASTER] !== `SEC_ST_EXCHANGE || train_state[SLAVE] !== `SEC_ST_EXCHANGE)
      fail("exchange not done within EXCHANGE");

    if (rate_change) begin
      stream_on <= 1'b0;
      repeat (4) @(posedge clk);
      line_rate = 200;
      fork
        mm_write(MASTER, `SEC_REG_CTRL, `SEC_CTRL_RESET | (32'd1 << `SEC_CTRL_RATE) |
                 (32'd1 << `SEC_CTRL_MASTER));
        mm_write(SLAVE, `SEC_REG_CTRL, `SEC_CTRL_RESET | (32'd1 << `SEC_CTRL_RATE));
      join
      half_rate = 1'b1;
      line_load("mid", 200);
      repeat (4) @(posedge clk);
      stream_on <= 1'b1;
    end else begin
      fork
        mm_write(MASTER, `SEC_REG_CMD, 32'd1 << `SEC_CMD_START);
        mm_write(SLAVE, `SEC_REG_CMD, 32'd1 << `SEC_CMD_START);
      join
    end
    repeat (4) @(posedge clk);
    if (exchange_ends[MASTER].size() != 1 || exchange_ends[SLAVE].size() != 1) begin
      fail("EXCHANGE did not end at the restart");
      link_end(name);
    end
    for (int port = 0; port < PORTS; port++)
      if (exchange_ends[port][0].next_state !== `SEC_ST_INIT)
        fail($sformatf("%s: restart from EXCHANGE to %s", port_name[port],
                       state_name(exchange_ends[port][0].next_state)));
    restart_cycle = exchange_ends[MASTER][0].cycle;
    if (exchange_ends[SLAVE][0].cycle != restart_cycle)
      fail($sformatf("restart in cycle %0d at the master and %0d at the slave", restart_cycle,
                     exchange_ends[SLAVE][0].cycle));
    // A rate change is a sequencer restart and raises retrain_req, a START
    // is not and does not
    retrain_check(restart_cycle, rate_change ? 1 : 0);
    fork
      cancelled_check(MASTER, 1'b0);
      cancelled_check(SLAVE, 1'b0);
    join

    exchange_both(ARM_ON_TIME, ARM_ON_TIME);
    fork
      wait_track(MASTER, startup_beats());
      wait_track(SLAVE, startup_beats());
    join
    exchange_end_check(1, `SEC_ST_TRACK);
    retrain_check(0, 0);
    swap_check(MASTER);
    swap_check(SLAVE);
    track_checks();
    link_end(name);
  endtask

  // One port alone ends TRACK, the slave first and then the master. Its
  // MSE_DIV_THRESH is written to 0, so its MSE count ends TRACK after
  // DIV_COUNT decisions, and the PCS takes the partner along. The threshold
  // goes back to its reset value in the requester's INIT.
  localparam int ALONE_WAIT_BEATS = 4 * `SEC_DIV_COUNT_RESET;

  function automatic logic [31:0] mse_div_reset();
    return THP != 0 ? `SEC_MSE_DIV_THP_RESET : `SEC_MSE_DIV_RESET;
  endfunction

  task automatic startup_both(int round, longint unsigned from_beat);
    int limit = startup_beats() - int'(beats_taken() - from_beat);
    if (THP != 0) exchange_both(ARM_ON_TIME, ARM_ON_TIME);
    limit = startup_beats() - int'(beats_taken() - from_beat);
    fork
      wait_track(MASTER, limit);
      wait_track(SLAVE, limit);
    join
  endtask

  // Both ports left EXCHANGE for TRACK after EXCHANGE_LEN beats, the
  // partner the PCS skew after the requester
  task automatic exchange_skew_check(int round, int requester);
    int partner = PORTS - 1 - requester;
    exchange_end_t ends[PORTS];
    repeat (2) @(posedge clk);
    for (int port = 0; port < PORTS; port++) begin
      if (exchange_ends[port].size() != round + 1) begin
        fail($sformatf("%s: %0d ends of EXCHANGE, expected %0d", port_name[port],
                       exchange_ends[port].size(), round + 1));
        return;
      end
      ends[port] = exchange_ends[port][round];
      $display("%s: EXCHANGE %0d took %0d beats and ended in cycle %0d with %s", port_name[port],
               round, ends[port].beats, ends[port].cycle, state_name(ends[port].next_state));
      if (ends[port].next_state !== `SEC_ST_TRACK || ends[port].beats != `SEC_EXCHANGE_LEN_RESET)
        fail($sformatf("%s: EXCHANGE %0d took %0d beats to %s", port_name[port], round,
                       ends[port].beats, state_name(ends[port].next_state)));
    end
    if (ends[partner].cycle != ends[requester].cycle + PCS_SKEW)
      fail($sformatf("EXCHANGE %0d ended in cycle %0d at the %s and %0d at the %s", round,
                     ends[requester].cycle, port_name[requester], ends[partner].cycle,
                     port_name[partner]));
  endtask

  task automatic alone_restart(int round, int requester);
    int partner = PORTS - 1 - requester;
    longint unsigned limit, restart, restart_beat;
    logic [31:0] irq_status;
    for (int port = 0; port < PORTS; port++) begin
      mm_write(port, `SEC_REG_IRQ_STATUS, (32'd1 << `SEC_IRQ_W) - 1);
      retrain_cycles[port].delete();
      init_cycles[port].delete();
    end
    pcs_requests.delete();

    mm_write(requester, `SEC_REG_MSE_DIV, 32'h0);
    limit = beats_taken() + ALONE_WAIT_BEATS;
    while (retrain_cycles[requester].size() == 0 && beats_taken() < limit) @(posedge clk);
    if (retrain_cycles[requester].size() == 0) begin
      fail($sformatf("%s: no retrain_req within %0d beats of MSE_DIV_THRESH 0",
                     port_name[requester], ALONE_WAIT_BEATS));
      link_end($sformatf("round %0d", round));
    end
    restart = retrain_cycles[requester][0];
    restart_beat = beats_taken();
    $display("%s restarts alone in cycle %0d, %s in %s", port_name[requester], restart,
             port_name[partner], state_name(train_state[partner]));
    if (train_state[partner] !== `SEC_ST_TRACK)
      fail($sformatf("%s in %s when the %s restarts", port_name[partner],
                     state_name(train_state[partner]), port_name[requester]));
    mm_write(requester, `SEC_REG_MSE_DIV, mse_div_reset());
    wait_beats(16);

    // Both in INIT, the partner PCS_SKEW cycles later and without a request
    if (init_cycles[requester].size() != 1 || init_cycles[requester][0] != restart)
      fail($sformatf("%s: INIT entries %p, expected cycle %0d", port_name[requester],
                     init_cycles[requester], restart));
    if (init_cycles[partner].size() != 1 || init_cycles[partner][0] != restart + PCS_SKEW)
      fail($sformatf("%s: INIT entries %p, expected cycle %0d", port_name[partner],
                     init_cycles[partner], restart + PCS_SKEW));
    else
      $display("%s in INIT from cycle %0d, %0d cycles after the %s", port_name[partner],
               init_cycles[partner][0], init_cycles[partner][0] - restart, port_name[requester]);
    if (retrain_cycles[requester].size() != 1 || retrain_cycles[partner].size() != 0)
      fail($sformatf("retrain_req in %0d cycles at the %s and %0d at the %s",
                     retrain_cycles[requester].size(), port_name[requester],
                     retrain_cycles[partner].size(), port_name[partner]));
    if (pcs_requests.size() != 1) fail($sformatf("PCS acted %0d times", pcs_requests.size()));
    mm_read(requester, `SEC_REG_IRQ_STATUS, irq_status);
    if (!irq_status[`SEC_IRQ_DIVERGE] || irq_status[`SEC_IRQ_TRAIN_FAIL])
      fail($sformatf("%s: IRQ_STATUS %h after its divergence", port_name[requester], irq_status));
    mm_read(partner, `SEC_REG_IRQ_STATUS, irq_status);
    if (irq_status[`SEC_IRQ_DIVERGE] || irq_status[`SEC_IRQ_TRAIN_FAIL])
      fail($sformatf("%s: IRQ_STATUS %h when taken along", port_name[partner], irq_status));
    for (int port = 0; port < PORTS; port++)
      mm_write(port, `SEC_REG_IRQ_STATUS, (32'd1 << `SEC_IRQ_W) - 1);

    // Start-up again within the bound, counted from the restart
    startup_both(round, restart_beat);
    if (THP != 0) begin
      exchange_skew_check(round, requester);
      swap_check(MASTER);
      swap_check(SLAVE);
    end
    if (retrain_cycles[requester].size() != 1 || retrain_cycles[partner].size() != 0)
      fail("retrain_req again in the second start-up");
  endtask

  task automatic test_link_alone(string name);
    link_start(name, "mid", 400, slave_offset, 0, 3);
    startup_both(0, beats_taken());
    if (THP != 0) begin
      exchange_end_check(0, `SEC_ST_TRACK);
      swap_check(MASTER);
      swap_check(SLAVE);
    end
    track_checks();
    alone_restart(1, SLAVE);
    track_checks();
    alone_restart(2, MASTER);
    track_checks();
    link_end(name);
  endtask

  // Watchdog
  longint unsigned max_cycles = 0;

  always @(posedge clk) begin
    if (max_cycles != 0 && cycle >= max_cycles)
      $fatal(1, "watchdog: no end after %0d cycles", max_cycles);
  end

  initial begin
    string name;
    if (!$value$plusargs("test=%s", name)) $fatal(1, "no +test=<name>");
    void'($value$plusargs("cases=%s", cases_dir));
    detector_from_track = $test$plusargs("detector_from_track");
    hold_from_live = $test$plusargs("hold_from_live");
    void'($value$plusargs("phase_beats=%d", phase_beats));
    void'($value$plusargs("track_pairs=%h", track_pairs));
    void'($value$plusargs("slave_offset=%d", slave_offset));
    void'($value$plusargs("startup_limit=%d", startup_limit));
    void'($value$plusargs("round_trip_codes=%d", round_trip_codes));
    if (round_trip_codes < 0 || round_trip_codes >= (1 << `SEC_PHASE_W))
      $fatal(1, "+round_trip_codes=%0d outside 0 to %0d", round_trip_codes,
             (1 << `SEC_PHASE_W) - 1);
    plain_setup = !$test$plusargs("tuned_setup");
    if (name.substr(0, 11) == "top_link_thp" && THP == 0) $fatal(1, "%s needs the THP build", name);
    case (name)
      "top_link_thp_late_arm": test_link_thp_late_arm(name);
      "top_link_thp_retrain_armed": test_link_thp_armed_restart(name, 1'b0);
      "top_link_thp_rate_armed": test_link_thp_armed_restart(name, 1'b1);
      "top_link_alone", "top_link_thp_alone": begin
        if ((THP != 0) != (name == "top_link_thp_alone"))
          $fatal(1, "%s needs the %s build", name, THP != 0 ? "DFE" : "THP");
        test_link_alone(name);
      end
      "top_link_thp_early": begin
        slave_offset = EARLY_OFFSET;
        test_link_thp(name, "mid", 400, 0);
      end
      default: begin
        string cable, rest;
        int rate, ppm;
        bit thp_test;
        // top_link and top_link_thp are the mid cable at 400 MBd, the others
        // name cable and rate
        cable = "mid";
        rate = 400;
        ppm = 0;
        if (name.substr(0, 7) != "top_link") $fatal(1, "unknown test %s", name);
        rest = name.substr(8, name.len() - 1);
        thp_test = rest.len() >= 4 && rest.substr(0, 3) == "_thp";
        if (thp_test) rest = rest.substr(4, rest.len() - 1);
        if (rest.len() > 1) begin
          cable = rest.substr(1, rest.len() - 1);
          for (int i = 0; i < cable.len(); i++)
            if (cable[i] == "_") begin
              rate = cable.substr(i + 1, i + 3).atoi();
              cable = cable.substr(0, i - 1);
              break;
            end
        end
        if (cable != "short" && cable != "mid" && cable != "long" || rate != 200 && rate != 400)
          $fatal(1, "unknown test %s", name);
        if (!thp_test && THP != 0) $fatal(1, "%s needs the DFE build", name);
        void'($value$plusargs("ppm=%d", ppm));
        if (thp_test) test_link_thp(name, cable, rate, ppm);
        else test_link(name, cable, rate, slave_offset, ppm);
      end
    endcase
  end

endmodule
