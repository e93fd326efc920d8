============
Verification
============

The design is verified at two levels. Each unit that is hard to reach from
the ports has its own self-checking testbench under ``dv/unit``, and the top
level is verified by a module-based testbench (``dv/tb``) that replays Spike
commit traces of the test programs in ``dv/tests/cases/prog`` through
bus-functional models of the back end, the L2 and the L2 TLB. Expected
values come from the traces, the memory images and the reference model
``lth_ref_model_pkg``, which was written from the interface specification
without reading the RTL. Every run starts from random initial state, uses
fixed seeds, and has a cycle watchdog.

What is run
===========

.. list-table::
   :header-rows: 1
   :widths: 28 72

   * - Make target
     - Contents
   * - ``make test-unit``
     - Unit testbenches on three seeds, JOBS at a time: FTQ with fetch
       address generation and recovery control (random traffic against a
       model of the FTQ and its guess flag, plus directed cases from the
       design review, and seed 5 as well, whose redirects in nearly every
       cycle check the predictor update bound). Its register-bank stand-in arms FTQ
       injections into both stored words, holds and cancels them, and the
       model follows every flip to the read parity restarts, the error flag
       on the queue's address ports, the flagged checkpoint restores, the
       skipped updates and the reports. Directed cases cover a fetch read
       error in the start address and in the prediction, one in the middle
       of a block after a queue restart, a start error found when p2
       extends a block already fetched or when a queue restart rewinds into
       it beyond the kept copies, the same for the first block after a
       redirect, rebuilt from the queue's restart PC from offset 12 and
       dropped and predicted again from that PC at offset 0, a read error
       in the cycle of an
       older back-end redirect, a checkpoint error on a mispredict, a
       metadata error at commit and one flip per arm edge. I-cache (own L2 model,
       misses, MSHR reuse, invalidation races, alias probes, fence.i with a
       fill in flight, poison and its RAS count, squashes, tag and data
       parity errors from backdoor flips and injection found by fetch,
       prefetch and probe reads, around squashes and with every MSHR busy,
       with the recovery time measured), ITLB (with
       parity errors from injection and from backdoor flips at every bit),
       RAS register bank, predecode (with queue rewinds that report the
       instructions before their point), decoder, micro-op queue (parity
       errors by injection and backdoor flips and FTQ error flags reaching
       the output lanes, with rename stalled, a squash in the same cycle and
       a back-end redirect older than the restart), recovery control's
       handling of the queue's two requests and of a micro-op cache guess
       correction against p2 and p3 overrides of its entry (directed
       cases), BTB, TAGE with
       the indirect predictor, the return stack, and the reference model's cross-check of the
       decoder, the RVC expander and the fetch-block checker over every
       halfword and a few million 32-bit words.
   * - ``make test-unit`` (``dv/unit/uop_cache``)
     - The micro-op cache against a cycle-stepped model written from
       ``doc/uop_cache.rst``. The testbench plays the FTQ, the fetch path,
       the decoder, the I-cache's purges and the queue. It checks every
       output each cycle, places each build write by probes bound into the
       RAM wrappers, compares the stored lines through the backdoor and
       checks that every valid line is the decode of the code image and
       that its I-cache lines are still present. Its phases cover
       streaming, covered ends, guess lookups of every line end kind (with
       predictor answers that cut a guess hit or agree with its end), build
       filters, purges
       of start and spill lines, clears aimed at build writes, parity
       errors by backdoor flips and injection, and random traffic with
       squashes, backpressure and reset.
   * - ``make test-top``
     - The tests of ``dv/tests/top_tests.txt`` on seed 1: every program
       end to end with rename backpressure and random L2 and L2 TLB latency,
       every redirect cause back to back and with a commit in the same
       cycle, the redirect latency measurement, alone and under fill,
       prefetch and invalidation traffic, a 32-bit instruction across
       a page whose second half misses in the ITLB and whose second page
       faults, fence.i with fills in flight, SFENCE.VMA during a pending
       ITLB miss, M and S/U fetches of Bare pages under PMP, poisoned fills
       on the correct and a wrong path, invalidations of lines in use and
       of aliases, reset in mid-traffic, a redirect, an invalidation and an
       APB access in the first cycle after reset, and single-bit errors
       injected into every array class through APB and by the backdoor, with
       the recovery time measured. Every test makes random APB accesses and checks them
       against the register map. With the predictors on, the kernels must
       reach a steady state with no back-end mispredict, deep recursion
       must overflow the return stack and mispredict a return after it,
       indirect jumps must be predicted by the indirect predictor, a
       one-bank loop must never give prediction cycles up to updates, the
       overrides must stay within their budget on the kernels, and
       single-bit errors injected into every predictor array must leave the
       committed stream unchanged.
   * - ``make coverage``
     - Line and branch coverage of the RTL over every run of the last
       ``make test-top``, whose testbench is built with Verilator's line
       coverage. ``verilator_coverage`` merges the runs and ``lcov`` sums
       the files under ``rtl/``. The bound checker modules
       (``*_checker.sv``) are left out, because they hold assertions and
       cover points rather than design logic. The target is 90% of lines
       and of branches. The figure leaves out the unit testbenches.
   * - ``make formal``
     - The SymbiYosys proofs, reachability checks and seeded faults of
       ``dv/formal`` (see ``dv/formal/README.rst``). The FTQ is proved at 4
       entries and the micro-op queue at 8, both unbounded. The queue's
       harness drives the override hold under the rule that every
       micro-op the queue holds is older than the held block, and the
       queue's checker asserts that rule in every top-level test.
   * - ``make mutants``
     - The rows of ``dv/mutants/mutants.tsv`` for the units built so far,
       each a deliberate test bug applied to a copy and run against its
       unit test.
   * - ``make model``
     - The Murphi models of the I-cache fill and invalidation protocol, and
       their planted fault (not in CI).

Predictor unit testbenches
==========================

The BTB and TAGE testbenches compare every output in every cycle with a
cycle-exact model of the unit, written from the unit's own document. The
models hold the arrays as stored words with their parity bit, so a flipped
bit, a stale row image in the metadata or a lost write shows up at the next
lookup that reads the row. A stand-in for the predictor top drives lookups,
takes the answers and sends the commit-time updates with the metadata they
carried, never into the bank that p0 reads in the same cycle and held
until ready. Both run 150,000 cycles a seed with a reset in mid-traffic
every 20,000 to 25,000 cycles, and fail when a listed case never happened.

``dv/unit/btb`` draws its blocks from working sets that change every 4,000
cycles: one level-1 row (so the level-2 rows fill and the allocation counter
picks the way), a few rows, hundreds of rows, or one bank looked up almost
every cycle (so own-write beats wait and p0 is given up). Some blocks alias
through the tag hash, and slot 0 targets fall in the block's 8 KiB region,
the regions next to it, or out of reach. It covers level-1 and level-2 hits,
promotion with no victim and with a victim that returns to either level-2
row, promotions blocked by a busy own write or a write to the same row,
duplicates and failing ways invalidated, updates at every meta level (way 6
and 7 included), injection into walk, update and beat writes, and the walk
bound.

``dv/unit/tage`` walks a short program of blocks with looping, patterned
and history-dependent branches. It pushes the predicted directions at p2,
repairs each mispredict from the block's checkpoint a few cycles later (now
and then with a cleared history), refetches after the last answered block,
and commits each correct-path block. The folded histories are also checked
against folds recomputed from the raw history bits. A directed pass after
each reset allocates into each of the six tables and looks the block up
again under the same history, which must find the new row as provider. The
indirect predictor is looked up with every block and trained on blocks with
cycling or history-dependent targets. A lookup often falls in the cycle of a
repair, and the model then indexes it with the repaired history. The
testbench checks ``tage_pred_lookup_hist_p0`` in every cycle and hands it to
the indirect predictor, as the predictor top does. A directed pass after
each reset builds the history from known bits: 30 on the correct path, 10 on
a wrong one, and then a repair to the 30-bit checkpoint that pushes 0 for a
not-taken slot 0 and 1 for the redirecting slot 1. The lookup in the repair
cycle must use the 32-bit history, computed from the bits and not by the
model, and a row allocated in table 6 under that history must answer it.
A cleared repair with two bits follows.

``dv/unit/rstack`` plays the predictor top of the return stack and checks
the top entry, its valid bit and the checkpoint in every cycle against a
model written from the architecture document. A failing pop must be
reported in the next cycle with the popped entry as location, and the
injection done must pulse in the cycle after the flipped push. The cases
are calls far past the 32 entries followed by their returns and by a
mispredicted return repaired from a checkpoint taken halfway, restores
from checkpoints the unit showed (and from made-up ones) after arbitrary
pushes and pops, a restore with its own push or pop and with a p2
operation in the same cycle, clears, and an operation with both bits set.
Parity errors come from injections through the port, at address bits and
past the word, into pushes from p2 and from a repair, and from address and
parity flops flipped in place a few entries below the top. The failing
entry is then popped, buried under a push, restored over, or met again
after 32 pops. Resets arrive in mid-cycle under
traffic, and the first cycle after each carries a push, a repair or an
injection arm. Each seed runs 200,000 cycles.

``dv/unit/bpu_repair`` drives ``lth_bpu_repair``, the part of the predictor
top that finds a cut block's history bits and return-stack operation, with
the architecture's examples of the repair rule and a few more (a branch the
BTB did not know, a transfer in slot 1, compressed branches, a third
conditional branch, calls and returns). Its expected values are written
from that rule.

Override budget
===============

On the delivery kernels the p2 and p3 overrides may cost at most 0.18
cycles per taken branch. ``override_budget`` runs ``kernel_alu``,
``kernel_mixed`` and ``kernel_norvc`` as ``delivery_upc`` does and counts
overrides in the same steady-state window, from the third pass of the loop
head to its last pass. A cycle with ``fag_recovery_override_valid`` in
``lth_ifu`` counts 3 cycles when ``fag_pred_override_p3`` is also asserted
and 2 otherwise. An override that meets a taken back-end redirect or a
fetch-side correction (``predecode_recovery_fix_valid_f4``) in its cycle
loses arbitration and is not counted. The sum is divided by the taken
transfers of the committed path in the window, which are trace steps whose
next step does not start right after them. The test prints the figure as
``override_bubbles_per_taken`` and fails above 0.18 or when the window has
no taken transfer.

RAS register bank and ITLB parity
=================================

The register bank's testbench (``dv/unit/ras_regs``) keeps its own model of
the register map, written from the interface specification, and compares
every read, ``PSLVERR``, ``ras_irq`` and the injection bus with it in every
cycle. It reads every register after reset, writes all ones, all zeros and
partial strobes to each, sweeps every unmapped word, drives counters into
saturation from preset values, overflows records, raises and clears the
interrupt, arms, completes and cancels injections, and makes a hardware
update meet an APB write on the same register in the access cycle, for
each register kind. Random traffic with resets in mid-traffic and an
access in the first cycle after each reset follows.

The ITLB testbench's reference ITLB stores each entry as the word the
register map describes, so a flipped bit changes the reference's tag and
translation exactly as it changes the design's. Bits are flipped in place
through the backdoor and injected through the bank's handshake (held
until done, sometimes cancelled, sometimes past the word or for another
class). Every answer is checked against the reference and every hit
against the live page tables, and the error report and the done pulse are
checked cycle by cycle, also when the error meets a squash.

Error injection at the top level
================================

Every array class has its own pair of top-level tests, so a failure names
the class. Both run the same testbench code (``lth_tb_apb``) with the class
given by ``+inject_class``. The ``_apb`` test arms a one-shot injection at a
random bit of the class's stored word through ``INJECT`` and polls until
``ARM`` clears. The ``_backdoor`` test flips a bit of a stored word in place
through the backdoor paths that the unit documents give, and never flips a
word that already holds a flip, so that every error stays a single-bit one
(two flips in one parity group would cancel). The ITLB's pair
keeps its older names, ``itlb_inject_apb`` and ``itlb_inject_backdoor``.
The micro-BTB and the return stack are flops with no backdoor, so they are
injected through ``INJECT`` only.

Each run enables only the class's interrupt. When ``ras_irq`` rises the
testbench reads the class's record, which must be valid and corrected, and
its counter, which must have grown, clears both the record and the status
bit, and checks that ``ras_irq`` falls unless another report came in the
clearing cycle. The detection is the cycle before the class's report
reaches the register bank, which is two cycles before ``ras_irq`` rises,
and the sample takes its location from that report. The record is not used
for this, because a report that lands between the handler's record clear
and its status clear leaves a record that no interrupt announces, and the
next error then reads that older location with the overflow bit set. The back-end model checks the committed stream
against the trace as in every test, so an error that changes anything
committed fails the test. One error is handled at a time. A flip that
nothing reads stays in its array, so a later error can be found while an
earlier one is still being timed, and the sample then starts again at the
later one.

Busy and idle code and wrong paths come from the same runs. The back end
holds rename low for 150 cycles now and then (``+idle_permille``), so the
queue fills and the front end stands still, and sends one correct-path
branch in ten the wrong way first. Cover points record injections made in
busy and in idle windows and errors detected on the correct and on a wrong
path. An error counts as found on a wrong path when the back end was
waiting to correct one in any of the four cycles before the record update,
since the read that found it came up to two cycles earlier. The predictor
classes must see both kinds in every program. The other classes see few
errors a run, so their tests require only errors on the correct path.

For the classes that refetch, the recovery time runs from the detection to
the first micro-op of the refetched instruction taken by rename, and must
stay within one L2 round trip plus 60 cycles (80 with the L2 model at 20).
Which micro-op ends the sample depends on the class:

.. list-table::
   :header-rows: 1
   :widths: 24 76

   * - Class
     - End of the sample
   * - ITLB
     - A micro-op of the page whose walk was requested first after the
       detection, taken after that walk's answer
   * - I-cache tag and data
     - A micro-op of the reported set whose line was requested from the L2
       at the detection or after it, taken after that line's fill. When no
       line of the set is requested within 60 cycles, the error was in a
       way the read did not hit, nothing is refetched and there is no
       sample
   * - Micro-op cache tag and data
     - The micro-op at the start of the failing lookup, with its FTQ index.
       For a tag error that is the lookup that left u1 in the detection
       cycle, and for a data error the block that left u2, both found from
       the unit's lookup and decision ports. A squash in the detection cycle
       drops the sample, because it may remove that block
   * - FTQ
     - A micro-op of the reported entry or the one after it. Checkpoint
       and metadata errors refetch nothing and give no sample
   * - Micro-op queue
     - The next correct-path micro-op, since the queue delivers again from
       the failing point

A micro-op that was already offered at rename when the report came never
ends a sample, because it was fetched before the error was found.
A back-end redirect from the second cycle after the detection on, or an
idle window during the sample, drops it, because fetch then goes elsewhere
or rename holds, so no spurious mispredict and no
idle window starts while a sample is open. A sample with no such micro-op
within 1,000 cycles is dropped too, and so is an I-cache sample whose set,
or a micro-op cache sample whose start address, the correct path does not
reach in its next 160 instructions, because the error was then found for a
block that the front end had already cut. A back-end redirect in the
detection cycle or the one after squashes the failing block, so it starts
no sample of the micro-op cache, FTQ and queue classes. ITLB and I-cache
samples are still taken then, because they end on the page or line fetched
again after the detection, whichever fetch asks for it.
An injection armed through ``INJECT`` before the detection flips the next
word that the class writes, which can be the refill of the recovery itself.
A sample during which the class reports an injection done is therefore
dropped. For example, an ITLB refill whose VPN bits are flipped matches no
lookup, finds no parity error and costs a second walk. The test prints
``MEASURE recovery_<class> max <n> mean <m> limit <l>`` per program and
fails on any sample above the limit or when a program gives no sample.

Two corner cases of the design review have their own tests.
``ftq_queued_start`` waits 40 cycles into an idle window, takes the FTQ
index of the micro-op at the rename port and flips a start-address bit of
the entry two blocks behind it, whose micro-ops wait in the full queue. The
FTQ must report that entry with field group 0, and no wrong PC or repeated
micro-op may reach rename. ``uq_error_with_override`` flips queued micro-ops
that will be read from their banks again, at a high rate on kernels full of
p2 overrides and with rename ready in only 30% of the cycles, so the queue
stays deep, until a queue error report lands in the cycle after a p2
override, which is the cycle of the dequeue check.

The register bank's unit testbench covers every register's reset value,
read, write and read-only behaviour, strobes, unmapped offsets, counter
saturation from presets, record overflow, the interrupt, injection
handshakes, writes that meet hardware updates, and an access in the first
cycle after reset. At the top level ``ras_regs_top`` adds what needs the real
reporters and the top's reset path. It reads every register as zero after
reset and after a reset in mid-traffic, starting in the first cycle after
each. It then checks ``IRQ_STATUS``, every record, every corrected-error
counter and ``ras_irq`` against an exact model fed by the reports that reach
the bank (``all_ras_err_valid``), with reports from forced predictor
injections and ITLB backdoor flips. Most of its accesses go to those
registers, with counters written close to their maximum, so writes meet
reports in one cycle, records overflow and counters saturate on real
events. ``POISON_COUNT`` and ``DROP_COUNT`` are checked against the
poisoned fills seen at the L2 port and the dropped updates, within a few
cycles' margin, because their events reach the bank at a cycle the ports do
not show.

.. list-table::
   :header-rows: 1
   :widths: 30 20 24 10 16

   * - Test
     - Class
     - Programs
     - Seconds
     - pass
   * - ``inject_ic_tag_apb``, ``_backdoor``
     - I-cache tag
     - loops_calls, kernel_mixed
     - 5 to 8
     - pass
   * - ``inject_ic_data_apb``, ``_backdoor``
     - I-cache data
     - kernel_mixed, kernel_alu
     - 5 to 9
     - pass
   * - ``inject_uc_tag_apb``, ``_backdoor``
     - micro-op cache tag
     - loops_calls, kernel_mixed
     - 7
     - known failure
   * - ``inject_uc_data_apb``, ``_backdoor``
     - micro-op cache data
     - loops_calls, kernel_mixed
     - 6
     - known failure
   * - ``inject_ftq_apb``, ``_backdoor``
     - FTQ
     - loops_calls, kernel_mixed
     - 3 to 4
     - apb passes, backdoor is a known failure
   * - ``inject_uq_apb``, ``_backdoor``
     - micro-op queue
     - loops_calls, kernel_mixed
     - 3 to 7
     - pass
   * - ``itlb_inject_apb``, ``itlb_inject_backdoor``
     - ITLB
     - priv_sv39, priv_sv48, straddle
     - 3
     - pass
   * - ``inject_btb_apb``, ``_backdoor``
     - BTB
     - loops_calls, kernel_mixed
     - 4
     - pass
   * - ``inject_ubtb_apb``
     - micro-BTB
     - loops_calls, kernel_mixed
     - 5
     - pass
   * - ``inject_tage_apb``, ``_backdoor``
     - TAGE
     - loops_calls, kernel_mixed
     - 4
     - pass
   * - ``inject_ittage_apb``, ``_backdoor``
     - indirect predictor
     - indirect_jumps
     - 2
     - pass
   * - ``inject_rstack_apb``
     - return stack
     - deep_recursion
     - 3
     - pass
   * - ``ftq_queued_start``
     - FTQ
     - loops_calls, kernel_mixed
     - 1
     - known failure
   * - ``uq_error_with_override``
     - micro-op queue
     - kernel_mixed, kernel_alu
     - 4 to 7
     - pass
   * - ``ras_regs_top``
     - all
     - priv_sv39, priv_sv48
     - 3
     - pass

The seconds are wall time of one seed on a loaded 8-core host, the longer
figure from a tree where the class's check is built. The known failure, with its reason in ``dv/tests/known_failures.txt``,
is the FTQ backdoor case, in which the queue's
output read finds a flipped FTQ address after earlier micro-ops of the
entry went to rename and the entry can be left with no end-of-block
micro-op, which the back-end model refuses. The micro-op
cache parity error in the same cycle as a redirect is left to the micro-op
cache's top-level tests.

The campaign tests of the classes that refetch were also run on seeds 1 to
5. Every sample stayed within the limit of 80 cycles. The worst were 66
cycles for the ITLB, 57 for the I-cache tags, 64 for the I-cache data, 19
for the micro-op cache tags and data, 64 for the FTQ (APB) and 14 for the
micro-op queue. ``inject_ftq_backdoor`` fails on every seed for the reason
listed, ``inject_ic_tag_backdoor`` gets no sample on loops_calls with seed
4, and ``inject_ic_tag_apb`` misses its cover point ``ic_tag_inject_idle``
on loops_calls with seed 2.

Micro-op cache at the top level
===============================

Every top-level test checks the micro-op cache through its testbench
backdoor and its ports, as ``dv/tb/README.rst`` describes. The sweep
compares every valid line with the reference decode of memory at its start
address, every 64 cycles and right after each invalidation acknowledge, and
finds no line valid in the cycle after a fence.i or SFENCE.VMA clear. The
decision check holds every hit to a line of the lookup's own start address
and context, and every lookup that has such a line to a hit. The tests below
add the cases that the programs alone do not reach.

.. list-table::
   :header-rows: 1
   :widths: 26 50 24

   * - Test
     - Stimulus and check
     - Figure
   * - ``uc_backpressure``
     - ``kernel_norvc``, which streams from the micro-op cache, with rename
       ready in 40% of the cycles.
     - none
   * - ``uc_sweep_kernel``, ``uc_sweep_inv``
     - The sweep every 8 or 16 cycles on ``kernel_norvc``, and under random
       invalidations of recently used lines (sweeps after their
       acknowledges).
     - none
   * - ``uc_smc_stream``
     - ``uc_smc_stream`` runs a 12-instruction loop of mixed sizes from the
       micro-op cache and, every 24 iterations, stores a new immediate into
       one of its instructions and runs fence.i. Every micro-op after the
       fence.i must match the trace.
     - none
   * - ``uc_xmod_stream``
     - Another agent rewrites the line of a streaming loop's target and the
       L2 invalidates it (see the cross-modification lure). After the
       acknowledge, micro-ops of the line carry the new bytes. After the
       line is put back and acknowledged again, the correct path matches
       the trace.
     - none
   * - ``uc_context``
     - One loop address run by M and then S in Bare mode (S denied by PMP
       on one page, so a line built under M would skip the fault), and by S
       under ASID 1 and ASID 2 whose mappings point at different code, with
       no SFENCE.VMA between them.
     - none
   * - ``uc_parity_backend_backdoor``, ``uc_parity_backend_apb``,
       ``uc_parity_backend_apb_data``
     - Tag and data parity errors on ``kernel_norvc``, flipped by the
       backdoor as the lookup is accepted or injected through APB (tag and
       data in separate tests), detected in the cycle in which a back-end
       refetch squashes the micro-op cache. Rename backpressure keeps
       lookups in u1 and u2 until the squash arrives.
     - recovery within 80 cycles
   * - ``uc_parity_override_backdoor``, ``uc_parity_override_apb``,
       ``uc_parity_override_apb_data``
     - The same on ``uc_override_loop``, detected in the cycle of a squash
       from the front end with no back-end redirect in the three cycles
       before. Its 160 blocks each end in a jump two blocks ahead, so the
       micro-BTB cannot hold them, p0 guesses the next block in memory
       (which the micro-op cache holds) and p2 overrides that guess on
       every block.
     - recovery within 80 cycles
   * - ``uc_fence_i_build``
     - Trace 6 of the Murphi models on ``self_modify``. The L2 reads each
       half of a fill as its beat leaves, invalidates a stored line as the
       store commits, makes the store 30 cycles later between the beats of
       the refill, and holds the store's own invalidation back 40 cycles.
       A line of two versions is then installed and built, and fence.i
       arrives while the build is in flight. No line may be valid after
       the clear, and the code after the fence.i must match the trace.
     - none
   * - ``redirect_latency_uc``
     - Refetches of block starts on ``kernel_norvc``, the kernel that
       streams from the micro-op cache.
     - at most 5 cycles
   * - ``uc_guess_redirect``
     - Refetches of block starts on ``uc_guess_redirect``, a loop of 48
       groups of four blocks. Each group has a block of eight 32-bit
       instructions (window end), one of eight compressed instructions
       (eighth instruction, 16 bytes), one ending at a taken ``bnez`` and
       one ending at a ``j``. Its 96 taken branches are more than the
       micro-BTB's 64 entries, and the first two kinds have no taken
       branch at all, so most blocks miss the micro-BTB. At each refetch
       the testbench reads the target's line through the backdoor and
       classifies it by how it ended. The run needs 10 samples of each of
       the three guess kinds, and a guess hit (the lookup had
       ``ftq_uc_req_guess_u0`` set and hit) of each.
     - at most 5 cycles for a line that ended after its eighth
       instruction, at the window end or at a jal, at most 9 for a line
       that ended at a conditional branch
   * - ``uc_branch_flip``
     - ``uc_branch_flip`` runs a 12-instruction loop of 32-bit code 40
       times with its ``beq`` at +8 taken, so the loop head's line ends at
       the ``beq``, and then 200 times with the ``beq`` not taken. The
       delivery window starts at the 80th visit of the loop head, after the
       rebuild. There the loop must run as two blocks (8 and 4
       instructions), and the last 16 lookups of the window must hit.
     - delivery figure printed, not checked

We classify a redirect by the line that the backdoor finds for its target
and context in the redirect's cycle. A sample of a guess kind is dropped
when that line is no longer there at the first micro-op. A sample of a line
that ended at a conditional branch counts when the micro-op cache wrote the
block, or when the redirect was quiet and its line was in the I-cache, as
for the I-cache samples.

``kernel_mixed`` is the delivery kernel that mixes 16- and 32-bit code with
a taken branch every 12 instructions, so no other kernel was added. It
hardly hits in the micro-op cache on this design (see the known issues), so
the tests that need a streaming loop use ``kernel_norvc``,
``uc_smc_stream`` or ``uc_override_loop``.

Results
-------

``make test-top`` on seed 1 with the micro-op cache connected. The tests
listed in ``dv/tests/known_failures.txt`` fail for the reasons given there.

.. list-table::
   :header-rows: 1
   :widths: 34 14 52

   * - Test
     - Result
     - Measured
   * - ``uc_backpressure``, ``uc_sweep_kernel``, ``uc_sweep_inv``,
       ``uc_smc_stream``, ``uc_xmod_stream``, ``uc_context``,
       ``uc_fence_i_build``
     - pass
     - every trace matched, no sweep or decision error
   * - ``uc_parity_backend_backdoor``
     - pass
     - recovery 28 cycles worst, 16.2 mean (17 samples)
   * - ``uc_parity_override_backdoor``
     - pass
     - recovery 39 cycles worst, 8.3 mean (118 samples)
   * - ``uc_parity_override_apb``
     - pass
     - recovery 52 cycles worst, 22.0 mean (24 samples)
   * - ``uc_parity_override_apb_data``
     - pass
     - recovery 32 cycles worst, 17.3 mean (3 samples)
   * - ``uc_parity_backend_apb``, ``uc_parity_backend_apb_data``
     - fail
     - the whole trace commits, but no micro-op cache recovery sample is
       timed because no reported error lies on the back end's path
   * - ``redirect_latency_uc``
     - pass
     - 5 cycles on every micro-op cache hit (55 samples)
   * - ``redirect_latency`` (``kernel_norvc``)
     - pass
     - 5 cycles on every micro-op cache hit (32 samples), 8 on I-cache hits
   * - ``uc_guess_redirect``
     - fail
     - With the guess flag held low, lines that ended at a ``jal`` or after
       an eighth compressed instruction take 8 cycles when the micro-BTB
       misses (jal 134 samples, mean 6.0, eighth 32 samples, mean 6.7).
       Window-end lines take 5 (19 samples), conditional-branch lines at
       most 8 (70 samples).
   * - ``uc_branch_flip``
     - fail
     - After the ``beq`` turns not taken the loop runs as three blocks an
       iteration, all of them micro-op cache hits, at 4.0 micro-ops a
       cycle. The head's prediction keeps ending at the ``beq``, which the
       old line covers, so the line is never built again.

On seeds 2 and 3 every test above that passes on seed 1 also passes,
``redirect_latency`` among them (5 cycles on every micro-op cache hit), and
the recovery stays at or below 60 cycles. ``uc_guess_redirect`` and
``uc_branch_flip`` fail there as on seed 1. ``uc_parity_override_apb_data`` finds
only one to five data errors in the cycle of an override a run, because
most injected rows are purged or rewritten before the overridden lookup
reads them. The whole suite was also run on seeds 2 and 3. There
``redirect_latency_uc`` passes, the other tests of the known failures fail
as on seed 1, and on seed 3 ``poison_random`` never poisons a fill.

Planned tests
=============

* A 12-instruction loop whose two blocks map to the same predictor bank:
  delivery stays at or above 5.5 micro-ops a cycle. ``bank_loop`` runs the
  loop and checks that prediction never gives a cycle up to updates, but
  not the delivery figure.
