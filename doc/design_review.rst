=============
Design review
=============

The architecture was reviewed before design work by reviewers who had no
part in it and who read only the requirements and the plan. They worked
concrete cases through it and reported faults they could show. The first
table keeps their findings and the fixes now in the architecture. The
second holds cases from a second reading of the plan against the
requirements, in which nothing was run. The last column names the test or
run that covers each fix, or says that none exists yet.

Plan review
===========

.. list-table::
   :header-rows: 1
   :widths: 5 35 8 30 22

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - R1
     - A 12-instruction loop of mixed 16- and 32-bit code put 10 or 11
       instructions in the first 32 bytes, so head and tail micro-op cache
       lines took three cycles for 12 micro-ops (4.0 a cycle) and halved
       the cache's capacity.
     - High
     - A fetch block holds at most 8 instructions, so one block is one
       micro-op cache line and a 12-instruction body is 8 + 4.
     - Predecode unit test and every top-level trace test. The delivery
       figure is measured by ``make top-delivery_upc`` and misses its target
       until the micro-op cache exists.
   * - R2
     - A block built while its ``beq`` at +8 was predicted taken is later
       predicted not taken; the tag still matches, masking can only
       shorten the line, and the instructions after the branch are never
       delivered.
     - High
     - Each line records the end it covers, and a lookup hits only when the
       predicted end is at or before it.
     - Micro-op cache unit test (hits and misses against the covered end),
       and every top-level test, whose trace check would see the missing
       instructions.
   * - R3
     - Checkpoints written at p0 miss the p2 effects of the two blocks
       ahead, so an override or mispredict in them loses a return address
       and history.
     - Medium
     - p2 writes the checkpoint and update metadata for every block through
       its own FTQ write port.
     - FTQ unit test (p2 write port, checkpoint restore), and every
       top-level test with the predictors on, among them the
       ``redirect_causes_*`` tests and ``rstack_overflow``, whose returns
       after a mispredict are predicted again from the repaired stack.
   * - R4
     - In a streaming loop prediction reads the one-port predictor arrays
       every cycle, so commit updates never get a slot and mispredict
       allocations are dropped.
     - Medium
     - Two banks by a low index bit, an update buffer, and prediction gives
       up a cycle when the buffer passes half full.
     - ``predict_kernel_*`` top-level tests (no back-end mispredict after
       the second pass, so mispredict updates are taken).
       ``btb_set_commit_burst`` checks ``DROP_COUNT`` against the drops
       seen when commits that each need a BTB write fill the buffer.
   * - R5
     - A cold one-block loop builds about eight copies of one block into one
       set before the first build is written, and two ways then hit at
       once; a tag read-modify-write race can leave a stale tag valid.
     - High
     - Builds in flight are matched by start address, tags sit in per-way
       1R1W register files, and an assertion checks that a lookup hits at
       most one way.
     - Micro-op cache unit test (duplicate builds in flight, tag already
       present) and the checker's one-way-hit assertion.
   * - R6
     - A loop streams from the micro-op cache, its I-cache lines age in the
       pseudo-LRU, fills evict them and inclusion purges the loop again and
       again.
     - Medium
     - A micro-op cache hit updates the I-cache pseudo-LRU of the lines it
       was built from.
     - The touch outputs of every hit reach the I-cache pseudo-LRU for
       the start and spill lines, and the I-cache unit testbench checks
       touches that meet a fill or a hit in one set. ``uc_spill_touch``
       counts the lines that a loop streaming from the micro-op cache loses
       while fills from other code run, and ``delivery_upc`` streams its
       kernels with fills and prefetches going on.
   * - R7
     - The first block after a redirect is delivered with the micro-BTB's
       prediction before p3 changes it, and the back end follows a stale
       prediction.
     - High
     - An override is a redirect at the changed instruction, and a block's
       micro-ops never reach rename before it has passed p3 (assertion).
     - Assertion ``a_p3_three_cycles`` in the fetch address checker, the
       FTQ unit test's directed override cases, and every top-level test
       with the predictors on, where p2 and p3 overrides cut blocks whose
       line accesses are in flight.
   * - R8
     - A 12-micro-op block in head and tail lines: the head is written,
       the tail fails parity, and micro-ops 0 to 7 appear twice.
     - High
     - Removed with R1: one block is one line, checked before any of its
       micro-ops is written.
     - Micro-op cache unit test (tag and data parity errors, the line
       invalidated before any micro-op leaves).
   * - R9
     - A queue parity error re-predicted from the failing micro-op into a
       new entry, so no micro-op of the old entry carried end-of-block and
       the FTQ filled for good.
     - High
     - The restart point is the FTQ index and offset after the last
       micro-op delivered, and nothing is predicted again.
     - Queue unit test: parity errors by injection and by backdoor flips
       reach the output lanes, are never offered to rename and restart
       delivery at the point after the last micro-op taken, with rename
       stalled or taking part of the lanes. Predecode unit test: the
       rewound fetch counts the instructions before the point.
   * - R10
     - A prefetch of line X is outstanding, an invalidation of X marks the
       MSHR, a fence.i redirects into X, and the new miss attaches to the
       marked MSHR and delivers the old instruction.
     - High
     - Only a fetch waiting before the mark takes a marked MSHR's data. A
       later miss takes another MSHR or waits, and sends a fresh request.
     - Murphi models (``make model``, including the planted fault), the
       I-cache unit test's directed late-miss case, and the top-level
       ``fence_i_fill`` test.
   * - R11
     - An M-mode fetch fills a Bare identity ITLB entry, ``mret`` drops to
       S with Bare ``satp``, and S executes where PMP denies it.
     - High
     - Bare entries are tagged M or S/U and every L2 TLB request carries the
       privilege.
     - ITLB unit test, and the top-level ``pmp_bare`` test.
   * - R12
     - A micro-BTB holding only taken branches lets p0 guess start+32 for
       every other block, and the p2 override caps delivery near 4.5 a
       cycle.
     - High
     - The micro-BTB also holds blocks whose fall-through is not start+32,
       and the overrides may cost at most 0.18 cycles per taken branch.
     - ``predict_kernel_*``, ``delivery_upc`` and ``override_budget``
       top-level tests. ``override_budget`` fails on kernel_alu and
       kernel_mixed, whose blocks outnumber the micro-BTB's 64 entries.
   * - R13
     - I-cache data fills eight 256x256 macros with no room for parity, a
       37-bit tag does not fit a 34-bit macro, and micro-op cache tags
       need a read-modify-write per build.
     - Medium
     - Each way's 64-bit tag macro also holds the line's 16 data parity
       bits, and micro-op cache tags sit in one 64x64 register file per
       way.
     - I-cache unit test, whose backdoor flips and injections of tag and
       data parity bits are found, reported and refetched, and ``make
       synth-uop_cache``, which maps the micro-op cache tags onto eight
       ``fakeregfile_64x64``.
   * - R14
     - The flop arrays exceed the layout flow: the queue alone is about
       100,000 cells and the block about 200,000.
     - Medium
     - Queue entries carry FTQ index, offset and size, PCs are formed at
       the output, the queue is 8 banks with rotated lanes, FTQ checkpoints
       and metadata go to 1R1W macros, and layout runs unit by unit.
     - Queue and FTQ unit tests. Layout not run yet.
   * - R15
     - The I-cache redirect path is 8 cycles, not 7, and 9 when the first
       instruction straddles two lines.
     - Medium
     - The latency budget says so, and no stage may be added to either
       path.
     - Top-level ``redirect_latency`` test: 8 cycles on every sample.

Second reading
==============

.. list-table::
   :header-rows: 1
   :widths: 5 35 8 30 22

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - S1
     - A queue parity restart and a p2 override in one cycle: the restart
       wins, keeps the FTQ and predicts nothing again, so the override is
       lost and code after a wrongly predicted target commits.
     - High
     - The queue restart is not arbitrated against the p2 and p3
       overrides. Both take effect in the same cycle.
     - FTQ unit test, directed case with a queue restart and a p2
       override in one cycle (passes). Queue unit test: a failing
       micro-op meets a squash in its own cycle and in the cycle of its
       request, the older point wins, and the error is reported either
       way.
   * - S2
     - A completed micro-op cache build waits behind lookups across an
       SFENCE.VMA and is then written, so a later hit runs code of the old
       translation.
     - High
     - Fence.i and SFENCE.VMA cancel every build being collected or
       waiting, including a write in the same cycle.
     - Micro-op cache unit test (clears aimed at a waiting build and at a
       build write in the same cycle), and the ``fence_i_fill`` and
       ``sfence_pending_miss_*`` top-level tests with the micro-op cache
       connected, whose line sweep compares every valid line with memory.
   * - S3
     - A bit of an FTQ start address flips after the fetch read, so the
       queue's output stage forms wrong PCs for the rest of the block and
       no restart point can repair it.
     - High
     - Check the start and next addresses at dequeue, keep the PC of the
       next undelivered instruction at the output, and on an error cut the
       entry there and restart prediction from that PC.
     - Both halves are built. FTQ half: the start and prediction of every
       address port are checked and ``error`` is set in the same cycle (FTQ
       unit test, random injections against the model). Queue half: queue
       unit test, FTQ error flags on the address table read at the output,
       the micro-op withheld, the request with the PC after the last
       micro-op taken, and back-end redirects that move that PC to their
       target. An error inside an entry whose earlier micro-ops were
       offered only delivers again, so the entry keeps its end of block,
       and the FTQ checks and repairs the entry when fetch reads it again.
       The restart carries the queue's PC, from which the FTQ rebuilds a
       failing start when its second copy fails too (FTQ unit test cases
       ``rewind_queue_start_mid_block`` and ``rewind_queue_start_at_entry``).
       Recovery unit test: the request cuts the entry, predicts from that
       PC and drops an override of the same cycle. Top level:
       ``ftq_queued_start`` and ``inject_ftq_backdoor``.
   * - S4
     - An exception in the middle of a block cuts the entry after
       instructions that already committed, so the back end has no event
       on which to commit it and entries leak; a fence.i at offset 0 drops
       its own entry although it commits.
     - High
     - Every entry with a committed instruction is committed exactly once,
       with or after the redirect if need be, and fence.i and SFENCE.VMA cut
       after the instruction.
     - FTQ unit test, directed cases of 40 truncated entries in a row
       (passes), and the top-level redirect tests.
   * - S5
     - The first block after a redirect is not in the micro-BTB, so p0
       guesses its end, the micro-op cache misses on the end compare, and
       an override at p2 squashes the first instruction. Both redirect
       latency targets are missed.
     - High
     - An override corrects the entry in place and squashes only what is
       younger than the changed instruction. When no predictor has an
       entry for the block (the FTQ's guess flag), the micro-op cache
       line's covered end sets the block end, for lines whose end does not
       depend on a prediction (N6).
     - FTQ unit test, directed case of an override of the first block
       after a redirect, and a check of the guess flag on every f0 request.
       Micro-op cache unit test (guess hits on lines of eight micro-ops and
       on lines ending at a direct jump). The top-level
       ``redirect_latency`` test, whose refetch redirects start blocks the
       micro-BTB has never seen, now has micro-op cache samples on
       ``kernel_alu``. No top-level test aims at a redirect to a block in
       the micro-op cache but not in the micro-BTB yet.
   * - S6
     - Updates that all need the bank prediction is reading halve the
       prediction rate on a steady loop, giving 3.0 micro-ops a cycle.
     - Medium
     - Updates that leave the arrays unchanged are not queued. Prediction
       stalls while the buffer is past half full, and other updates are
       dropped on a collision when it is half full. A full buffer drops
       any update.
     - ``make top-bank_loop``: a 12-instruction loop with both blocks in
       one bank gives up no prediction cycle to updates.

Review of the predictors and the micro-op cache
===============================================

The prediction units and the micro-op cache, with the block rule of two
conditional branches, were reviewed the same way once their documents
existed, by a reviewer who had no part in them and read only the
requirements and the documents. Nothing was run for this review. The micro-op
cache was then taken out of the top level, so the rows about its wiring
stay open until it is connected again.

.. list-table::
   :header-rows: 1
   :widths: 5 35 8 30 22

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - N1
     - A hitting line sets ``end_of_block`` on its last micro-op at u2, and
       an override at p2 or p3 then cuts or extends the block, so the entry
       reaches rename with no end mark or with two.
     - High
     - The queue forms the end mark and the predicted next PC at its output
       from the FTQ entry's end offset, and the FTQ's address table passes a
       cut's new end in the squash cycle. A faulting micro-op keeps its own
       mark. A micro-op cache block cut by a squash that ends its entry
       carries the mark on its last kept lane, which the queue's write
       order needs. A cut micro-op cache block still reports no block
       facts.
     - Micro-op queue unit test, whose cuts move the end onto lanes already
       written (it fails with the mark taken from the lane), the block
       check of every top-level test, and ``redirect_latency`` on
       ``kernel_norvc`` with seed 2, which failed the queue's order
       assertion before the last-lane mark.
   * - N2
     - The micro-op cache writes its correction into the FTQ a cycle before
       recovery takes it, and an older queue restart in that cycle drops the
       squash, so blocks from the old fall-through path commit.
     - High
     - The micro-op cache no longer writes the FTQ. Its correction reaches
       recovery in the load cycle and goes into the FTQ only through
       recovery's cut. A source that wins the cycle instead squashes the
       block, whose next delivery raises the correction again.
     - ``uc_parity_redirect`` and every top-level test with the predictors
       on. No test was run with the old direct write.
   * - N3
     - A micro-op cache refetch is ranked as a queue restart above an older
       fetch-side correction of the block before it, and eight
       instructions are skipped.
     - High
     - Recovery ranks a queue restart or refetch against a fetch-side
       correction by position, and an older correction squashes the
       refetched block too.
     - ``uc_parity_redirect``, which flips stored bits while
       ``kernel_norvc`` streams with refetches (seeds 1 to 4 pass). It also
       passes on seeds 1 and 2 with the ranking taken out, so no run shows
       the fault yet.
   * - N4
     - A build records its I-cache set and way only when the access leaves
       f2, so an invalidation of that line while the access is held at f2
       is missed and a stale line becomes valid.
     - High
     - The filter in front of predecode matches purges against the access
       it presents, and against purges of the cycle before, and clears the
       access's installed flag on the micro-op cache's copy, so the build is
       dropped.
     - The line sweep of ``inv_random``, ``inv_self_modify`` and
       ``inv_cross_modify``. No run was shown to fail without the fix.
   * - N5
     - A purge in the cycle of a build write does not cancel the write.
     - High
     - The build drops a slot in the cycle a purge names its start or spill
       line, and the drop cancels a write of that slot in the same cycle.
       The unit already worked this way. Its document now says so, and the
       checker asserts it.
     - The checker's ``a_purge_cancels_write`` in the micro-op cache unit
       test and every top-level test. No run fails without a fix, because
       the fault was in the document only.
   * - N6
     - The guess flag set from p0's default prediction pins a loop into
       three blocks when a line was built with a taken branch.
     - Medium
     - The guess flag means that no predictor that has answered knows the
       block. It is set at p0 on a micro-BTB miss and cleared by a p2 or p3
       answer from a BTB hit. A guess takes only a line of eight micro-ops
       or one that ends at a direct jump. A line that ended at a
       conditional branch, an indirect jump or before a branch it had no
       slot for misses as a guess and is built again, so the loop of the
       case is rebuilt as one 8-instruction block.
     - Micro-op cache unit test (cover points for guess lookups on every
       end kind, with the model's hit rule) and the FTQ unit test.
   * - N7
     - On a micro-BTB miss the micro-op cache's not-taken correction undoes
       p2's correct taken prediction, and its FTQ write meets p2's in one
       cycle.
     - Medium
     - The micro-op cache does not write the FTQ, and recovery takes its
       correction and a p2 or p3 override by position, the older point
       first. A guess correction carries the line's end, and for a direct
       jump the target computed from the instruction. Otherwise its
       not-taken direction is marked as yielding and loses a tie with an
       override at the same point. A p3 override a cycle later that ends
       past the corrected end, or repeats the correction, is dropped.
     - Recovery unit test (directed cases of ties, older and younger
       override points, and p3 overrides after a correction), the micro-op
       cache unit test (yield flag against its model, squashes that cut a
       guess hit or meet it at its end), and every top-level test with the
       predictors on.
   * - N8
     - The first TAGE lookup after a redirect indexes with the history
       before repair, because the checkpoint comes from the FTQ a cycle
       later.
     - Medium
     - The repaired history (checkpoint and the cut block's bits) is passed
       to the p0 hashes of TAGE and the indirect predictor in the restart
       cycle, and the register takes it at the end of that cycle. The slot
       note is read a cycle early, with the checkpoint, so the path fits
       the cycle and no stage is added.
     - TAGE unit test (a lookup in every repair cycle indexes with the
       repaired history), ``a_lookup_hist_register`` and
       ``a_lookup_hist_repaired`` in every TAGE simulation, and
       ``make top-redirect_latency``.
   * - N9
     - With both blocks of a loop in one micro-op cache set, lookups take
       every cycle and a completed build is never written.
     - Medium
     - After 4 cycles of waiting, the micro-op cache holds its lookup ready
       low until the write is done.
     - The checker's ``a_write_wait_bounded`` in every top-level test. It
       fails without the fix in ``seq_bank_loop``, ``seq_kernel_norvc`` and
       ``seq_loops_calls``.
   * - N10
     - The I-cache still looks up every block the micro-op cache takes, so
       a block that crosses a line holds both paths for two cycles and
       delivery falls to 4.0 a cycle.
     - Medium
     - The take pulse drops a taken block's second I-cache access when it
       has not left the fetch queue, so the block costs the I-cache one
       cycle. The first access is still made, because the micro-op cache
       decides a cycle after it starts.
     - ``delivery_upc`` on ``kernel_norvc``, 5.75 micro-ops a cycle with the
       fix and 4.42 without.
   * - N11
     - The block rule was stated three ways that disagreed, among them
       that a valid slot 1 is always the block's last instruction.
     - Medium
     - One rule in the interface specification and the architecture: a
       block ends just before its third conditional branch, whatever was
       predicted, and predecode applies it.
     - Predecode unit test and the reference model's fetch-block check in
       every top-level test.
   * - N12
     - A 12-instruction body with three early conditional branches takes
       three blocks, not two.
     - Low
     - The architecture now says so and states the kernels' shape.
     - Documents only.
   * - N13
     - A repair pushes only the redirecting branch's own bit, so a
       not-taken branch in slot 0 before it is lost from the history.
     - Low
     - Each conditional slot that ends at or before the cut block's end
       pushes a bit (0, or the resolved direction for the slot that ends
       there), then a conditional branch the BTB did not know, as p2 would
       have pushed them. An exception pushes nothing for a branch it
       stopped before.
     - ``dv/unit/bpu_repair``, which applies the architecture's examples.

Review of flow control between units
====================================

The handshakes between units were reviewed against the rule in the
architecture's section on flow control, by reading the RTL of this revision
and working cases through it cycle by cycle. The table keeps the faults
that could be shown from the RTL. The first is functional, the others break
the rule.

.. list-table::
   :header-rows: 1
   :widths: 5 35 8 30 22

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - F1
     - In cycle t, p2 gives entry E a later end (offset 32) than the
       micro-BTB did (16). E's micro-op cache hit, masked to 16 with the end
       mark on its lane at 12, reaches the output register in t+1 and waits
       there behind an older decoded block. In t+1 recovery squashes at (E, 16) with the entry
       continuing, and the queue keeps that point to clear the old mark
       when E is written. In t+4 the p2 override of the next entry squashes
       at a younger point and replaces it. The queue then writes E with the
       mark on lane 12, its write order moves past E, and the next entry's
       hit in the output register is written before E's refetched
       micro-ops from 16 on, which reach rename out of program order.
     - High
     - Fixed. The micro-op cache clears the end mark of every kept lane
       of a held block below a squash point that lets its entry continue,
       in u1, u2 and the output register, and a later squash that ends the
       entry at that point marks the kept lane that ends there.
     - The micro-op cache unit testbench holds a grown entry's hit in the
       output register behind an older block and then squashes a younger
       entry, ends the entry at the same point, or continues it further
       (cover points ``COV_GROWN_HELD``, ``COV_GROWN_ENDS`` and
       ``COV_GROWN_TWICE``). Without the fix seeds 1 to 5 fail on the old
       mark leaving the cache. No top-level run has reached the case.
   * - F2
     - In the cycle of a squash, u1's kill compare and the queue's path
       choice form ``uc_icache_take_valid_u1`` and ``uc_ftq_req_ready_u0``.
       They reach the fetch queue's issue select and accept and the FTQ's
       fetch pointer in the same cycle, so the chain that missed timing
       still crosses four units, without its build write end.
     - High
     - Half fixed. The I-cache gets the take from a flop of the micro-op
       cache (``uc_icache_take_valid_u2``) a cycle after the decision. It
       goes ahead with the block until then. The fetch queue then drops the
       block and passes over it at the issue pointer in the same cycle, and
       the lookup drops its accesses in f1 and f2. Redirects keep 5 and 9
       cycles and ``delivery_upc`` keeps 5.76, 5.76 and 5.82 micro-ops a
       cycle. ``uc_ftq_req_ready_u0`` still follows u1's kill compare and
       the path choice to the FTQ's fetch pointer and, through the
       I-cache's request valid, to the fetch queue's accept and issue
       select, because a registered ready costs the 5-cycle redirect.
     - The I-cache unit testbench takes 40% of the blocks that start at
       offset 0, two to four cycles after the I-cache accepted them, and
       lets a taken block's accesses be left out but never reordered or
       handed on later than two line handoffs after the take. Cover points
       show accesses dropped in f1 and f2, issued second accesses and fill
       waits dropped, and taken blocks passed over at the issue pointer,
       and the checker asserts that no access of a taken block issues
       (``a_issue_not_taken``). The micro-op cache unit testbench checks
       the registered take against the model's take of the cycle before.
       ``make top-delivery_upc`` measures the delivery. The remaining path
       shows only in a synthesis run of the whole design.
   * - F3
     - In one cycle the queue's ready lets the u2 block into the micro-op
       cache's output register, its correction goes through the join to
       recovery's arbitration against a p2 override, and
       ``recovery_uq_hold_valid`` then decides which output lanes the queue
       loads. The path leaves the queue and comes back to it through three
       other units.
     - Medium
     - Fixed. Recovery gives the queue no hold. Lanes loaded in the
       override cycle reach rename in the squash cycle. There the queue
       marks the lane that ends where the cut now ends the entry in place,
       from the cut's direction and target, and withdraws and forms again
       an end-of-block lane in front of the point, so no lane reaches rename
       with the old end mark. Withdrawing the newly ending lane as well cost
       a cycle on micro-op cache hits whose first micro-op a p3 override
       ends (7 cycles in ``uc_guess_redirect`` seed 3 and
       ``uc_eob_squash_latency`` seeds 1 to 3).
     - The queue unit testbench's cut-end case (cover point
       ``COV_CUT_END_MARKED``) cuts a block at offset 8 while its three
       lanes wait in the output lanes. Without the fix its lane at offset 4
       is offered without the end mark on seed 1, and the queue's checker
       (``a_no_missing_end``) fires.
   * - F4
     - In the cycle recovery's cut reaches the FTQ,
       ``ftq_fag_alloc_ready`` is formed from the tail the cut leaves, and
       p0's fire, the FTQ write and the bypass to f0 follow it. In the same
       cycle the fetch queue counts only the blocks that survive the squash
       for ``icache_ftq_req_ready_f0``, which also gates the micro-op
       cache's request.
     - Medium
     - Fixed for the FTQ. ``ftq_fag_alloc_ready`` is a flop, set from the
       FTQ's pointers after the cycle's allocation and release and from the
       cut that recovery announces for the next cycle, so it is exact in the
       cut cycle. A flop set from the pointers alone cost the first block
       after a redirect into a full FTQ one cycle. The fetch queue's ready is
       unchanged. A fetch queue ready formed from its pointers alone was
       simulated on seeds 1 to 3. It gave 6-cycle micro-op cache hits in
       ``redirect_latency``, ``redirect_latency_uc`` and
       ``uc_guess_redirect`` and I-cache hits a cycle over the limit in
       ``redirect_latency`` and ``redirect_latency_traffic``, so it was not
       kept.
     - The FTQ unit testbench's ``truncated_entry_commits`` case redirects
       into a full FTQ and expects the next block in the cut cycle. It fails
       with the pointer-only flop, as do ``redirect_latency``,
       ``redirect_latency_traffic`` and ``redirect_latency_uc`` on seeds 1
       to 3 and ``uc_guess_redirect`` on seed 1, each one cycle over its
       limit (9 cycles on an I-cache hit, 6 on a micro-op cache hit). The
       FTQ's checker asserts that every cut was announced
       (``a_cut_announced``).

Faults found after integration
==============================

These faults were found by the top-level tests or by reading the RTL once
the units ran together. Each was fixed with a test that fails without the
fix.

.. list-table::
   :header-rows: 1
   :widths: 5 35 8 30 22

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - C1
     - A squash lands in an entry in the cycle the micro-op cache takes
       that block. Predecode keeps a cut point for the squash, the block
       never reaches predecode, and when the FTQ pointer comes round the
       point cuts an unrelated block. Seen as the block at 0x80000d54
       delivered where the path goes on at 0x80000d48, with the block
       before it missing its ``end_of_block``.
     - High
     - Predecode keeps no point for a squash in an entry that the micro-op
       cache takes in the same cycle, and retires the points of every
       entry the cache takes later (``uc_predecode_take_valid``). The
       predecode checker asserts that a taken block leaves no point
       (``a_no_point_of_taken_block``).
     - ``uc_parity_backend_apb_data_busy`` (seeds 1 to 5 of both
       builds), the predecode unit case ``tb_lth_predecode_cut``.
   * - C2
     - Two cuts at one point in consecutive cycles leave the micro-op
       queue's kept PC at the first cut's target, so its FTQ-field request
       carries the wrong address.
     - High
     - The queue moves its kept PC on every cut that does not continue
       its entry, whatever the cut's delivery-only flag, so the later cut
       sets it.
     - A directed case of the queue unit testbench,
       ``redirect_pair_same_point`` and ``redirect_pair_ftq_backdoor``.
   * - C3
     - An FTQ start that fails parity when fetch moves back into its
       entry, and whose predecessor is released or did not name it, has no
       trusted restart address, so fetch waits there and the core hangs
       when nothing else redirects.
     - High
     - Every entry keeps a second copy of its start with its own parity,
       and fetch restarts from the copy.
     - The FTQ unit testbench, ``ftq_move_start_any``, ``_old``,
       ``_released`` and ``_first``, which force each case.
   * - C4
     - From random initial state the micro-op cache checker's
       ``a_quiet_in_reset`` fired at cycle 5 on seed 7, because the
       checkers started their reset-quiet checks from an uninitialized
       flag.
     - Low
     - Every checker sets its reset flag on the falling edge of reset, and
       the testbench starts the reset synchronizer high, so the
       synchronized reset falls before the first clock edge.
     - Every top-level test runs from random initial state. A first-edge
       check fails ``seq_rv32only`` on seeds 3, 4 and 6 without the start
       value.
   * - C5
     - Every squash while an L2 invalidation waits pushed its probe back,
       so back-to-back redirects held the acknowledge off for as long as
       they lasted.
     - Medium
     - A probe that has waited 14 cycles goes ahead of a redirect's first
       access, which bounds the acknowledge at 20 cycles
       (``doc/interface.rst``).
     - ``inv_ack_redirect_storm``, with a back-end redirect every other
       cycle while invalidations arrive (20 cycles at most).
   * - C6
     - A squash behind an end-of-block micro-op already formed in the
       queue's output lanes leaves that lane marked as the end of a block
       that now goes on, and a lane already counted into the restart point
       during a discard was not formed again.
     - High
     - The queue withdraws such a lane and forms it again in the squash
       cycle, and counts kept lanes by slot from the head
       (``a_no_stale_end``).
     - ``uc_eob_squash``, which drives squashes into that cycle from the
       micro-op cache path, and directed cases of the queue unit
       testbench.
   * - C7
     - An I-cache hit queued behind a stalled output queue head in the
       cycle an invalidation probe cleared its way, or waiting there while
       a probe or a fill took its way, reached the head still marked
       installed, because the filter compares purges only with the access
       it presents. Its build recorded the way after the purge had gone
       by, and the line built from the old bytes was delivered to rename
       after the acknowledge and a later redirect.
     - High
     - The lookup clears the installed flag of a hit whose way is cleared
       in its delivery cycle and of the second entry when a clear, a fill
       into its way or fence.i comes. The filter still covers the
       presented access. The I-cache checker asserts that no access is
       first presented as installed after its way changed
       (``a_presented_installed_current``).
     - Two directed cases of the I-cache unit testbench (a sweep of the
       fetch across the probe, and seven prefetches that refill the held
       access's way), whose check of installed bytes against the floor
       also fails in the random phase without the fix, and
       ``inv_rewrite_purge`` and ``inv_rewrite_alias``, where another
       agent rewrites code a loop calls.
   * - C8
     - An aliased BTB entry ends a block inside a 32-bit instruction. The
       queue cleared the end mark of the lane that runs across an
       extending correction's point, predecode could drop that instruction
       and decode its second half as a compressed one, and an override
       that cut a micro-op cache block inside its last instruction was
       never corrected, so entries lost their end-of-block or grew past
       eight micro-ops.
     - High
     - A lane that runs across a cut or continuation point keeps or takes
       the end mark and is shown not taken. Predecode keeps the held first
       half at a kept point. The micro-op cache checks every cut against
       its lanes and corrects the entry to end after the instruction the
       cut runs across, and recovery holds an override of a block with a
       fixed end to that end.
     - ``btb_alias_copies`` and ``uc_alias_override_cut``, on two copies
       of one program that alias in the BTB, and directed cases of the
       queue, predecode and micro-op cache unit testbenches.
   * - C9
     - An exception redirect inside an entry that had already been fully
       fetched left a predecode squash point behind. After the following
       blocks came from the micro-op cache for two FTQ laps, the point cut
       a new block that reused the pointer, and the queue waited for the
       rest of that block forever.
     - High
     - A point is recorded and kept only while the I-cache still holds an
       access of its entry or an older one (``a_point_in_flight``), and
       the FTQ never gives a new block the pointer of a block still in the
       I-cache's fetch queue.
     - ``loop_exception_resync`` and directed cases of the predecode
       squash point testbench with two FTQ laps of micro-op cache takes.
   * - C10
     - Code that runs off the top of the legal range was fetched from a
       wrapped address (0 in Bare mode, the upper half under Sv48), and
       under Sv39 the page fault came inside a longer block, because
       legality was checked only at a block's start and PCs were formed in
       48 bits.
     - High
     - A block ends at the top of the legal range, the address after it
       is kept in 64 bits, the next block is the one-instruction fault
       block, and the queue forms every PC in 64 bits.
     - ``addr_top_bare``, ``addr_top_sv48`` and ``addr_top_sv39``, and
       directed cases of the fetch address generation, queue lane, FTQ and
       recovery unit testbenches.
   * - C11
     - A flip in a micro-BTB tag can make it equal another valid entry's
       block start. The design uses only matches that pass parity, but the
       checker asserted that at most one tag matched and stopped legal
       runs.
     - Low
     - The assertion counts only matches that pass parity. The other
       checkers that read stored words already did.
     - ``ubtb_tag_flips`` and a tag flip case of the fetch address
       generation unit testbench.
   * - C12
     - A redirect that follows a storm of refetches, one every other
       cycle, while an invalidation waits reached rename in up to 12
       cycles on an I-cache hit (13 when the first instruction crosses two
       lines), because both accesses of every squashed
       block went ahead of the probe, so the probe turned overdue and took
       the port as the closing redirect's first access issued.
     - Medium
     - None in this revision. Letting only the access that holds the first
       instruction go ahead of the probe met 9 cycles, but it changed the
       timing that two micro-op cache parity campaigns rely on to reach
       their cases, so the miss is listed in the known issues.
     - ``probe_storm_latency`` and ``probe_window_latency`` (listed as
       failing).
   * - C13
     - An override grew a block past the instruction at which predecode
       then ended it (its eighth, or a jump), while the access for the
       grown part was already in predecode's buffer. Predecode went on
       with that access in the cycle of its own correction's squash and
       presented a ninth lane or a second correction of the ended block,
       which the squash removed, but which stopped legal runs on
       ``a_end_once`` and ``a_fix_once``.
     - Low
     - Predecode keeps the last block it ended by a correction or a fetch
       fault as ended, so a refetch of that block presents nothing. Recovery
       already dropped a correction that its squash in effect covers, and
       now asserts it (``a_covered_fix_dropped``).
     - ``btb_alias_grown_end``, on the aliased copies and a variant whose
       copies differ in compression, and directed cases of the predecode
       unit testbench.
   * - C14
     - Commits that each need a BTB write, one a cycle, while the BTB's own
       writes let it take one every other cycle, filled the update queue,
       and a mispredict allocation was dropped and counted, which the
       checker asserted never happens.
     - Low
     - None in the design, because the commit port has no ready. The
       assertion now states that a record that must be kept is dropped only
       by a full queue (``a_keep_dropped_only_when_full``), and the drop is
       listed in the known issues.
     - ``btb_set_commit_burst`` (short blocks sharing one BTB row, one
       commit a cycle) and the update queue unit testbench.
   * - C15
     - A redirect to an I-cache hit waited behind fill writes after
       redirects to lines that miss, up to 12 or 13 cycles, because the
       port's priority counted grants after a squash, so a grant in the
       squash cycle to a removed access used up one of the two, a replayed
       first access had none left, and a fill into the target's set forced
       a replay.
     - Medium
     - Only the accesses of the block the redirect fetches go ahead of fills
       and probe reads, in up to 3 cycles after each squash, and a fill into
       the set leaves out only the way it wrote, so a hit on another way is
       not replayed (``a_hold_for_redirect``, ``a_holds_bounded``).
     - ``fill_storm_latency`` and a directed case of the I-cache unit
       testbench with wrong-path fills released around the redirect.
