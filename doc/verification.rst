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
       model of the FTQ, plus directed cases from the design review, and
       seed 5 as well, whose redirects in nearly every cycle check the
       predictor update bound), I-cache (own L2 model,
       misses, MSHR reuse, invalidation races, alias probes, fence.i with a
       fill in flight, poison and its RAS count, squashes), ITLB (with
       parity errors from injection and from backdoor flips at every bit),
       RAS register bank, predecode, decoder, micro-op queue, BTB, TAGE with
       the indirect predictor, and the reference model's cross-check of the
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
       streaming, covered ends and the guess flag, build filters, purges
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
       APB access in the first cycle after reset, and ITLB parity errors
       injected through APB and by the backdoor with the recovery time
       measured. Every test makes random APB accesses and checks them
       against the register map. With the predictors on, the kernels must
       reach a steady state with no back-end mispredict, deep recursion
       must overflow the return stack and mispredict a return after it,
       indirect jumps must be predicted by the indirect predictor, a
       one-bank loop must never give prediction cycles up to updates, and
       single-bit errors injected into every predictor array must leave the
       committed stream unchanged.
   * - ``make mutants``
     - The rows of ``dv/mutants/mutants.tsv`` for the units built so far,
       each a deliberate test bug applied to a copy and run against its
       unit test.
   * - ``make model``
     - The Murphi models of the I-cache fill and invalidation protocol, and
       their planted fault (not in CI).

Predictor unit testbenches
===================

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
cycling or history-dependent targets.
=======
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

At the top level, ``itlb_inject_apb`` arms injections into the ITLB through
the register bank and ``itlb_inject_backdoor`` flips bits of valid entries in
place, both at random bits with the L2 and L2 TLB models at 20 cycles. The
first also enables the ITLB interrupt, and clears each one with a W1C write
of its status bit, after which ``ras_irq`` must fall. The
back-end model checks the committed stream against the trace as in every
test. The recovery time runs from the lookup that finds the error to the
first micro-op of that page taken by rename, and a sample is dropped when a
back-end redirect comes first.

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
     - predecode assertion ``a_positions_increase``, which compares FTQ
       pointers across a whole FTQ lap of micro-op cache blocks
   * - ``redirect_latency_uc``
     - fail
     - predecode assertion ``a_end_once``, the same comparison across two
       laps
   * - ``redirect_latency`` (``kernel_norvc``)
     - pass
     - 5 cycles on every micro-op cache hit (32 samples), 8 on I-cache hits

On seeds 2 and 3 every test above that passes on seed 1 also passes,
``redirect_latency`` among them (5 cycles on every micro-op cache hit), and
the recovery stays at or below 60 cycles. ``uc_parity_override_apb_data`` finds
only one to five data errors in the cycle of an override a run, because
most injected rows are purged or rewritten before the overridden lookup
reads them. The whole suite was also run on seeds 2 and 3. There
``redirect_latency_uc`` passes, the other tests of the known failures fail
as on seed 1, and on seed 3 ``itlb_inject_apb`` measures an ITLB recovery
of 83 cycles on ``straddle`` (55 without the micro-op cache) and
``poison_random`` never poisons a fill.

Planned tests
=============

These cases wait for top-level tests of the micro-op cache and for the
parity paths not built yet. The micro-op cache's own unit test already
covers a build waiting behind lookups when an SFENCE.VMA or fence.i is
taken, and ``uc_parity_redirect`` flips stored micro-op cache bits while a
kernel streams with refetch redirects.

* An FTQ start-address bit flipped after the fetch read while the block's
  micro-ops wait in the queue: no wrong PC reaches rename, and no micro-op
  is delivered twice.
* Redirect to a block that is in the micro-op cache but not in the
  micro-BTB: at most 5 cycles to the first micro-op.
* A 12-instruction loop whose two blocks map to the same predictor bank:
  delivery stays at or above 5.5 micro-ops a cycle. The loop runs today as
  ``bank_loop`` on the I-cache path, which checks that prediction never
  gives a cycle up to updates.
* A queue parity error in the same cycle as a p2 override, at the top
  level (the unit-level case passes).
* Every single-bit error injected into each protected array other than the
  ITLB, with the committed stream unchanged and recovery within one L2
  round trip plus 60 cycles.
