// FEXT paths into one victim pair
`include "sec_defs.vh"

// The three FEXT paths into one victim: both banks of their coefficients,
// the level tables of the short lags, and one transposed chain over lags 5 and
// up that sums all three aggressors. Tables are rebuilt every cycle from the
// live bank, so a table is new two cycles after its coefficient changes. With
// REBUILT set (THP build) the aggressor values are the rebuilt operand o, each
// product is rounded back to the slicer's fraction bits, and lag 4 leaves as
// three product registers instead of a table.
module sec_fext_victim #(
    parameter TAPS    = `SEC_FEXT_TAPS,
    parameter TAP_W   = 4,
    parameter LEVEL_W = `SEC_LEVEL_W,
    parameter CHAIN_W = `SEC_FB_PROD_W,
    parameter SUM_W   = `SEC_SLICE_W,
    parameter REBUILT = 0
) (
    input  wire                                               clk,
    input  wire                                               dec_valid,
    input  wire [                              3*LEVEL_W-1:0] agg_level,
    input  wire                                               prod_valid,
    // Only the rebuilt build forms lag 4 products
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire                                               lag4_valid,
    input  wire [                              3*LEVEL_W-1:0] lag4_level,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire [                                   TAPS-1:0] exchange,
    input  wire [                                        2:0] grp_index,
    input  wire [                                        2:0] grp_wr_en,
    input  wire [                                        2:0] grp_wr_index,
    /* verilator lint_off UNUSEDSIGNAL */
    // Builds with eight taps or fewer leave the second entry of a group unused.
    input  wire [                        3*2*`SEC_LIVE_W-1:0] grp_wr_data,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire                                               wr_en,
    input  wire [                                        1:0] wr_slot,
    input  wire [                                  TAP_W-1:0] wr_tap,
    input  wire [                            `SEC_COEF_W-1:0] wr_data,
    input  wire [                                        2:0] wr_mask,
    input  wire                                               rd_bank,
    input  wire [                                        1:0] rd_slot,
    input  wire [                                  TAP_W-1:0] rd_tap,
    output wire [                            `SEC_COEF_W-1:0] rd_data,
    output wire [                        3*2*`SEC_LIVE_W-1:0] grp_rd_data,
    output wire [                                  SUM_W-1:0] tail,
    output wire [                              3*CHAIN_W-1:0] lag4,
    output wire [3*`SEC_FEXT_TABLE_LAGS*8*`SEC_FB_PROD_W-1:0] table_data
);

  localparam COEF_W = `SEC_COEF_W;
  localparam LIVE_W = `SEC_LIVE_W;
  localparam GUARD_W = `SEC_GUARD_W;
  localparam PROD_W = `SEC_FB_PROD_W;
  localparam TABLE_LAGS = `SEC_FEXT_TABLE_LAGS;
  localparam FIRST_CHAIN = `SEC_FEXT_CHAIN_LAG - `SEC_FEXT_FIRST_LAG;
  localparam GROUPS = `SEC_UPDATE_GROUPS;
  localparam SLOTS = 3;
  localparam READ_SLOTS = 1 << TAP_W;
  localparam ENTRIES = 2;
  localparam LAG4_TAP = `SEC_FEXT_REBUILT_LAG - `SEC_FEXT_FIRST_LAG;
  localparam TABLE_END = (REBUILT != 0) ? LAG4_TAP : FIRST_CHAIN;
  localparam ROUND_SHIFT = `SEC_THP_FRAC;
  localparam FULL_W = COEF_W + LEVEL_W;
  localparam signed [FULL_W-1:0] HALF = 1 <<< (ROUND_SHIFT - 1);

  // Coefficient times aggressor value, rounded in the rebuilt build
  function automatic [CHAIN_W-1:0] product;
    input [COEF_W-1:0] coef;
    input [LEVEL_W-1:0] value;
    reg signed [FULL_W-1:0] full;
    begin
      full = $signed(coef) * $signed(value);
      if (REBUILT != 0) full = (full + HALF) >>> ROUND_SHIFT;
      product = full[CHAIN_W-1:0];
    end
  endfunction

  wire    [         SLOTS*READ_SLOTS*LIVE_W-1:0] live_flat;
  wire    [             4*READ_SLOTS*COEF_W-1:0] read_live;
  wire    [             4*READ_SLOTS*COEF_W-1:0] read_shadow;
  wire    [SLOTS*(TAPS-FIRST_CHAIN)*CHAIN_W-1:0] prod_flat;
  wire    [                           SUM_W-1:0] chain_bus   [FIRST_CHAIN:TAPS];

  reg     [                          COEF_W-1:0] rd_reg;
  reg     [                          COEF_W-1:0] rd_next;
  reg     [                      3*2*LIVE_W-1:0] grp_rd_reg;
  reg     [                      3*2*LIVE_W-1:0] grp_rd_next;

  integer                                        s;
  integer                                        e;

  genvar gs;
  genvar gk;
  genvar gm;
  generate
    for (gs = 0; gs < SLOTS; gs = gs + 1) begin : g_slot
      wire [LEVEL_W-1:0] level = agg_level[LEVEL_W*gs+:LEVEL_W];

      for (gk = 0; gk < TAPS; gk = gk + 1) begin : g_tap
        reg [LIVE_W-1:0] live_reg;
        reg [LIVE_W-1:0] live_next;
        reg [COEF_W-1:0] shadow_reg;
        reg [COEF_W-1:0] shadow_next;
        localparam integer GROUP_INDEX = gk % GROUPS;
        localparam [2:0] GROUP = GROUP_INDEX[2:0];

        always @* begin
          live_next = live_reg;
          if (exchange[gk]) begin
            live_next = {shadow_reg, {GUARD_W{1'b0}}};
          end else if (grp_wr_en[gs] && (grp_wr_index == GROUP)) begin
            live_next = grp_wr_data[LIVE_W*(gs*ENTRIES+gk/GROUPS)+:LIVE_W];
          end

          shadow_next = shadow_reg;
          if (exchange[gk]) shadow_next = live_reg[LIVE_W-1:GUARD_W];
          else if (wr_en && (wr_slot == gs) && (wr_tap == gk)) begin
            if (wr_mask[0]) shadow_next[7:0] = wr_data[7:0];
            if (wr_mask[1]) shadow_next[15:8] = wr_data[15:8];
            if (wr_mask[2]) shadow_next[COEF_W-1:16] = wr_data[COEF_W-1:16];
          end
        end

        // Coefficient storage is never reset
        always @(posedge clk) begin
          live_reg   <= live_next;
          shadow_reg <= shadow_next;
        end

        assign live_flat[LIVE_W*(gs*READ_SLOTS+gk)+:LIVE_W]   = live_reg;
        assign read_live[COEF_W*(gs*READ_SLOTS+gk)+:COEF_W]   = live_reg[LIVE_W-1:GUARD_W];
        assign read_shadow[COEF_W*(gs*READ_SLOTS+gk)+:COEF_W] = shadow_reg;

        // Chain taps multiply, table taps feed the level tables
        if (gk >= FIRST_CHAIN) begin : g_product
          reg [CHAIN_W-1:0] prod_reg;
          reg [CHAIN_W-1:0] prod_next;

          always @* begin
            prod_next = prod_reg;
            if (dec_valid) begin
              prod_next = product(live_reg[LIVE_W-1:GUARD_W], level);
            end
          end

          always @(posedge clk) begin
            prod_reg <= prod_next;
          end

          assign prod_flat[CHAIN_W*(gs*(TAPS-FIRST_CHAIN)+gk-FIRST_CHAIN)+:CHAIN_W] = prod_reg;
        end else if (gk >= TABLE_END) begin : g_lag4_product
          // Lag 4 of the rebuilt build, added in the slicer's second stage
          reg [CHAIN_W-1:0] lag4_reg;
          reg [CHAIN_W-1:0] lag4_next;

          always @* begin
            lag4_next = lag4_reg;
            if (lag4_valid)
              lag4_next = product(live_reg[LIVE_W-1:GUARD_W], lag4_level[LEVEL_W*gs+:LEVEL_W]);
          end

          always @(posedge clk) begin
            lag4_reg <= lag4_next;
          end

          assign lag4[CHAIN_W*gs+:CHAIN_W] = lag4_reg;

          for (gm = 0; gm < 8; gm = gm + 1) begin : g_multiple
            assign table_data[PROD_W*((gs*TABLE_LAGS+gk)*8+gm)+:PROD_W] = {PROD_W{1'b0}};
          end
        end else begin : g_table
          // Odd multiples 1 to 15 by shift and add
          wire [PROD_W-1:0] x = {
            {(PROD_W - COEF_W) {live_reg[LIVE_W-1]}}, live_reg[LIVE_W-1:GUARD_W]
          };
          reg [PROD_W-1:0] table_reg[0:7];
          reg [PROD_W-1:0] table_next[0:7];
          integer index;

          always @* begin
            table_next[0] = x;
            table_next[1] = x + (x << 1);
            table_next[2] = x + (x << 2);
            table_next[3] = (x << 3) - x;
            table_next[4] = x + (x << 3);
            table_next[5] = x + (x << 1) + (x << 3);
            table_next[6] = x + (x << 2) + (x << 3);
            table_next[7] = (x << 4) - x;
          end

          always @(posedge clk) begin
            for (index = 0; index < 8; index = index + 1) begin
              table_reg[index] <= table_next[index];
            end
          end

          for (gm = 0; gm < 8; gm = gm + 1) begin : g_multiple
            assign table_data[PROD_W*((gs*TABLE_LAGS+gk)*8+gm)+:PROD_W] = table_reg[gm];
          end
        end
      end

      if (REBUILT == 0) begin : g_no_lag4
        assign lag4[CHAIN_W*gs+:CHAIN_W] = {CHAIN_W{1'b0}};
      end

      if (TAPS < READ_SLOTS) begin : g_pad
        assign live_flat[LIVE_W*(gs*READ_SLOTS+TAPS)+:LIVE_W*(READ_SLOTS-TAPS)] =
            {(LIVE_W * (READ_SLOTS - TAPS)) {1'b0}};
        assign read_live[COEF_W*(gs*READ_SLOTS+TAPS)+:COEF_W*(READ_SLOTS-TAPS)] =
            {(COEF_W * (READ_SLOTS - TAPS)) {1'b0}};
        assign read_shadow[COEF_W*(gs*READ_SLOTS+TAPS)+:COEF_W*(READ_SLOTS-TAPS)] =
            {(COEF_W * (READ_SLOTS - TAPS)) {1'b0}};
      end
    end

    // Slot 3 does not exist
    assign read_live[COEF_W*3*READ_SLOTS+:COEF_W*READ_SLOTS] = {(COEF_W * READ_SLOTS) {1'b0}};
    assign read_shadow[COEF_W*3*READ_SLOTS+:COEF_W*READ_SLOTS] = {(COEF_W * READ_SLOTS) {1'b0}};

    // Transposed chain over the three aggressors
    assign chain_bus[TAPS] = {SUM_W{1'b0}};

    for (gk = FIRST_CHAIN; gk < TAPS; gk = gk + 1) begin : g_chain
      reg [SUM_W-1:0] chain_reg;
      reg [SUM_W-1:0] chain_next;
      localparam CHAIN_TAPS = TAPS - FIRST_CHAIN;
      wire [CHAIN_W-1:0] prod0 = prod_flat[CHAIN_W*(0*CHAIN_TAPS+gk-FIRST_CHAIN)+:CHAIN_W];
      wire [CHAIN_W-1:0] prod1 = prod_flat[CHAIN_W*(1*CHAIN_TAPS+gk-FIRST_CHAIN)+:CHAIN_W];
      wire [CHAIN_W-1:0] prod2 = prod_flat[CHAIN_W*(2*CHAIN_TAPS+gk-FIRST_CHAIN)+:CHAIN_W];

      always @* begin
        chain_next = chain_reg;
        if (prod_valid) begin
          chain_next = chain_bus[gk+1] + {{(SUM_W - CHAIN_W) {prod0[CHAIN_W-1]}}, prod0} +
              {{(SUM_W - CHAIN_W) {prod1[CHAIN_W-1]}}, prod1} +
              {{(SUM_W - CHAIN_W) {prod2[CHAIN_W-1]}}, prod2};
        end
      end

      always @(posedge clk) begin
        chain_reg <= chain_next;
      end

      assign chain_bus[gk] = chain_reg;
    end
  endgenerate

  // Group read and read-back mux
  always @* begin
    for (s = 0; s < SLOTS; s = s + 1) begin
      for (e = 0; e < ENTRIES; e = e + 1) begin
        grp_rd_next[LIVE_W*(s*ENTRIES+e)+:LIVE_W] =
            live_flat[LIVE_W*(s*READ_SLOTS)+LIVE_W*{e[0], grp_index}+:LIVE_W];
      end
    end

    rd_next = rd_bank ? read_shadow[COEF_W*{rd_slot, rd_tap}+:COEF_W] :
        read_live[COEF_W*{rd_slot, rd_tap}+:COEF_W];
  end

  always @(posedge clk) begin
    grp_rd_reg <= grp_rd_next;
    rd_reg     <= rd_next;
  end

  assign rd_data = rd_reg;
  assign grp_rd_data = grp_rd_reg;
  assign tail = chain_bus[FIRST_CHAIN];

endmodule
