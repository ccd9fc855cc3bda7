# Line, branch and cover-point coverage

# With COVERAGE=1 the unit and reduced top testbenches are built with
# Verilator's line and user coverage, and every test writes its own .dat
# under $(BUILD)/coverage. `make coverage` merges them and checks the figures.
COVERAGE        ?= 0
COV_DIR         := $(BUILD)/coverage
COV_PLAIN       := $(VERILATOR)
# The binds make Verilator parse the bound modules' files in unit builds too,
# where they may lack the testbench's timescale, and the line counters turn a
# few combinational blocks into UNOPTFLAT loops. Both warnings are waived in
# coverage builds because unit builds without -Wno-fatal would stop on them.
COV_FLAGS       := --coverage-line --coverage-user -Wno-TIMESCALEMOD -Wno-UNOPTFLAT \
                   -CFLAGS -DVL_USER_FINISH $(abspath dv/coverage/sec_cov_finish.cpp) \
                   $(abspath dv/coverage/sec_cover_points.sv)
COV_EXCLUSIONS  := dv/coverage/exclusions.txt
COV_LINE_MIN    ?= 90
COV_BRANCH_MIN  ?= 90
VERILATOR_COVERAGE ?= verilator_coverage

ifeq ($(COVERAGE),1)
override VERILATOR := $(COV_PLAIN) $(COV_FLAGS)

# The full-size, THP and linked-port top builds stay plain because they are
# the slowest builds and the unit tests already reach their extra code.
$(BUILD)/tb/full/Vsec_tb $(BUILD)/tb/thp_small/Vsec_tb $(BUILD)/link/obj/Vsec_tb_link: \
    override VERILATOR := $(COV_PLAIN)

$(BUILD)/tb/small/Vsec_tb: dv/coverage/sec_cover_points.sv dv/coverage/sec_cov_finish.cpp

test-%: export SEC_COVERAGE_FILE = $(abspath $(COV_DIR))/$(@:test-%=%).dat
$(shell mkdir -p $(COV_DIR))
endif

# Tests the coverage run covers: every unit test and the top tests of the
# reduced DFE build
COV_UNIT_TESTS = $(filter-out top_% model_% regs_header,$(TESTS))
COV_TOP_TESTS  = $(filter-out top_thp_% top_link %_full,$(filter top_%,$(TESTS)))

.PHONY: coverage coverage-tests
coverage:
	@dats="$$(ls $(COV_DIR)/*.dat 2>/dev/null)"; \
	test -n "$$dats" || { echo "coverage: no .dat in $(COV_DIR), run the tests with COVERAGE=1 first"; exit 1; }; \
	echo "coverage: merging $$(wc -w <<<"$$dats") test files"; \
	mkdir -p $(COV_DIR)/merged; \
	$(VERILATOR_COVERAGE) --write $(COV_DIR)/merged/coverage.dat $$dats >/dev/null || exit 1; \
	$(VERILATOR_COVERAGE) --annotate $(COV_DIR)/merged/annotated $(COV_DIR)/merged/coverage.dat \
	    >/dev/null || exit 1
	$(PYTHON) dv/coverage/coverage_report.py $(COV_DIR)/merged/coverage.dat \
	    --exclusions $(COV_EXCLUSIONS) --cover-source dv/coverage/sec_cover_points.sv \
	    --line-min $(COV_LINE_MIN) --branch-min $(COV_BRANCH_MIN) \
	    --uncovered $(COV_DIR)/merged/uncovered.txt

# Runs the covered tests with instrumentation, then the figures
coverage-tests:
	@COVERAGE=1 BUILD=$(BUILD) bash dv/run_tests.sh $(COV_UNIT_TESTS) $(COV_TOP_TESTS); \
	status=$$?; \
	$(MAKE) --no-print-directory COVERAGE=1 coverage || status=1; \
	exit $$status
