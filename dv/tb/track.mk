# Timing recovery and tracking tests, on the reduced DFE testbench of test.mk

TOP_TESTS_TRACK := top_track_ppm top_track_phase_step top_track_step_after_cancel \
                   top_track_drift_long top_track_step_unaided top_track_ppm_200 top_track_ppm_lock \
                   top_track_fast_2500_400 top_track_fast_2500_200 top_track_fast_5000_400 \
                   top_track_fast_5000_200 top_track_long_400 top_track_long_200 top_track_lock_loss \
                   top_track_hold_short_400 top_track_hold_mid_400 top_track_hold_long_200 \
                   top_retry_dfe_dither
TESTS += $(TOP_TESTS_TRACK)

.PHONY: $(addprefix test-,$(TOP_TESTS_TRACK))
$(addprefix test-,$(TOP_TESTS_TRACK)): test-%: | $(TB_OUT)
	@flock $(TB_OUT)/$(call tb_size,$*).lock $(MAKE) --no-print-directory $(TB_OUT)/$(call tb_size,$*)/Vsec_tb
	@rm -f $(TB_OUT)/$*.trace
	cd $(TB_OUT) && $(abspath $(TB_OUT))/$(call tb_size,$*)/Vsec_tb +test=$* \
	    +cases=$(abspath dv/tests/cases) +verilator+seed+1
	@test -s $(TB_OUT)/$*.trace || { echo "$*: no trace written"; exit 1; }
	$(PYTHON) -m dv.model.check $(TB_OUT)/$*.trace
