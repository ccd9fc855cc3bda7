# sec_diag unit tests, at 64 taps and at full size
DIAG_DIR   := $(BUILD)/diag
DIAG_RTL   := rtl/sec_diag.v rtl/sec_diag_source.v rtl/sec_ram_1r1w.v
DIAG_SRC   := $(DIAG_RTL) rtl/checkers/sec_diag_chk.sv dv/bfm/sec_avst_ready_sink.sv \
              dv/unit/diag/tb_diag.sv
DIAG_FLAGS := --binary --timing --assert --timescale 1ns/1ps -Irtl -Wno-lint -Wno-style -j 4 \
              --top-module tb_diag
DIAG_RUN   := +verilator+rand+reset+2

TESTS += diag_lint diag_unit_400 diag_unit_200 diag_reset_400 diag_reset_200
TESTS += diag_full_400 diag_full_200 diag_gap_400 diag_gap_200

.PHONY: test-diag_lint
test-diag_lint:
	$(VERILATOR) --lint-only -Wall -Irtl --top-module sec_diag $(DIAG_RTL)
	$(VERILATOR) --lint-only -Wall -Irtl --top-module sec_diag -GECHO_TAPS=64 $(DIAG_RTL)

$(DIAG_DIR)/small/Vtb_diag: $(DIAG_SRC) rtl/sec_defs.vh
	@mkdir -p $(@D)
	$(VERILATOR) $(DIAG_FLAGS) -GECHO_TAPS=64 --Mdir $(@D) -o Vtb_diag $(DIAG_SRC)

$(DIAG_DIR)/full/Vtb_diag: $(DIAG_SRC) rtl/sec_defs.vh
	@mkdir -p $(@D)
	$(VERILATOR) $(DIAG_FLAGS) --Mdir $(@D) -o Vtb_diag $(DIAG_SRC)

# Tests run side by side, so each binary is brought up to date under a lock
.PHONY: diag-build-small diag-build-full
diag-build-small diag-build-full: diag-build-%:
	@mkdir -p $(DIAG_DIR)
	@flock $(DIAG_DIR)/.lock_$* $(MAKE) --no-print-directory $(DIAG_DIR)/$*/Vtb_diag \
	    >$(DIAG_DIR)/build_$*.log 2>&1 || { cat $(DIAG_DIR)/build_$*.log; exit 1; }

# $(1) test name, $(2) binary, $(3) test, $(4) rate, $(5) seed
define diag_test
.PHONY: test-$(1)
test-$(1): diag-build-$(2)
	set -o pipefail; $(DIAG_DIR)/$(2)/Vtb_diag $(DIAG_RUN) +verilator+seed+$(5) +seed=$(5) \
	    +test=$(3) +rate=$(4) | tee $(DIAG_DIR)/$(1).log
	grep -qx PASS $(DIAG_DIR)/$(1).log
endef

$(eval $(call diag_test,diag_unit_400,small,unit,0,31))
$(eval $(call diag_test,diag_unit_200,small,unit,1,32))
$(eval $(call diag_test,diag_reset_400,small,reset,0,33))
$(eval $(call diag_test,diag_reset_200,small,reset,1,34))
$(eval $(call diag_test,diag_full_400,full,full,0,35))
$(eval $(call diag_test,diag_full_200,full,full,1,36))
$(eval $(call diag_test,diag_gap_400,small,gap,0,37))
$(eval $(call diag_test,diag_gap_200,small,gap,1,38))
