# Senecio-EC build, lint and test
SHELL      := /bin/bash
BUILD      ?= build
JOBS       ?= $(shell nproc)
VERILATOR  ?= verilator
SLANG      ?= slang
YOSYS      ?= yosys
PYTHON     ?= python3

# Tests register themselves in these fragments: each appends its name to
# TESTS and defines a target test-<name> that exits non-zero on failure.
TESTS      :=
include $(sort $(wildcard dv/unit/*/test.mk) $(wildcard dv/tb/*.mk) $(wildcard dv/model/test.mk) $(wildcard sw/test.mk))

# Builds
TOP          := sec_top
DFE_LIST     := rtl/sec_dfe.f
CHECKER_LIST := rtl/checkers.f

# The THP build lists the DFE build's files and adds its own
THP_LIST         := rtl/sec_thp.f
THP_CHECKER_LIST := rtl/checkers_thp.f
THP_PARAM        := THP=1

# Lint waivers
# Verilator waivers live in rtl/lint/waivers.vlt, each with its reason.
VLT_WAIVERS  := rtl/lint/waivers.vlt

# verible-verilog-format wraps a long loop body without begin and end onto the
# next line at the loop's own indent, which slang reads as misleading.
SLANG_WAIVERS := -Wno-misleading-indentation

VERILATOR_LINT := $(VERILATOR) --lint-only -Wall --top-module $(TOP) $(VLT_WAIVERS)
SLANG_LINT     := $(SLANG) --top $(TOP) -Wextra -Werror --error-limit 50 $(SLANG_WAIVERS)

# Elaboration
# Top parameter overrides for elab, as NAME=VALUE words. Empty means full size.
ELAB_PARAMS  ?=

.PHONY: all lint lint-lists lint-rtl lint-checkers lint-thp test elab elab-dfe elab-thp synth mutants
all: lint test elab

test:
	@bash dv/run_tests.sh $(TESTS)

# Lint
lint: lint-lists lint-rtl lint-checkers lint-thp

lint-lists:
	@missing=0; \
	for file in $$(ls rtl/*.v rtl/checkers/*.sv 2>/dev/null); do \
	    grep -qxF "$$file" rtl/*.f || { echo "lint: $$file is in no file list"; missing=1; }; \
	done; \
	for file in $$(grep -hvE '^[[:space:]]*($$|[+-]|//)' rtl/*.f); do \
	    [ -f "$$file" ] || { echo "lint: $$file is listed but missing"; missing=1; }; \
	done; \
	exit $$missing

# Both tools run even when the first one fails, so one pass shows everything
lint-rtl:
	@status=0; \
	$(VERILATOR_LINT) --default-language 1364-2005 -f $(DFE_LIST) || status=1; \
	$(SLANG_LINT) --std 1364-2005 -f $(DFE_LIST) || status=1; \
	exit $$status

lint-checkers:
	@status=0; \
	$(VERILATOR_LINT) --assert +1364-2005ext+v -f $(DFE_LIST) -f $(CHECKER_LIST) || status=1; \
	$(SLANG_LINT) -f $(DFE_LIST) -f $(CHECKER_LIST) || status=1; \
	exit $$status

# The THP build, RTL alone and with the checkers
lint-thp:
	@status=0; \
	$(VERILATOR_LINT) --default-language 1364-2005 -G$(THP_PARAM) -f $(THP_LIST) || status=1; \
	$(SLANG_LINT) --std 1364-2005 -G $(THP_PARAM) -f $(THP_LIST) || status=1; \
	$(VERILATOR_LINT) --assert +1364-2005ext+v -G$(THP_PARAM) -f $(THP_LIST) -f $(CHECKER_LIST) \
	    -f $(THP_CHECKER_LIST) || status=1; \
	$(SLANG_LINT) -G $(THP_PARAM) -f $(THP_LIST) -f $(CHECKER_LIST) -f $(THP_CHECKER_LIST) || status=1; \
	exit $$status

# Elaboration
elab: elab-dfe elab-thp

elab-dfe:
	@mkdir -p $(BUILD)/elab
	@start=$$(date +%s); \
	SEC_TOP=$(TOP) SEC_LIST=$(DFE_LIST) SEC_PARAMS="$(ELAB_PARAMS)" \
	    $(YOSYS) -q -l $(BUILD)/elab/$(TOP).log -c syn/elab.tcl || \
	    { echo "elab: $(TOP) failed (log: $(BUILD)/elab/$(TOP).log)"; exit 1; }; \
	echo "elab: $(TOP)$(if $(ELAB_PARAMS), ($(ELAB_PARAMS))) clean in $$(( $$(date +%s) - start )) s"

elab-thp:
	@mkdir -p $(BUILD)/elab
	@start=$$(date +%s); \
	SEC_TOP=$(TOP) SEC_LIST=$(THP_LIST) SEC_PARAMS="$(THP_PARAM) $(ELAB_PARAMS)" \
	    $(YOSYS) -q -l $(BUILD)/elab/$(TOP)_thp.log -c syn/elab.tcl || \
	    { echo "elab: $(TOP) THP build failed (log: $(BUILD)/elab/$(TOP)_thp.log)"; exit 1; }; \
	echo "elab: $(TOP) THP build$(if $(ELAB_PARAMS), ($(ELAB_PARAMS))) clean in $$(( $$(date +%s) - start )) s"

# Synthesis of one module
synth:
	@test -n "$(UNIT)" || { echo 'usage: make synth UNIT=<module> [PARAMS="-set NAME=VALUE ..."]'; exit 2; }
	@BUILD=$(BUILD) bash syn/synth.sh $(UNIT) "$(PARAMS)"

# Whole block at the place-and-route sizes of syn/pnr.mk, into
# $(BUILD)/synth/sec_top_<kind>/
include syn/pnr.mk
BUILD_KIND ?= dfe

.PHONY: synth-top
synth-top:
	@case "$(BUILD_KIND)" in dfe|thp) ;; *) echo 'usage: make synth-top [BUILD_KIND=dfe|thp]'; exit 2;; esac
	@BUILD=$(BUILD) SEC_RUN=$(TOP)_$(BUILD_KIND) bash syn/synth.sh $(TOP) "$(PNR_PARAMS_$(BUILD_KIND))"

# Mutants
mutants:
	@BUILD=$(BUILD) bash dv/mutants/run.sh

# Formal proofs, every task of every dv/formal/*.sby; an unfinished proof fails
SBY ?= sby
FORMAL_JOBS := $(foreach file,$(wildcard dv/formal/*.sby),\
    $(foreach task,$(shell sed -n '/^\[tasks\]/,/^\[/{/^[a-z]/p}' $(file)),$(basename $(notdir $(file))):$(task)))

.PHONY: formal
formal:
	@status=0; \
	for job in $(FORMAL_JOBS); do \
	    name=$${job%%:*}; task=$${job##*:}; \
	    (cd dv/formal && $(SBY) -f -d $(abspath $(BUILD))/formal/$${name}_$${task} $$name.sby $$task \
	        >/dev/null) && echo "PASS formal $$name $$task" || { echo "FAIL formal $$name $$task"; status=1; }; \
	done; \
	exit $$status

# Layout unit by unit with the stock flow, the table of figures, then the
# gate-level run and the THP whole-block synthesis. UNIT=<unit> lays out one
# unit of PNR_UNITS and reports it. A UNIT from the environment is ignored,
# so that an exported one cannot turn the release run into one layout.
PNR_UNIT := $(if $(filter command line,$(origin UNIT)),$(UNIT))
PNR_RUNS := $(or $(PNR_UNIT),$(PNR_UNITS))
pnr_run = BUILD=$(BUILD) PNR_UTIL=$(PNR_UTIL_$(1)) bash syn/pnr.sh $(1) $(or $(PNR_MODULE_$(1)),$(1)) $(PNR_SET_$(1))

.PHONY: pnr pnr-report pnr-gate pnr-gate-top
pnr:
	@$(if $(filter-out $(PNR_UNITS),$(PNR_RUNS)),echo "pnr: $(PNR_UNIT) is not in PNR_UNITS"; exit 2)
	@status=0; \
	$(foreach run,$(PNR_RUNS),$(call pnr_run,$(run)) || status=1;) \
	$(PYTHON) syn/pnr_report.py $(BUILD)/pnr $(PNR_RUNS) || status=1; \
	$(if $(PNR_UNIT),,$(MAKE) --no-print-directory pnr-gate || status=1;) \
	$(if $(PNR_UNIT),,$(MAKE) --no-print-directory pnr-gate-top || status=1;) \
	$(if $(PNR_UNIT),,$(MAKE) --no-print-directory $(THP_NETLIST) || status=1;) \
	exit $$status

pnr-report:
	@$(PYTHON) syn/pnr_report.py $(BUILD)/pnr $(PNR_RUNS)

# Gate level: the DFE build at the place-and-route sizes, synthesized by
# synth-top, leaves reset with every control output known in Icarus, and
# runs the frozen mid-cable case at 400 MBd against the model
GATE_DIR     := $(BUILD)/gate
GATE_NETLIST := $(BUILD)/synth/$(TOP)_dfe/results/asap7/$(TOP)/base/1_2_yosys.v
GATE_CELLS    = $(wildcard $(FLOW_HOME)/platforms/asap7/verilog/stdcell/*RVT*.v) \
                $(FLOW_HOME)/platforms/asap7/verilog/stdcell/empty.v
IVERILOG     ?= iverilog
VVP          ?= vvp

# A netlist that fails timing is removed, so no later run takes it as built
SYNTH_INPUTS := $(wildcard rtl/*.v rtl/*.vh) syn/config.mk syn/pnr.mk syn/constraint.sdc \
                syn/report.tcl syn/synth.sh

$(GATE_NETLIST): $(SYNTH_INPUTS)
	@$(MAKE) --no-print-directory synth-top BUILD_KIND=dfe || { rm -f $@; exit 1; }

# The THP build is only synthesized and timed for the release
THP_NETLIST := $(BUILD)/synth/$(TOP)_thp/results/asap7/$(TOP)/base/1_2_yosys.v

$(THP_NETLIST): $(SYNTH_INPUTS)
	@$(MAKE) --no-print-directory synth-top BUILD_KIND=thp || { rm -f $@; exit 1; }

pnr-gate: $(GATE_NETLIST)
	@test -n "$(FLOW_HOME)" || { echo "pnr-gate: FLOW_HOME is not set"; exit 1; }
	@mkdir -p $(GATE_DIR)
	$(IVERILOG) -g2005 -Irtl -s sec_gate_reset_tb -o $(GATE_DIR)/reset.vvp \
	    $(GATE_NETLIST) $(GATE_CELLS) dv/gate/sec_gate_reset_tb.v
	$(VVP) -n $(GATE_DIR)/reset.vvp | tee $(GATE_DIR)/reset.log
	@grep -q '^PASS gate reset' $(GATE_DIR)/reset.log

# The frozen case is written by the model at the netlist's sizes, and the
# trace of the run is checked by the model as in the top-level tests. Its
# flip-flops power up at random values (dv/gate/sec_gate_flops.v).
GATE_CASE         := $(GATE_DIR)/frozen
GATE_RANDOM_CELLS  = $(filter-out %_SEQ_RVT_TT_220101.v,$(GATE_CELLS)) dv/gate/sec_gate_flops.v

pnr-gate-top: $(GATE_NETLIST)
	@test -n "$(FLOW_HOME)" || { echo "pnr-gate-top: FLOW_HOME is not set"; exit 1; }
	@mkdir -p $(GATE_DIR)
	@rm -rf $(GATE_CASE) $(GATE_DIR)/frozen.trace $(GATE_DIR)/frozen.log
	$(PYTHON) -m dv.gate.frozen_case $(GATE_CASE) $(PNR_SIZE)
	$(IVERILOG) -g2005 -Irtl -I$(GATE_CASE) -s sec_gate_frozen_tb -o $(GATE_DIR)/frozen.vvp \
	    $(GATE_NETLIST) $(GATE_RANDOM_CELLS) dv/gate/sec_gate_frozen_tb.v
	@start=$$(date +%s); \
	nice $(VVP) -n $(GATE_DIR)/frozen.vvp +case=$(GATE_CASE) +trace=$(GATE_DIR)/frozen.trace \
	    | tee $(GATE_DIR)/frozen.log; \
	echo "pnr-gate-top: simulation took $$(( $$(date +%s) - start )) s"
	@grep -q '^PASS gate frozen' $(GATE_DIR)/frozen.log
	$(PYTHON) -m dv.model.check $(GATE_DIR)/frozen.trace
	$(PYTHON) -m dv.gate.frozen_case $(GATE_CASE) $(PNR_SIZE) --errors $(GATE_DIR)/frozen.trace
