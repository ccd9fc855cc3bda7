# sec_adapt unit tests
ADAPT_DIR    := $(BUILD)/adapt
ADAPT_VFLAGS := --binary --timing --assert --timescale 1ns/1ps -Irtl -Idv/unit/adapt -Wno-lint \
                -Wno-style -j 4 --x-assign unique --x-initial unique \
                -MAKEFLAGS "OPT_FAST=-O0 OPT_SLOW=-O0 OPT_GLOBAL=-O0"
ADAPT_RTL    := rtl/sec_adapt.v rtl/sec_adapt_ctl.v rtl/sec_adapt_error.v rtl/sec_adapt_group.v \
                rtl/sec_adapt_step.v rtl/sec_dither.v rtl/sec_dither_carry.v rtl/checkers/sec_adapt_chk.sv \
                rtl/checkers/sec_adapt_group_chk.sv rtl/checkers/sec_adapt_step_chk.sv
ADAPT_TB     := dv/unit/adapt/tb_adapt.sv dv/unit/adapt/adapt_ref.svh dv/unit/adapt/adapt_stim.svh
ADAPT_RAND   := +verilator+rand+reset+2

# Tap counts per build: echo, NEXT, FEXT. The runs are short and the builds
# are mostly compile time, so the models are compiled without C++ optimization.
ADAPT_SIZE_small := -GECHO_TAPS=64 -GNEXT_TAPS=32 -GFEXT_TAPS=16
ADAPT_SIZE_tiny  := -GECHO_TAPS=16 -GNEXT_TAPS=8 -GFEXT_TAPS=6
ADAPT_SIZE_thp   := -GTHP=1 -GECHO_TAPS=64 -GNEXT_TAPS=32 -GFEXT_TAPS=16
ADAPT_SIZE_full  := -GECHO_TAPS=320 -GNEXT_TAPS=128 -GFEXT_TAPS=16

TESTS += adapt_lint adapt_unit_400 adapt_unit_200 adapt_unit_tiny_400 adapt_unit_tiny_200
TESTS += adapt_unit_full_400 adapt_unit_thp_400 adapt_unit_thp_200
TESTS += adapt_filtered_400 adapt_plain_400 adapt_filtered_200

.PHONY: test-adapt_lint
test-adapt_lint:
	$(VERILATOR) --lint-only -Wall -Irtl --top-module sec_adapt $(filter %.v,$(ADAPT_RTL))
	$(VERILATOR) --lint-only -Wall -Irtl --top-module sec_adapt -GECHO_TAPS=64 -GNEXT_TAPS=32 \
	  -GFEXT_TAPS=6 $(filter %.v,$(ADAPT_RTL))
	$(VERILATOR) --lint-only -Wall -Irtl --top-module sec_adapt -GTHP=1 $(filter %.v,$(ADAPT_RTL))

# One binary per size, each brought up to date under a lock because tests run side by side
define ADAPT_BUILD
$(ADAPT_DIR)/$(1)/Vtb_adapt: $(ADAPT_TB) $(ADAPT_RTL) rtl/sec_defs.vh
	@mkdir -p $(ADAPT_DIR)
	flock $(ADAPT_DIR)/.lock_$(1) $(VERILATOR) $(ADAPT_VFLAGS) --top-module tb_adapt \
	  $(ADAPT_SIZE_$(1)) -Mdir $(ADAPT_DIR)/$(1) dv/unit/adapt/tb_adapt.sv $(ADAPT_RTL)
endef
$(foreach size,small tiny full thp,$(eval $(call ADAPT_BUILD,$(size))))

# $(1) test, $(2) size, $(3) seed, $(4) options
define ADAPT_TEST
.PHONY: test-$(1)
test-$(1): $(ADAPT_DIR)/$(2)/Vtb_adapt
	set -o pipefail; $(ADAPT_DIR)/$(2)/Vtb_adapt $(ADAPT_RAND) +verilator+seed+$(3) +seed=$(3) $(4) \
	  | tee $(ADAPT_DIR)/$(1).log
	grep -qx PASS $(ADAPT_DIR)/$(1).log
endef
$(eval $(call ADAPT_TEST,adapt_unit_400,small,51,+rate=0 +beats=12000 +segments=3))
$(eval $(call ADAPT_TEST,adapt_unit_200,small,52,+rate=1 +beats=8000 +segments=3))
$(eval $(call ADAPT_TEST,adapt_unit_tiny_400,tiny,53,+rate=0 +beats=12000 +segments=2))
$(eval $(call ADAPT_TEST,adapt_unit_tiny_200,tiny,54,+rate=1 +beats=16000 +segments=2))
$(eval $(call ADAPT_TEST,adapt_unit_full_400,full,55,+rate=0 +beats=8000 +segments=2))

# GAIN_GEARS written now and then: the FFE main tap alone, no DFE or FEXT
TESTS += adapt_gain_400 adapt_gain_thp_200
$(eval $(call ADAPT_TEST,adapt_gain_400,small,61,+rate=0 +beats=12000 +segments=3 +gain))
$(eval $(call ADAPT_TEST,adapt_gain_thp_200,thp,62,+rate=1 +beats=8000 +segments=2 +gain))

# THP build: precoded canceller regressors and unfolded FEXT regressors
$(eval $(call ADAPT_TEST,adapt_unit_thp_400,thp,59,+rate=0 +beats=12000 +segments=2))
$(eval $(call ADAPT_TEST,adapt_unit_thp_200,thp,60,+rate=1 +beats=8000 +segments=2))

# Closed loop through a small echo line with FFE taps 0.6, 1, 0.6: the
# alternating tap error decays with the filtered error and grows without it.
$(eval $(call ADAPT_TEST,adapt_filtered_400,small,56,+rate=0 +mode=filtered +beats=24000 +segments=1))
$(eval $(call ADAPT_TEST,adapt_plain_400,small,57,+rate=0 +mode=plain +beats=24000 +segments=1))
$(eval $(call ADAPT_TEST,adapt_filtered_200,small,58,+rate=1 +mode=filtered +beats=24000 +segments=1))

# Finest gear with the smallest regressor of each build: one full period of
# the dither word, with the total change held against 2^-30 times the regressor
STEP_RTL := rtl/sec_adapt_group.v rtl/sec_dither.v rtl/sec_dither_carry.v rtl/sec_ffe_pair.v rtl/sec_slicer_bank.v

TESTS += step_finest_dfe step_finest_thp

define STEP_BUILD
$(ADAPT_DIR)/step_$(1)/Vtb_step: dv/unit/adapt/tb_step.sv $(STEP_RTL) rtl/sec_defs.vh
	@mkdir -p $(ADAPT_DIR)
	flock $(ADAPT_DIR)/.lock_step_$(1) $(VERILATOR) --binary --timing --assert -Irtl -Wno-lint \
	  -Wno-style -j 2 --top-module tb_step -GTHP=$(2) -Mdir $(ADAPT_DIR)/step_$(1) \
	  dv/unit/adapt/tb_step.sv $(STEP_RTL)

.PHONY: test-step_finest_$(1)
test-step_finest_$(1): $(ADAPT_DIR)/step_$(1)/Vtb_step
	set -o pipefail; $(ADAPT_DIR)/step_$(1)/Vtb_step | tee $(ADAPT_DIR)/step_finest_$(1).log
	grep -qx PASS $(ADAPT_DIR)/step_finest_$(1).log
endef
$(eval $(call STEP_BUILD,dfe,0))
$(eval $(call STEP_BUILD,thp,1))

# Canceller step rule of one pair against the specification's rule, written
# out by step_rule_case.py: cold start, a change of error source at a phase
# boundary, retrain, the weight at its cap, the table cap and stopped shifts
STEP_RULE_RTL := rtl/sec_adapt_step.v rtl/checkers/sec_adapt_step_chk.sv

TESTS += step_rule

$(ADAPT_DIR)/step_rule/Vtb_step_rule: dv/unit/adapt/tb_step_rule.sv $(STEP_RULE_RTL) rtl/sec_defs.vh
	@mkdir -p $(ADAPT_DIR)
	flock $(ADAPT_DIR)/.lock_step_rule $(VERILATOR) --binary --timing --assert -Irtl -Wno-lint \
	  -Wno-style -j 2 --top-module tb_step_rule -Mdir $(ADAPT_DIR)/step_rule \
	  dv/unit/adapt/tb_step_rule.sv $(STEP_RULE_RTL)

.PHONY: test-step_rule
test-step_rule: $(ADAPT_DIR)/step_rule/Vtb_step_rule dv/unit/adapt/step_rule_case.py
	$(PYTHON) dv/unit/adapt/step_rule_case.py --out $(ADAPT_DIR)/step_rule.txt
	set -o pipefail; $(ADAPT_DIR)/step_rule/Vtb_step_rule +case=$(ADAPT_DIR)/step_rule.txt \
	  | tee $(ADAPT_DIR)/step_rule.log
	grep -qx PASS $(ADAPT_DIR)/step_rule.log

# Scaled steps of one canceller group, every si and mantissa, against the
# step formula with the updater's own dither word
SCALED_RTL := rtl/sec_adapt_group.v rtl/sec_dither.v rtl/sec_dither_carry.v \
              rtl/checkers/sec_adapt_group_chk.sv

TESTS += step_scaled_dfe step_scaled_thp

define SCALED_BUILD
$(ADAPT_DIR)/scaled_$(1)/Vtb_step_scaled: dv/unit/adapt/tb_step_scaled.sv $(SCALED_RTL) rtl/sec_defs.vh
	@mkdir -p $(ADAPT_DIR)
	flock $(ADAPT_DIR)/.lock_scaled_$(1) $(VERILATOR) --binary --timing --assert -Irtl -Wno-lint \
	  -Wno-style -j 2 --top-module tb_step_scaled -GTHP=$(2) -Mdir $(ADAPT_DIR)/scaled_$(1) \
	  dv/unit/adapt/tb_step_scaled.sv $(SCALED_RTL)

.PHONY: test-step_scaled_$(1)
test-step_scaled_$(1): $(ADAPT_DIR)/scaled_$(1)/Vtb_step_scaled
	set -o pipefail; $(ADAPT_DIR)/scaled_$(1)/Vtb_step_scaled | tee $(ADAPT_DIR)/step_scaled_$(1).log
	grep -qx PASS $(ADAPT_DIR)/step_scaled_$(1).log
endef
$(eval $(call SCALED_BUILD,dfe,0))
$(eval $(call SCALED_BUILD,thp,1))
