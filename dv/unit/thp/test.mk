# THP build unit tests: the precoder inside sec_txhist
THP_DIR     := $(BUILD)/thp
THP_VFLAGS  := --binary --timing --assert -Irtl -Wno-lint -Wno-style -j $(JOBS) \
               --x-assign unique --x-initial unique
THP_TX_RTL  := rtl/sec_txhist.v rtl/sec_thp.v rtl/sec_thp_csa.v rtl/checkers/sec_txhist_chk.sv \
               rtl/checkers/sec_thp_chk.sv
THP_PY      := dv/unit/thp/thp_ref.py dv/unit/thp/precoder_case.py dv/model/params.py
THP_RAND    := +verilator+rand+reset+2
THP_REBUILD_RTL := rtl/sec_fext_rebuild.v rtl/sec_thp_csa.v rtl/checkers/sec_fext_rebuild_chk.sv
THP_PRECODER_CASES := random_400 random_200 peak_400 peak_200 gap_400 double_200 \
                      swap_write_400 swap_write_200

# Builds whose runs take seconds are compiled without C++ optimization. The
# reduced precoder, layout, rebuild and wired builds keep it, because their
# runs add up to more than the compile saves.
THP_QUICK   := -MAKEFLAGS "OPT_FAST=-O0 OPT_SLOW=-O0 OPT_GLOBAL=-O0"

TESTS += thp_lint thp_ref $(addprefix thp_precoder_,$(THP_PRECODER_CASES)) thp_precoder_full_400 \
         thp_precoder_layout_400 thp_precoder_layout_200

.PHONY: test-thp_lint
test-thp_lint:
	$(VERILATOR) --lint-only -Wall -Irtl --top-module sec_txhist -GTHP=1 -GSYM_W=10 \
	  $(filter %.v,$(THP_TX_RTL))
	$(VERILATOR) --lint-only -Wall -Irtl --top-module sec_txhist -GTHP=1 -GSYM_W=10 \
	  -GECHO_TAPS=64 -GNEXT_TAPS=32 $(filter %.v,$(THP_TX_RTL))
	$(VERILATOR) --lint-only -Wall -Irtl --top-module sec_slicer -GTHP=1 \
	  $(filter %.v,$(SLICER_RTL))
	$(VERILATOR) --lint-only -Wall -Irtl --top-module sec_fext -GTHP=1 $(filter %.v,$(FEXT_RTL))
	$(VERILATOR) --lint-only -Wall -Irtl --top-module sec_fext -GTHP=1 -GTAPS=6 -GPRE=3 \
	  -GSWAP_SPAN=24 $(filter %.v,$(FEXT_RTL))
	$(VERILATOR) --lint-only -Wall -Irtl --top-module sec_fext_rebuild $(filter %.v,$(THP_REBUILD_RTL))

# The reference against the datapath model's precoder and slicer
.PHONY: test-thp_ref
test-thp_ref:
	cd dv/unit/thp && $(PYTHON) ref_check.py

# Reduced and full tap counts, each under a lock because tests run side by side
$(THP_DIR)/precoder/Vtb_precoder: dv/unit/thp/tb_precoder.sv $(THP_TX_RTL) rtl/sec_defs.vh
	@mkdir -p $(THP_DIR)
	flock $(THP_DIR)/.lock_precoder $(VERILATOR) $(THP_VFLAGS) --top-module tb_precoder \
	  -Mdir $(THP_DIR)/precoder dv/unit/thp/tb_precoder.sv $(THP_TX_RTL)

$(THP_DIR)/precoder_full/Vtb_precoder: dv/unit/thp/tb_precoder.sv $(THP_TX_RTL) rtl/sec_defs.vh
	@mkdir -p $(THP_DIR)
	flock $(THP_DIR)/.lock_precoder_full $(VERILATOR) $(THP_VFLAGS) $(THP_QUICK) --top-module tb_precoder \
	  -GECHO_TAPS=320 -GNEXT_TAPS=128 -Mdir $(THP_DIR)/precoder_full dv/unit/thp/tb_precoder.sv \
	  $(THP_TX_RTL)

# The sizes of the THP layout run, with the full precoder because the
# reference precodes with every tap
$(THP_DIR)/precoder_layout/Vtb_precoder: dv/unit/thp/tb_precoder.sv $(THP_TX_RTL) rtl/sec_defs.vh
	@mkdir -p $(THP_DIR)
	flock $(THP_DIR)/.lock_precoder_layout $(VERILATOR) $(THP_VFLAGS) --top-module tb_precoder \
	  -GECHO_TAPS=16 -GNEXT_TAPS=8 -GALIGN_BITS=1 -GLAG_BITS=4 -Mdir $(THP_DIR)/precoder_layout \
	  dv/unit/thp/tb_precoder.sv $(THP_TX_RTL)

# One case per test, each with its own fixed seed
define THP_PRECODER_TEST
.PHONY: test-thp_precoder_$(1)
test-thp_precoder_$(1): $(THP_DIR)/precoder/Vtb_precoder $(THP_PY)
	cd dv/unit/thp && $(PYTHON) precoder_case.py --case $(1) --seed $(2) --echo-taps 64 \
	  --next-taps 32 --out $(abspath $(THP_DIR))/precoder_$(1).txt
	$(THP_DIR)/precoder/Vtb_precoder $(THP_RAND) +verilator+seed+$(2) \
	  +case=$(THP_DIR)/precoder_$(1).txt $(3)
endef
$(eval $(call THP_PRECODER_TEST,random_400,51))
$(eval $(call THP_PRECODER_TEST,random_200,52))
$(eval $(call THP_PRECODER_TEST,peak_400,53))
$(eval $(call THP_PRECODER_TEST,peak_200,54))

# Gaps at 400 MBd and double beats at 200 MBd, words only
$(eval $(call THP_PRECODER_TEST,gap_400,58,+words_only))
$(eval $(call THP_PRECODER_TEST,double_200,59,+words_only))

# A shadow write presented in the cycle before each swap mark, which the swap takes
$(eval $(call THP_PRECODER_TEST,swap_write_400,49))
$(eval $(call THP_PRECODER_TEST,swap_write_200,60))

.PHONY: test-thp_precoder_full_400
test-thp_precoder_full_400: $(THP_DIR)/precoder_full/Vtb_precoder $(THP_PY)
	cd dv/unit/thp && $(PYTHON) precoder_case.py --case random_400 --seed 55 \
	  --out $(abspath $(THP_DIR))/precoder_full_400.txt
	$(THP_DIR)/precoder_full/Vtb_precoder $(THP_RAND) +verilator+seed+55 \
	  +case=$(THP_DIR)/precoder_full_400.txt

define THP_PRECODER_LAYOUT_TEST
.PHONY: test-thp_precoder_layout_$(1)
test-thp_precoder_layout_$(1): $(THP_DIR)/precoder_layout/Vtb_precoder $(THP_PY)
	cd dv/unit/thp && $(PYTHON) precoder_case.py --case random_$(1) --seed $(2) --echo-taps 16 \
	  --next-taps 8 --align-bits 1 --lag-bits 4 --out $(abspath $(THP_DIR))/precoder_layout_$(1).txt
	$(THP_DIR)/precoder_layout/Vtb_precoder $(THP_RAND) +verilator+seed+$(2) \
	  +case=$(THP_DIR)/precoder_layout_$(1).txt
endef
$(eval $(call THP_PRECODER_LAYOUT_TEST,400,56))
$(eval $(call THP_PRECODER_LAYOUT_TEST,200,57))

# The precoder from an unknown power-up state, in Icarus because Verilator has
# no unknown values
IVERILOG ?= iverilog
VVP      ?= vvp
TESTS += thp_precoder_x_400 thp_precoder_x_200

define THP_X_TEST
.PHONY: test-thp_precoder_x_$(1)
test-thp_precoder_x_$(1): dv/unit/thp/tb_precoder_x.sv $(filter %.v,$(THP_TX_RTL)) rtl/sec_defs.vh
	@mkdir -p $(THP_DIR)
	$(IVERILOG) -g2012 -Irtl -s tb_precoder_x -P tb_precoder_x.RATE=$(2) \
	  -o $(THP_DIR)/precoder_x_$(1).vvp dv/unit/thp/tb_precoder_x.sv $(filter %.v,$(THP_TX_RTL))
	set -o pipefail; $(VVP) -n $(THP_DIR)/precoder_x_$(1).vvp | tee $(THP_DIR)/precoder_x_$(1).log
	grep -qx PASS $(THP_DIR)/precoder_x_$(1).log
endef
$(eval $(call THP_X_TEST,400,0))
$(eval $(call THP_X_TEST,200,1))

# The modulo slicer, through the slicer testbench built for the THP build
THP_MODULO_CASES := modulo_400 modulo_200 modulo_pam2_400 modulo_pam2_200
TESTS += $(addprefix thp_,$(THP_MODULO_CASES))

$(THP_DIR)/modulo/Vtb_slicer: dv/unit/slicer/tb_slicer.sv $(SLICER_RTL) rtl/sec_defs.vh
	@mkdir -p $(THP_DIR)
	flock $(THP_DIR)/.lock_modulo $(VERILATOR) $(THP_VFLAGS) $(THP_QUICK) --top-module tb_slicer -GTHP=1 \
	  -Mdir $(THP_DIR)/modulo dv/unit/slicer/tb_slicer.sv $(SLICER_RTL)

define THP_MODULO_TEST
.PHONY: test-thp_$(1)
test-thp_$(1): $(THP_DIR)/modulo/Vtb_slicer dv/unit/thp/modulo_case.py dv/unit/thp/thp_ref.py
	cd dv/unit/thp && $(PYTHON) modulo_case.py --case $(1) --seed $(2) \
	  --out $(abspath $(THP_DIR))/$(1).txt
	$(THP_DIR)/modulo/Vtb_slicer $(THP_RAND) +verilator+seed+$(2) +case=$(THP_DIR)/$(1).txt
endef
$(eval $(call THP_MODULO_TEST,modulo_400,61))
$(eval $(call THP_MODULO_TEST,modulo_200,62))
$(eval $(call THP_MODULO_TEST,modulo_pam2_400,63))
$(eval $(call THP_MODULO_TEST,modulo_pam2_200,64))

# FEXT on rebuilt operands, through the FEXT testbench built for the THP build
TESTS += thp_fext_400 thp_fext_200 thp_fext_small_200

$(THP_DIR)/fext/Vtb_fext: dv/unit/ffe/tb_fext.sv $(FEXT_RTL) rtl/sec_defs.vh
	@mkdir -p $(THP_DIR)
	flock $(THP_DIR)/.lock_fext $(VERILATOR) $(THP_VFLAGS) $(THP_QUICK) --top-module tb_fext -GTHP=1 \
	  -Mdir $(THP_DIR)/fext dv/unit/ffe/tb_fext.sv $(FEXT_RTL)

$(THP_DIR)/fext_small/Vtb_fext: dv/unit/ffe/tb_fext.sv $(FEXT_RTL) rtl/sec_defs.vh
	@mkdir -p $(THP_DIR)
	flock $(THP_DIR)/.lock_fext_small $(VERILATOR) $(THP_VFLAGS) $(THP_QUICK) --top-module tb_fext -GTHP=1 \
	  -GTAPS=6 -GPRE=3 -Mdir $(THP_DIR)/fext_small dv/unit/ffe/tb_fext.sv $(FEXT_RTL)

.PHONY: test-thp_fext_400 test-thp_fext_200 test-thp_fext_small_200
test-thp_fext_400: $(THP_DIR)/fext/Vtb_fext
	$< $(THP_RAND) +verilator+seed+71 +seed=71 +rate=0 +group=1
test-thp_fext_200: $(THP_DIR)/fext/Vtb_fext
	$< $(THP_RAND) +verilator+seed+72 +seed=72 +rate=1 +group=0
test-thp_fext_small_200: $(THP_DIR)/fext_small/Vtb_fext
	$< $(THP_RAND) +verilator+seed+73 +seed=73 +rate=1 +group=1

# The training feedback filter: PAM2 decisions with its first tap, dithered
# updates gated by the state, saturation, INIT and reads of the frozen set.
# The gears case draws only the dithered shifts of the class 4 gears.
TESTS += thp_train_fb_400 thp_train_fb_200 thp_train_fb_gears_400

$(THP_DIR)/train_fb/Vtb_train_fb: dv/unit/thp/tb_train_fb.sv $(SLICER_RTL) rtl/sec_defs.vh
	@mkdir -p $(THP_DIR)
	flock $(THP_DIR)/.lock_train_fb $(VERILATOR) $(THP_VFLAGS) $(THP_QUICK) --top-module tb_train_fb \
	  -Mdir $(THP_DIR)/train_fb dv/unit/thp/tb_train_fb.sv $(SLICER_RTL)

define THP_TRAIN_FB_TEST
.PHONY: test-thp_train_fb_$(1)
test-thp_train_fb_$(1): $(THP_DIR)/train_fb/Vtb_train_fb dv/unit/thp/train_fb_case.py \
  dv/unit/thp/train_fb_ref.py dv/unit/thp/thp_ref.py dv/model/dither.py
	cd dv/unit/thp && $(PYTHON) train_fb_case.py --case train_fb_$(1) --seed $(2) \
	  --out $(abspath $(THP_DIR))/train_fb_$(1).txt
	$(THP_DIR)/train_fb/Vtb_train_fb $(THP_RAND) +verilator+seed+$(2) \
	  +case=$(THP_DIR)/train_fb_$(1).txt
endef
$(eval $(call THP_TRAIN_FB_TEST,400,81))
$(eval $(call THP_TRAIN_FB_TEST,200,82))
$(eval $(call THP_TRAIN_FB_TEST,gears_400,83))

# The partner's precoded sequence rebuilt from our decisions for FEXT, and the
# FEXT it leaves on the long cable against the floating-point twin
TESTS += thp_rebuild_400 thp_rebuild_200 thp_rebuild_gap_400 thp_rebuild_double_200 \
         thp_rebuild_residual

$(THP_DIR)/rebuild/Vtb_fext_rebuild: dv/unit/thp/tb_fext_rebuild.sv $(THP_REBUILD_RTL) rtl/sec_defs.vh
	@mkdir -p $(THP_DIR)
	flock $(THP_DIR)/.lock_rebuild $(VERILATOR) $(THP_VFLAGS) --top-module tb_fext_rebuild \
	  -Mdir $(THP_DIR)/rebuild dv/unit/thp/tb_fext_rebuild.sv $(THP_REBUILD_RTL)

define THP_REBUILD_TEST
.PHONY: test-thp_rebuild_$(1)
test-thp_rebuild_$(1): $(THP_DIR)/rebuild/Vtb_fext_rebuild dv/unit/thp/rebuild_case.py dv/model/fext_thp.py
	cd dv/unit/thp && $(PYTHON) rebuild_case.py --case rebuild_$(1) --seed $(2) \
	  --out $(abspath $(THP_DIR))/rebuild_$(1).txt
	$(THP_DIR)/rebuild/Vtb_fext_rebuild $(THP_RAND) +verilator+seed+$(2) \
	  +case=$(THP_DIR)/rebuild_$(1).txt
endef
$(eval $(call THP_REBUILD_TEST,400,91))
$(eval $(call THP_REBUILD_TEST,200,92))
$(eval $(call THP_REBUILD_TEST,gap_400,97))
$(eval $(call THP_REBUILD_TEST,double_200,98))

.PHONY: test-thp_rebuild_residual
test-thp_rebuild_residual:
	$(PYTHON) -m dv.model.fext_thp --cable long --rate 400

# FEXT of the THP build as the top wires it: the rebuild feeding sec_fext,
# with the tail and the lag 4 products held against the reference model
TESTS += thp_fext_wired_400 thp_fext_wired_200
THP_WIRED_RTL := $(THP_REBUILD_RTL) rtl/sec_fext.v rtl/sec_fext_victim.v rtl/checkers/sec_fext_chk.sv

$(THP_DIR)/wired/Vtb_fext_wired: dv/unit/thp/tb_fext_wired.sv $(THP_WIRED_RTL) rtl/sec_defs.vh
	@mkdir -p $(THP_DIR)
	flock $(THP_DIR)/.lock_wired $(VERILATOR) $(THP_VFLAGS) --top-module tb_fext_wired \
	  -Mdir $(THP_DIR)/wired dv/unit/thp/tb_fext_wired.sv $(THP_WIRED_RTL)

define THP_WIRED_TEST
.PHONY: test-thp_fext_wired_$(1)
test-thp_fext_wired_$(1): $(THP_DIR)/wired/Vtb_fext_wired dv/unit/thp/wired_case.py \
  dv/unit/thp/rebuild_case.py dv/model/fext_thp.py
	cd dv/unit/thp && $(PYTHON) wired_case.py --rate $(1) --seed $(2) \
	  --out $(abspath $(THP_DIR))/wired_$(1).txt
	$(THP_DIR)/wired/Vtb_fext_wired $(THP_RAND) +verilator+seed+$(2) \
	  +case=$(THP_DIR)/wired_$(1).txt
endef
$(eval $(call THP_WIRED_TEST,400,93))
$(eval $(call THP_WIRED_TEST,200,94))

# Lag 4 rewritten through the group port while decisions run
TESTS += thp_fext_wired_update_400 thp_fext_wired_update_200

define THP_WIRED_UPDATE_TEST
.PHONY: test-thp_fext_wired_update_$(1)
test-thp_fext_wired_update_$(1): $(THP_DIR)/wired/Vtb_fext_wired dv/unit/thp/wired_case.py \
  dv/unit/thp/rebuild_case.py dv/model/fext_thp.py
	cd dv/unit/thp && $(PYTHON) wired_case.py --rate $(1) --seed $(2) --updates 400 \
	  --out $(abspath $(THP_DIR))/wired_update_$(1).txt
	$(THP_DIR)/wired/Vtb_fext_wired $(THP_RAND) +verilator+seed+$(2) \
	  +case=$(THP_DIR)/wired_update_$(1).txt
endef
$(eval $(call THP_WIRED_UPDATE_TEST,400,95))
$(eval $(call THP_WIRED_UPDATE_TEST,200,96))
