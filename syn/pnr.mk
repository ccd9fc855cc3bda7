# Reduced sec_top sizes for place and route
#
# Every update group keeps at least one echo and one NEXT tap, the FFE keeps
# three postcursors and the DFE four tail taps past its table. FFE_PRE stays
# at full size because the 8-symbol latency depends on it. The THP precoder
# keeps its 24 taps in the whole block.
PNR_SIZE := ECHO_TAPS=16 NEXT_TAPS=8 FEXT_TAPS=6 FFE_TAPS=12 FFE_PRE=8 DFE_TAPS=8

PNR_PARAMS_dfe := $(addprefix -set ,$(PNR_SIZE))
PNR_PARAMS_thp := -set THP=1 $(PNR_PARAMS_dfe)

# Unit layouts, smallest first
#
# The whole block is ten times what a layout can hold here, so each unit is
# laid out on its own, from the same config and SDC, under 40,000 cells. A
# run is named after its module unless PNR_MODULE_<run> says otherwise, and
# PNR_SET_<run> holds its parameters. Units with a tap count take the sizes
# above. sec_slicer_lane is one pair of the slicer with the DFE tap 1 loop,
# sec_ffe_pair one pair of the FFE (the 8 precursors, the main tap and one
# postcursor, because 12 taps synthesize to 41,295 cells) and
# sec_fext_victim the FEXT paths into one pair. The precoder keeps its tap 1
# loop and carry-save tail at any tap count. sec_adapt builds the updates of
# one victim pair (VICTIMS), because two synthesize to 42,072 cells with the
# step rule, and sec_train the monitors of three pairs
# (MONITORS), each with every loop and pipeline stage of the full block. Both sec_txhist runs serve lags 0 to 15
# (LAG_BITS), which keeps the read pipeline but shortens the history and the
# regressor windows. The THP run also takes the THP symbol width with two
# precoder taps (THP_TAPS) and one alignment bit (ALIGN_BITS). With all six
# lag bits the THP run synthesizes to 54,512 cells and with five to 38,533,
# and the DFE run to 39,925 cells, whose router needed 11 GB.
#
# sec_slicer_bank holds the DFE coefficient banks, level tables and tail
# chain of one slicer pair at the block's 8 DFE taps, four in tables and
# four in the tail. sec_train_fb is the training feedback filter of one pair
# at its full 24 taps. sec_fext_rebuild runs the partner precoder recursion
# of all four pairs with its carry-save trees, at four taps as sec_thp,
# because each tap adds eleven rows of the tail tree per pair.
# sec_fext_victim_rebuilt is sec_fext_victim as the THP build instantiates
# it, with REBUILT set and the operand, product and tail widths that sec_fext
# passes in that build.
#
# Three runs place the logic that the wrappers hold around those units.
# sec_replica has two 8-tap chains (CHAINS), enough for the swap decode and
# the merge of the chains' read words. sec_ffe keeps its four pairs at any
# size, so it is laid out at its smallest legal size, two taps with one
# precursor, which still holds the replica tree, the residual and its
# saturation, the valid pipeline, the swap wavefront, the coefficient read
# bus and the overflow event. sec_ffe_thp is the same with the replica widths
# and fraction that sec_top passes in the THP build, at 37,844 cells against
# 36,800 for the DFE run. sec_slicer and sec_fext have no run, because their
# four pairs are fixed too and no legal size fits under 40,000 cells.
PNR_UNITS := sec_diag sec_timing sec_slicer_modulo sec_ingress sec_slicer_lane sec_csr \
             sec_fext_rebuild sec_replica sec_cancel_chain sec_train_fb sec_slicer_bank \
             sec_thp sec_fext_victim sec_fext_victim_rebuilt sec_txhist_thp sec_ffe_pair \
             sec_txhist sec_train sec_adapt sec_ffe sec_ffe_thp

PNR_MODULE_sec_txhist_thp         := sec_txhist
PNR_MODULE_sec_fext_victim_rebuilt := sec_fext_victim
PNR_MODULE_sec_ffe_thp             := sec_ffe

# The slicer lane has 2,578 pins, which need a 248 um die perimeter, so it
# is placed at a lower core utilization than the config's 50 %.
PNR_UTIL_sec_slicer_lane := 35

# sec_adapt's 4,565 pins need a 438 um perimeter, which 50 % does not give
# for one victim pair's cells
PNR_UTIL_sec_adapt := 20

# sec_slicer_modulo's 2,008 pins need a 193 um perimeter, and 50 % gives 191
PNR_UTIL_sec_slicer_modulo := 45

# sec_ffe_thp has the most pins of the wrapper runs, 2,019, which need a
# 194 um perimeter, and 50 % gives 392, so the wrappers keep the config's value

PNR_SET_sec_diag         := ECHO_TAPS=16
PNR_SET_sec_cancel_chain := TAPS=16 SWAP_SPAN=24
PNR_SET_sec_thp          := TAPS=4
PNR_SET_sec_fext_victim  := TAPS=6
PNR_SET_sec_slicer_bank  := DFE_TAPS=8
PNR_SET_sec_fext_rebuild := TAPS=4
PNR_SET_sec_fext_victim_rebuilt := TAPS=6 REBUILT=1 LEVEL_W=13 CHAIN_W=26 SUM_W=30
PNR_SET_sec_ffe_pair     := TAPS=10 PRE=8
PNR_SET_sec_txhist       := ECHO_TAPS=16 NEXT_TAPS=8 LAG_BITS=4
PNR_SET_sec_train        := ECHO_TAPS=16 MONITORS=3
PNR_SET_sec_adapt        := $(PNR_SIZE) VICTIMS=1
PNR_SET_sec_txhist_thp   := THP=1 SYM_W=10 ECHO_TAPS=16 NEXT_TAPS=8 THP_TAPS=2 ALIGN_BITS=1 \
                            LAG_BITS=4
PNR_SET_sec_replica      := CHAINS=2 TAPS=8 SWAP_SPAN=24
PNR_SET_sec_ffe          := TAPS=2 PRE=1 SWAP_SPAN=24 FLUSH=208
PNR_SET_sec_ffe_thp      := $(PNR_SET_sec_ffe) REPLICA_FRAC=16 ECHO_W=36 NEXT_W=35 REPLICA_W=38
