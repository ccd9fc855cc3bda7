# Start-up acceptance at the top level, on the reduced testbench of test.mk

TOP_TESTS_STARTUP := top_startup_mid_400
TESTS += $(TOP_TESTS_STARTUP)

# This file is read before test.mk, so its variables appear only in recipes
STARTUP_TB_OUT := $(BUILD)/tb

.PHONY: $(addprefix test-,$(TOP_TESTS_STARTUP))
$(addprefix test-,$(TOP_TESTS_STARTUP)): test-%:
	@mkdir -p $(STARTUP_TB_OUT)
	@flock $(STARTUP_TB_OUT)/$(call tb_size,$*).lock $(MAKE) --no-print-directory \
	    $(STARTUP_TB_OUT)/$(call tb_size,$*)/Vsec_tb
	@rm -f $(STARTUP_TB_OUT)/$*.trace
	cd $(STARTUP_TB_OUT) && $(abspath $(STARTUP_TB_OUT))/$(call tb_size,$*)/Vsec_tb +test=$* \
	    +cases=$(abspath dv/tests/cases) +verilator+seed+1 $(TB_ARGS)
	@test -s $(STARTUP_TB_OUT)/$*.trace || { echo "$*: no trace written"; exit 1; }
	$(PYTHON) -m dv.model.check $(STARTUP_TB_OUT)/$*.trace
