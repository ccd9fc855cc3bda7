# Top-level tests

TOP_TESTS := top_frozen_short_400 top_frozen_short_200 top_frozen_mid_400 top_frozen_mid_200 \
             top_frozen_long_400 top_frozen_long_200 top_frozen_mid_400_full \
             top_impulse_400 top_impulse_200 top_impulse_400_full \
             top_swap_400 top_swap_200 top_reset_mid top_reset_req top_random_init top_random_init_irq \
             top_random_init_irq_seed2 top_random_init_irq_seed3 \
             top_regs top_cadence_irq top_gap_400 top_pending_writes \
             top_adapt_400 top_adapt_200 top_adapt_400_full top_filtered_error \
             top_clip_adapt top_clip_swap top_swap_adapt_400 top_swap_adapt_200 top_train_short
TESTS += $(TOP_TESTS)

TB_DIR    := dv/tb
TB_OUT    := $(BUILD)/tb
TB_SOURCES := $(TB_DIR)/sec_tb.sv $(wildcard $(TB_DIR)/sec_tb_*.svh) $(wildcard dv/bfm/*.sv) $(wildcard dv/models/*.sv) \
              rtl/checkers/sec_top_chk.sv
TB_RTL    := $(shell grep -hvE '^[[:space:]]*($$|[+-]|//)' rtl/sec_dfe.f rtl/checkers.f 2>/dev/null)
TB_FLAGS  := --binary --timing --assert --timescale 1ns/1ps -Wno-fatal -Wno-WIDTHEXPAND -Wno-WIDTHTRUNC -Irtl -I$(TB_DIR) \
             --top-module sec_tb -j 4 --x-assign unique --x-initial unique \
             --output-split 20000 --output-split-cfuncs 5000
# Reduced tap counts for most runs, full size for the *_full tests
TB_SMALL  := -GECHO_TAPS=64 -GNEXT_TAPS=32
# The full-size builds take far longer to compile than their few short runs,
# so their models are compiled without C++ optimization.
TB_QUICK  := -MAKEFLAGS "OPT_FAST=-O0 OPT_SLOW=-O0 OPT_GLOBAL=-O0"
TB_RUN    := +cases=dv/tests/cases +verilator+seed+1

# One build per size; tests take a lock around make so parallel runs share it
define tb_build
$(TB_OUT)/$(1)/Vsec_tb: $(TB_SOURCES) $(TB_RTL) rtl/sec_defs.vh rtl/sec_dfe.f rtl/checkers.f
	@mkdir -p $$(@D)
	$$(VERILATOR) $(TB_FLAGS) $(2) --Mdir $$(@D) -o Vsec_tb -f rtl/sec_dfe.f \
	    -f rtl/checkers.f $(filter-out rtl/%,$(filter %.sv,$(TB_SOURCES)))
endef
$(eval $(call tb_build,small,$(TB_SMALL)))
$(eval $(call tb_build,full,$(TB_QUICK)))
$(eval $(call tb_build,small_plain,$(TB_SMALL)))

# Simulation, then the model check of the trace it wrote
tb_size = $(if $(filter %_full,$(1)),full,small$(call cov_plain,$(1)))
tb_extra = $(if $(filter top_random_init top_random_init_irq%,$(1)),+verilator+rand+reset+2)
# Seed 1 unless the name ends in _seed<n>
run_seed = $(or $(patsubst seed%,%,$(filter seed%,$(subst _, ,$(1)))),1)

.PHONY: $(addprefix test-,$(TOP_TESTS))
$(addprefix test-,$(TOP_TESTS)): test-%: | $(TB_OUT)
	@flock $(TB_OUT)/$(call tb_size,$*).lock \
	    $(MAKE) --no-print-directory $(TB_OUT)/$(call tb_size,$*)/Vsec_tb
	@rm -f $(TB_OUT)/$*.trace
	cd $(TB_OUT) && $(abspath $(TB_OUT))/$(call tb_size,$*)/Vsec_tb +test=$* \
	    +cases=$(abspath dv/tests/cases) +verilator+seed+$(call run_seed,$*) $(call tb_extra,$*) $(TB_ARGS)
	@test -s $(TB_OUT)/$*.trace || { echo "$*: no trace written"; exit 1; }
	$(PYTHON) -m dv.model.check $(TB_OUT)/$*.trace

$(TB_OUT):
	@mkdir -p $@
