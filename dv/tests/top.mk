# Top-level tests of lth_ifu: test-top runs every test of dv/tests/top_tests.txt,
# top-<name> runs one, and coverage sums the RTL line coverage of the last
# test-top. TOP_BUILD is the build folder, TOP_SEEDS the seeds, TOP_COVERAGE 1
# builds with line coverage.

TOP_BUILD ?= $(BUILD)/top
TOP_SEEDS ?= 1
TOP_COVERAGE ?= 1
TOP_TESTS := $(shell awk '!/^\#/ && NF { print $$1 }' dv/tests/top_tests.txt)
TOP_ENV := TOP_BUILD=$(TOP_BUILD) TOP_SEEDS="$(TOP_SEEDS)" TOP_COVERAGE=$(TOP_COVERAGE) JOBS=$(JOBS) RTL_F=$(RTL_F) SVA_F=$(SVA_F)

.PHONY: top-build test-top coverage $(addprefix top-,$(TOP_TESTS))

top-build:
	$(TOP_ENV) dv/scripts/run_top.sh build

test-top: top-build
	$(TOP_ENV) dv/scripts/run_top.sh all

coverage:
	$(TOP_ENV) dv/scripts/run_top.sh coverage

$(addprefix top-,$(TOP_TESTS)): top-%: top-build
	$(TOP_ENV) dv/scripts/run_top.sh run $*
