# Reduced sec_top sizes for place and route
#
# Every update group keeps at least one echo and one NEXT tap, the FFE keeps
# three postcursors and the DFE four tail taps past its table. FFE_PRE stays
# at full size because the 8-symbol latency depends on it. The THP precoder
# has no size parameter and keeps its 24 taps.
PNR_SIZE := ECHO_TAPS=16 NEXT_TAPS=8 FEXT_TAPS=6 FFE_TAPS=12 FFE_PRE=8 DFE_TAPS=8

PNR_PARAMS_dfe := $(addprefix -set ,$(PNR_SIZE))
PNR_PARAMS_thp := -set THP=1 $(PNR_PARAMS_dfe)
