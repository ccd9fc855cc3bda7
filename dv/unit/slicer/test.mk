# sec_slicer unit tests
SLICER_DIR    := $(BUILD)/slicer
SLICER_VFLAGS := --binary --timing --assert -Irtl -Wno-lint -Wno-style -j $(JOBS) \
                 --x-assign unique --x-initial unique
SLICER_RTL    := rtl/sec_slicer.v rtl/sec_slicer_bank.v rtl/sec_slicer_lane.v \
                 rtl/sec_slicer_term.v rtl/sec_slicer_modulo.v rtl/sec_dither.v rtl/sec_dither_carry.v \
                 rtl/sec_train_fb.v rtl/checkers/sec_slicer_chk.sv rtl/checkers/sec_slicer_bank_chk.sv
SLICER_PY     := dv/unit/slicer/slicer_case.py dv/unit/slicer/slicer_ref.py dv/model/params.py
SLICER_RAND   := +verilator+rand+reset+2
SLICER_CASES  := pam16_400 pam16_200 pam2_400 pam2_200 full_400 full_200 reset_400 reset_200 \
                 restart_400 restart_200 race_400 init_400 init_200 rate_400_200 rate_200_400
SLICER_SMALL  := pam16_400 pam16_200

TESTS += slicer_lint slicer_ref $(addprefix slicer_,$(SLICER_CASES)) $(addprefix slicer_small_,$(SLICER_SMALL))

.PHONY: test-slicer_lint
test-slicer_lint:
	$(VERILATOR) --lint-only -Wall -Irtl --top-module sec_slicer $(filter %.v,$(SLICER_RTL))
	$(VERILATOR) --lint-only -Wall -Irtl --top-module sec_slicer -GDFE_TAPS=8 -GSWAP_SPAN=24 \
	  $(filter %.v,$(SLICER_RTL))
	$(VERILATOR) --lint-only -Wall -Irtl --top-module sec_slicer -GTHP=1 $(filter %.v,$(SLICER_RTL))

# The reference against the datapath model's slicer
.PHONY: test-slicer_ref
test-slicer_ref:
	cd dv/unit/slicer && $(PYTHON) ref_check.py

# Full size and a reduced build, each under a lock because tests run side by side
$(SLICER_DIR)/full/Vtb_slicer: dv/unit/slicer/tb_slicer.sv $(SLICER_RTL) rtl/sec_defs.vh
	@mkdir -p $(SLICER_DIR)
	flock $(SLICER_DIR)/.lock_full $(VERILATOR) $(SLICER_VFLAGS) --top-module tb_slicer \
	  -Mdir $(SLICER_DIR)/full dv/unit/slicer/tb_slicer.sv $(SLICER_RTL)

$(SLICER_DIR)/small/Vtb_slicer: dv/unit/slicer/tb_slicer.sv $(SLICER_RTL) rtl/sec_defs.vh
	@mkdir -p $(SLICER_DIR)
	flock $(SLICER_DIR)/.lock_small $(VERILATOR) $(SLICER_VFLAGS) --top-module tb_slicer \
	  -GDFE_TAPS=8 -GSWAP_SPAN=24 -Mdir $(SLICER_DIR)/small dv/unit/slicer/tb_slicer.sv $(SLICER_RTL)

# One case per test, each with its own fixed seed
define SLICER_TEST
.PHONY: test-slicer_$(1)
test-slicer_$(1): $(SLICER_DIR)/full/Vtb_slicer $(SLICER_PY)
	cd dv/unit/slicer && $(PYTHON) slicer_case.py --case $(1) --seed $(2) \
	  --out $(abspath $(SLICER_DIR))/$(1).txt
	$(SLICER_DIR)/full/Vtb_slicer $(SLICER_RAND) +verilator+seed+$(2) +case=$(SLICER_DIR)/$(1).txt

.PHONY: test-slicer_small_$(1)
test-slicer_small_$(1): $(SLICER_DIR)/small/Vtb_slicer $(SLICER_PY)
	cd dv/unit/slicer && $(PYTHON) slicer_case.py --case $(1) --seed $(2)1 --taps 8 --span 24 \
	  --out $(abspath $(SLICER_DIR))/small_$(1).txt
	$(SLICER_DIR)/small/Vtb_slicer $(SLICER_RAND) +verilator+seed+$(2)1 \
	  +case=$(SLICER_DIR)/small_$(1).txt
endef
$(eval $(call SLICER_TEST,pam16_400,31))
$(eval $(call SLICER_TEST,pam16_200,32))
$(eval $(call SLICER_TEST,pam2_400,33))
$(eval $(call SLICER_TEST,pam2_200,34))
$(eval $(call SLICER_TEST,full_400,35))
$(eval $(call SLICER_TEST,full_200,36))
$(eval $(call SLICER_TEST,reset_400,37))
$(eval $(call SLICER_TEST,reset_200,38))
$(eval $(call SLICER_TEST,restart_400,39))
$(eval $(call SLICER_TEST,restart_200,40))
$(eval $(call SLICER_TEST,race_400,41))
$(eval $(call SLICER_TEST,init_400,42))
$(eval $(call SLICER_TEST,init_200,43))
$(eval $(call SLICER_TEST,rate_400_200,44))
$(eval $(call SLICER_TEST,rate_200_400,45))
