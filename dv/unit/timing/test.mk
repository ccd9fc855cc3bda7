# sec_timing unit tests
TIMING_DIR    := $(BUILD)/timing
TIMING_VFLAGS := --binary --timing --assert -Irtl -Wno-lint -Wno-style -j $(JOBS) \
                 --x-assign unique --x-initial unique
TIMING_RTL    := rtl/sec_timing.v rtl/checkers/sec_timing_chk.sv
TIMING_PY     := dv/unit/timing/timing_case.py dv/unit/timing/timing_check.py \
                 dv/unit/timing/timing_ref.py dv/model/params.py
TIMING_RAND   := +verilator+rand+reset+2
TIMING_CASES  := unit_400 unit_200 lock_400 lock_200 sat_400 sat_200 modes_400 modes_200 \
                 integral_400 integral_200 restart_400 restart_200 mse_400 mse_200 gain_400 gain_200 \
                 retry_400 retry_200 retry_live_400 outlier_400 outlier_200
TIMING_THP    := unit_400 unit_200 sat_400 mse_400 retry_400
TIMING_CLOSED := drift_400 drift_200 step_400 step_200 acquire_400 acquire_200 settle_400 settle_200
TIMING_SPIN   := spin_400 spin_200 slip_400 spin_2500_400 spin_2500_200 spin_5000_400 \
                 spin_5000_200

TESTS += timing_lint timing_ref $(addprefix timing_,$(TIMING_CASES)) \
         $(addprefix timing_thp_,$(TIMING_THP)) $(addprefix timing_,$(TIMING_CLOSED)) \
         $(addprefix timing_,$(TIMING_SPIN)) \
         timing_x_400 timing_x_200

.PHONY: test-timing_lint
test-timing_lint:
	$(VERILATOR) --lint-only -Wall -Irtl --top-module sec_timing $(filter %.v,$(TIMING_RTL))
	$(VERILATOR) --lint-only -Wall -Irtl --top-module sec_timing -GTHP=1 $(filter %.v,$(TIMING_RTL))
	$(VERILATOR) --lint-only -Wall --assert -Irtl --top-module sec_timing $(VLT_WAIVERS) \
	  $(TIMING_RTL)
	$(SLANG) --top sec_timing -Wextra -Werror --std 1364-2005 -Irtl $(filter %.v,$(TIMING_RTL))
	$(SLANG) --top sec_timing -Wextra -Werror --std 1364-2005 -Irtl -G THP=1 \
	  $(filter %.v,$(TIMING_RTL))
	$(SLANG) --top sec_timing -Wextra -Werror $(SLANG_WAIVERS) -Irtl $(TIMING_RTL)

# The reference against the worked figures of the specification
.PHONY: test-timing_ref
test-timing_ref:
	cd dv/unit/timing && $(PYTHON) ref_check.py

# DFE and THP builds, each under a lock because tests run side by side
$(TIMING_DIR)/dfe/Vtb_timing: dv/unit/timing/tb_timing.sv $(TIMING_RTL) rtl/sec_defs.vh
	@mkdir -p $(TIMING_DIR)
	flock $(TIMING_DIR)/.lock_dfe $(VERILATOR) $(TIMING_VFLAGS) --top-module tb_timing \
	  -Mdir $(TIMING_DIR)/dfe dv/unit/timing/tb_timing.sv $(TIMING_RTL)

$(TIMING_DIR)/thp/Vtb_timing: dv/unit/timing/tb_timing.sv $(TIMING_RTL) rtl/sec_defs.vh
	@mkdir -p $(TIMING_DIR)
	flock $(TIMING_DIR)/.lock_thp $(VERILATOR) $(TIMING_VFLAGS) --top-module tb_timing \
	  -GTHP=1 -Mdir $(TIMING_DIR)/thp dv/unit/timing/tb_timing.sv $(TIMING_RTL)

# Generated cases, each with its own fixed seed and the events it must show
define TIMING_TEST
.PHONY: test-timing_$(1)
test-timing_$(1): $(TIMING_DIR)/$(2)/Vtb_timing $(TIMING_PY)
	cd dv/unit/timing && $(PYTHON) timing_case.py --case $(3) --seed $(4) --thp $(5) \
	  --out $(abspath $(TIMING_DIR))/$(1).txt $(7)
	$(TIMING_DIR)/$(2)/Vtb_timing $(TIMING_RAND) +verilator+seed+$(4) \
	  +case=$(TIMING_DIR)/$(1).txt +trace=$(TIMING_DIR)/$(1).trace $(8)
	cd dv/unit/timing && $(PYTHON) timing_check.py $(abspath $(TIMING_DIR))/$(1).trace $(6)
endef
# The unit cases run with the first precursor hold waiting for the loop, and
# longer than the rest, because EQUALIZE then holds the phase for the first
# open eyes of every start
$(eval $(call TIMING_TEST,unit_400,dfe,unit_400,71,0,--min taken=15000 --min master_load=100 --min wrap=1 --min lock_rise=1 --min closed=1000 --min sliced_before=1 --min settling=1000 --min settled=2,--cycles 120000,+hold_live))
$(eval $(call TIMING_TEST,unit_200,dfe,unit_200,72,0,--min taken=8000 --min master_load=100 --min wrap=1 --min sliced_before=1 --min settling=1000 --min settled=2,--cycles 160000,+hold_live))
$(eval $(call TIMING_TEST,lock_400,dfe,lock_400,73,0,--min lock_rise=6 --min lost=4))
$(eval $(call TIMING_TEST,lock_200,dfe,lock_200,74,0,--min lock_rise=6 --min lost=4))
$(eval $(call TIMING_TEST,sat_400,dfe,sat_400,75,0,--min ovf=1000 --min wrap=100))
$(eval $(call TIMING_TEST,sat_200,dfe,sat_200,76,0,--min ovf=500 --min wrap=100))
$(eval $(call TIMING_TEST,modes_400,dfe,modes_400,77,0,--min taken=10000 --min master_load=1000))
$(eval $(call TIMING_TEST,modes_200,dfe,modes_200,78,0,--min taken=5000 --min master_load=1000))
$(eval $(call TIMING_TEST,integral_400,dfe,integral_400,86,0,--min taken=30000 --min wrap=10))
$(eval $(call TIMING_TEST,integral_200,dfe,integral_200,87,0,--min taken=15000 --min wrap=10))
$(eval $(call TIMING_TEST,restart_400,dfe,restart_400,90,0,--min lock_rise=10 --min closed=20))
$(eval $(call TIMING_TEST,restart_200,dfe,restart_200,91,0,--min lock_rise=5 --min closed=10))
# Lock dropped and its wait restarted by the MSE term, and the half-symbol move after EQUALIZE
$(eval $(call TIMING_TEST,mse_400,dfe,mse_400,98,0,--min lock_rise=6 --min lost=6 --min mse_held=3 --min mse_restart=3000 --min half_move=4,--cycles 90000))
$(eval $(call TIMING_TEST,mse_200,dfe,mse_200,99,0,--min lock_rise=3 --min lost=3 --min mse_held=3 --min mse_restart=3000 --min half_move=1))
$(eval $(call TIMING_TEST,thp_mse_400,thp,mse_400,100,1,--min lock_rise=6 --min lost=6 --min mse_held=3 --min mse_restart=3000 --min half_move=3,--cycles 90000))
# Runs of closed eyes in TRACK: short ones keep lock, a run of CLOSED_RUN restarts the wait
$(eval $(call TIMING_TEST,outlier_400,dfe,outlier_400,102,0,--min shut_locked=80 --min closed_track=20 --min lost=10 --min lock_rise=10,--cycles 120000))
$(eval $(call TIMING_TEST,outlier_200,dfe,outlier_200,103,0,--min shut_locked=60 --min closed_track=20 --min lost=10 --min lock_rise=10,--cycles 200000))
# Gain gears: the eye stays closed and the wait starts after them
$(eval $(call TIMING_TEST,gain_400,dfe,gain_400,98,0,--min gain_closed=20000 --min settled=4 --min taken=10000 --min settling=4000,--cycles 150000,+hold_live))
$(eval $(call TIMING_TEST,gain_200,dfe,gain_200,99,0,--min gain_closed=20000 --min settled=3 --min taken=8000 --min settling=4000,--cycles 200000,+hold_live))
# Acquisition retries on the proportional move and the deadline, held back
# by the sequencer, and the half-symbol move after a TRACK ended by the lock count
$(eval $(call TIMING_TEST,retry_400,dfe,retry_400,101,0,--min retry_move=20 --min retry_deadline=40 --min retry_held=5 --min lock_move=5 --min retries_full=5,--cycles 120000))
$(eval $(call TIMING_TEST,retry_200,dfe,retry_200,102,0,--min retry_move=10 --min retry_deadline=20 --min retry_held=3 --min lock_move=3 --min retries_full=3,--cycles 160000))
$(eval $(call TIMING_TEST,retry_live_400,dfe,retry_400,103,0,--min retry_move=2 --min retry_deadline=40 --min lock_move=5 --min settling=1000,--cycles 120000,+hold_live))
$(eval $(call TIMING_TEST,thp_retry_400,thp,retry_400,104,1,--min retry_move=20 --min retry_deadline=40 --min retry_held=5 --min lock_move=5,--cycles 120000))
$(eval $(call TIMING_TEST,thp_unit_400,thp,unit_400,79,1,--min taken=15000 --min master_load=100))
$(eval $(call TIMING_TEST,thp_unit_200,thp,unit_200,80,1,--min taken=8000 --min master_load=100 --min closed=1000,--cycles 120000))
$(eval $(call TIMING_TEST,thp_sat_400,thp,sat_400,81,1,--min ovf=1000 --min wrap=100))

# Closed loop through the testbench's sampler: 100 ppm tracked, and a phase step
define TIMING_CLOSED_TEST
.PHONY: test-timing_$(1)
test-timing_$(1): $(TIMING_DIR)/dfe/Vtb_timing $(TIMING_PY)
	$(TIMING_DIR)/dfe/Vtb_timing $(TIMING_RAND) +verilator+seed+$(2) +closed $(3) \
	  +trace=$(TIMING_DIR)/$(1).trace
	cd dv/unit/timing && $(PYTHON) timing_check.py $(abspath $(TIMING_DIR))/$(1).trace \
	  --min taken=20000 --min lock_rise=1 $(4)
endef
$(eval $(call TIMING_CLOSED_TEST,drift_400,82,+rate=0 +ppm=100 +offset=40 +cycles=60000))
$(eval $(call TIMING_CLOSED_TEST,drift_200,83,+rate=1 +ppm=100 +offset=-50 +noise_milli=300 +cycles=120000))
$(eval $(call TIMING_CLOSED_TEST,step_400,84,+rate=0 +ppm=-100 +offset=10 +step_cycle=30000 +step=24 +cycles=50000))
$(eval $(call TIMING_CLOSED_TEST,step_200,85,+rate=1 +ppm=100 +offset=90 +step_cycle=60000 +step=-30 +cycles=100000))

# Acquisition while the equalizer settles: the gain starts half again too high
# and a postcursor three times the cursor fades over about 1,000 symbols
$(eval $(call TIMING_CLOSED_TEST,acquire_400,88,+rate=0 +ppm=100 +offset=-30 +start_gain_milli=1500 +isi_milli=3000 +settle_beats=1000 +cycles=60000))
$(eval $(call TIMING_CLOSED_TEST,acquire_200,89,+rate=1 +ppm=-100 +offset=35 +start_gain_milli=1500 +isi_milli=3000 +settle_beats=1000 +noise_milli=300 +cycles=120000))

# The same with the first precursor hold waiting for the loop, where EQUALIZE
# keeps the phase until 4,096 eyes in a row were open (here the noisy eye
# keeps it to TRACK) while the offset drifts, so lock may come that much later
$(eval $(call TIMING_CLOSED_TEST,settle_400,88,+rate=0 +ppm=100 +offset=-30 +start_gain_milli=1500 +isi_milli=3000 +settle_beats=1000 +cycles=60000 +hold_live,--lock-within 16096 --min settling=200 --min acquired=200))
$(eval $(call TIMING_CLOSED_TEST,settle_200,89,+rate=1 +ppm=-100 +offset=35 +start_gain_milli=1500 +isi_milli=3000 +settle_beats=1000 +noise_milli=300 +cycles=120000 +hold_live,--lock-within 16096 --min settling=200 --min acquired=200))

# Offsets far past 100 ppm, where lock must never rise. At 1,500 and 2,000 ppm
# the loop follows and turns the phase by about a fifth of a code a symbol,
# and at 2,000 ppm with 400 MBd this seed's loop keeps slipping.
define TIMING_SPIN_TEST
.PHONY: test-timing_$(1)
test-timing_$(1): $(TIMING_DIR)/dfe/Vtb_timing $(TIMING_PY)
	$(TIMING_DIR)/dfe/Vtb_timing $(TIMING_RAND) +verilator+seed+$(2) +closed $(3) \
	  +trace=$(TIMING_DIR)/$(1).trace
	cd dv/unit/timing && $(PYTHON) timing_check.py $(abspath $(TIMING_DIR))/$(1).trace \
	  --no-lock --min wrap=20 $(4)
endef
$(eval $(call TIMING_SPIN_TEST,spin_400,91,+rate=0 +ppm=1500 +offset=20 +cycles=40000,--min slewing=10000))
$(eval $(call TIMING_SPIN_TEST,spin_200,96,+rate=1 +ppm=2000 +offset=-20 +cycles=80000,--min slewing=20000))
$(eval $(call TIMING_SPIN_TEST,slip_400,92,+rate=0 +ppm=2000 +offset=20 +cycles=40000,--min outside=2000))

# Faster than the loop can follow: the sampling instant sweeps across the
# symbol, and the closed eye on the way keeps restarting the wait
$(eval $(call TIMING_SPIN_TEST,spin_2500_400,93,+rate=0 +ppm=2500 +offset=20 +cycles=60000,--min closed_track=100))
$(eval $(call TIMING_SPIN_TEST,spin_2500_200,94,+rate=1 +ppm=-2500 +offset=-20 +cycles=120000,--min closed_track=100))
$(eval $(call TIMING_SPIN_TEST,spin_5000_400,95,+rate=0 +ppm=-5000 +offset=40 +cycles=60000,--min closed_track=100))
$(eval $(call TIMING_SPIN_TEST,spin_5000_200,97,+rate=1 +ppm=5000 +offset=0 +cycles=120000,--min closed_track=100))

# From an unknown power-up state, in Icarus because Verilator has no unknown values
IVERILOG ?= iverilog
VVP      ?= vvp

define TIMING_X_TEST
.PHONY: test-timing_x_$(1)
test-timing_x_$(1): dv/unit/timing/tb_timing_x.sv rtl/sec_timing.v rtl/sec_defs.vh
	@mkdir -p $(TIMING_DIR)
	$(IVERILOG) -g2012 -Irtl -s tb_timing_x -P tb_timing_x.RATE=$(2) \
	  -o $(TIMING_DIR)/x_$(1).vvp dv/unit/timing/tb_timing_x.sv rtl/sec_timing.v
	set -o pipefail; $(VVP) -n $(TIMING_DIR)/x_$(1).vvp | tee $(TIMING_DIR)/x_$(1).log
	grep -qx PASS $(TIMING_DIR)/x_$(1).log
endef
$(eval $(call TIMING_X_TEST,400,0))
$(eval $(call TIMING_X_TEST,200,1))
