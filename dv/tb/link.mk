# Two linked ports on one cable, in a testbench of their own. The ports start
# from reset values with only their role and rate written. top_link is the mid
# cable at 400 MBd. The _full run at full size takes two start-ups of 400,000
# symbols through the full-size chains, so it runs outside make test, like the
# full-size start-up acceptance.

TOP_TESTS_LINK := top_link top_link_mid_200 top_link_short_400 top_link_short_200 \
                  top_link_long_400 top_link_long_200 top_link_early top_link_late \
                  top_link_early_200 top_link_ppm top_link_ppm_m100 top_link_ppm_200 \
                  top_link_ppm_m100_200 top_link_alone top_link_late_drift
TESTS += $(TOP_TESTS_LINK)
TOP_TESTS_LINK += top_link_mid_400_full

# THP build, with the testbench as the software that carries each port's
# precoder set to the other
TOP_TESTS_LINK_THP := top_link_thp top_link_thp_mid_200 top_link_thp_short_400 \
                      top_link_thp_short_200 top_link_thp_long_400 top_link_thp_long_200 \
                      top_link_thp_late_arm top_link_thp_retrain_armed top_link_thp_rate_armed \
                      top_link_thp_early top_link_thp_late top_link_thp_ppm top_link_thp_ppm_m100 \
                      top_link_thp_ppm_200 top_link_thp_ppm_m100_200 top_link_thp_alone \
                      top_link_thp_late_drift
TESTS += $(TOP_TESTS_LINK_THP)

LINK_OUT     := $(BUILD)/link
LINK_SOURCES := dv/tb/sec_tb_link.sv $(wildcard dv/bfm/*.sv) $(wildcard dv/models/*.sv)
LINK_INCLUDES := dv/tb/sec_tb_link_coef.svh
LINK_RTL     := $(shell grep -hvE '^[[:space:]]*($$|[+-]|//)' rtl/sec_dfe.f rtl/checkers.f 2>/dev/null)
LINK_THP_RTL := $(shell grep -hvE '^[[:space:]]*($$|[+-]|//)' rtl/sec_thp.f rtl/checkers_thp.f 2>/dev/null)
LINK_FLAGS   := --binary --timing --assert --timescale 1ns/1ps -Wno-fatal -Wno-WIDTHEXPAND -Wno-WIDTHTRUNC \
                -Irtl -Idv/tb --top-module sec_tb_link -j 4 --x-assign unique --x-initial unique \
                --output-split 20000 --output-split-cfuncs 5000
LINK_SMALL   := -GECHO_TAPS=64 -GNEXT_TAPS=32

define link_build
$(LINK_OUT)/$(1)/Vsec_tb_link: $(LINK_SOURCES) $(LINK_INCLUDES) $(LINK_RTL) rtl/sec_defs.vh rtl/sec_dfe.f rtl/checkers.f
	@mkdir -p $$(@D)
	$$(VERILATOR) $(LINK_FLAGS) $(2) --Mdir $$(@D) -o Vsec_tb_link -f rtl/sec_dfe.f -f rtl/checkers.f \
	    $(LINK_SOURCES)
endef
$(eval $(call link_build,obj,$(LINK_SMALL)))
$(eval $(call link_build,full,))

$(LINK_OUT)/thp/Vsec_tb_link: $(LINK_SOURCES) $(LINK_INCLUDES) $(LINK_RTL) $(LINK_THP_RTL) rtl/sec_defs.vh rtl/sec_thp.f \
                              rtl/checkers.f rtl/checkers_thp.f
	@mkdir -p $(@D)
	$(VERILATOR) $(LINK_FLAGS) $(LINK_SMALL) -GTHP=1 --Mdir $(@D) -o Vsec_tb_link -f rtl/sec_thp.f \
	    -f rtl/checkers.f -f rtl/checkers_thp.f $(LINK_SOURCES)

link_dir = $(if $(filter %_full,$(1)),full,obj)

# Tests that run another test's line with the slave's start or clock moved.
# top_link_early samples 33 codes earlier than top_link, where the THP build's
# top_link_thp_early starts as well, and top_link_late and top_link_thp_late
# half a symbol late, where a restart may be needed within the sweep's limit.
# The _ppm tests run the slave's clock 100 ppm slow (_m100 fast) from reset.
link_args_top_link_early    := +test=top_link +slave_offset=-23
link_args_top_link_late     := +test=top_link +slave_offset=64 +startup_limit=400000
link_args_top_link_thp_late := +test=top_link_thp +slave_offset=64 +startup_limit=400000
# The _drift tests start half a symbol late with FFE_HOLD.DRIFT set
link_args_top_link_late_drift     := $(link_args_top_link_late) +slave_ffe_hold=e3c00000
link_args_top_link_thp_late_drift := $(link_args_top_link_thp_late) +slave_ffe_hold=e3c00000
link_args_top_link_early_200 := +test=top_link_mid_200 +slave_offset=-23
link_args_top_link_ppm      := +test=top_link +ppm=100
link_args_top_link_ppm_m100 := +test=top_link +ppm=-100
link_args_top_link_ppm_200  := +test=top_link_mid_200 +ppm=100
link_args_top_link_ppm_m100_200 := +test=top_link_mid_200 +ppm=-100
link_args_top_link_thp_ppm  := +test=top_link_thp +ppm=100
link_args_top_link_thp_ppm_m100 := +test=top_link_thp +ppm=-100
link_args_top_link_thp_ppm_200 := +test=top_link_thp_mid_200 +ppm=100
link_args_top_link_thp_ppm_m100_200 := +test=top_link_thp_mid_200 +ppm=-100
link_args = $(or $(link_args_$(1)),+test=$(patsubst %_full,%,$(1)))

# Each port writes its own trace, and the model replays both
.PHONY: $(addprefix test-,$(TOP_TESTS_LINK))
$(addprefix test-,$(TOP_TESTS_LINK)): test-%:
	@mkdir -p $(LINK_OUT)
	@flock $(LINK_OUT)/$(call link_dir,$*).lock $(MAKE) --no-print-directory \
	    $(LINK_OUT)/$(call link_dir,$*)/Vsec_tb_link
	@rm -f $(LINK_OUT)/$*_master.trace $(LINK_OUT)/$*_slave.trace
	cd $(LINK_OUT) && $(abspath $(LINK_OUT))/$(call link_dir,$*)/Vsec_tb_link $(call link_args,$*) \
	    +trace_name=$* +cases=$(abspath dv/tests/cases) +verilator+seed+1 $(TB_ARGS)
	@for port in master slave; do \
	    test -s $(LINK_OUT)/$*_$$port.trace || { echo "$*: no $$port trace written"; exit 1; }; \
	done
	@status=0; for port in master slave; do \
	    echo "$(PYTHON) -m dv.model.check $(LINK_OUT)/$*_$$port.trace"; \
	    $(PYTHON) -m dv.model.check $(LINK_OUT)/$*_$$port.trace || status=1; \
	done; exit $$status

.PHONY: $(addprefix test-,$(TOP_TESTS_LINK_THP))
$(addprefix test-,$(TOP_TESTS_LINK_THP)): test-%:
	@mkdir -p $(LINK_OUT)
	@flock $(LINK_OUT)/thp.lock $(MAKE) --no-print-directory $(LINK_OUT)/thp/Vsec_tb_link
	@rm -f $(LINK_OUT)/$*_master.trace $(LINK_OUT)/$*_slave.trace
	cd $(LINK_OUT) && $(abspath $(LINK_OUT))/thp/Vsec_tb_link $(call link_args,$*) +trace_name=$* \
	    +cases=$(abspath dv/tests/cases) +verilator+seed+1
	@for port in master slave; do \
	    test -s $(LINK_OUT)/$*_$$port.trace || { echo "$*: no $$port trace written"; exit 1; }; \
	done
	@status=0; for port in master slave; do \
	    echo "$(PYTHON) -m dv.model.check $(LINK_OUT)/$*_$$port.trace"; \
	    $(PYTHON) -m dv.model.check $(LINK_OUT)/$*_$$port.trace || status=1; \
	done; exit $$status

# The short cable at 400 MBd with the round trip a fraction of a symbol over
# whole symbols, so that the master samples the slave's symbols at the MMSE
# solver's worst phase (_worst) and at a phase halfway between it and the
# best in SNR (_between), both from the slave's usual start. Each run prints
# the MMSE SNR at the master's phase from its own output, and fails if that
# phase is not the one the test is named for.
TOP_TESTS_LINK_TRIP := top_link_trip_worst top_link_trip_between
TESTS += $(TOP_TESTS_LINK_TRIP)
link_args_top_link_trip_worst   := +test=top_link_short_400 +round_trip_codes=77
link_args_top_link_trip_between := +test=top_link_short_400 +round_trip_codes=44
link_expect_top_link_trip_worst   := worst
link_expect_top_link_trip_between := between

.PHONY: $(addprefix test-,$(TOP_TESTS_LINK_TRIP))
$(addprefix test-,$(TOP_TESTS_LINK_TRIP)): test-%:
	@mkdir -p $(LINK_OUT)
	@flock $(LINK_OUT)/obj.lock $(MAKE) --no-print-directory $(LINK_OUT)/obj/Vsec_tb_link
	@rm -f $(LINK_OUT)/$*_master.trace $(LINK_OUT)/$*_slave.trace $(LINK_OUT)/$*.out
	cd $(LINK_OUT) && $(abspath $(LINK_OUT))/obj/Vsec_tb_link $(call link_args,$*) +trace_name=$* \
	    +cases=$(abspath dv/tests/cases) +verilator+seed+1 $(TB_ARGS) 2>&1 | tee $*.out; \
	    status=$${PIPESTATUS[0]}; cd $(CURDIR) && \
	    { $(PYTHON) dv/tb/link_phase_snr.py --expect $(link_expect_$*) $(LINK_OUT)/$*.out || status=1; }; \
	    exit $$status
	@for port in master slave; do \
	    test -s $(LINK_OUT)/$*_$$port.trace || { echo "$*: no $$port trace written"; exit 1; }; \
	done
	@status=0; for port in master slave; do \
	    echo "$(PYTHON) -m dv.model.check $(LINK_OUT)/$*_$$port.trace"; \
	    $(PYTHON) -m dv.model.check $(LINK_OUT)/$*_$$port.trace || status=1; \
	done; exit $$status

# Runs that add nothing over a shorter one in make test: the short cable and
# the early start at 200 MBd (short at 400, early at 400 and the mid cable at
# 200 are run), -100 ppm at 200 MBd (+100 ppm at 200 and -100 ppm at 400 are
# run) and the round trip between the best and the worst fraction. The THP
# runs of the mid and long cable at 200 MBd, the short cable at 400, the
# early start, -100 ppm and +100 ppm at 200 MBd are left out as well, because
# their DFE runs are in make test and the THP start-up they add (EXCHANGE
# and the precoder swap) runs in top_link_thp and its armed cases. Each still
# runs by name and is a case of make link-sweep.
TOP_TESTS_LINK_SWEPT := top_link_short_200 top_link_early_200 top_link_ppm_m100_200 \
                        top_link_thp_short_200 top_link_thp_ppm_m100_200 top_link_trip_between \
                        top_link_thp_mid_200 top_link_thp_long_200 top_link_thp_short_400 \
                        top_link_thp_early top_link_thp_ppm_m100 top_link_thp_ppm_200
TESTS := $(filter-out $(TOP_TESTS_LINK_SWEPT),$(TESTS))

# The full-size link run on to 50,000 master TRACK beats, its live echo and
# NEXT sets read back over MM at the end and their cancellation per pair
# judged against the cable model, outside make test
LINK_COEF_FILE := $(LINK_OUT)/top_link_mid_400_full.coef

.PHONY: startup-rtl-full
startup-rtl-full:
	@mkdir -p $(LINK_OUT)
	@rm -f $(LINK_COEF_FILE)
	@$(MAKE) --no-print-directory test-top_link_mid_400_full \
	    TB_ARGS="+coef_file=$(abspath $(LINK_COEF_FILE)) +coef_track=50000"
	$(PYTHON) -m dv.model.link_cancel $(LINK_COEF_FILE)

# Start-phase and round-trip sweep outside make test, over both builds, the
# three cables and both rates, in parallel. By default every offset runs at
# round trip 0 and every round trip at offset 0 (276 cases). SWEEP_PRODUCT=1
# runs every pair of the two (1,536 cases).
SWEEP_OFFSETS     ?= -56 -48 -40 -32 -24 -16 -8 0 8 16 24 32 40 48 56 64
SWEEP_ROUND_TRIPS ?= 0 16 32 48 64 80 96 112
SWEEP_CABLES      ?= short mid long
SWEEP_RATES       ?= 400 200
SWEEP_BUILDS      ?= dfe thp
SWEEP_PRODUCT     ?= 0
SWEEP_JOBS        ?= 4
SWEEP_CHECK_JOBS  ?= 2
SWEEP_PPM         ?= 0

.PHONY: link-sweep
link-sweep:
	@mkdir -p $(LINK_OUT)
	$(if $(filter dfe,$(SWEEP_BUILDS)),@flock $(LINK_OUT)/obj.lock $(MAKE) --no-print-directory \
	    $(LINK_OUT)/obj/Vsec_tb_link)
	$(if $(filter thp,$(SWEEP_BUILDS)),@flock $(LINK_OUT)/thp.lock $(MAKE) --no-print-directory \
	    $(LINK_OUT)/thp/Vsec_tb_link)
	@$(PYTHON) dv/tb/link_sweep.py --out $(LINK_OUT)/sweep --dfe $(LINK_OUT)/obj/Vsec_tb_link \
	    --thp $(LINK_OUT)/thp/Vsec_tb_link --cases dv/tests/cases --offsets "$(SWEEP_OFFSETS)" \
	    --round-trips "$(SWEEP_ROUND_TRIPS)" --cables "$(SWEEP_CABLES)" --rates "$(SWEEP_RATES)" \
	    --builds "$(SWEEP_BUILDS)" $(if $(filter 1,$(SWEEP_PRODUCT)),--product) --ppm $(SWEEP_PPM) \
	    --jobs $(SWEEP_JOBS) --check-jobs $(SWEEP_CHECK_JOBS)
