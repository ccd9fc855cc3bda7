// Tomlinson-Harashima precoder of all four pairs (THP build)
//
// We keep the precoder sum modulo 2^24, which holds Q5.19 from bit 0 to the
// top of v, so the mod 32 is simply the carry we drop. The sum over taps 2
// to 24 is formed as a carry-save pair one cycle ahead, and the loop cycle
// adds the level, that pair and the tap 1 product, so the loop closes
// through one carry-save tree and one 24-bit add.

`include "sec_defs.vh"

module sec_thp #(
    parameter TAPS = `SEC_THP_TAPS
) (
    input wire clk,
    input wire reset,

    input wire                               sym_valid,
    input wire [`SEC_PAIRS*`SEC_LEVEL_W-1:0] sym_level,
    input wire                               sym_quiet,

    input wire       swap_mark,
    input wire [1:0] swap_class,
    input wire       thp_init,

    input  wire                      coef_wr_valid,
    input  wire [`SEC_WIN_OFS_W-1:0] coef_wr_addr,
    input  wire [   `SEC_COEF_W-1:0] coef_wr_data,
    input  wire [               2:0] coef_wr_mask,
    input  wire                      coef_rd_valid,
    input  wire                      coef_rd_bank,
    input  wire [`SEC_WIN_OFS_W-1:0] coef_rd_addr,
    output reg  [   `SEC_COEF_W-1:0] coef_rd_data,

    output wire                             thp_valid,
    output wire [`SEC_PAIRS*`SEC_THP_W-1:0] thp_value,
    output wire                             ovf_thp
);

  localparam PAIRS = `SEC_PAIRS;
  localparam LEVEL_W = `SEC_LEVEL_W;
  localparam COEF_W = `SEC_COEF_W;
  localparam THP_W = `SEC_THP_W;
  localparam ACC_W = `SEC_THP_ACC_W;
  localparam LEVEL_SHIFT = ACC_W - LEVEL_W;
  localparam PRODUCT_ROWS = THP_W + 1;
  localparam TAIL_ROWS = (TAPS - 1) * PRODUCT_ROWS;
  localparam LOOP_ROWS = PRODUCT_ROWS + 3;
  localparam TAP_W = $clog2(TAPS);
  localparam STRIDE = `SEC_THP_TAPS;

  // Window decode: {hit, pair, tap}
  function automatic [7:0] locate;
    input [`SEC_WIN_OFS_W-1:0] address;
    reg [`SEC_WIN_OFS_W-1:0] offset;
    reg [1:0] pair;
    reg [4:0] tap;
    reg in_window;
    begin
      offset = address - `SEC_OFS_THP;
      in_window = address >= `SEC_OFS_THP && offset < PAIRS * STRIDE;
      if (offset < STRIDE) pair = 2'd0;
      else if (offset < 2 * STRIDE) pair = 2'd1;
      else if (offset < 3 * STRIDE) pair = 2'd2;
      else pair = 2'd3;
      tap    = offset[4:0] - pair * STRIDE;
      locate = {in_window, pair, tap};
    end
  endfunction

  // Rows of -coef * value modulo 2^ACC_W. Each bit below the sign of value
  // adds ~coef and a one at its weight, and the ones of all those bits
  // together are value[8:0], which is the last row. The sign bit of value
  // weighs -2^9, so it adds +coef. A zero coefficient switches all its rows
  // off, so that an unknown history word times a cleared tap is a known zero
  // in simulation, as it is in silicon.
  function automatic [PRODUCT_ROWS*ACC_W-1:0] negative_rows;
    input [COEF_W-1:0] coef;
    input [THP_W-1:0] value;
    reg [ACC_W-1:0] wide;
    reg [THP_W-1:0] gated;
    integer bit_index;
    begin
      wide  = {{(ACC_W - COEF_W) {coef[COEF_W-1]}}, coef};
      gated = value & {THP_W{|coef}};
      for (bit_index = 0; bit_index < THP_W - 1; bit_index = bit_index + 1) begin
        negative_rows[bit_index*ACC_W+:ACC_W] = {ACC_W{gated[bit_index]}} & (~wide << bit_index);
      end
      negative_rows[(THP_W-1)*ACC_W+:ACC_W] = {ACC_W{gated[THP_W-1]}} & (wide << (THP_W - 1));
      negative_rows[THP_W*ACC_W+:ACC_W] = {{(ACC_W - THP_W + 1) {1'b0}}, gated[THP_W-2:0]};
    end
  endfunction

  // Input pipeline: S1 forms the tail, S2 closes the loop
  reg                     s1_valid_reg;
  reg                     s2_valid_reg;
  reg                     out_valid_reg;
  reg [PAIRS*LEVEL_W-1:0] s1_level_reg;
  reg [PAIRS*LEVEL_W-1:0] s2_level_reg;
  reg                     s1_quiet_reg;
  reg                     s2_quiet_reg;

  always @(posedge clk) begin
    if (reset) begin
      s1_valid_reg  <= 1'b0;
      s2_valid_reg  <= 1'b0;
      out_valid_reg <= 1'b0;
    end else begin
      s1_valid_reg  <= sym_valid;
      s2_valid_reg  <= s1_valid_reg;
      out_valid_reg <= s2_valid_reg;
    end
  end

  always @(posedge clk) begin
    s1_level_reg <= sym_level;
    s2_level_reg <= s1_level_reg;
    s1_quiet_reg <= sym_quiet;
    s2_quiet_reg <= s1_quiet_reg;
  end

  // Swap and initialization
  // The mark falls in T0(S) + 1, the cycle that forms the tail of v(S), so
  // the tail reads the shadow bank in that cycle and the banks trade places
  // at its end, in time for the loop of v(S).
  wire exchange = swap_mark && (swap_class == `SEC_SWAP_TX || swap_class == `SEC_SWAP_BOTH);

  // Coefficient bus
  // A write lands at the end of the cycle it is presented, so one presented
  // before a swap mark is in the shadow bank that the swap takes. A read is
  // decoded, then muxed inside each pair, then muxed across pairs.
  wire [7:0] write_place = locate(coef_wr_addr);
  wire [7:0] read_place = locate(coef_rd_addr);
  wire write_hit = coef_wr_valid & write_place[7];

  reg rd_hit_reg;
  reg rd_bank_reg;
  reg [1:0] rd_pair_reg;
  reg [TAP_W-1:0] rd_tap_reg;
  reg rd_hit2_reg;
  reg [1:0] rd_pair2_reg;
  wire [PAIRS*COEF_W-1:0] pair_rd_data;
  reg [COEF_W-1:0] coef_rd_next;

  always @* begin
    if (rd_hit2_reg) coef_rd_next = pair_rd_data[rd_pair2_reg*COEF_W+:COEF_W];
    else coef_rd_next = {COEF_W{1'b0}};
  end

  always @(posedge clk) begin
    if (reset) begin
      rd_hit_reg   <= 1'b0;
      rd_hit2_reg  <= 1'b0;
      coef_rd_data <= {COEF_W{1'b0}};
    end else begin
      rd_hit_reg   <= coef_rd_valid & read_place[7];
      rd_hit2_reg  <= rd_hit_reg;
      coef_rd_data <= coef_rd_next;
    end
  end

  always @(posedge clk) begin
    rd_bank_reg  <= coef_rd_bank;
    rd_pair_reg  <= read_place[6:5];
    rd_tap_reg   <= read_place[TAP_W-1:0];
    rd_pair2_reg <= rd_pair_reg;
  end

  // Pairs
  genvar g;
  genvar k;
  generate
    for (g = 0; g < PAIRS; g = g + 1) begin : g_pair
      reg [TAPS*COEF_W-1:0] live_reg;
      reg [TAPS*COEF_W-1:0] live_next;
      reg [TAPS*COEF_W-1:0] shadow_reg;
      reg [TAPS*COEF_W-1:0] shadow_next;
      reg [TAPS*THP_W-1:0] history_reg;
      reg [TAPS*THP_W-1:0] history_next;
      reg [COEF_W-1:0] rd_data_reg;
      reg [COEF_W-1:0] written;
      reg [ACC_W-1:0] tail_sum_reg;
      reg [ACC_W-1:0] tail_carry_reg;
      wire [ACC_W-1:0] tail_sum;
      wire [ACC_W-1:0] tail_carry;
      wire [TAIL_ROWS*ACC_W-1:0] tail_rows;
      wire [LOOP_ROWS*ACC_W-1:0] loop_rows;
      wire [ACC_W-1:0] loop_sum;
      wire [ACC_W-1:0] loop_carry;
      // The bits below v only carry into it
      /* verilator lint_off UNUSEDSIGNAL */
      wire [ACC_W-1:0] total = loop_sum + loop_carry;
      /* verilator lint_on UNUSEDSIGNAL */
      wire [THP_W-1:0] value_next = s2_quiet_reg ? {THP_W{1'b0}} : total[ACC_W-1-:THP_W];
      integer t;

      // Storage: initialization, swap, then bus write
      always @* begin
        live_next   = live_reg;
        shadow_next = shadow_reg;
        for (t = 0; t < TAPS; t = t + 1) begin
          written = shadow_reg[t*COEF_W+:COEF_W];
          if (coef_wr_mask[0]) written[7:0] = coef_wr_data[7:0];
          if (coef_wr_mask[1]) written[15:8] = coef_wr_data[15:8];
          if (coef_wr_mask[2]) written[COEF_W-1:16] = coef_wr_data[COEF_W-1:16];
          if (thp_init) live_next[t*COEF_W+:COEF_W] = {COEF_W{1'b0}};
          else if (exchange) live_next[t*COEF_W+:COEF_W] = shadow_reg[t*COEF_W+:COEF_W];
          if (exchange) shadow_next[t*COEF_W+:COEF_W] = live_reg[t*COEF_W+:COEF_W];
          else if (write_hit && write_place[6:5] == g && write_place[TAP_W-1:0] == t[TAP_W-1:0])
            shadow_next[t*COEF_W+:COEF_W] = written;
        end
      end

      // Coefficient storage is data and keeps its contents across reset
      always @(posedge clk) begin
        live_reg <= live_next;
        shadow_reg <= shadow_next;
        rd_data_reg <= rd_bank_reg ? shadow_reg[rd_tap_reg*COEF_W+:COEF_W] :
            live_reg[rd_tap_reg*COEF_W+:COEF_W];
      end

      assign pair_rd_data[g*COEF_W+:COEF_W] = rd_data_reg;

      // Tail of taps 2 to 24
      // If the loop holds a beat, it is v(m-1) and tap k reads history entry
      // k-2. Otherwise v(m-1) is already in the history and tap k reads entry
      // k-1, which keeps gaps at 400 MBd and double beats at 200 MBd exact.
      for (k = 2; k <= TAPS; k = k + 1) begin : g_tail
        wire [COEF_W-1:0] coef = exchange ? shadow_reg[(k-1)*COEF_W+:COEF_W] :
            live_reg[(k-1)*COEF_W+:COEF_W];
        wire [ THP_W-1:0] past = s2_valid_reg ? history_reg[(k-2)*THP_W+:THP_W] :
            history_reg[(k-1)*THP_W+:THP_W];
        assign tail_rows[(k-2)*PRODUCT_ROWS*ACC_W+:PRODUCT_ROWS*ACC_W] = negative_rows(coef, past);
      end

      sec_thp_csa #(
          .ROWS (TAIL_ROWS),
          .WIDTH(ACC_W)
      ) u_tail (
          .rows (tail_rows),
          .sum  (tail_sum),
          .carry(tail_carry)
      );

      always @(posedge clk) begin
        tail_sum_reg   <= tail_sum;
        tail_carry_reg <= tail_carry;
      end

      // Loop through tap 1
      assign loop_rows = {
        negative_rows(live_reg[0+:COEF_W], history_reg[0+:THP_W]),
        tail_carry_reg,
        tail_sum_reg,
        {s2_level_reg[g*LEVEL_W+:LEVEL_W], {LEVEL_SHIFT{1'b0}}}
      };

      sec_thp_csa #(
          .ROWS (LOOP_ROWS),
          .WIDTH(ACC_W)
      ) u_loop (
          .rows (loop_rows),
          .sum  (loop_sum),
          .carry(loop_carry)
      );

      // History, reset so that nothing unknown circulates
      always @* begin
        history_next = history_reg;
        if (s2_valid_reg) history_next = {history_reg[0+:(TAPS-1)*THP_W], value_next};
      end

      always @(posedge clk) begin
        if (reset) history_reg <= {TAPS * THP_W{1'b0}};
        else history_reg <= history_next;
      end

      assign thp_value[g*THP_W+:THP_W] = history_reg[0+:THP_W];
    end
  endgenerate

  assign thp_valid = out_valid_reg;

  // The modulo is the only wrap, and every other sum is exact in the bits
  // it keeps, so nothing here saturates.
  assign ovf_thp   = 1'b0;

endmodule
