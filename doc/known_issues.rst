============
Known issues
============

This is the one list of what is missed, failing or weak in this revision,
an item a line with its reason. A figure names the make target that
measured it. A failing test is also in ``dv/tests/known_failures.txt``, so
CI reports it without failing.

Targets missed
==============

- Delivery on kernel_alu and kernel_mixed is 2.00 micro-ops a cycle against 5.5 (``make top-delivery_upc``), because their blocks need 320 and 256 micro-BTB entries a pass and the micro-BTB has 64, so nearly every block pays a p2 override.
- The overrides cost 4.08 (kernel_alu) and 4.06 (kernel_mixed) cycles per taken branch against 0.18 (``make top-override_budget``), for the same reason.
- The whole design misses the 2,500 ps clock by 2,700.7 ps at the slow corner before placement (``make synth``), because recovery's squash crosses the queue's ready, the micro-op cache's take and the I-cache's accept in one cycle.
- Only the decoder has been placed and routed (``make pnr-decode``), because the top and the FTQ need more memory than this machine has and the other units have not been run.
- No gate-level simulation has been run, because no netlist has been placed and routed beyond the decoder.
- ``inject_ftq_backdoor`` misses its figure with five samples of 86 to 105 cycles against 80, because those errors lie in entries already fully delivered, which refetch nothing, and the sample waits for the FTQ index to come round.
- ``.ci/run`` takes 23.7 minutes on 8 cores and has not been measured on 2, where it will take well over half an hour.

Failing tests
=============

- ``uc_branch_flip`` runs a loop as three blocks an iteration at 4.0 micro-ops a cycle after its ``beq`` turns not taken, because the BTB keeps the block's short end.
- The micro-op queue unit testbench fails on seed 2, because two cuts at one point in consecutive cycles leave the queue's kept PC at the first cut's target.

Correctness and robustness
==========================

- ``uc_parity_backend_apb_data`` at 70% rename readiness and 20 per mille invalidations (seed 2, coverage build) delivered a block at a wrong PC, not yet analysed.
- A failing FTQ start leaves fetch waiting at its block when a micro-op cache refetch or an extending correction moves fetch back into a block outside the last 8 taken whose predecessor did not lead to it, because no trusted restart address is kept for it.
- The micro-op cache checker's ``a_quiet_in_reset`` fires on seed 7 from random initial state, because some control state is not reset.
- The reset-quiet assertions start at the second clock edge of reset, because a unit whose synchronized reset is low from time zero sees no reset edge before the first clock.
- An invalidation's acknowledge is pushed back two cycles by every squash while it is in progress, so back-to-back redirects can hold it off.
- A squash behind an end-of-block micro-op already in the queue's output lanes would leave it with the old prediction, which predecode's timing rules out and an assertion checks, but which the micro-op cache's shorter path once reached.
- The FTQ presents one error report a cycle, so when two entries fail in one cycle the second is reported only if a later read finds it again.
- An ITLB flip that changes an entry's tag is never found or reported until the entry is replaced or removed, because only a lookup that matches the stored tag checks parity.
- An I-cache read that finds two or more failing ways of one class holds the array reads for up to 7 cycles, because failing ways are reported one a cycle.
- Nothing protects a line in an MSHR line buffer or the f2 registers, and parity finds only an odd number of flipped bits in a word.
- PMP regions that govern instruction fetch must cover whole 4 KiB pages, because the ITLB keeps one PMP answer per page.
- Predecode keeps up to 8 squash points, a bound that comes from the I-cache's queues and is checked by an assertion (``a_cut_room``) but not proved.
- A fetch that finds its line still waiting in an MSHR for the install marks it not installed, so that block is not built into the micro-op cache.

Prediction accuracy
===================

- A BTB update writes the place its metadata names without reading it again, so a row that changed since the lookup can lose a block or briefly hold it in two ways.
- A level-2 hit that arrives while the BTB's own write waits is not promoted, so it is answered at p3 again.
- Only the first failing way of a BTB lookup is reported, and errors found by the victim-row read are neither reported nor cleared.
- BTB tag bits above 21 enter through an 8-bit hash, so blocks can alias at the cost of a misprediction.
- A conditional branch enters the BTB only once it has been taken or mispredicted, because the update knows only the last instruction's target and a slot-0 branch already held.
- A tight loop sees one back-end mispredict in its third iteration (``make top-bank_loop``), because its first commit-time update lands after several predicted iterations.
- TAGE rows are written back from the copy read at prediction, so an update of the same row by another block in between is lost.
- A failed TAGE allocation clears only the next table's usefulness bit, one update cleans only the lowest failing tagged row, and ITTAGE has no confidence counter, because the metadata holds one row image.
- A predictor update that meets a p0 read of its own bank is ruled out by the predictor top and caught only by an assertion in TAGE.
- The history slice that the predictor top keeps in the FTQ is handed back but not read by TAGE or ITTAGE, so those FTQ bits are spent for nothing.
- The return-stack checkpoint holds the top pointer and top entry only, so entries below the top that a wrong path overwrote are not repaired.
- An update record that must not be dropped is still dropped, and counted, when the 8-record queue is full, which only a unit holding its ready low for more than 3 cycles can cause.
- A redirect that arrives while more than 4 update records wait loses a cycle.
- The per-entry update note has parity but no error report, so a failing note silently skips that block's update.
- The micro-BTB tag leaves out the fetch context, so after a context change it may predict another address space's block until p2 overrides it.
- After a fetch-side correction and a taken p3 override of the same entry, the correction's checkpoint repair wins over p3's history bit.
- A micro-op cache block cut by a squash reports no block facts to the FTQ, and the join's 4-entry facts queue drops its oldest entry when full.
- A guess lookup rejects a line that ended just before a third conditional branch, because the line does not record why it ended.
- The line's fixed-end bit has no parity, so a flip can make a guess miss or let a guess hit a line whose end depends on a prediction.

Delivery
========

- A guess hit of a line whose first instruction is a branch that only the level-2 BTB predicts can take 6 cycles from the redirect (limit 5), because the p3 override arrives in the cycle the block is written to the queue.
- The micro-op cache's pseudo-LRU touch outputs are not connected, so a streaming loop's I-cache lines can age out and take its micro-op cache lines with them (review row R6 is covered in part).
- A completed build waits at most 4 cycles for a write slot, but the bound restarts at every squash, so frequent squashes can put a build write off.

Timing and layout
=================

- The p2 answer from ``lth_bpu`` through ``lth_fag``'s override compare into recovery has been timed only unit by unit (``make synth-bpu``, ``make synth-fag``), because the whole design was last timed before the predictors were connected.
- The FTQ is 133,126 cells (``make synth-ftq``), above the 60,000 cells that one layout run on this machine takes.
- The FTQ's and the ITLB's parity checks have not been through synthesis.
- The BTB uses 32 ``fakeram_256x128`` macros, one per way, bank and level, where about 12 of 256x256 were planned, so about 19% of each word is unused.
- The I-cache tag word is 65 bits and takes two 256x34 macros a way, where one 256x64 macro a way was planned.
- ``lth_ftq``, ``lth_uop_cache`` and ``lth_uop_queue`` are each over 800 lines, past the 600 lines of logic a file should hold.

Verification gaps
=================

- ``ftq_queued_start`` gives no FTQ recovery sample on loops_calls with seeds 2 and 3, because those flips are found while rename holds its ready low and no sample opens in such an idle window.
- ``ras_regs_top`` measured ITLB samples of 94 and 88 cycles on seeds 1 and 2 on an earlier revision, not yet analysed, and seeds 2 and 3 have not been run on this one.
- ``uc_parity_backend_apb`` and ``_apb_data`` arm only 8 to 19 errors a run, so seed 6 gave one 81-cycle tag sample and seed 8 no sample (seeds 1 to 3 pass).
- ``inject_ic_tag_backdoor`` gets no sample on loops_calls with seeds 4 and 5, and ``inject_ic_tag_apb`` misses cover point ``ic_tag_inject_idle`` there with seed 4, because those errors need no refetch.
- An I-cache error found by a fetch of another line of the same set opens a sample that ends on that line's own refill, because the sample rule keys on the set.
- The campaign's interrupt handler clears the record before the status bit, so an error reported between the two writes raises no interrupt of its own.
- The queue unit testbench keeps its squashes away from discards, requests and armed injections, so those meetings are checked at the top level only.
- The micro-op cache unit testbench drives ``recovery_uc_continue`` low only for a squash at the end of a block held in the output register, so a cut block's last-lane end mark is checked at the top level only.
- The micro-op cache unit testbench places no squash inside an entry while its lookup is in u1, because there the unit starts a build and the testbench's model does not.
- The predecode unit testbench ties ``recovery_predecode_cut_valid`` low and has no FTQ lap, and its checker forgets ended blocks once predecode is empty.
- The clear of history and return stack on a failing FTQ checkpoint is checked in the FTQ unit test only up to the flagged restore.
- The queue's order check tells a squash one FTQ length away apart by the expected block's cut bit, because it has no pointer to the FTQ head.
- ``lth_bpu`` has no mutant rows, and only ``lth_bpu_repair`` of its parts has a unit testbench.
- Murphi traces 3 and 4 (a fence.i or an invalidation in a fill's install cycle) are reached only by random traffic, and trace 1 cannot happen here (an assertion checks it).
- Mutant M15 (reset value of the probe's compare-valid flop) survives and is waived, because the flop is masked by valid bits that the same reset clears, and eqy has not been tried.
- The 8-entry queue proof relies on an input rule for the override hold that the queue's checker asserts in simulation (``a_hold_before_block``) but no proof shows at the recovery end.
- The 16-entry queue proof takes 20 to 40 minutes and runs only in ``dv/formal/run.sh long``, so CI proves the queue at 8 entries.
