# Gate-level checks of the lth_ifu netlist, kept out of make ci

GATE_RUN ?= /tmp/lth_S/ifu/synth/results/asap7/ifu/base
GATE_NETLIST ?= $(firstword $(wildcard $(GATE_RUN)/1_synth.v) $(GATE_RUN)/1_2_yosys.v)
GATE_BUILD ?= $(BUILD)/gate
GATE_TEST ?= seq_rvc_dense
GATE_SEEDS ?= 1
GATE_ENV := GATE_NETLIST=$(GATE_NETLIST) GATE_BUILD=$(GATE_BUILD) GATE_TEST=$(GATE_TEST) \
	GATE_SEEDS="$(GATE_SEEDS)" JOBS=$(JOBS)

.PHONY: gate-reset gate-test gate-standin

gate-reset:
	$(GATE_ENV) dv/gate/run_reset.sh

gate-test:
	$(GATE_ENV) dv/gate/run_test.sh

# The stand-in keeps the RTL hierarchy, because Icarus spent over half an
# hour building it as one flat module and had not finished
gate-standin:
	mkdir -p $(GATE_BUILD)
	TMPDIR=/tmp yosys -q -l $(GATE_BUILD)/standin.log -p "read_liberty -lib \
	$(FLOW_HOME)/platforms/asap7/lib/NLDM/fake*.lib; read_slang -f $(RTL_F) --top $(TOP) \
	-D SYNTHESIS -D LTH_RAM_MACROS --compat=vcs --ignore-assertions --best-effort-hierarchy; \
	hierarchy -check -top $(TOP); proc; opt_clean; bwmuxmap; \
	write_verilog -noattr $(GATE_BUILD)/lth_ifu_standin.v"
