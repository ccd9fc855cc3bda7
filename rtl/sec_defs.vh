// Senecio-EC shared widths, formats, addresses and states
`ifndef SEC_DEFS_VH
`define SEC_DEFS_VH

// Pairs and tap counts at full size
`define SEC_PAIRS            4
`define SEC_PATHS            12
`define SEC_ECHO_TAPS        320
`define SEC_NEXT_TAPS        128
`define SEC_FEXT_TAPS        16
`define SEC_FEXT_FIRST_LAG   2
`define SEC_FEXT_TABLE_LAGS  3
`define SEC_FEXT_CHAIN_LAG   5
`define SEC_FFE_TAPS         32
`define SEC_FFE_PRE          8
`define SEC_DFE_TAPS         24
`define SEC_DFE_TABLE_TAPS   4
`define SEC_THP_TAPS         24
`define SEC_UPDATE_GROUPS    8

// Port widths
`define SEC_SAMPLE_W         10
`define SEC_SYM_IDX_W        4
`define SEC_LEVEL_W          5
`define SEC_TXDAC_W          10
`define SEC_TXDAC_FRAC       5
`define SEC_SOFT_W           16
`define SEC_SOFT_FRAC        8
`define SEC_DEC_W            20
`define SEC_MM_ADDR_W        14
`define SEC_MM_DATA_W        32
`define SEC_MM_BE_W          4
`define SEC_MM_BURST_W       8
`define SEC_MM_MAX_BURST     128
`define SEC_MM_MAX_PENDING   4
`define SEC_MM_ALLOWANCE     2
`define SEC_DIAG_DATA_W      128
`define SEC_DIAG_EMPTY_W     2
`define SEC_PHASE_W          7
`define SEC_STATE_W          3

// Datapath formats
`define SEC_OFFSET_W         10
`define SEC_GAIN_W           12
`define SEC_GAIN_FRAC        10
`define SEC_TRIM_W           14
`define SEC_TRIM_FRAC        2
`define SEC_TRIM_SHIFT       8
`define SEC_COEF_W           18
`define SEC_GUARD_W          6
`define SEC_LIVE_W           24
`define SEC_CANCEL_FRAC      11
`define SEC_ECHO_SUM_W       31
`define SEC_NEXT_SUM_W       29
`define SEC_REPLICA_W        33
`define SEC_RES_W            16
`define SEC_RES_FRAC         3
`define SEC_RES_SHIFT        8
`define SEC_FFE_COEF_FRAC    15
`define SEC_FFE_SUM_W        39
`define SEC_FFE_OUT_W        24
`define SEC_FFE_SHIFT        4
`define SEC_FB_COEF_FRAC     14
`define SEC_FB_PROD_W        23
`define SEC_SLICE_W          28
`define SEC_Z_W              29
`define SEC_SLICE_FRAC       14
`define SEC_SOFT_SHIFT       6
`define SEC_ERR_W            16
`define SEC_THP_W            10
`define SEC_THP_FRAC         5
`define SEC_PAM2_HIGH_IDX    12
`define SEC_PAM2_LOW_IDX     3

// Timing
`define SEC_LAT_CYCLES       12
`define SEC_TXDAC_LAT        3
`define SEC_ALIGN_OFFSET     8
`define SEC_ALIGN_W          6
`define SEC_BULK_W           5
`define SEC_ING_LAT          4
`define SEC_CANCEL_IN_LEAD   2
`define SEC_CANCEL_LAT       4
`define SEC_FFE_OUT_LAT      8
`define SEC_DEC_LAT          11
`define SEC_COEF_RD_LAT      3
`define SEC_SWAP_DELAY       2
`define SEC_SWAP_DRAIN       16
`define SEC_SWAP_LEAD        8
`define SEC_FLUSH_EXTRA      192
`define SEC_RESET_REQ_LEAD   1024

// Adaptation
`define SEC_GEAR_W           3
`define SEC_GEARS            8
`define SEC_GAIN_GEARS_LSB   24
`define SEC_STEP_STOP        5'd31
`define SEC_STEP_P_CANCEL    17
`define SEC_STEP_P_THP       12
`define SEC_STEP_P_FB        20
`define SEC_STEP_P_FFE       18
`define SEC_STEP_FINEST      30
`define SEC_DITHER_W         20
`define SEC_DITHER_TAP       16
`define SEC_DITHER_STEPS     19
`define SEC_DITHER_SEED      40503
`define SEC_DITHER_ECHO      0
`define SEC_DITHER_NEXT      4
`define SEC_DITHER_FEXT      16
`define SEC_DITHER_FFE       28
`define SEC_DITHER_DFE       32
`define SEC_ERRQ_W           8
`define SEC_ERRQ_SHIFT       4
`define SEC_FFEQ_W           8
`define SEC_FILT_SHIFT_W     4
`define SEC_EF_TAPS          32
`define SEC_EF_LEAD          23
`define SEC_FB_DECIDE        12
`define SEC_CANCEL_DECIDE    15
`define SEC_GROUP_LAND       3
`define SEC_INIT_WRITE       4
`define SEC_INIT_BEATS       8
`define SEC_CAPTURE_SETTLE   4

// Canceller step rule, quarter-bit logarithms
`define SEC_RULE_S_MIN       -32
`define SEC_RULE_S_MAX       80
`define SEC_RULE_S_W         8
`define SEC_RULE_CANCEL_BIAS 56
`define SEC_RULE_MSE_BIAS    24
`define SEC_RULE_W_W         56
`define SEC_RULE_W_FRAC      28
`define SEC_RULE_INC_TOP     20
`define SEC_RULE_CAP_SHIFT   24
`define SEC_RULE_OFS_W       10
`define SEC_RULE_SHIFT_W     11
`define SEC_RULE_READ        3
`define SEC_RULE_MANTISSA_W  3
`define SEC_ARM_W            16

// Monitors
`define SEC_MSE_W            24
`define SEC_MON_FRAC         8
`define SEC_POWER_W          39
`define SEC_SNR_W            16
`define SEC_MSE_LAND         15
`define SEC_CANCEL_MON_LAND  8
`define SEC_SNR_BASE         4939
`define SEC_SNR_SLOPE        771

// Reset values of the start-up and adaptation registers
`define SEC_CANCEL_LEN_RESET 32'h0001_8000
`define SEC_EQUALIZE_LEN_RESET 32'h0000_C000
`define SEC_GEAR_LEN_0_RESET 32'h0000_0800
`define SEC_GEAR_LEN_1_RESET 32'h0000_0400
`define SEC_GEAR_LEN_2_RESET 32'h0000_2000
`define SEC_CANCEL_CHECK_RESET 32'h0000_0007
`define SEC_MSE_EQ_RESET     32'h0000_C000
`define SEC_MSE_DIV_RESET    32'h0000_2600
`define SEC_MSE_DIV_THP_RESET 32'h0000_2600
`define SEC_DIV_COUNT_RESET  32'h0000_1000
`define SEC_LOCK_LIMIT_RESET 32'h0000_8000
`define SEC_LOCK_MSE_RESET   32'h0000_2600
`define SEC_LOCK_MSE_THP_RESET 32'h0000_2600
`define SEC_ACQ_TRY_RESET    32'h0000_0000
`define SEC_MSE_CFG_RESET    32'h0000_000A
`define SEC_FFE_INIT_RESET   32'h0000_2000
`define SEC_FFE_HOLD_RESET   32'hC3C0_0000
`define SEC_HOLD_RATIO_W     8
`define SEC_HOLD_DRIFT_STEP  32
`define SEC_FILT_CFG_RESET   32'h0000_0007
`define SEC_STEP_RULE_RESET  32'h0000_0001
`define SEC_STEP_OFFSET_RESET 32'h000E_000E
`define SEC_W_CAP_RESET      32'h0030_0000

// Step table reset values, STEP_c_h_w at index 2(3c + h) + w
`define SEC_STEP_RESET_0     32'h0C0B_0A0A
`define SEC_STEP_RESET_1     32'h0F0F_0F0E
`define SEC_STEP_RESET_2     32'h1F1F_1F1F
`define SEC_STEP_RESET_3     32'h1111_1110
`define SEC_STEP_RESET_4     32'h1312_1111
`define SEC_STEP_RESET_5     32'h1414_1413
`define SEC_STEP_RESET_6     32'h0C0B_0A0A
`define SEC_STEP_RESET_7     32'h0F0F_0F0E
`define SEC_STEP_RESET_8     32'h1F1F_1F1F
`define SEC_STEP_RESET_9     32'h1111_1110
`define SEC_STEP_RESET_10    32'h1312_1111
`define SEC_STEP_RESET_11    32'h1414_1413
`define SEC_STEP_RESET_12    32'h1F1F_1F1F
`define SEC_STEP_RESET_13    32'h1F1F_1F1F
`define SEC_STEP_RESET_14    32'h1F1F_1F1F
`define SEC_STEP_RESET_15    32'h1313_1211
`define SEC_STEP_RESET_16    32'h1514_1414
`define SEC_STEP_RESET_17    32'h1616_1615
`define SEC_STEP_RESET_18    32'h1F1F_1F1F
`define SEC_STEP_RESET_19    32'h1F1F_1F1F
`define SEC_STEP_RESET_20    32'h1414_1414
`define SEC_STEP_RESET_21    32'h1717_1513
`define SEC_STEP_RESET_22    32'h1818_1717
`define SEC_STEP_RESET_23    32'h1919_1918
`define SEC_STEP_RESET_24    32'h1F1F_1F1F
`define SEC_STEP_RESET_25    32'h1F1F_1F1F
`define SEC_STEP_RESET_26    32'h0D0D_0D0D
`define SEC_STEP_RESET_27    32'h1111_100E
`define SEC_STEP_RESET_28    32'h1212_1211
`define SEC_STEP_RESET_29    32'h1313_1313

// Swap classes
`define SEC_SWAP_RX          2'd1
`define SEC_SWAP_TX          2'd2
`define SEC_SWAP_BOTH        2'd3

// Sequencer states
`define SEC_ST_IDLE          3'd0
`define SEC_ST_INIT          3'd1
`define SEC_ST_CANCEL        3'd2
`define SEC_ST_QUIET         3'd3
`define SEC_ST_EQUALIZE      3'd4
`define SEC_ST_TRACK         3'd5
`define SEC_ST_EXCHANGE      3'd6

// MM responses
`define SEC_RESP_OKAY        2'b00
`define SEC_RESP_SLVERR      2'b10

// Address map, word addresses
`define SEC_WIN_OFS_W        12
`define SEC_LIVE_BASE        14'h1000
`define SEC_SHADOW_BASE      14'h2000
`define SEC_OFS_ECHO         12'h000
`define SEC_OFS_NEXT         12'h500
`define SEC_OFS_FEXT         12'hB00
`define SEC_OFS_FFE          12'hC00
`define SEC_OFS_DFE          12'hC80
`define SEC_OFS_THP          12'hD00
`define SEC_OFS_TRAINING     12'hD80

`define SEC_REG_ID           14'h000
`define SEC_REG_BUILD        14'h001
`define SEC_REG_TAPS         14'h002
`define SEC_REG_TAPS2        14'h003
`define SEC_REG_CTRL         14'h004
`define SEC_REG_CMD          14'h005
`define SEC_REG_STATUS       14'h006
`define SEC_REG_IRQ_STATUS   14'h008
`define SEC_REG_IRQ_ENABLE   14'h009
`define SEC_REG_TRIM0        14'h010
`define SEC_REG_DELAY0       14'h014
`define SEC_REG_CLIP_CFG     14'h018
`define SEC_REG_CLIP_COUNT0  14'h020
`define SEC_REG_SNR0         14'h024
`define SEC_REG_MSE0         14'h028
`define SEC_REG_CANCEL_LEN   14'h040
`define SEC_REG_EQUALIZE_LEN 14'h041
`define SEC_REG_GEAR_LEN_0   14'h042
`define SEC_REG_CANCEL_CHECK 14'h043
`define SEC_REG_MSE_EQ       14'h044
`define SEC_REG_MSE_DIV      14'h045
`define SEC_REG_DIV_COUNT    14'h046
`define SEC_REG_MSE_CFG      14'h047
`define SEC_REG_FFE_HOLD     14'h048
`define SEC_REG_FFE_INIT     14'h049
`define SEC_REG_FILT_CFG     14'h04A
`define SEC_REG_GEAR_LEN_1   14'h04B
`define SEC_REG_GEAR_LEN_2   14'h04C
`define SEC_REG_TIMING_CFG   14'h050
`define SEC_REG_PHASE_CFG    14'h051
`define SEC_REG_LOCK_CFG     14'h052
`define SEC_REG_PHASE        14'h053
`define SEC_REG_LOCK_LIMIT   14'h054
`define SEC_REG_LOCK_MSE     14'h055
`define SEC_REG_ACQ_TRY      14'h056
`define SEC_REG_CAPTURE_CFG  14'h058
`define SEC_REG_EXCHANGE_LEN 14'h04D
`define SEC_REG_LINK         14'h04E
`define SEC_REG_STEP0        14'h060
`define SEC_REG_STEP_RULE    14'h080
`define SEC_REG_STEP_OFFSET  14'h081
`define SEC_REG_W_CAP        14'h082
`define SEC_STEP_REGS        30

`define SEC_ID_VALUE         32'h5345_4301

// CTRL fields
`define SEC_CTRL_RATE        0
`define SEC_CTRL_MASTER      1
`define SEC_CTRL_AUTO_START  2
`define SEC_CTRL_AUTO_RETRAIN 3
`define SEC_CTRL_FREEZE      4
`define SEC_CTRL_QUIET       5
`define SEC_CTRL_FILTERED    6
`define SEC_CTRL_RESET       32'h0000_004C

// CMD fields
`define SEC_CMD_START        0
`define SEC_CMD_HALT         1
`define SEC_CMD_SWAP         2
`define SEC_CMD_CLASS_LSB    4
`define SEC_CMD_CAPTURE      6
`define SEC_CMD_ARM          7
`define SEC_COMMAND_W        8

// STATUS fields
`define SEC_STAT_SWAP_PENDING 0
`define SEC_STAT_INIT_BUSY   1
`define SEC_STAT_CAPTURE_BUSY 2
`define SEC_STAT_LOCK        3
`define SEC_STAT_FROZEN      4
`define SEC_STAT_SET_READY   5
`define SEC_STAT_PRECODER_ARMED 6
`define SEC_STAT_STATE_LSB   8

// IRQ_STATUS bits
`define SEC_IRQ_W            19
`define SEC_IRQ_SWAP_DONE    0
`define SEC_IRQ_CADENCE      1
`define SEC_IRQ_CLIP_LSB     2
`define SEC_IRQ_OVF_INGRESS  6
`define SEC_IRQ_OVF_CANCEL   7
`define SEC_IRQ_OVF_FEXT     8
`define SEC_IRQ_OVF_FFE      9
`define SEC_IRQ_OVF_SLICER   10
`define SEC_IRQ_OVF_THP      11
`define SEC_IRQ_TRAIN_FAIL   12
`define SEC_IRQ_DIVERGE      13
`define SEC_IRQ_TRAIN_DONE   14
`define SEC_IRQ_LOCK_LOST    15
`define SEC_IRQ_CAPTURE_DONE 16
`define SEC_IRQ_OVF_TIMING   17
`define SEC_IRQ_SET_READY    18

// THP build: precoder sum, replica, fold and unfolded decisions
`define SEC_THP_ACC_W        24
`define SEC_THP_ECHO_SUM_W   36
`define SEC_THP_NEXT_SUM_W   35
`define SEC_THP_REPLICA_W    38
`define SEC_THP_CANCEL_FRAC  16
`define SEC_THP_RES_SHIFT    13
`define SEC_THP_FEXT_PROD_W  26
`define SEC_THP_SLICE_W      30
`define SEC_THP_Z_W          30
`define SEC_FOLD_SHIFT       19
`define SEC_FOLD_COUNT_W     3
`define SEC_FOLD_COUNT_MAX   2
`define SEC_UNFOLD_W         8

// THP build: FEXT on the rebuilt partner sequence
`define SEC_FEXT_OPERAND_W   13
`define SEC_FEXT_REBUILT_LAG 4
`define SEC_STEP_P_FEXT_THP  15

// THP build: training feedback filter, exchange and link
`define SEC_TFB_NINE_W       23
`define SEC_TFB_DITHER_W     20
`define SEC_TFB_DITHER_SEED  40503
`define SEC_TFB_DITHER_INDEX 36
`define SEC_EXCHANGE_LEN_RESET 32'h0000_2000

// Timing recovery: detector, loop filter, phase accumulator and lock
`define SEC_TIMING_PAIRS_READ 13
`define SEC_TIMING_UPDATE    16
`define SEC_TIMING_DIFF_W    17
`define SEC_TIMING_Z_W       24
`define SEC_TIMING_THP_Z_W   26
`define SEC_TIMING_ACC_W     24
`define SEC_TIMING_INT_W     32
`define SEC_TIMING_GAIN_SHIFT 9
`define SEC_TIMING_SHIFT_W   5
`define SEC_TIMING_WINDOW_W  16
`define SEC_TIMING_LOCK_LEAK 10
`define SEC_TIMING_LOCK_WAIT 4096
`define SEC_TIMING_GATE      512
`define SEC_TIMING_LOCK_FREQ 8192
`define SEC_ACQ_LIMIT_W      20
`define SEC_ACQ_RETRIES_W    4
`define SEC_ACQ_RETRIES_LSB  24
`define SEC_TIMING_CLOSED_RUN 3

`endif
