// Echo or NEXT replica: one transposed chain per pair (echo) or per path
// 3p + s (NEXT), each fed by its own transmit symbol. The chains share the
// coefficient bus, and their read-back words are merged into one registered
// result. Chain c decodes the coefficient window WIN_BASE + WIN_STRIDE * c.

`include "sec_defs.vh"

module sec_replica #(
    parameter CHAINS      = `SEC_PAIRS,
    parameter TAPS        = `SEC_ECHO_TAPS,
    parameter SYM_W       = `SEC_LEVEL_W,
    parameter SUM_W       = `SEC_ECHO_SUM_W,
    parameter SWAP_SPAN   = `SEC_ECHO_TAPS + `SEC_SWAP_LEAD,
    parameter WIN_BASE    = `SEC_OFS_ECHO,
    parameter WIN_STRIDE  = `SEC_ECHO_TAPS,
    parameter PRODUCT_REG = 0
) (
    input wire clk,
    input wire reset,
    input wire cfg_rate,

    input wire                    txh_valid,
    input wire [CHAINS*SYM_W-1:0] txh_sym,
    input wire                    swap_mark,
    input wire [             1:0] swap_class,

    input wire                      coef_wr_valid,
    input wire [`SEC_WIN_OFS_W-1:0] coef_wr_addr,
    input wire [   `SEC_COEF_W-1:0] coef_wr_data,
    input wire [               2:0] coef_wr_mask,

    input  wire                      coef_rd_valid,
    input  wire                      coef_rd_bank,
    input  wire [`SEC_WIN_OFS_W-1:0] coef_rd_addr,
    output wire [   `SEC_COEF_W-1:0] coef_rd_data,

    input  wire [                                           2:0] grp_index,
    output wire [CHAINS*TAPS/`SEC_UPDATE_GROUPS*`SEC_LIVE_W-1:0] grp_rd_data,
    input  wire [                                    CHAINS-1:0] grp_wr_en,
    input  wire [                                           2:0] grp_wr_index,
    input  wire [CHAINS*TAPS/`SEC_UPDATE_GROUPS*`SEC_LIVE_W-1:0] grp_wr_data,

    output wire                    replica_valid,
    output wire [CHAINS*SUM_W-1:0] replica
);

  localparam COEF_W = `SEC_COEF_W;
  localparam GROUP_W = TAPS / `SEC_UPDATE_GROUPS * `SEC_LIVE_W;

  wire chain_mark = swap_mark && (swap_class == `SEC_SWAP_RX || swap_class == `SEC_SWAP_BOTH);

  // Every chain carries the same valid, and chain 0's is the one sent on.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [CHAINS-1:0] chain_valid;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [CHAINS*COEF_W-1:0] chain_rd_data;

  genvar c;
  generate
    for (c = 0; c < CHAINS; c = c + 1) begin : g_chain
      sec_cancel_chain #(
          .TAPS       (TAPS),
          .SYM_W      (SYM_W),
          .SUM_W      (SUM_W),
          .SWAP_SPAN  (SWAP_SPAN),
          .WIN_BASE   (WIN_BASE + WIN_STRIDE * c),
          .PRODUCT_REG(PRODUCT_REG)
      ) u_chain (
          .clk          (clk),
          .reset        (reset),
          .cfg_rate     (cfg_rate),
          .txh_valid    (txh_valid),
          .txh_sym      (txh_sym[c*SYM_W+:SYM_W]),
          .swap_mark    (chain_mark),
          .coef_wr_valid(coef_wr_valid),
          .coef_wr_addr (coef_wr_addr),
          .coef_wr_data (coef_wr_data),
          .coef_wr_mask (coef_wr_mask),
          .coef_rd_valid(coef_rd_valid),
          .coef_rd_bank (coef_rd_bank),
          .coef_rd_addr (coef_rd_addr),
          .rd_data      (chain_rd_data[c*COEF_W+:COEF_W]),
          .grp_index    (grp_index),
          .grp_rd_data  (grp_rd_data[c*GROUP_W+:GROUP_W]),
          .grp_wr_en    (grp_wr_en[c]),
          .grp_wr_index (grp_wr_index),
          .grp_wr_data  (grp_wr_data[c*GROUP_W+:GROUP_W]),
          .chain_valid  (chain_valid[c]),
          .chain_sum    (replica[c*SUM_W+:SUM_W])
      );
    end
  endgenerate

  // Read-back merge
  reg     [COEF_W-1:0] rd_data_reg;
  reg     [COEF_W-1:0] rd_data_next;
  integer              chain;

  always @* begin
    rd_data_next = {COEF_W{1'b0}};
    for (chain = 0; chain < CHAINS; chain = chain + 1)
    rd_data_next = rd_data_next | chain_rd_data[chain*COEF_W+:COEF_W];
  end

  always @(posedge clk) rd_data_reg <= rd_data_next;

  assign coef_rd_data  = rd_data_reg;
  assign replica_valid = chain_valid[0];

endmodule
