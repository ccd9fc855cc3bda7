# THP build top-level tests

TOP_TESTS_THP := top_thp_frozen_short_400 top_thp_frozen_short_200 top_thp_frozen_mid_400 \
                 top_thp_frozen_mid_200 top_thp_frozen_long_400 top_thp_frozen_long_200 \
                 top_thp_frozen_mid_400_full \
                 top_thp_impulse_400 top_thp_impulse_200 top_thp_wrap top_thp_random_init \
                 top_thp_random_init_irq top_thp_random_init_irq_seed2 top_thp_random_init_irq_seed3 \
                 top_thp_swap_precoder top_thp_armed_swap_meet top_thp_fext_wrap top_thp_startup_mid_400 top_thp_fext_track \
                 top_thp_fext_track_long top_thp_track_ppm top_thp_track_phase_step top_thp_track_fast_2500_400 \
                 top_thp_clip_adapt top_thp_clip_swap top_thp_bad_set_retrain top_thp_counters \
                 top_thp_irq_overflow top_thp_track_long_400 top_thp_track_long_200 top_thp_track_lock_loss \
                 top_thp_track_long_400_reset top_thp_track_hold_short_400 top_thp_track_hold_mid_400 \
                 top_thp_track_step_after_cancel top_thp_track_ppm_200 top_thp_track_ppm_lock \
                 top_thp_precoder_gap_400 top_thp_precoder_double_200 top_thp_tfb_dither \
                 top_thp_swap_restart_check top_thp_arm_restart_exchange \
                 top_thp_start_meets_armed_swap top_thp_rate_meets_armed_swap top_thp_swap_after_halted_start \
                 top_thp_write_before_late_arm_400 top_thp_write_before_late_arm_200 \
                 top_thp_armed_sweep_start_400 top_thp_armed_sweep_start_200 \
                 top_thp_armed_sweep_halt_400 top_thp_armed_sweep_halt_200 \
                 top_thp_armed_sweep_commands_400 top_thp_armed_sweep_commands_200 \
                 top_thp_armed_sweep_rate_late top_thp_armed_sweep_rate_early
TESTS += $(TOP_TESTS_THP)

TB_THP_RTL := $(shell grep -hvE '^[[:space:]]*($$|[+-]|//)' rtl/sec_thp.f rtl/checkers_thp.f 2>/dev/null)

# One THP build per size, as for the DFE build
define tb_thp_build
$(TB_OUT)/$(1)/Vsec_tb: $(TB_SOURCES) $(TB_RTL) $(TB_THP_RTL) rtl/sec_defs.vh rtl/sec_dfe.f \
                        rtl/sec_thp.f rtl/checkers.f rtl/checkers_thp.f
	@mkdir -p $$(@D)
	$$(VERILATOR) $(TB_FLAGS) $(2) -GTHP=1 --Mdir $$(@D) -o Vsec_tb -f rtl/sec_thp.f \
	    -f rtl/checkers.f -f rtl/checkers_thp.f $(filter-out rtl/%,$(filter %.sv,$(TB_SOURCES)))
endef
$(eval $(call tb_thp_build,thp_small,$(TB_SMALL)))
$(eval $(call tb_thp_build,thp_full,$(TB_QUICK)))
$(eval $(call tb_thp_build,thp_small_plain,$(TB_SMALL)))

thp_size = $(if $(filter %_full,$(1)),thp_full,thp_small$(call cov_plain,$(1)))

# Upper bound on every MSE_p after the bad-set retrain, in level squared:
# the float THP twin's worst pair over three seeds at the same point (0.0389
# to 0.0507), plus 0.5 dB, from
# python3 -m dv.model.retrain_bound --cases "THP bad-set retrain, 400 MBd"
THP_RETRAIN_MSE := 0.0568

thp_extra = $(if $(filter top_thp_random_init top_thp_random_init_irq%,$(1)),+verilator+rand+reset+2) \
            $(if $(filter top_thp_bad_set_retrain,$(1)),+retrain_mse=$(THP_RETRAIN_MSE))

# fext_track and thp_track_twin run the whole model check of the trace
# themselves and fail on any mismatch, so these tests skip the separate one
THP_CHECKED_BY_TOOL := top_thp_fext_track% top_thp_track_long_400

.PHONY: $(addprefix test-,$(TOP_TESTS_THP))
$(addprefix test-,$(TOP_TESTS_THP)): test-%: | $(TB_OUT)
	@flock $(TB_OUT)/$(call thp_size,$*).lock \
	    $(MAKE) --no-print-directory $(TB_OUT)/$(call thp_size,$*)/Vsec_tb
	@rm -f $(TB_OUT)/$*.trace $(TB_OUT)/$*.far
	cd $(TB_OUT) && $(abspath $(TB_OUT))/$(call thp_size,$*)/Vsec_tb +test=$* \
	    +cases=$(abspath dv/tests/cases) +verilator+seed+$(call run_seed,$*) $(call thp_extra,$*) $(TB_ARGS)
	@test -s $(TB_OUT)/$*.trace || { echo "$*: no trace written"; exit 1; }
	$(if $(filter $(THP_CHECKED_BY_TOOL),$*),,$(PYTHON) -m dv.model.check $(TB_OUT)/$*.trace)
	$(if $(filter top_thp_fext_wrap,$*),$(PYTHON) -m dv.model.thp_folded $(TB_OUT)/$*.trace)
	$(if $(filter top_thp_fext_track%,$*),$(PYTHON) -m dv.model.fext_track $(TB_OUT)/$*.trace)
	$(if $(filter top_thp_track_long_400,$*),$(PYTHON) -m dv.model.thp_track_twin $(TB_OUT)/$*.trace \
	    $(TB_OUT)/$*.far dv/tests/cases/coef_thp_long_400.txt)

# Partner precoders and THP sets, from the DFE-build sets that make cases writes
.PHONY: thp-cases
thp-cases:
	$(PYTHON) -m dv.model.thp_cases dv/tests/cases

# DFE-build tests run again on the THP build, for the management, interrupt
# and diagnostics paths the precoder tests leave idle. Each runs in its own
# folder because its trace has the same name as the DFE build's.
TOP_TESTS_THP_SHARED := reset_req diag_capture_400 irq_events irq_timing impulse_diag_400 impulse_diag_200 \
                        reset_mid
TESTS += $(addprefix top_thp_,$(TOP_TESTS_THP_SHARED))
THP_SHARED_OUT := $(TB_OUT)/thp_shared

.PHONY: $(addprefix test-top_thp_,$(TOP_TESTS_THP_SHARED))
$(addprefix test-top_thp_,$(TOP_TESTS_THP_SHARED)): test-top_thp_%: | $(TB_OUT)
	@flock $(TB_OUT)/thp_small.lock $(MAKE) --no-print-directory $(TB_OUT)/thp_small/Vsec_tb
	@mkdir -p $(THP_SHARED_OUT)
	@rm -f $(THP_SHARED_OUT)/top_$*.trace
	cd $(THP_SHARED_OUT) && $(abspath $(TB_OUT))/thp_small/Vsec_tb +test=top_$* \
	    +cases=$(abspath dv/tests/cases) +verilator+seed+1
	@test -s $(THP_SHARED_OUT)/top_$*.trace || { echo "top_thp_$*: no trace written"; exit 1; }
	$(PYTHON) -m dv.model.check $(THP_SHARED_OUT)/top_$*.trace
