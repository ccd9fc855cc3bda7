// One cable between two ports: each side hears its own echo and NEXT and the other side's levels
module sec_link_cable_model #(
    parameter int MAX_IL_TAPS   = 64,
    parameter int MAX_ECHO_TAPS = 512,
    parameter int MAX_NEXT_TAPS = 256
) (
    input  logic                                 clk,
    input  logic                                 step,
    input  logic   [           `SEC_PHASE_W-1:0] master_phase,
    input  int                                   master_slip,
    input  logic   [           `SEC_PHASE_W-1:0] slave_phase,
    input  int                                   slave_slip,
    input  logic                                 master_tx_valid,
    input  logic   [`SEC_PAIRS*`SEC_TXDAC_W-1:0] master_tx_data,
    input  logic                                 slave_tx_valid,
    input  logic   [`SEC_PAIRS*`SEC_TXDAC_W-1:0] slave_tx_data,
    output longint                               master_line    [`SEC_PAIRS],
    output longint                               slave_line     [`SEC_PAIRS]
);

  localparam int PAIRS = `SEC_PAIRS;
  localparam int HISTORY = 1024;

  // A line-driver word holds until the next beat, as in sec_cable_model
  logic [PAIRS*`SEC_TXDAC_W-1:0] master_word = '0;
  logic [PAIRS*`SEC_TXDAC_W-1:0] slave_word = '0;

  always @(posedge clk) begin
    if (master_tx_valid) master_word <= master_tx_data;
    if (slave_tx_valid) slave_word <= slave_tx_data;
    if (step) begin
      master_word <= '0;
      slave_word  <= '0;
    end
  end

  // The far end of each side is the other side's m_txdac word
  logic signed [`SEC_TXDAC_W-1:0] from_master[PAIRS];
  logic signed [`SEC_TXDAC_W-1:0] from_slave [PAIRS];

  always_comb begin
    logic [PAIRS*`SEC_TXDAC_W-1:0] master_now, slave_now;
    master_now = master_tx_valid ? master_tx_data : master_word;
    slave_now  = slave_tx_valid ? slave_tx_data : slave_word;
    for (int p = 0; p < PAIRS; p++) begin
      from_master[p] = master_now[`SEC_TXDAC_W*p+:`SEC_TXDAC_W];
      from_slave[p]  = slave_now[`SEC_TXDAC_W*p+:`SEC_TXDAC_W];
    end
  end

  // The phases pick far-end and FEXT responses only. Echo and NEXT are
  // symbol-spaced and stay where they are when a master moves its ADC phase.
  sec_cable_model #(
      .MAX_IL_TAPS  (MAX_IL_TAPS),
      .MAX_ECHO_TAPS(MAX_ECHO_TAPS),
      .MAX_NEXT_TAPS(MAX_NEXT_TAPS),
      .HISTORY      (HISTORY)
  ) u_master_side (
      .clk        (clk),
      .step       (step),
      .far_words  (from_slave),
      .phase      (master_phase),
      .slip       (master_slip),
      .tx_valid   (master_tx_valid),
      .tx_data    (master_tx_data),
      .line_signal(master_line)
  );

  sec_cable_model #(
      .MAX_IL_TAPS  (MAX_IL_TAPS),
      .MAX_ECHO_TAPS(MAX_ECHO_TAPS),
      .MAX_NEXT_TAPS(MAX_NEXT_TAPS),
      .HISTORY      (HISTORY)
  ) u_slave_side (
      .clk        (clk),
      .step       (step),
      .far_words  (from_master),
      .phase      (slave_phase),
      .slip       (slave_slip),
      .tx_valid   (slave_tx_valid),
      .tx_data    (slave_tx_data),
      .line_signal(slave_line)
  );

  // A far end sampled further back than the history holds would wrap onto
  // newer levels, so we stop instead
  always @(posedge clk) begin
    if (step && (u_master_side.il_taps - master_slip > HISTORY ||
                 u_slave_side.il_taps - slave_slip > HISTORY))
      $fatal(1, "link cable: far end sampled %0d and %0d symbols back, history %0d",
             -master_slip, -slave_slip, HISTORY);
  end

  // Both sides take the same responses, cut to the taps the build cancels
  task automatic load(string path, int echo_count, int next_count);
    u_master_side.load(path);
    u_slave_side.load(path);
    u_master_side.truncate(echo_count, next_count);
    u_slave_side.truncate(echo_count, next_count);
    u_master_side.clear_history();
    u_slave_side.clear_history();
  endtask

  function automatic int shift();
    return u_master_side.shift;
  endfunction

  function automatic int round_trip();
    return u_master_side.round_trip;
  endfunction

  // Delay from the line-driver word to the sample, replacing the file's
  task automatic round_trip_set(int beats);
    u_master_side.round_trip = beats;
    u_slave_side.round_trip  = beats;
  endtask

endmodule
