# FFE_INIT, FILT_CFG and monitor resolution tests on the small DFE testbench

TOP_TESTS_ADAPTCFG := top_ffe_init top_filt_shift top_monitor_floor top_mse_read
TESTS += $(TOP_TESTS_ADAPTCFG)

# This file is read before test.mk, so its variables appear only in recipes
ADAPTCFG_TB_OUT := $(BUILD)/tb

.PHONY: $(addprefix test-,$(TOP_TESTS_ADAPTCFG))
$(addprefix test-,$(TOP_TESTS_ADAPTCFG)): test-%:
	@mkdir -p $(ADAPTCFG_TB_OUT)
	@flock $(ADAPTCFG_TB_OUT)/small.lock $(MAKE) --no-print-directory $(ADAPTCFG_TB_OUT)/small/Vsec_tb
	@rm -f $(ADAPTCFG_TB_OUT)/$*.trace
	cd $(ADAPTCFG_TB_OUT) && $(abspath $(ADAPTCFG_TB_OUT))/small/Vsec_tb +test=$* \
	    +cases=$(abspath dv/tests/cases) +verilator+seed+1
	@test -s $(ADAPTCFG_TB_OUT)/$*.trace || { echo "$*: no trace written"; exit 1; }
	$(PYTHON) -m dv.model.check $(ADAPTCFG_TB_OUT)/$*.trace
