// Ingress lines up and trims the four ADC streams. Raw samples enter a delay
// line that shifts only on beats, and each pair reads it at its own skew (its
// bulk setting less the smallest of the four) before the offset subtract, clip
// compare, gain multiply and round. Every beat leaves four cycles after it
// arrived at both rates, and the two sinks are checked against the cadence.

`include "sec_defs.vh"

module sec_ingress (
    input wire clk,
    input wire reset,

    input wire                                s_sample_valid,
    input wire [`SEC_PAIRS*`SEC_SAMPLE_W-1:0] s_sample_data,
    input wire                                s_txsym_valid,

    input wire                                cfg_rate,
    input wire [`SEC_PAIRS*`SEC_OFFSET_W-1:0] cfg_offset,
    input wire [  `SEC_PAIRS*`SEC_GAIN_W-1:0] cfg_gain,
    input wire [  `SEC_PAIRS*`SEC_BULK_W-1:0] cfg_bulk,
    input wire [                         8:0] cfg_clip_level,

    output wire                              ing_valid,
    output wire [`SEC_PAIRS*`SEC_TRIM_W-1:0] ing_sample,
    output wire [            `SEC_PAIRS-1:0] ing_clip,
    output wire                              ovf_ingress,
    output wire                              cadence_err
);

  localparam PAIRS = `SEC_PAIRS;
  localparam SAMPLE_W = `SEC_SAMPLE_W;
  localparam OFFSET_W = `SEC_OFFSET_W;
  localparam GAIN_W = `SEC_GAIN_W;
  localparam BULK_W = `SEC_BULK_W;
  localparam TRIM_W = `SEC_TRIM_W;
  localparam LEVEL_W = 9;
  localparam DEPTH = 1 << BULK_W;
  localparam LINE_W = DEPTH * SAMPLE_W;
  localparam DIFF_W = SAMPLE_W + 1;
  localparam PROD_W = DIFF_W + GAIN_W + 1;
  localparam SHIFT = `SEC_TRIM_SHIFT;
  localparam ROUNDED_W = PROD_W - SHIFT;
  localparam [PROD_W-1:0] ROUND_HALF = 1 << (SHIFT - 1);
  localparam signed [TRIM_W-1:0] TRIM_MAX = {1'b0, {(TRIM_W - 1) {1'b1}}};
  localparam signed [TRIM_W-1:0] TRIM_MIN = {1'b1, {(TRIM_W - 1) {1'b0}}};

  wire sample_beat = s_sample_valid;
  wire txsym_beat = s_txsym_valid;

  // Cadence check
  reg  sample_last_reg;
  reg  sample_last_next;
  reg  txsym_last_reg;
  reg  txsym_last_next;
  reg  cadence_reg;
  reg  cadence_next;

  always @* begin
    sample_last_next = sample_beat;
    txsym_last_next = txsym_beat;
    cadence_next = (sample_beat != txsym_beat) |
        (cfg_rate & ((sample_beat & sample_last_reg) | (txsym_beat & txsym_last_reg)));
  end

  always @(posedge clk) begin
    if (reset) begin
      sample_last_reg <= 1'b0;
      txsym_last_reg <= 1'b0;
      cadence_reg <= 1'b0;
    end else begin
      sample_last_reg <= sample_last_next;
      txsym_last_reg <= txsym_last_next;
      cadence_reg <= cadence_next;
    end
  end

  assign cadence_err = cadence_reg;

  // Skew per pair
  reg [BULK_W-1:0] bulk_low;
  reg [PAIRS*BULK_W-1:0] skew_reg;
  reg [PAIRS*BULK_W-1:0] skew_next;
  integer p;

  always @* begin
    bulk_low = cfg_bulk[BULK_W-1:0];
    for (p = 1; p < PAIRS; p = p + 1) begin
      if (cfg_bulk[p*BULK_W+:BULK_W] < bulk_low) bulk_low = cfg_bulk[p*BULK_W+:BULK_W];
    end
    for (p = 0; p < PAIRS; p = p + 1) begin
      skew_next[p*BULK_W+:BULK_W] = cfg_bulk[p*BULK_W+:BULK_W] - bulk_low;
    end
  end

  always @(posedge clk) begin
    if (reset) skew_reg <= {PAIRS * BULK_W{1'b0}};
    else skew_reg <= skew_next;
  end

  // Delay line
  // The line itself is data and is not reset. A thermometer of filled entries
  // is, and an entry not yet written since reset reads as a zero sample, so
  // the first skewed samples after reset raise no clip or overflow.
  reg [PAIRS*LINE_W-1:0] line_reg;
  reg [PAIRS*LINE_W-1:0] line_next;
  reg [DEPTH-1:0] filled_reg;
  reg [DEPTH-1:0] filled_next;
  reg line_valid_reg;
  reg line_valid_next;

  always @* begin
    line_next = line_reg;
    filled_next = filled_reg;
    line_valid_next = sample_beat;
    if (sample_beat) filled_next = {filled_reg[DEPTH-2:0], 1'b1};
    for (p = 0; p < PAIRS; p = p + 1) begin
      if (sample_beat)
        line_next[p*LINE_W+:LINE_W] = {
          line_reg[p*LINE_W+:LINE_W-SAMPLE_W], s_sample_data[p*SAMPLE_W+:SAMPLE_W]
        };
    end
  end

  always @(posedge clk) begin
    if (reset) begin
      filled_reg <= {DEPTH{1'b0}};
      line_valid_reg <= 1'b0;
    end else begin
      filled_reg <= filled_next;
      line_valid_reg <= line_valid_next;
    end
  end

  always @(posedge clk) begin
    line_reg <= line_next;
  end

  // Skew select, offset and clip
  reg [LINE_W-1:0] pair_line;
  reg [BULK_W-1:0] pair_skew;
  reg signed [SAMPLE_W-1:0] delayed;
  reg signed [DIFF_W-1:0] clip_sum;
  reg [PAIRS*DIFF_W-1:0] diff_reg;
  reg [PAIRS*DIFF_W-1:0] diff_next;
  reg [PAIRS-1:0] diff_clip_reg;
  reg [PAIRS-1:0] diff_clip_next;
  reg diff_valid_reg;
  reg diff_valid_next;

  always @* begin
    diff_next = diff_reg;
    diff_clip_next = diff_clip_reg;
    diff_valid_next = line_valid_reg;
    for (p = 0; p < PAIRS; p = p + 1) begin
      pair_line = line_reg[p*LINE_W+:LINE_W];
      pair_skew = skew_reg[p*BULK_W+:BULK_W];
      delayed = filled_reg[pair_skew] ? pair_line[pair_skew*SAMPLE_W+:SAMPLE_W] : {SAMPLE_W{1'b0}};
      clip_sum = {delayed[SAMPLE_W-1], delayed} + {{(DIFF_W - LEVEL_W) {1'b0}}, cfg_clip_level};
      if (line_valid_reg) begin
        diff_next[p*DIFF_W+:DIFF_W] = {delayed[SAMPLE_W-1], delayed} -
            {cfg_offset[p*OFFSET_W+OFFSET_W-1], cfg_offset[p*OFFSET_W+:OFFSET_W]};
        diff_clip_next[p] = ($signed({delayed[SAMPLE_W-1], delayed}) >= $signed(
                             {{(DIFF_W - LEVEL_W) {1'b0}}, cfg_clip_level})) | clip_sum[DIFF_W-1];
      end
    end
  end

  always @(posedge clk) begin
    if (reset) diff_valid_reg <= 1'b0;
    else diff_valid_reg <= diff_valid_next;
  end

  always @(posedge clk) begin
    diff_reg <= diff_next;
    diff_clip_reg <= diff_clip_next;
  end

  // Gain multiply
  reg [PAIRS*PROD_W-1:0] prod_reg;
  reg [PAIRS*PROD_W-1:0] prod_next;
  reg [PAIRS-1:0] prod_clip_reg;
  reg [PAIRS-1:0] prod_clip_next;
  reg prod_valid_reg;
  reg prod_valid_next;

  always @* begin
    prod_next = prod_reg;
    prod_clip_next = prod_clip_reg;
    prod_valid_next = diff_valid_reg;
    if (diff_valid_reg) prod_clip_next = diff_clip_reg;
    for (p = 0; p < PAIRS; p = p + 1) begin
      if (diff_valid_reg)
        prod_next[p*PROD_W+:PROD_W] = $signed(
            diff_reg[p*DIFF_W+:DIFF_W]
        ) * $signed(
            {1'b0, cfg_gain[p*GAIN_W+:GAIN_W]}
        );
    end
  end

  always @(posedge clk) begin
    if (reset) prod_valid_reg <= 1'b0;
    else prod_valid_reg <= prod_valid_next;
  end

  always @(posedge clk) begin
    prod_reg <= prod_next;
    prod_clip_reg <= prod_clip_next;
  end

  // Round and saturate
  // The low bits of the biased product only carry into the kept part.
  /* verilator lint_off UNUSEDSIGNAL */
  reg [PROD_W-1:0] biased;
  /* verilator lint_on UNUSEDSIGNAL */
  reg signed [ROUNDED_W-1:0] rounded;
  reg [PAIRS*TRIM_W-1:0] trim_reg;
  reg [PAIRS*TRIM_W-1:0] trim_next;
  reg [PAIRS-1:0] trim_clip_reg;
  reg [PAIRS-1:0] trim_clip_next;
  reg trim_valid_reg;
  reg trim_valid_next;
  reg ovf_reg;
  reg ovf_next;

  always @* begin
    trim_next = trim_reg;
    trim_clip_next = {PAIRS{1'b0}};
    trim_valid_next = prod_valid_reg;
    ovf_next = 1'b0;
    for (p = 0; p < PAIRS; p = p + 1) begin
      biased  = prod_reg[p*PROD_W+:PROD_W] + ROUND_HALF;
      rounded = biased[PROD_W-1:SHIFT];
      if (prod_valid_reg) begin
        trim_clip_next[p] = prod_clip_reg[p];
        if (rounded > $signed({{(ROUNDED_W - TRIM_W) {1'b0}}, TRIM_MAX})) begin
          trim_next[p*TRIM_W+:TRIM_W] = TRIM_MAX;
          ovf_next = 1'b1;
        end else if (rounded < $signed({{(ROUNDED_W - TRIM_W) {1'b1}}, TRIM_MIN})) begin
          trim_next[p*TRIM_W+:TRIM_W] = TRIM_MIN;
          ovf_next = 1'b1;
        end else begin
          trim_next[p*TRIM_W+:TRIM_W] = rounded[TRIM_W-1:0];
        end
      end
    end
  end

  always @(posedge clk) begin
    if (reset) begin
      trim_valid_reg <= 1'b0;
      trim_clip_reg <= {PAIRS{1'b0}};
      ovf_reg <= 1'b0;
    end else begin
      trim_valid_reg <= trim_valid_next;
      trim_clip_reg <= trim_clip_next;
      ovf_reg <= ovf_next;
    end
  end

  always @(posedge clk) begin
    trim_reg <= trim_next;
  end

  assign ing_valid = trim_valid_reg;
  assign ing_sample = trim_reg;
  assign ing_clip = trim_clip_reg;
  assign ovf_ingress = ovf_reg;

endmodule
