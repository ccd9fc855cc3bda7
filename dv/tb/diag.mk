# Diagnostics snapshot tests

TOP_TESTS_DIAG := top_diag_capture_400 top_diag_capture_200 top_diag_reflections_full \
                  top_impulse_diag_400 top_impulse_diag_200 top_capture_back_to_back \
                  top_diag_capture_reset top_diag_capture_gap
TESTS += $(TOP_TESTS_DIAG)

# The reflection test runs at 200 MBd on the full build, whose 320 echo taps
# hold the three reflections of the mid cable (taps 26, 63 and 93).
#
# This file is read before test.mk, so the rules below take test.mk's
# variables only in their recipes.
DIAG_TB_OUT := $(BUILD)/tb

diag_size = $(if $(filter %_full,$(1)),full,small)
diag_after = $(if $(filter top_diag_reflections_full,$(1)),\
    $(PYTHON) -m dv.model.reflections $(DIAG_TB_OUT)/$(1).trace --cable mid --rate 200)

.PHONY: $(addprefix test-,$(TOP_TESTS_DIAG))
$(addprefix test-,$(TOP_TESTS_DIAG)): test-%:
	@mkdir -p $(DIAG_TB_OUT)
	@flock $(DIAG_TB_OUT)/$(call diag_size,$*).lock \
	    $(MAKE) --no-print-directory $(DIAG_TB_OUT)/$(call diag_size,$*)/Vsec_tb
	@rm -f $(DIAG_TB_OUT)/$*.trace
	cd $(DIAG_TB_OUT) && $(abspath $(DIAG_TB_OUT))/$(call diag_size,$*)/Vsec_tb +test=$* \
	    +cases=$(abspath dv/tests/cases) +verilator+seed+1
	@test -s $(DIAG_TB_OUT)/$*.trace || { echo "$*: no trace written"; exit 1; }
	$(PYTHON) -m dv.model.check $(DIAG_TB_OUT)/$*.trace
	$(call diag_after,$*)
