# Line, branch, cover-point and port toggle coverage

# With COVERAGE=1 the unit and reduced top testbenches are built with
# Verilator's line, user and port toggle coverage, and every test writes its
# own .dat under $(BUILD)/coverage. `make coverage` merges them and checks the
# figures of each build.
COVERAGE        ?= 0
COV_DIR         := $(BUILD)/coverage
COV_PLAIN       := $(VERILATOR)

# Toggle points are kept on module ports only. The configuration turns
# coverage off on every other declaration of rtl/*.v and on the testbench and
# checkers, and is written again whenever a declaration moves.
COV_CONFIG      := $(COV_DIR)/ports.vlt
COV_SOURCES     := $(wildcard rtl/*.v)

# Verilator drops toggle points of anything wider than 256 bits by default,
# which would lose wide ports such as the FEXT tables, so the limit is raised
# well past the widest port of any build.
COV_PORT_WIDTH  := 65536

# The binds make Verilator parse the bound modules' files in unit builds too,
# where they may lack the testbench's timescale, and the line counters turn a
# few combinational blocks into UNOPTFLAT loops. Both warnings are waived in
# coverage builds because unit builds without -Wno-fatal would stop on them.
COV_FLAGS       := --coverage-line --coverage-user --coverage-toggle \
                   --coverage-max-width $(COV_PORT_WIDTH) $(abspath $(COV_CONFIG)) \
                   -Wno-TIMESCALEMOD -Wno-UNOPTFLAT \
                   -CFLAGS -DVL_USER_FINISH $(abspath dv/coverage/sec_cov_finish.cpp) \
                   $(abspath dv/coverage/sec_cover_points.sv)
COV_EXCLUSIONS  := dv/coverage/exclusions.txt

# Long top tests run plain: instrumented they simulate 3 to 8 times slower and add no point
COV_PLAIN_TESTS := $(filter top_%,$(shell sed -e 's/[[:space:]]*\#.*//' dv/slow_tests.txt))
cov_plain       =
COV_LINE_MIN    ?= 90
COV_BRANCH_MIN  ?= 90
VERILATOR_COVERAGE ?= verilator_coverage

ifeq ($(COVERAGE),1)
override VERILATOR := $(COV_PLAIN) $(COV_FLAGS)

# The full-size and linked-port top builds stay plain because they are the
# slowest builds and the reduced builds elaborate the same code.
$(BUILD)/tb/full/Vsec_tb $(BUILD)/tb/thp_full/Vsec_tb $(BUILD)/link/obj/Vsec_tb_link \
    $(BUILD)/link/thp/Vsec_tb_link $(BUILD)/tb/small_plain/Vsec_tb \
    $(BUILD)/tb/thp_small_plain/Vsec_tb: override VERILATOR := $(COV_PLAIN)
cov_plain = $(if $(filter $(COV_PLAIN_TESTS),$(1)),_plain)

$(BUILD)/tb/small/Vsec_tb $(BUILD)/tb/thp_small/Vsec_tb: dv/coverage/sec_cover_points.sv \
    dv/coverage/sec_cov_finish.cpp $(COV_CONFIG)

test-%: export SEC_COVERAGE_FILE = $(abspath $(COV_DIR))/$(@:test-%=%).dat
$(shell mkdir -p $(COV_DIR))
$(shell $(PYTHON) dv/coverage/coverage_report.py --config $(COV_CONFIG) $(COV_SOURCES))
endif

# Tests the coverage run covers: every unit test, and the top tests of the
# reduced DFE and THP builds that do not run plain
COV_UNIT_TESTS = $(filter-out top_% model_% regs_header,$(TESTS))
COV_DFE_TESTS  = $(filter-out top_thp_% top_link %_full $(COV_PLAIN_TESTS),$(filter top_%,$(TESTS)))
COV_THP_TESTS  = $(filter-out %_full $(COV_PLAIN_TESTS),$(filter top_thp_%,$(TESTS)))

# One merged file for the unit tests and one for each build's top tests
cov_dats = $(wildcard $(addprefix $(COV_DIR)/,$(addsuffix .dat,$(1))))
cov_merge = dats="$(call cov_dats,$(2))"; \
	test -n "$$dats" || { echo "coverage: no $(1) test wrote a .dat in $(COV_DIR), run them with COVERAGE=1 first"; exit 1; }; \
	echo "coverage: $(1) from $$(wc -w <<<"$$dats") test files"; \
	$(VERILATOR_COVERAGE) --write $(COV_DIR)/merged/$(1).dat $$dats >/dev/null || exit 1

.PHONY: coverage coverage-tests
coverage:
	@mkdir -p $(COV_DIR)/merged
	@$(call cov_merge,unit,$(COV_UNIT_TESTS))
	@$(call cov_merge,dfe,$(COV_DFE_TESTS))
	@$(call cov_merge,thp,$(COV_THP_TESTS))
	@$(VERILATOR_COVERAGE) --write $(COV_DIR)/merged/coverage.dat $(COV_DIR)/merged/unit.dat \
	    $(COV_DIR)/merged/dfe.dat $(COV_DIR)/merged/thp.dat >/dev/null
	@$(VERILATOR_COVERAGE) --annotate $(COV_DIR)/merged/annotated $(COV_DIR)/merged/coverage.dat \
	    >/dev/null
	$(PYTHON) dv/coverage/coverage_report.py --unit $(COV_DIR)/merged/unit.dat \
	    --build dfe $(DFE_LIST) $(COV_DIR)/merged/dfe.dat \
	    --build thp $(THP_LIST) $(COV_DIR)/merged/thp.dat \
	    --exclusions $(COV_EXCLUSIONS) --cover-source dv/coverage/sec_cover_points.sv \
	    --line-min $(COV_LINE_MIN) --branch-min $(COV_BRANCH_MIN) \
	    --uncovered $(COV_DIR)/merged/uncovered.txt

# Runs the covered tests with instrumentation, then the figures
coverage-tests:
	@COVERAGE=1 BUILD=$(BUILD) bash dv/run_tests.sh $(COV_UNIT_TESTS) $(COV_DFE_TESTS) $(COV_THP_TESTS); \
	status=$$?; \
	$(MAKE) --no-print-directory COVERAGE=1 coverage || status=1; \
	exit $$status
