# sec_ffe and sec_fext unit tests
FFE_DIR   := $(BUILD)/ffe
# The runs take under a second, so the models are compiled without C++
# optimization.
FFE_VFLAGS := --binary --timing --assert -Irtl -Wno-lint -Wno-style -j $(JOBS) \
              -MAKEFLAGS "OPT_FAST=-O0 OPT_SLOW=-O0 OPT_GLOBAL=-O0"
FFE_RTL   := rtl/sec_ffe.v rtl/sec_ffe_pair.v rtl/sec_dither.v rtl/checkers/sec_ffe_chk.sv rtl/checkers/sec_ffe_pair_chk.sv
FEXT_RTL  := rtl/sec_fext.v rtl/sec_fext_victim.v rtl/checkers/sec_fext_chk.sv
FFE_RAND  := +verilator+rand+reset+2

TESTS += ffe_lint ffe_datapath_400 ffe_datapath_200 ffe_adapt_400 ffe_adapt_200
TESTS += fext_datapath_400 fext_datapath_200 fext_group_400 fext_group_200
TESTS += ffe_small_400 fext_small_200

.PHONY: test-ffe_lint
test-ffe_lint:
	$(VERILATOR) --lint-only -Wall -Irtl --top-module sec_ffe rtl/sec_ffe.v rtl/sec_ffe_pair.v rtl/sec_dither.v
	$(VERILATOR) --lint-only -Wall -Irtl --top-module sec_fext rtl/sec_fext.v rtl/sec_fext_victim.v
	$(VERILATOR) --lint-only -Wall -Irtl --top-module sec_ffe -GTAPS=8 -GPRE=3 -GSWAP_SPAN=24 \
	  rtl/sec_ffe.v rtl/sec_ffe_pair.v rtl/sec_dither.v
	$(VERILATOR) --lint-only -Wall -Irtl --top-module sec_fext -GTAPS=6 -GPRE=3 -GSWAP_SPAN=24 \
	  rtl/sec_fext.v rtl/sec_fext_victim.v

# Tests run side by side, so each binary is brought up to date under a lock
$(FFE_DIR)/tb_ffe/Vtb_ffe: dv/unit/ffe/tb_ffe.sv $(FFE_RTL) rtl/sec_defs.vh
	$(VERILATOR) $(FFE_VFLAGS) --top-module tb_ffe -Mdir $(FFE_DIR)/tb_ffe \
	  dv/unit/ffe/tb_ffe.sv $(FFE_RTL)

$(FFE_DIR)/tb_fext/Vtb_fext: dv/unit/ffe/tb_fext.sv $(FEXT_RTL) rtl/sec_defs.vh
	$(VERILATOR) $(FFE_VFLAGS) --top-module tb_fext -Mdir $(FFE_DIR)/tb_fext \
	  dv/unit/ffe/tb_fext.sv $(FEXT_RTL)

# Reduced tap counts, as the top-level builds use them
$(FFE_DIR)/tb_ffe_small/Vtb_ffe_small: dv/unit/ffe/tb_ffe.sv $(FFE_RTL) rtl/sec_defs.vh
	$(VERILATOR) $(FFE_VFLAGS) --top-module tb_ffe -GTAPS=8 -GPRE=3 --prefix Vtb_ffe_small \
	  -Mdir $(FFE_DIR)/tb_ffe_small dv/unit/ffe/tb_ffe.sv $(FFE_RTL)

$(FFE_DIR)/tb_fext_small/Vtb_fext_small: dv/unit/ffe/tb_fext.sv $(FEXT_RTL) rtl/sec_defs.vh
	$(VERILATOR) $(FFE_VFLAGS) --top-module tb_fext -GTAPS=6 -GPRE=3 --prefix Vtb_fext_small \
	  -Mdir $(FFE_DIR)/tb_fext_small dv/unit/ffe/tb_fext.sv $(FEXT_RTL)

.PHONY: ffe-build-tb_ffe ffe-build-tb_fext ffe-build-tb_ffe_small ffe-build-tb_fext_small
ffe-build-tb_ffe ffe-build-tb_fext ffe-build-tb_ffe_small ffe-build-tb_fext_small: ffe-build-%:
	@mkdir -p $(FFE_DIR)
	@flock $(FFE_DIR)/.lock_$* $(MAKE) --no-print-directory $(FFE_DIR)/$*/V$* >$(FFE_DIR)/$*.build.log 2>&1 \
	  || { cat $(FFE_DIR)/$*.build.log; exit 1; }

.PHONY: test-ffe_datapath_400 test-ffe_datapath_200 test-ffe_adapt_400 test-ffe_adapt_200
test-ffe_datapath_400: ffe-build-tb_ffe
	$(FFE_DIR)/tb_ffe/Vtb_ffe $(FFE_RAND) +verilator+seed+11 +seed=11 +rate=0 +adapt=0
test-ffe_datapath_200: ffe-build-tb_ffe
	$(FFE_DIR)/tb_ffe/Vtb_ffe $(FFE_RAND) +verilator+seed+12 +seed=12 +rate=1 +adapt=0
test-ffe_adapt_400: ffe-build-tb_ffe
	$(FFE_DIR)/tb_ffe/Vtb_ffe $(FFE_RAND) +verilator+seed+13 +seed=13 +rate=0 +adapt=1
test-ffe_adapt_200: ffe-build-tb_ffe
	$(FFE_DIR)/tb_ffe/Vtb_ffe $(FFE_RAND) +verilator+seed+14 +seed=14 +rate=1 +adapt=1

.PHONY: test-fext_datapath_400 test-fext_datapath_200 test-fext_group_400 test-fext_group_200
test-fext_datapath_400: ffe-build-tb_fext
	$(FFE_DIR)/tb_fext/Vtb_fext $(FFE_RAND) +verilator+seed+21 +seed=21 +rate=0 +group=0
test-fext_datapath_200: ffe-build-tb_fext
	$(FFE_DIR)/tb_fext/Vtb_fext $(FFE_RAND) +verilator+seed+22 +seed=22 +rate=1 +group=0
test-fext_group_400: ffe-build-tb_fext
	$(FFE_DIR)/tb_fext/Vtb_fext $(FFE_RAND) +verilator+seed+23 +seed=23 +rate=0 +group=1
test-fext_group_200: ffe-build-tb_fext
	$(FFE_DIR)/tb_fext/Vtb_fext $(FFE_RAND) +verilator+seed+24 +seed=24 +rate=1 +group=1

.PHONY: test-ffe_small_400 test-fext_small_200
test-ffe_small_400: ffe-build-tb_ffe_small
	$(FFE_DIR)/tb_ffe_small/Vtb_ffe_small $(FFE_RAND) +verilator+seed+15 +seed=15 +rate=0 +adapt=1
test-fext_small_200: ffe-build-tb_fext_small
	$(FFE_DIR)/tb_fext_small/Vtb_fext_small $(FFE_RAND) +verilator+seed+25 +seed=25 +rate=1 +group=1

# Live reads presented around in-place updates and hold edges
TESTS += ffe_live_read_400
.PHONY: test-ffe_live_read_400
test-ffe_live_read_400: ffe-build-tb_ffe
	$(FFE_DIR)/tb_ffe/Vtb_ffe $(FFE_RAND) +verilator+seed+16 +seed=16 +rate=0 +adapt=1 +live_reads=1

# Updates marked for the main tap alone, as in the gain gears
TESTS += ffe_gain_400 ffe_gain_small_200
.PHONY: test-ffe_gain_400 test-ffe_gain_small_200
test-ffe_gain_400: ffe-build-tb_ffe
	$(FFE_DIR)/tb_ffe/Vtb_ffe $(FFE_RAND) +verilator+seed+17 +seed=17 +rate=0 +adapt=1 +gain=1
test-ffe_gain_small_200: ffe-build-tb_ffe_small
	$(FFE_DIR)/tb_ffe_small/Vtb_ffe_small $(FFE_RAND) +verilator+seed+18 +seed=18 +rate=1 +adapt=1 +gain=1
