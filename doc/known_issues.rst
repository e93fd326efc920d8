============
Known issues
============

This is the one list of what is missed, failing or weak in this revision,
an item a line with its reason. A figure names the make target that
measured it. A failing test is also in ``dv/tests/known_failures.txt``
with the program and the error it fails with, and CI excuses only that
error.

Targets missed
==============

- Delivery on kernel_alu and kernel_mixed is 2.27 and 2.37 micro-ops a cycle against 5.5 (``make top-delivery_upc``), because a pass needs 320 and 256 micro-BTB entries and the 64 entries hold at most 64 of those blocks, so the rest pay a p2 override. The kernels that fit the micro-BTB reach 5.76 and 5.82.
- The overrides cost 3.37 (kernel_alu) and 3.12 (kernel_mixed) cycles per taken branch against 0.18 (``make top-override_budget``), for the same reason.
- The whole design misses the clock by 335.4 ps at the slow corner before placement (``make synth``, 700,079 cells), on the path from the order stage's held pointer through the queue's write choice into its bank read registers. The worst paths into the other units start at the micro-op cache's data macro and end in the FTQ's restore valid (-255.6 ps), the predictor's restore cut flag (-146.2 ps) and recovery's restart address (-48.0 ps), and the I-cache's fetch line register reaches its data address at -147.6 ps. The fast corner has +727.8 ps of setup slack.
- The micro-op cache's request ready still depends on recovery's squash and the queue's path choice in one cycle and reaches the FTQ's fetch pointer and the I-cache's fetch queue (review row F2), because a registered ready cost the 5-cycle redirect.
- The micro-op queue's readies still depend on the micro-op cache's offered block through the order compare, because a flop-only ready needs skid registers that take blocks out of FTQ order. The micro-op cache's own pipeline no longer waits on them, since a block the queue leaves in the output register moves to a skid entry.
- The fetch queue's ready ``icache_ftq_req_ready_f0`` still counts only the blocks that survive the squash of its own cycle (review row F4), because a ready from the fetch queue's pointers alone gave 6-cycle micro-op cache redirects (``make top-redirect_latency_uc``).
- The FTQ has 101,092 cells (``make synth-ftq``), so ``make pnr`` lays it out with 4 entries, because its six queue address ports cost about 44,000 cells and removing them needs a port change.
- The FTQ alone misses the clock by 51.0 ps at the slow corner (``make synth-ftq``) on a path from the cut position input through the start rewrite to the fetch request output, counted with the flow's 750 ps budget at each port.
- ``make pnr`` fails. Of the 15 units, decode, recovery, ras, rstack, ittage, tage and ftq (at 4 entries) were routed with no negative setup or hold slack at either corner and no DRC violation, and predecode was routed whole the same way (+216.7 ps at WC, 27,480 cells). The other units fail as listed below, so the make target fails.
- The micro-op cache (135,704 cells), the micro-op queue (69,611 at 16 entries, 62,903 at 8), the I-cache (68,483 at 128 sets and 2 MSHRs) and the predictor top ``bpu`` (60,936 at the sizes of ``syn/layout_sizes.tsv``) stay past the 40,000 cells that a route run takes here after synthesis, so they were not placed. The queue's cells sit in its write and read crossbars, which do not shrink with depth, and the micro-op cache has no reduction that keeps its tag and pseudo-LRU rules.
- The BTB route run at 2 and 3 ways was killed in detailed routing when it reached 15.8 GB beside three other route runs, so it has no result.
- The micro-BTB unit (``fag``, 16 entries) misses by 15.4 ps at WC after routing, on the input-to-output path from ``recovery_fag_restart_valid`` to ``fag_ftq_alloc_p0``, which the SDC gives 1,000 ps.
- The ITLB misses its unit budget after placement by about 270 to 400 ps on the paths from ``recovery_itlb_ctx`` and the fetch and prefetch VPN inputs through the match to ``itlb_icache_resp_f1`` and ``itlb_icache_pf_resp``, again input-to-output paths with 1,000 ps. A version that registers the context and answers prefetches a cycle later reached only +12.1 ps in synthesis on the fetch path and shifted two campaign tests (``ras_regs_top``, ``uc_parity_backend_apb_data_busy``) off their cover point and sample on seed 1, so it was not kept.
- The route runs used the RTL before this revision's timing changes to ``fag``, ``bpu``, ``recovery``, ``ftq``, ``uop_cache`` and ``uop_queue``, and decode, recovery, ras, rstack, ittage and tage ran with the flow before its hold repair got a larger buffer budget. None of them was run again.
- ``make gate-reset`` and ``make gate-test`` have not run on a synthesized netlist, because no run of this revision kept one to test and the whole netlist is probably too large for Verilator in 6 GiB (the RTL stand-in's C++ build alone took 5.0 GB).
- A micro-op cache hit whose block has a return in its first 4 bytes takes 6 cycles from the redirect when a p3 override at that return comes in the cycle the hit is written to the queue (``make top-seq_indirect_jumps`` and ``make top-redirect_causes_loops``, seed 2 of the plain build), because the override holds the first micro-op and the hit rule keeps only conditional branches out of guess hits. No test that checks the 5-cycle limit runs code with calls and returns, so only the STATS lines of other tests show it.
- An I-cache-hit redirect taken 13 to 17 cycles after an invalidation, behind refetches one every other cycle, reaches rename in up to 12 cycles against 9 (``make top-probe_window_latency``, 11 across two lines in CI's seed 1, and 11, 12 and 10 on seeds 1 to 3 of the plain build), because the probe's tag reads go first once they have waited 14 cycles, to keep the 20-cycle acknowledge. The architecture's bound for this case is 12 cycles, 13 when the first instruction crosses two lines. ``make top-probe_storm_latency``, whose exceptions seldom land there, gives 10 cycles in CI's seed 1 and 9 on seeds 1 to 3 of the plain build. Two attempts let only a redirect's first access go ahead of the probe. Both met 9 cycles, but the first left ``inv_ack_redirect_storm`` without an acknowledge inside a storm, and the second, with denser storms in that test, left ``uc_parity_backend_apb`` and ``uc_parity_backend_apb_data_busy`` without their cover point and recovery sample on CI's seed, so neither was kept.
- An I-cache-hit redirect whose target line is written by a fill while its access is in f1 is replayed and loses 3 cycles, so it would miss the 9 cycles. This was found by reading and no test has reached it. Avoiding it needs the fill data merged into the f2 registers or a set compare on the fill grant, both on the RAM port's late path.
- An I-cache tag recovery took 82 to 85 cycles against 80 with random invalidations added to ``inject_ic_tag_apb`` (``+l2_inv_permille=30`` on seeds 2, 3 and 6 of the plain build, 10 per mille on seed 6 of the coverage build, not a listed test). Whether an invalidation of the line being refilled forces a second L2 round trip, which the sample rule does not exclude, was not analysed.
- ``.ci/run`` has not been measured on a 2-core host.

Failing tests
=============

- ``uc_branch_flip`` runs a loop as three blocks an iteration at 4.0 micro-ops a cycle after its ``beq`` turns not taken, because the BTB stores a taken branch's end as the block's fall-through end. Keeping the fall-through end makes p2 overrides grow blocks past the micro-BTB's branch (see below), and splitting such blocks at the branch instead cost ``uc_spill_touch`` resident micro-op cache lines, so neither is in this revision.
- ``probe_window_latency`` fails on seeds 1 to 3 with I-cache-hit redirects at 10 to 12 cycles, and ``probe_storm_latency`` fails in CI's seed 1 at 10 cycles, the miss listed above. Their entries in ``dv/tests/known_failures.txt`` excuse only 10 to 12 cycles (13 across two lines) and 10 cycles.

Correctness and robustness
==========================

- If both an FTQ start and its copy fail and fetch goes back into the entry without a queue PC, fetch waits there, because two flips in one entry are outside the single-bit model.
- An APB injection never reaches the FTQ start copy, so only the FTQ unit testbench's backdoor flips it.
- Fill writes have no bound under squashes every other cycle, because the accesses of the block a redirect fetches go ahead of a fill in up to 3 cycles after each squash.
- The FTQ presents one error report a cycle, so when two entries fail in one cycle the second is reported only if a later read finds it again.
- An ITLB flip that changes an entry's tag is never found until the entry is replaced or removed, because only a lookup that matches the stored tag checks parity.
- An I-cache read that finds two or more failing ways of one class holds the array reads for up to 7 cycles, because failing ways are reported one a cycle.
- Nothing protects a line in an MSHR line buffer or the f2 registers, and parity finds only an odd number of flipped bits in a word.
- The micro-op cache line's fixed-end bit has no parity, so a flip can make a guess miss or let a guess take a line whose end depends on a prediction.
- PMP regions that govern instruction fetch must cover whole 4 KiB pages, because the ITLB keeps one PMP answer per page.
- An FTQ prediction error found inside a block in the last line below the top of the legal range replaces its end with the window end, past the top, so the first instruction at the top comes as that block's last micro-op (with its fault and full PC) rather than as a block of its own.
- An FTQ read error in the fault block at the top of the legal range restarts prediction at its 48-bit continue address, which wraps to 0 in Bare mode and to the upper half under Sv48, because the FTQ keeps that address in 48 bits and an error at offset 0 gives recovery no block end to check the fall-through with.
- A block that an override grows after part of it was fetched is fetched on from its old end, where predecode counts conditional branches from zero, so the block can pass its third conditional branch at rename. It was seen in about one run in forty with two copies of a random program whose addresses differ only in bits 22 and 30, so that each copy's BTB lookups hit the other's entries. No committed test reaches it. The planned mend takes the instructions and conditional branches before the old end from what the micro-op queue has written of the block.
- Predecode keeps up to 8 squash points, a bound that an assertion checks (``a_cut_room``) but no proof shows. A point lasts only while the I-cache holds an access of its entry or an older one, which is at most 4 blocks in the fetch queue and 2 accesses in its output queue, and one block can hold more than one point (a p2 override that extends it and a p3 override that shortens it leave two before its refetch is issued, found by reading), so reading alone does not keep the count within 8. The ``seq_``, ``redirect_`` and ``uc_`` top-level tests held at most 4 on seeds 1 to 3 (``STATS predecode squash points``).
- The filter's purge mark for the access it presents survives a squash that removes that access, so the next access presented is counted as purged and its block is not built. This costs a build, never a wrong line, and was found by reading.
- An extending cut whose offset lies past the fetch pointer's begin offset in the same entry could let the refetch carry that entry's own squash point, be cut there and leave predecode waiting for an access that never comes. This was found by reading and has not been run.
- A fetch that finds its line still waiting in an MSHR for the install marks it not installed, so that block is not built into the micro-op cache.
- A micro-op cache touch reaches the I-cache pseudo-LRU two cycles after the hit, so a way refilled in between is made young instead.
- An error reported while the previous record of its class is still valid keeps only ``OVERFLOW``, so its location is lost, as the register map specifies.
- After a micro-op cache hit that crosses a line, the I-cache issues a cycle behind the micro-op cache until the FTQ leaves a gap, because the registered take arrives after the second access has issued, so the first micro-op cache miss after such a run reaches predecode a cycle later. ``uc_spill_touch``, which mixes hits and overrides, delivers 4.20 micro-ops a cycle on seed 1 against 4.24 with a take in the decision cycle.

Prediction accuracy
===================

- After a change of working set, old micro-BTB entries stay protected for up to two epochs (1,024 refused installs), and a p2 hit in the cycle the victim is chosen can still lose its entry.
- The micro-BTB tag leaves out the fetch context, so after a context change it may predict another address space's block until p2 overrides it.
- The refetch of a block that an override grew assumes the most instructions that fit before its old end, capped at seven, so a block whose first part already held eight instructions reaches rename with a ninth. This was seen with the aliased programs above when an override grew a whole micro-op cache line of eight in the cycles around its write to the queue, which the micro-op cache's fixed-end rule does not hold at that timing. No committed test reaches it. A block grown from offset 14 or later with fewer than eight before also ends after its first instruction past the old end and is corrected.
- A micro-op cache block that an override ends inside one of its 32-bit instructions is corrected to end after that instruction not taken, also when it is a direct jump, which then costs a back-end mispredict (found by reading), because the correction is formed from the lane's offset and size only.
- A micro-op cache hit whose fixed end a squash lets grow while the block is in u1 or u2 is refused and delivered through the decode path, so it costs that block the I-cache path's latency. Only an aliased BTB entry grows such a block.
- A BTB update writes the place its metadata names without reading it again, so a row that changed since the lookup can lose a block or briefly hold it in two ways.
- A level-2 hit that arrives while the BTB's own write waits is not promoted, so it is answered at p3 again.
- Only the first failing way of a BTB lookup is reported, and errors found by the victim-row read are neither reported nor cleared.
- BTB tag bits above 21 enter through an 8-bit hash, so blocks can alias at the cost of a misprediction.
- A conditional branch enters the BTB only once it has been taken or mispredicted, because the update knows only the last instruction's target and a slot-0 branch already held.
- Returns after a redirect to a call that only level 2 predicts were seen predicted to a wrong target in one program layout (not analysed).
- Blocks that start in the last 64 bytes below the top of the legal range take no micro-BTB or main-predictor answer, so a taken branch there is mispredicted every time, while the predictor top still applies its own p2 answer to the history and return stack.
- Predicted targets and return addresses are kept in 48 bits, so one past the top of the legal range is predicted as its wrapped address and costs a back-end mispredict.
- A tight loop sees one back-end mispredict in its third iteration (``make top-bank_loop``), because its first commit-time update lands after several predicted iterations.
- TAGE rows are written back from the copy read at prediction, so an update of the same row by another block in between is lost.
- A failed TAGE allocation clears only the next table's usefulness bit, one update cleans only the lowest failing tagged row, and ITTAGE has no confidence counter, because the metadata holds one row image.
- A predictor update that meets a p0 read of its own bank is ruled out by the predictor top and caught only by an assertion in TAGE.
- The history slice that the predictor top keeps in the FTQ is handed back but not read by TAGE or ITTAGE, so those FTQ bits are spent for nothing.
- The return-stack checkpoint holds the top pointer and top entry only, so entries below the top that a wrong path overwrote are not repaired.
- A predictor update that must be kept (a mispredict allocation or a level-2 promotion) is still dropped when the 8-record update queue is full, because the commit port has no ready. Commits that each need a BTB write fill the queue when they arrive faster than the BTB takes them, for example one a cycle while the BTB's own writes let it take one every other cycle, and the cost is a repeated misprediction. Holding the FTQ's release of committed entries on a registered room flag of the queue would avoid it, but is not built.
- A redirect that arrives while more than 4 update records wait loses a cycle.
- The per-entry update note has parity but no error report, so a failing note silently skips that block's update.
- After a fetch-side correction and a taken p3 override of the same entry, the correction's checkpoint repair wins over p3's history bit.
- A micro-op cache block cut by a squash reports no block facts to the FTQ, and the join's 4-entry facts queue drops its oldest entry when full.
- A guess lookup rejects a line that ended just before a third conditional branch, because the line does not record why it ended.
- The micro-op cache's guess lookup still refuses a line with a conditional branch that ends at or before byte 4, a rule made for a queue hold on p3 overrides that the queue no longer has, so it may cost guess hits (not measured).
- A completed build waits at most 4 cycles for a write slot, but the bound restarts at every squash, so frequent squashes can put a build write off.

Timing and layout
=================

- The whole-design run reports only the ten worst endpoints and the worst path into each unit, so the timing of the micro-BTB's replacement logic, the I-cache's probe priority, touch inputs, purge compares, redirect-block mark and per-way stale compare, the filter's same-cycle take in predecode's cut enable, the retiring of predecode's squash points, predecode's record of an ended block, the FTQ's and ITLB's parity checks, the queue's squash compare on its rename lanes, recovery's compare of every override with the micro-op cache's fixed-end record, and the top-of-range checks was not read on its own.
- The BTB uses 32 ``fakeram_256x128`` macros, one per way, bank and level, where about 12 of 256x256 were planned, so about 19% of each word is unused.
- The I-cache tag word is 65 bits and takes two 256x34 macros a way, where one 256x64 macro a way was planned.
- The FTQ places 17 ``fakeregfile_32x46`` macros for slices below the macro threshold, whose area and placement have not been looked at.

Verification gaps
=================

- Several campaign tests give no recovery sample or miss a cover point on some seeds or builds, because their errors are few or land where no sample opens: ``inject_ic_tag_apb`` (seeds 2 and 3 of the plain build, 5 of the coverage build), ``inject_ic_tag_backdoor`` (seed 5 of the coverage build), ``uc_parity_backend_apb_data_busy`` (seed 5 of the plain build), ``ras_regs_top`` (``write_meets_report_ce_count`` on seed 5 of the plain build), and, from earlier runs not repeated on this revision, ``inject_uq_backdoor``, ``uc_parity_backend_apb_data``, ``uc_parity_override_apb_data`` (seed 2) and ``pred_parity_indirect`` (seed 5). Seeds 1 to 6 of both builds were run for the first four only.
- ``itlb_inject_backdoor`` on priv_sv48 with seed 1 of the plain build times one ITLB sample at 101 cycles against the limit of 80. The error was reported at cycle 1,899 and the walk of its page answered at cycle 1,919, but the program had left the page, so the sample ran on to the next call into it at cycle 1,998. The lookup that found the error was probably on a path that a squash removed, which the ITLB sample rule does not recognize (not analysed further).
- ``uc_parity_override_apb`` misses ``uc_tag_error_with_frontend_squash`` with seeds 3 and 4 of the plain build (seeds 1, 2 and 5 pass). The L2 model aims most invalidations at recently filled lines, so at 80 per mille 20 of the 23 injected lines were purged before any lookup of their set, and only 2 errors were found.
- A planted micro-op cache error that no report follows within 500 cycles of a lookup of its line is counted as lost rather than failed, because a squash can take that lookup away before the check, so a missed check would only show as a low report count in the ``STATS micro-op cache parity`` line.
- ``ras_regs_top`` times no recovery samples, because its register checks turn the campaign off.
- A micro-op cache refetch or an extending correction comes within a few fetches of its block's own fetch, so at the top level only a queue parity restart moves fetch back into an entry outside the last 8 blocks handed to fetch. ``ftq_move_start_old`` therefore uses queue restarts, whose moves also carry the queue's PC.
- On kernel_mixed every entry that ``ftq_move_start_first`` flipped also had its predecessor released (46 to 49 flips a run on seeds 1 to 3 of both builds), because the set-up waits for the block's micro-op cache line to be built, and by then the block before it has committed. Only kernel_norvc gives first entries whose predecessor is still held (18 to 21 a run).
- An I-cache error found by a fetch of another line of the same set opens a sample that ends on that line's own refill, because the sample rule keys on the set.
- A committed FTQ entry counts as delivered for 6 cycles after its commit, so an error in a new block at that index within those cycles counts as refetching nothing.
- The queue unit testbench keeps its squashes away from discards, requests and armed injections, so those meetings are checked at the top level only, and the queue proof assumes no lane is formed again.
- The micro-op cache unit testbench drives ``recovery_uc_continue`` low only for a squash at the end of a block held in the output register, so a cut block's last-lane end mark is checked at the top level only.
- The micro-op cache unit testbench places no squash inside an entry while its lookup is in u1, because there the unit starts a build and the testbench's model does not, and the document reads either way.
- The predecode unit testbench ties ``recovery_predecode_cut_valid`` and the micro-op cache take low and has no FTQ lap, and its checker forgets ended blocks once predecode is empty. Only the directed squash point cases (``tb_lth_predecode_cut``) drive a take.
- The I-cache touch case times its touches from the design's own install and hit signals and names one set for both touches, where a real spill touch is always the next set.
- The clear of history and return stack on a failing FTQ checkpoint is checked in the FTQ unit test only up to the flagged restore.
- The queue's order check tells a squash one FTQ length away apart by the expected block's cut bit, because it has no pointer to the FTQ head.
- ``lth_bpu`` has no mutant rows, and only ``lth_bpu_repair`` of its parts has a unit testbench.
- Murphi traces 3 and 4 (a fence.i or an invalidation in a fill's install cycle) are reached only by random traffic, and trace 1 cannot happen here (an assertion checks it).
- The gate-level test runs only ``seq_*`` tests, because the port-only testbench leaves out every check that reads the design's internals, and the macro models return random data rather than X after a cycle without a read.
- Mutant M15 (reset value of the probe's compare-valid flop) survives and is waived: eqy reports it equivalent, but it also reports a control mutant equivalent that changes behaviour after reset, so it does not check reset values and proves nothing here.
- The queue unit testbench's random squashes never cut an entry that has a lane in the output lanes, so a lane marked in place and a counted lane formed again are each covered by one directed case, and how often top-level runs reach them was not measured.
- ``inject_ubtb_apb`` and the forced injections of ``pred_parity`` flip only the first 48 bits of a micro-BTB word, which are next-address bits, so only ``ubtb_tag_flips`` flips micro-BTB tags. Drawing from the whole word left ``inject_ubtb_apb`` without ``ubtb_error_on_wrong_path`` on seed 3, because most flipped tags are never looked up.
- A listed known failure is held only to the bound its pattern states (at least 2.20 and 2.30 micro-ops a cycle for kernel_alu and kernel_mixed in ``delivery_upc``, at most 3.499 and 3.299 cycles per taken branch in ``override_budget``, 10 cycles in ``probe_storm_latency`` and 12 (13 across two lines) in ``probe_window_latency``), so a smaller loss does not fail CI, and ``uc_branch_flip`` is held to its error's kind only.
- No committed top-level test runs a 32-bit instruction across the top of the legal range (the I-cache fault of the line past the top and the queue's end mark across an extending correction's point). It was run only with a program that is not in the repository, and the I-cache unit testbench cannot reach the top because its TLB model covers 64 pages from VPN 0x10.
- The rewrite check of ``inv_rewrite_purge`` and ``inv_rewrite_alias`` accepts each halfword of a micro-op from any version still allowed, so a micro-op that joins two versions inside one line passes, and rename is checked only after a redirect, because the ports do not show when a block's fetch started. The sweep every 4 cycles is what finds the stale lines.
- Both rewrite tests reach a held access that passes a purge only with stubs that compete for the functions' I-cache sets and with rewrites aimed at the line filled last (``+rewrite_follow_fill``). Without those, seeds 1 to 3 passed on the design without the fix, and with them ``inv_rewrite_alias`` still passed on seed 2.
- The ``addr_top_*`` programs end their code exactly at the top of the range, so a 32-bit instruction whose second half lies past the top is not tested, and the Bare case has no code at physical address 0 to be fetched by a wrapped address.
- ``uc_alias_override_cut`` reaches an override that ends a micro-op cache block inside a lane in the cycle that lane is written only 1 to 4 times a run (``uc_override_end_inside_insn_written``), so the test does not require it.
- ``loop_exception_resync`` reached the lost block only after 5,000 to 6,200 exceptions on seeds 1 to 3 of the design without the fix, so another seed or program could pass a faulty design, and ``probe_window_latency`` finds a redirect above 9 cycles in only 1 to 5 of about 420 I-cache samples a seed (seeds 1 to 3 of the plain build), so a seed can pass without reaching the worst case.
- ``fill_storm_latency`` aims its closing exceptions at the set of a fill whose beats the L2 model will send within 6 cycles, and reads the I-cache tags through the backdoor so that a target evicted by a wrong-path fill gives no sample. Only 121 to 141 of its 307 to 326 I-cache samples a seed are aimed (seeds 1 to 3 of the plain build), and a sample with a walk outstanding is dropped.
- Predecode keeps a block ended after a correction or a fetch fault ends it, and no directed case has a fetch fault end a grown block. Ends that match the prediction are not kept, because no refetch of such a block can follow (by reading, not tested).
- The cover point ``override_grows_past_eighth`` of ``btb_alias_grown_end`` counts the growth past an eighth instruction, which also happens in runs that pass without the predecode fix, and not the growth past a jump, which the test also reaches. The test's random invalidations and its second program were chosen by sweeping seeds until the design without the fix failed.
- ``btb_set_commit_burst`` checks that ``DROP_COUNT`` equals the drop pulses seen at the register bank's input, not that each drop was allowed. The full-queue rule is checked only by ``a_keep_dropped_only_when_full``.
- ``uc_parity_backend_apb`` meets a back-end redirect with a tag check only 1 to 5 times a run (once on seed 2 of the plain build), because kernel_norvc writes the micro-op cache rarely, so only 12 to 16 errors are planted a run, and its refetch is asked for a cycle ahead of a predicted lookup that is sometimes not the one that comes.
- The exceptions into a loop rewind the trace to an earlier pass, so no check that depends on architectural register values can run beside them.
- The 16-entry queue proof takes 20 to 40 minutes and runs only in ``dv/formal/run.sh long``, so CI proves the queue at 8 entries, and it was not run on this revision.
