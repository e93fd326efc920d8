# Lethem-IFU

Lethem-IFU is the instruction-supply front end of an out-of-order RV64GC
server core, written in SystemVerilog for one 400 MHz clock on ASAP7. It
predicts fetch blocks, fetches them through a VIPT L1 instruction cache and
ITLB, predecodes and expands compressed code, decodes four instructions a
cycle and hands micro-ops to a 6-wide rename in program order. A 64-entry
micro-BTB follows taken branches with no bubble, and a two-level BTB, TAGE,
a return stack and an indirect predictor override it two and three cycles
later. Blocks that were decoded before stream from a 4,096-micro-op cache,
eight micro-ops a cycle.

```
             redirect, commit, context                     APB  ras_irq
                      |                                      |     ^
                      v                                      v     |
 +---------------------------------------+           +----------------+
 | recovery control                      |<--errors--| RAS registers  |
 +---------------------------------------+           +----------------+
      | restart            | update
      v                    v
 +---------+  p2/p3  +---------------------------+
 | fetch   |<--------| BTB, TAGE, return stack,  |
 | address |-------->| indirect predictor        |
 | uBTB    |   p0    |                           |
 +---------+         +---------------------------+
      | blocks
      v
 +---------+ prefetch +------+   +-----------+  L2 request/response/inv
 |  FTQ    |--------->| ITLB |-->| I-cache   |<----------------------> L2
 |   32    |          +------+   +-----------+
 +---------+             ^ L2 TLB    | lines
      |                  v           v
      |                        +-----------+   +---------+
      |                        | predecode |-->| decoder |---+
      |                        +-----------+   +---------+   |
      v                                                      v
 +-----------+                                 +------------------+
 | uop cache |-------------------------------->| micro-op queue   |--> rename
 | 4,096     |                                 | 64, 6 a cycle    |
 +-----------+                                 +------------------+
```

## Features

- Top level `lth_ifu` with its final ports: rename (6 lanes), back-end
  redirect and commit, L2 read and invalidation channels, L2 TLB, APB and
  interrupt.
- Fetch address generation with the p0 to p3 stages and a 64-entry
  micro-BTB in flops with parity, trained from the p2 answer, holding taken
  blocks and blocks that do not end at start+32.
- Predictor top: p2 answers from the level-1 BTB, TAGE, the indirect
  predictor and the 32-entry return stack, p3 answers from the level-2 BTB,
  overrides that correct their block in place, speculative history and
  return stack updated at p2 and repaired exactly on every redirect and
  override, and a commit-time update queue in two banks that skips writes
  that change nothing and drops only droppable ones.
- 32-entry fetch target queue with fetch, prefetch and commit pointers,
  checkpoints and update metadata in 1R1W RAMs, rewind at (entry, offset),
  truncation by redirect cause.
- Recovery control: every back-end cause (mispredict, exception or
  interrupt, refetch, fence.i, SFENCE.VMA), fetch-side corrections, the
  queue restart and override paths, the fetch context, in-order commit.
- 48-entry ITLB for Bare, Sv39 and Sv48 with 4 KiB to 512 GiB pages, Bare
  identity entries tagged M or S/U, SFENCE.VMA by the RISC-V rules, one
  outstanding L2 TLB walk, a prefetch lookup port, and parity checked on
  every lookup: a failing entry is never used, and is invalidated, reported
  and walked again.
- 64 KiB 4-way VIPT I-cache: 4 MSHRs with line buffers, fills marked not to
  install on invalidation, fence.i or poison, invalidations that probe all
  four alias sets, next-line and FTQ-directed prefetch, stored parity.
- Predecode with RVC expansion, instructions split across lines and pages,
  the fetch-block rule (at most two conditional branches a block) and its
  corrections, and overrides that reach line accesses already in flight.
- 4-wide decoder for RV64IMAFDC, Zicsr, Zifencei and the privileged
  instructions.
- Micro-op cache of 64 sets by 8 ways by 8 micro-ops, one fetch block a
  line, tagged by start address and fetch context: lookups beside the
  I-cache with the hit decided one cycle after the FTQ read, 8 micro-ops a
  cycle into the queue, a line's covered end against the predicted end,
  the block check from stored predecode bits, builds from the decoder
  filtered by installed, poisoned and faulting lines and matched in flight,
  exact purges by I-cache set and way, fence.i and SFENCE.VMA clears, tag
  and data parity with invalidation, report and refetch, error injection
  and a testbench backdoor.
- 64-entry micro-op queue in 8 banks, written in FTQ order from the decoder
  and the micro-op cache, 6 micro-ops a cycle to rename from registered
  output lanes with their PCs.
- RAS register bank on APB: an error record and a saturating
  corrected-error counter per array class, poisoned-fill and
  dropped-update counters, one-shot error injection, and an interrupt with
  status and enable. The C header is `include/lth_ifu_ras.h`.
- RAM wrappers with stored parity, write-side error injection and a
  testbench backdoor; a reset synchronizer.

## Documents

- `doc/interface.rst`: everything seen at the ports, the micro-op format,
  the RAS register map and the targets.
- `doc/architecture.rst`: how the inside works.
- `doc/uop_cache.rst`: the micro-op cache, precisely enough to model and
  test it from.
- `doc/design_review.rst`: the review findings and what covers each.
- `doc/protocol_model.rst`: the Murphi models of the I-cache fill and
  invalidation protocol and the rules they fixed.
- `doc/verification.rst`: what is run, and the tests planned for the units
  not built yet.
- `dv/tb/README.rst`: the top-level testbench and its options.
- `syn/README.rst`: the synthesis and layout flow and its figures.
- `dv/formal/README.rst`: the SymbiYosys proofs, their sizes and results.

## Running

The test command, which CI runs through `.ci/run`, is

    make ci

It runs `make lint` (Verilator -Wall and slang on the design and on the
design with its bound checkers), `make elab` (Yosys reads the whole design
and reports no latch, combinational loop, undriven or multiply driven net),
`make test` (unit testbenches on three seeds, the FTQ's also on seed 5, and
the top-level tests on one)
and `make mutants` (the mutant table's rows for the units built so far).
Verilator 5.052, slang and Yosys come with the machine image; `.ci/run`
installs ccache and the RISC-V binutils from Debian.

`make model` runs the Murphi models (rumur from Debian), and `make traces`
rebuilds the test programs and their commit traces (needs
gcc-riscv64-unknown-elf, device-tree-compiler and the PyPI package `spike`,
whose bundled Spike binary gives the `--log-commits` traces; CI replays the
committed traces).

## Measured results

| Figure | Target | Measured | Make target |
|---|---|---|---|
| Redirect to first micro-op, I-cache hit | at most 9 cycles | 8 cycles (every sample) | `make top-redirect_latency` |
| The same while fills, prefetches and invalidations run | at most 9 cycles | 8 cycles (every sample) | `make top-redirect_latency_traffic` |
| Redirect to first micro-op, micro-op cache hit | at most 5 cycles | 7 cycles worst, mean 5.33 (6 samples on seed 1); the slow samples are blocks the cache corrected | `make top-redirect_latency` |
| Micro-op delivery on loop kernels | at least 5.5 a cycle | 1.50 (kernel_alu), 1.09 (kernel_mixed), 1.70 (kernel_norvc) | `make top-delivery_upc` |
| Back-end mispredicts per 1,000 instructions, whole run (after the second pass) | none after the second pass | 0.19 (0.00) kernel_alu, 6.64 (0.00) kernel_mixed, 2.50 (0.00) kernel_norvc | `make top-predict_kernel_alu` (and `_mixed`, `_norvc`) |
| Prediction cycles given up to predictor updates, 12-instruction loop with both blocks in one bank | none | 0 (10 updates dropped, 3.58 micro-ops a cycle) | `make top-bank_loop` |
| Error recovery, ITLB (APB injection) | one L2 round trip + 60 cycles (80) | 58 cycles worst on seed 1 (63 over seeds 1 to 8) | `make top-itlb_inject_apb` |
| Error recovery, ITLB (backdoor flips) | one L2 round trip + 60 cycles (80) | 48 cycles worst on seed 1 (66 over seeds 1 to 6) | `make top-itlb_inject_backdoor` |
| Error recovery, other arrays | one L2 round trip + 60 cycles (80) | not measured (their parity checks are not built) | |
| Top-level tests | all pass | 41 of 42 pass on seed 1; delivery_upc fails on the missed figure (listed below) | `make test-top` |
| Mutants | all killed or proved equivalent | 22 of 24 killed, 2 waived | `make mutants` |
| Setup slack, micro-op cache synthesized alone, slow corner, before placement | no negative slack at 2,500 ps | -447.6 ps (130,846 cells, 8 fakeram7_256x256 and 8 fakeregfile_64x64) | `make synth-uop_cache` |
| Setup slack, BTB synthesized alone, slow corner, before placement | no negative slack at 2,500 ps | +543.4 ps (40,065 cells and 32 macros) | `make synth-btb` |
| Setup slack, whole top synthesized, slow corner, before placement | no negative slack at 2,500 ps | -58.8 ps (249,493 cells and 16 macros), measured before the micro-op queue's output lanes were registered | `make synth` |
| Setup slack, fetch address generation with the micro-BTB alone, slow corner, before placement | no negative slack at 2,500 ps | +80.9 ps (41,463 cells) | `make synth-fag` |
| Setup slack, predictor top with the BTB, TAGE, indirect predictor and return stack, slow corner, before placement | no negative slack at 2,500 ps | +79.2 ps (111,211 cells and 78 macros) | `make synth-bpu` |
| Setup slack, micro-op queue synthesized alone, slow corner, before placement | no negative slack at 2,500 ps | +41.1 ps (83,959 cells) | `make synth-uop_queue` |
| FTQ and micro-op queue ordering proofs (SymbiYosys, unbounded) | all proved | queue at 8 entries and FTQ at 4 entries, every property proved | `make formal` |
| Decoder placed and routed | no negative slack, no DRC | setup +805.3 ps slow / +916.1 ps fast, hold +12.4 / +13.5 ps, 0 DRC | `make pnr-decode` |

## Known issues

- Not built yet: the micro-BTB, main BTB, TAGE, return stack, indirect
  predictor, and parity checking and recovery in the I-cache, FTQ and
  micro-op queue. Their error records stay empty.
- The I-cache path still looks up, translates and reads the data arrays for
  every block that the micro-op cache delivers, and a filter in front of
  predecode drops those accesses. Streaming is therefore paced by the
  I-cache's one access a cycle (two for a block that crosses a line), and
  the data arrays are read in steady streaming.
- The micro-op cache's pseudo-LRU touch outputs are not connected. The
  I-cache's own lookup of every delivered block touches those lines instead.
- Without a micro-BTB every block carries p0's default prediction, so the
  micro-op cache takes every line's covered end and raises a fetch-side
  correction for each line that ends before 32 bytes, each of which costs
  a squash and a restart of prediction. A corrected block is offered to the
  queue two cycles late, so a redirect to it reaches rename in 7 cycles,
  above the 5-cycle target.
- With the predictors and the micro-op cache both in, most top-level tests
  fail. Treating a block whose prediction equals p0's default as a guess
  made the delivered path leave the predicted one (`seq_kernel_alu`, a
  `bne` at 0x8000_0262), so the guess flag is now held low until the
  micro-BTB reports its misses, and a redirect to a block in the micro-op
  cache but not in the micro-BTB (review case S5) misses unless its
  predicted end fits. `seq_kernel_alu` then fails later on the queue's
  FTQ-order assertion, whose cause is not found yet.
- The micro-op cache misses the 2,500 ps clock by 447.6 ps at the slow
  corner before placement. The worst paths start at the squash input: its
  compare decides whether u1 advances, which gates the data array's address
  (-18.8 ps), the early FTQ correction (-158.9 ps) and, through the build
  write, the injection-done output (-447.6 ps). Synthesis takes about 45
  minutes (130,846 cells and 16 macros).
- The micro-op cache's block facts share the FTQ's one facts port with
  predecode and wait in a 4-entry queue; when it is full the oldest waiting
  facts are dropped, and that block's predictor update goes without them.
- The micro-op queue's order check counts a delivery-only squash in an
  entry as ending that entry. The micro-op cache works around it for its
  own refetches by holding younger blocks itself. The queue's parity
  restart, not built, will need the order check fixed.
- The micro-op cache writes the corrected prediction into its FTQ entry a
  cycle before recovery control takes the correction. If a queue parity
  restart for a younger position won that cycle, the entry would keep the
  correction without its squash. The queue restart is not built.
- Predecode does not end a block just before its third conditional
  branch, which the BTB's two branch slots require. The reference model's
  fetch-block check flags it, and 18 top-level tests fail on it (among them
  the ITLB injection tests, whose committed stream and recovery figures are
  otherwise clean).
- Not built yet: the micro-op cache, and parity checking and recovery in
  the I-cache, FTQ and micro-op queue. Their error records stay empty.
- The I-cache, FTQ and micro-op queue do not report injection done, so an
  injection armed for their classes flips one word but `ARM` stays set
  until software clears it. The FTQ takes a new flip in every cycle that
  `arm` is high, so an injection armed for `ARRAY_FTQ` flips every
  metadata word written until it is cancelled.
- An ITLB error is found only by a fetch lookup that matches the failing
  entry's stored tag. A flip that changes the tag leaves an entry that no
  lookup uses and that is never reported, until it is replaced or removed
  by SFENCE.VMA.
- The ITLB parity check (an XOR tree over each 99-bit entry beside the f1
  CAM compare) has not been through synthesis.
- The delivery target (5.5 micro-ops a cycle) is missed: the decode path
  alone gives at most 4 a cycle, and only the micro-op cache can reach the
  target. The `delivery_upc` top-level test fails on the figure and is listed
  in `dv/tests/known_failures.txt`.
- The BTB update knows the target only of the block's last instruction and
  of a slot-0 branch the prediction already held, so a conditional branch
  is entered in the BTB only once it has been taken or mispredicted.
- kernel_alu and kernel_mixed need 160 and 256 micro-BTB entries a pass
  (kernel_norvc 64), more than its 64, so most of their taken branches miss
  in it and pay a p2 override. The overrides' cost per taken branch is not
  measured on its own.
- A tight loop is predicted from the micro-BTB and level 2 for several
  iterations before its first commit-time update lands: `bank_loop` sees one
  back-end mispredict in the third iteration, which the kernels' two-pass
  warm-up hides.
- The skip decision for TAGE updates reads TAGE's metadata layout (rows,
  hit and parity bits, bimodal counters) as the TAGE document gives it, so a
  change there must be followed in `lth_bpu_update`.
- The return-stack checkpoint holds the top pointer and the top entry only,
  so entries below the top that a wrong path overwrote are not brought back
  by a repair.
- The update queue holds 8 records and prediction stops at more than 4. A
  record that must not be dropped is still dropped, and counted, when the
  queue is full, which only a unit that holds its ready low for more than 3
  cycles can cause (an assertion checks it, and no test reaches it). A
  redirect that arrives while more than 4 records wait loses a cycle.
- The per-entry note that the update reads has parity but no error report;
  a failing note skips that block's update.
- The micro-BTB tag is the block start alone, without the fetch context, so
  after a context change it may predict another address space's block until
  the p2 answer overrides it.
- Predecode keeps up to 8 squash points; the bound comes from the I-cache's
  queues and is checked by an assertion (`a_cut_room`), not proved.
- The p2 answer leaves `lth_bpu` for `lth_fag` (level-1 BTB read to the
  answer port) and goes on through the override compare into recovery's
  arbitration register. The two unit runs time each side alone with the
  flow's port budgets, and the whole path has not been timed since the top
  was last synthesized, before the predictors. In `lth_bpu` alone the
  worst path is the repair, from the cut position through the per-entry
  table and the return-address add into the return stack.
- `lth_bpu` and `lth_rstack` have no unit testbench and no mutant rows yet;
  they are covered by the top-level tests.
- The micro-op queue's order check tells a squash one whole FTQ length away
  from the expected block apart by the expected block's cut bit; it has no
  pointer to the FTQ head.
- After a micro-op queue rewind predecode does not know how many
  instructions came before the rewind offset and may end the block early,
  and it counts the block's conditional branches from zero. The queue's
  parity restart, the only source of rewinds other than an extend
  correction, is not built.
- Of the Murphi counterexamples in `doc/protocol_model.rst`, traces 2, 5 and
  7 have directed I-cache unit tests; traces 3 and 4 (a fence.i or an
  invalidation in a fill's install cycle) are reached only by random
  traffic, trace 1 cannot happen in this design (an assertion checks it),
  and trace 6, which needs the micro-op cache, has no directed test yet.
- PMP regions that govern instruction fetch must cover whole 4 KiB pages,
  because the ITLB keeps one PMP answer per page.
- The reset-quiet assertions start at the second clock edge of reset: with
  random initial state a unit whose synchronized reset is low from time
  zero sees no reset edge in simulation before the first clock edge.
- Mutant M15 (reset value of the invalidation probe's compare-valid flop)
  survives and is waived: the flop's value in the first cycle after reset
  is masked by valid bits the same reset clears. It was not proved
  equivalent with eqy.
- `make ci JOBS=4` took 20.3 minutes on the shared 8-core host while its
  load average stood at 13 to 15 (lint and elab 1, unit tests 8, top level
  2, mutants 9.4), above the aim of 10 minutes. Unit testbenches now run
  JOBS at a time and every mutant builds with one job. On an idle 8-core
  host the run took about 8.5 minutes before that change.
- The 16-entry micro-op queue proof takes 20 to 40 minutes and runs only in
  `dv/formal/run.sh long`; the formal target is not in CI yet.
- Timing is not closed for the whole design. `make synth` last missed the
  2,500 ps clock by 58.8 ps at the slow corner before placement, on the
  micro-op queue's path from its head pointer to the rename payload, which
  now leaves from flops; the top has not been synthesized since. The queue
  alone meets the clock with 41.1 ps to spare on its path from the decode
  valid bits to the bank read registers. Only the decoder has been placed
  and routed; the top and the FTQ need more memory than this 23 GB machine
  has for `make pnr`, and no gate-level simulation has been run.
- The micro-op queue forms PCs a cycle before rename sees them. A squash
  that cut a block behind an end-of-block micro-op already in the output
  lanes would leave that micro-op with the old prediction. Predecode's
  timing rules this out and the queue's checker asserts it, but overrides
  from the predictors have not been run against it.
- A fetch that finds its line still waiting in an MSHR for the install
  takes it from there and marks it not installed, so such a block will not
  be built into the micro-op cache.
- An invalidation's acknowledge bound grows by two cycles for every squash
  while it is in progress, so squashes in every other cycle (back-to-back
  back-end redirects, say) hold it back for as long as they last.
- The I-cache tag word is 65 bits and takes two 256x34 macros a way, where
  one 256x64 macro a way was planned. The FTQ metadata stays in flops
  because each slice is under the 4,096-bit macro threshold.
