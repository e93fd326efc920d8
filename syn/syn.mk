# Synthesis and layout on ASAP7 through OpenROAD-flow-scripts
#
# make synth            top level (lth_ifu) to a netlist, timed at both corners
# make pnr              every unit in SYN_UNITS placed and routed, PNR_JOBS at a time
# make synth-UNIT       one unit, for example synth-decode
# make pnr-UNIT         one unit placed and routed, for example pnr-decode
# make synth-units      every unit in SYN_UNITS, one after the other
# make ram-map-check    RAM wrapper macro build against the flop build
#
# Runs go to $(LTH_SYN_DIR)/UNIT/STAGE, by default /tmp/lth_S.

SYN_TOP ?= ifu
SYN_UNITS ?= btb bpu decode fag ftq icache itlb predecode recovery rstack uop_queue uop_cache ras tage ittage
PNR_JOBS ?= 2

.PHONY: synth pnr synth-units ram-map-check

synth: synth-$(SYN_TOP)

pnr:
	LTH_PNR_JOBS=$(PNR_JOBS) syn/pnr_units.sh $(SYN_UNITS)

synth-units: $(addprefix synth-,$(SYN_UNITS))

synth-%:
	syn/run_flow.sh $* synth

pnr-%:
	syn/run_flow.sh $* route

ram-map-check:
	syn/ram_map/run.sh
