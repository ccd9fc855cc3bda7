# sec_train unit tests
TRAIN_DIR    := $(BUILD)/train
TRAIN_VFLAGS := --binary --timing --assert -Irtl -Wno-lint -Wno-style -j $(JOBS) \
                --x-assign unique --x-initial unique
TRAIN_RTL    := rtl/sec_train.v rtl/sec_train_monitor.v rtl/checkers/sec_train_chk.sv \
                rtl/checkers/sec_train_monitor_chk.sv
TRAIN_PY     := dv/unit/train/train_case.py dv/unit/train/train_ref.py dv/model/params.py \
                dv/model/sequencer.py
TRAIN_RAND   := +verilator+rand+reset+2
TRAIN_CASES  := unit_400 unit_200 roles_400 roles_200 checks_400 checks_200 diverge_400 \
                diverge_200 rate_400 rate_200 swap_400 swap_200 corner_400 corner_200 \
                reset_400 reset_200 floor_400 floor_200 retry_400 retry_200

TESTS += train_lint $(addprefix train_,$(TRAIN_CASES)) train_small_unit_400

.PHONY: test-train_lint
test-train_lint:
	$(VERILATOR) --lint-only -Wall -Irtl --top-module sec_train $(filter %.v,$(TRAIN_RTL))
	$(VERILATOR) --lint-only -Wall -Irtl --top-module sec_train -GECHO_TAPS=64 \
	  $(filter %.v,$(TRAIN_RTL))

# Full size and a reduced echo span, each under a lock because tests run side by side
$(TRAIN_DIR)/full/Vtb_train: dv/unit/train/tb_train.sv $(TRAIN_RTL) rtl/sec_defs.vh
	@mkdir -p $(TRAIN_DIR)
	flock $(TRAIN_DIR)/.lock_full $(VERILATOR) $(TRAIN_VFLAGS) --top-module tb_train \
	  -Mdir $(TRAIN_DIR)/full dv/unit/train/tb_train.sv $(TRAIN_RTL)

$(TRAIN_DIR)/small/Vtb_train: dv/unit/train/tb_train.sv $(TRAIN_RTL) rtl/sec_defs.vh
	@mkdir -p $(TRAIN_DIR)
	flock $(TRAIN_DIR)/.lock_small $(VERILATOR) $(TRAIN_VFLAGS) --top-module tb_train \
	  -GECHO_TAPS=64 -Mdir $(TRAIN_DIR)/small dv/unit/train/tb_train.sv $(TRAIN_RTL)

# One case per test, each with its own fixed seed
define TRAIN_TEST
.PHONY: test-train_$(1)
test-train_$(1): $(TRAIN_DIR)/full/Vtb_train $(TRAIN_PY)
	cd dv/unit/train && $(PYTHON) train_case.py --case $(1) --seed $(2) \
	  --out $(abspath $(TRAIN_DIR))/$(1).txt
	$(TRAIN_DIR)/full/Vtb_train $(TRAIN_RAND) +verilator+seed+$(2) +case=$(TRAIN_DIR)/$(1).txt
endef
$(eval $(call TRAIN_TEST,unit_400,51))
$(eval $(call TRAIN_TEST,unit_200,52))
$(eval $(call TRAIN_TEST,roles_400,53))
$(eval $(call TRAIN_TEST,roles_200,54))
$(eval $(call TRAIN_TEST,checks_400,55))
$(eval $(call TRAIN_TEST,checks_200,56))
$(eval $(call TRAIN_TEST,diverge_400,57))
$(eval $(call TRAIN_TEST,diverge_200,58))
$(eval $(call TRAIN_TEST,rate_400,59))
$(eval $(call TRAIN_TEST,rate_200,60))
$(eval $(call TRAIN_TEST,swap_400,61))
$(eval $(call TRAIN_TEST,swap_200,62))
$(eval $(call TRAIN_TEST,corner_400,63))
$(eval $(call TRAIN_TEST,corner_200,64))
$(eval $(call TRAIN_TEST,reset_400,65))
$(eval $(call TRAIN_TEST,reset_200,66))

# Residuals and errors below the floor the averages had without fraction bits
$(eval $(call TRAIN_TEST,floor_400,68))
$(eval $(call TRAIN_TEST,floor_200,69))

# Acquisition retries in EQUALIZE and the flag for the move after the lock count
$(eval $(call TRAIN_TEST,retry_400,70))
$(eval $(call TRAIN_TEST,retry_200,71))

.PHONY: test-train_small_unit_400
test-train_small_unit_400: $(TRAIN_DIR)/small/Vtb_train $(TRAIN_PY)
	cd dv/unit/train && $(PYTHON) train_case.py --case unit_400 --seed 67 --echo-taps 64 \
	  --out $(abspath $(TRAIN_DIR))/small_unit_400.txt
	$(TRAIN_DIR)/small/Vtb_train $(TRAIN_RAND) +verilator+seed+67 \
	  +case=$(TRAIN_DIR)/small_unit_400.txt

# EXCHANGE and the link-wide TRACK entry of the THP build, against the
# testbench's own reference of the sequencer rules
TESTS += train_exchange_400 train_exchange_200

define TRAIN_EXCHANGE_TEST
$(TRAIN_DIR)/exchange_$(1)/Vtb_train_exchange: dv/unit/train/tb_train_exchange.sv $(TRAIN_RTL) \
  rtl/sec_defs.vh
	@mkdir -p $(TRAIN_DIR)
	flock $(TRAIN_DIR)/.lock_exchange_$(1) $(VERILATOR) $(TRAIN_VFLAGS) --top-module tb_train_exchange \
	  -GRATE=$(2) -Mdir $(TRAIN_DIR)/exchange_$(1) dv/unit/train/tb_train_exchange.sv $(TRAIN_RTL)

.PHONY: test-train_exchange_$(1)
test-train_exchange_$(1): $(TRAIN_DIR)/exchange_$(1)/Vtb_train_exchange
	$$< $(TRAIN_RAND) +verilator+seed+7$(2)
endef
$(eval $(call TRAIN_EXCHANGE_TEST,400,0))
$(eval $(call TRAIN_EXCHANGE_TEST,200,1))
