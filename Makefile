# Lethem-IFU build and test entry points

BUILD ?= build
JOBS ?= 2
SEEDS ?= 1 2 3
export BUILD JOBS SEEDS

# Verilator builds of the same testbench share compiled objects through ccache
OBJCACHE ?= $(shell command -v ccache)
CCACHE_DIR ?= $(abspath $(BUILD))/ccache
CCACHE_BASEDIR ?= /
CCACHE_NOHASHDIR ?= 1
export OBJCACHE CCACHE_DIR CCACHE_BASEDIR CCACHE_NOHASHDIR

TOP := lth_ifu
RTL_F := rtl/lth_ifu.f
SVA_F := rtl/lth_ifu_sva.f

.PHONY: all ci lint elab test test-unit test-top mutants model traces clean

all: ci

# The proofs run one solver at a time, so they go beside the simulations
ci: lint elab
	mkdir -p $(BUILD)
	$(MAKE) formal >$(BUILD)/formal.log 2>&1 & formal=$$!; \
	$(MAKE) test coverage mutants; status=$$?; \
	wait $$formal; formal_status=$$?; \
	cat $(BUILD)/formal.log; \
	echo "ci: simulations $$status, formal $$formal_status"; \
	[ $$status -eq 0 ] && [ $$formal_status -eq 0 ]

lint:
	dv/scripts/lint.sh

elab:
	mkdir -p $(BUILD)/elab
	TMPDIR=/tmp yosys -q -l $(BUILD)/elab/yosys.log -s syn/elab.ys
	dv/scripts/check_elab.sh $(BUILD)/elab/yosys.log

test: test-unit test-top

test-unit:
	dv/scripts/run_unit_tests.sh

-include dv/tests/top.mk
-include dv/formal/formal.mk
-include syn/syn.mk
-include dv/gate/gate.mk

mutants:
	BUILD=$(BUILD) JOBS=$(JOBS) python3 dv/mutants/run.py

model:
	dv/protocol/run.sh

traces:
	$(MAKE) -C dv/tests/cases/prog BUILD_DIR=$(abspath $(BUILD))/traces traces

clean:
	rm -rf $(BUILD)
