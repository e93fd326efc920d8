# Formal proofs of the micro-op queue and the FTQ: formal runs the proofs, the
# reachability checks and the seeded faults, formal-long the 16-entry queue
# proof (about 20 minutes). FORMAL_BUILD is the work folder.

FORMAL_BUILD ?= $(BUILD)/formal

.PHONY: formal formal-long

formal:
	FORMAL_BUILD=$(FORMAL_BUILD) dv/formal/run.sh all

formal-long:
	FORMAL_BUILD=$(FORMAL_BUILD) dv/formal/run.sh long
