COVERAGE_DIR ?= $(BUILD)/coverage

# Verilator cannot build the whole 4x4x4 testbench in a usable time and memory, so coverage runs
# the top-level tests at 2x2x2; the tests that need 4x4x4 node IDs are left out of that list
COVERAGE_TOP_LIST ?= dv/coverage/top_tests_2x2x2.txt
COVERAGE_HOME_LIST ?= dv/coverage/home_tests.txt

.PHONY: coverage

# line and branch coverage of rtl/ with the plan's cover points, from verilator_coverage, with the
# home node's totals apart from the NoC's; the exclusions are coverage_off pragmas in the RTL and
# the scope is in dv/coverage/coverage.vlt
coverage:
	TOP_LIST=$(COVERAGE_TOP_LIST) HOME_LIST=$(COVERAGE_HOME_LIST) JOBS=$(JOBS) \
	  bash dv/coverage/run_coverage.sh $(COVERAGE_DIR)
