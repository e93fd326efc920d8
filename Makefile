# Lethem-IFU build and test entry points

BUILD ?= build
JOBS ?= 2
SEEDS ?= 1 2 3
export BUILD JOBS SEEDS

TOP := lth_ifu
RTL_F := rtl/lth_ifu.f
SVA_F := rtl/lth_ifu_sva.f

.PHONY: all ci lint elab test test-unit test-top model traces synth pnr clean

all: ci

ci: lint elab test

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

model:
	dv/protocol/run.sh

traces:
	dv/scripts/gen_traces.sh

clean:
	rm -rf $(BUILD)
