// Address decode: the region of a word, and whether a filter owns its window offset

`include "sec_defs.vh"

module sec_csr_map #(
    parameter THP       = 0,
    parameter ECHO_TAPS = `SEC_ECHO_TAPS,
    parameter NEXT_TAPS = `SEC_NEXT_TAPS,
    parameter FEXT_TAPS = `SEC_FEXT_TAPS,
    parameter FFE_TAPS  = `SEC_FFE_TAPS,
    parameter DFE_TAPS  = `SEC_DFE_TAPS
) (
    input  wire [`SEC_MM_ADDR_W-1:0] address,
    output wire [               2:0] region,
    output wire                      mapped
);

  localparam ADDR_W = `SEC_MM_ADDR_W;
  localparam OFS_W = `SEC_WIN_OFS_W;
  localparam [ADDR_W-1:0] LIVE_BASE = `SEC_LIVE_BASE;
  localparam [ADDR_W-1:0] SHADOW_BASE = `SEC_SHADOW_BASE;
  localparam PAIRS = `SEC_PAIRS;
  localparam PATHS = `SEC_PATHS;
  localparam [31:0] BASE_ECHO = {20'd0, `SEC_OFS_ECHO};
  localparam [31:0] BASE_NEXT = {20'd0, `SEC_OFS_NEXT};
  localparam [31:0] BASE_FEXT = {20'd0, `SEC_OFS_FEXT};
  localparam [31:0] BASE_FFE = {20'd0, `SEC_OFS_FFE};
  localparam [31:0] BASE_DFE = {20'd0, `SEC_OFS_DFE};
  localparam [31:0] BASE_THP = {20'd0, `SEC_OFS_THP};
  localparam [31:0] BASE_TRAIN = {20'd0, `SEC_OFS_TRAINING};

  // Each filter keeps its full-size stride, so reduced builds leave holes
  wire [PAIRS-1:0] echo_hit;
  wire [PATHS-1:0] next_hit;
  wire [PATHS-1:0] fext_hit;
  wire [PAIRS-1:0] ffe_hit;
  wire [PAIRS-1:0] dfe_hit;
  wire [PAIRS-1:0] thp_hit;

  // The training feedback set has a live bank only
  wire train_hit;

  // Registers, live window, shadow window
  assign region[0] = (address[ADDR_W-1:8] == {(ADDR_W - 8) {1'b0}});
  assign region[1] = (address[ADDR_W-1:OFS_W] == LIVE_BASE[ADDR_W-1:OFS_W]);
  assign region[2] = (address[ADDR_W-1:OFS_W] == SHADOW_BASE[ADDR_W-1:OFS_W]);

  wire [31:0] word = {{(32 - OFS_W) {1'b0}}, address[OFS_W-1:0]};

  // The first range of a filter may start at offset zero
  /* verilator lint_off UNSIGNED */
  genvar pair;
  genvar path;
  generate
    for (pair = 0; pair < PAIRS; pair = pair + 1) begin : g_pair
      localparam integer ECHO_LOW = BASE_ECHO + pair * `SEC_ECHO_TAPS;
      localparam integer FFE_LOW = BASE_FFE + pair * `SEC_FFE_TAPS;
      localparam integer DFE_LOW = BASE_DFE + pair * `SEC_DFE_TAPS;
      localparam integer THP_LOW = BASE_THP + pair * `SEC_THP_TAPS;
      localparam integer ECHO_HIGH = ECHO_LOW + ECHO_TAPS;
      localparam integer FFE_HIGH = FFE_LOW + FFE_TAPS;
      localparam integer DFE_HIGH = DFE_LOW + DFE_TAPS;
      localparam integer THP_HIGH = THP_LOW + `SEC_THP_TAPS;

      assign echo_hit[pair] = (word >= ECHO_LOW) && (word < ECHO_HIGH);
      assign ffe_hit[pair]  = (word >= FFE_LOW) && (word < FFE_HIGH);
      assign dfe_hit[pair]  = (THP == 0) && (word >= DFE_LOW) && (word < DFE_HIGH);
      assign thp_hit[pair]  = (THP != 0) && (word >= THP_LOW) && (word < THP_HIGH);
    end

    for (path = 0; path < PATHS; path = path + 1) begin : g_path
      localparam integer NEXT_LOW = BASE_NEXT + path * `SEC_NEXT_TAPS;
      localparam integer FEXT_LOW = BASE_FEXT + path * `SEC_FEXT_TAPS;
      localparam integer NEXT_HIGH = NEXT_LOW + NEXT_TAPS;
      localparam integer FEXT_HIGH = FEXT_LOW + FEXT_TAPS;

      assign next_hit[path] = (word >= NEXT_LOW) && (word < NEXT_HIGH);
      assign fext_hit[path] = (word >= FEXT_LOW) && (word < FEXT_HIGH);
    end
  endgenerate
  /* verilator lint_on UNSIGNED */

  assign train_hit = (THP != 0) && region[1] && (word >= BASE_TRAIN) &&
      (word < BASE_TRAIN + PAIRS * `SEC_THP_TAPS);

  assign mapped = |{train_hit, thp_hit, dfe_hit, ffe_hit, fext_hit, next_hit, echo_hit};

endmodule
