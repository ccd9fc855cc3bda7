# Rate changes in TRACK: short phases on the small DFE testbench, and a slave
# retrain at reset turn lengths in each build

TOP_TESTS_RATE := top_rate_change_short top_rate_change_short_abrupt top_rate_change_retrain
TOP_TESTS_RATE_THP := top_thp_rate_change_retrain
TESTS += $(TOP_TESTS_RATE) $(TOP_TESTS_RATE_THP)

# This file is read before test.mk and thp.mk, so their variables and build
# rules are only used inside the recipes
RATE_TB_OUT := $(BUILD)/tb
rate_build = $(if $(filter top_thp_%,$(1)),thp_small,small)$(call cov_plain,$(1))

.PHONY: $(addprefix test-,$(TOP_TESTS_RATE) $(TOP_TESTS_RATE_THP))
$(addprefix test-,$(TOP_TESTS_RATE) $(TOP_TESTS_RATE_THP)): test-%:
	@mkdir -p $(RATE_TB_OUT)
	@flock $(RATE_TB_OUT)/$(call rate_build,$*).lock \
	    $(MAKE) --no-print-directory $(RATE_TB_OUT)/$(call rate_build,$*)/Vsec_tb
	@rm -f $(RATE_TB_OUT)/$*.trace
	cd $(RATE_TB_OUT) && $(abspath $(RATE_TB_OUT))/$(call rate_build,$*)/Vsec_tb +test=$* \
	    +cases=$(abspath dv/tests/cases) +verilator+seed+1 $(TB_ARGS)
	@test -s $(RATE_TB_OUT)/$*.trace || { echo "$*: no trace written"; exit 1; }
	$(PYTHON) -m dv.model.check $(RATE_TB_OUT)/$*.trace
