# Error cases and refused commands on the DFE testbench. Tests ending in
# _full run on the full-size build.

TOP_TESTS_ERRORS := top_cadence_steady_400 top_cadence_steady_200 top_capture_busy top_swap_rate_full \
                    top_swap_after_reset top_swap_restart_fire top_swap_restart_check top_mse_rule \
                    top_swap_after_halted_start
TESTS += $(TOP_TESTS_ERRORS)

# This fragment is read before dv/tb/test.mk, so TB_OUT, tb_size and the build
# rules are only used inside the recipe.
.PHONY: $(addprefix test-,$(TOP_TESTS_ERRORS))
$(addprefix test-,$(TOP_TESTS_ERRORS)): test-%:
	@mkdir -p $(TB_OUT)
	@flock $(TB_OUT)/$(call tb_size,$*).lock $(MAKE) --no-print-directory $(TB_OUT)/$(call tb_size,$*)/Vsec_tb
	@rm -f $(TB_OUT)/$*.trace
	cd $(TB_OUT) && $(abspath $(TB_OUT))/$(call tb_size,$*)/Vsec_tb +test=$* \
	    +cases=$(abspath dv/tests/cases) +verilator+seed+1
	@test -s $(TB_OUT)/$*.trace || { echo "$*: no trace written"; exit 1; }
	$(PYTHON) -m dv.model.check $(TB_OUT)/$*.trace
