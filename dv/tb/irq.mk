# Interrupt, counter and retrain tests on the small DFE testbench

TOP_TESTS_IRQ := top_irq_events top_irq_overflow top_irq_timing top_counters \
                 top_bad_set_retrain
TESTS += $(TOP_TESTS_IRQ)

# This fragment is read before dv/tb/test.mk, so TB_OUT and the build rule
# are only used inside the recipe.
.PHONY: $(addprefix test-,$(TOP_TESTS_IRQ))
$(addprefix test-,$(TOP_TESTS_IRQ)): test-%:
	@mkdir -p $(TB_OUT)
	@flock $(TB_OUT)/$(call tb_size,$*).lock $(MAKE) --no-print-directory $(TB_OUT)/$(call tb_size,$*)/Vsec_tb
	@rm -f $(TB_OUT)/$*.trace
	cd $(TB_OUT) && $(abspath $(TB_OUT))/$(call tb_size,$*)/Vsec_tb +test=$* \
	    +cases=$(abspath dv/tests/cases) +verilator+seed+1
	@test -s $(TB_OUT)/$*.trace || { echo "$*: no trace written"; exit 1; }
	$(PYTHON) -m dv.model.check $(TB_OUT)/$*.trace
