# Lethem-IFU

Lethem-IFU is the instruction-supply front end of an out-of-order RV64GC
server core, written in SystemVerilog for one 400 MHz clock on ASAP7. It
predicts fetch blocks, fetches them through a VIPT L1 instruction cache and
ITLB, predecodes and expands compressed code, decodes four instructions a
cycle and hands micro-ops to a 6-wide rename in program order. A 64-entry
micro-BTB follows taken branches with no bubble, and a two-level BTB, TAGE,
a return stack and an indirect predictor override it two and three cycles
later. Every fetch block is looked up in the 4,096-micro-op cache beside
the I-cache, and a block that hits streams up to 8 micro-ops a cycle into
the micro-op queue while the decode path builds the blocks that miss.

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
 | 4,096     |<------------ build -------------| 64, 6 a cycle    |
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
  truncation by redirect cause, and parity on the start address and
  prediction checked at every read. A failing entry is never fetched and is
  restarted from the previous block's next address, a failing checkpoint
  restores cleared history, a failing entry sends no update, and every
  error is reported under `ARRAY_FTQ`.
- Recovery control: every back-end cause (mispredict, exception or
  interrupt, refetch, fence.i, SFENCE.VMA), fetch-side corrections, the
  queue restart, the FTQ read parity restart and the override paths, the
  fetch context, in-order commit.
- 48-entry ITLB for Bare, Sv39 and Sv48 with 4 KiB to 512 GiB pages, Bare
  identity entries tagged M or S/U, SFENCE.VMA by the RISC-V rules, one
  outstanding L2 TLB walk, a prefetch lookup port, and parity checked on
  every lookup: a failing entry is never used, and is invalidated, reported
  and walked again.
- 64 KiB 4-way VIPT I-cache: 4 MSHRs with line buffers, fills marked not to
  install on invalidation, fence.i or poison, invalidations that probe all
  four alias sets, next-line and FTQ-directed prefetch, and tag and data
  parity checked on every read: a failing way is invalidated with the
  micro-op cache lines built from it and the line is fetched again from L2.
- Predecode with RVC expansion, instructions split across lines and pages,
  the fetch-block rule (at most two conditional branches a block) and its
  corrections, and overrides that reach line accesses already in flight.
- 4-wide decoder for RV64IMAFDC, Zicsr, Zifencei and the privileged
  instructions.
- 64-entry micro-op queue in 8 banks, written in FTQ order, 6 micro-ops a
  cycle to rename from registered output lanes with their PCs, and parity
  and FTQ-field checks at dequeue: a failing micro-op never reaches rename,
  delivery restarts after the last micro-op taken, and predecode counts the
  instructions before that point.
- Micro-op cache `lth_uop_cache`, looked up beside the I-cache for every
  FTQ entry and written into the queue in FTQ order with the decode path:
  64 sets by 8 ways of 8-micro-op lines tagged with the block start
  and the fetch context, tags in per-way 1R1W register files, a hit rule
  against the line's covered end, build slots that collect the decoder's
  micro-ops of eligible blocks and drop duplicates, exact purges by I-cache
  set and way including the spill line, fence.i and SFENCE.VMA clears that
  cancel a write in the same cycle, and parity on tags and data checked
  before any micro-op leaves. A block that the micro-op cache takes skips
  its second I-cache access, and the queue forms each block's end mark
  from the FTQ entry, so an override that moves the end of a block already
  handed over still leaves exactly one last micro-op. `doc/uop_cache.rst`
  specifies it.
- RAS register bank on APB: an error record and a saturating
  corrected-error counter per array class, poisoned-fill and
  dropped-update counters, one-shot error injection, and an interrupt with
  status and enable. The C header is `include/lth_ifu_ras.h`.
- RAM wrappers with stored parity, write-side error injection and a
  testbench backdoor; a reset synchronizer.

## Documents

- `doc/interface.rst`: everything seen at the ports, the micro-op format,
  the RAS register map and the targets.
- `doc/architecture.rst`: how the inside works, with the interfaces of the
  prediction units.
- `doc/btb.rst`, `doc/tage.rst` and `doc/uop_cache.rst`: the main BTB, TAGE
  with the indirect predictor, and the micro-op cache, each specified fully
  enough to model.
- `doc/design_review.rst`: the review findings and what covers each.
- `doc/protocol_model.rst`: the Murphi models of the I-cache fill and
  invalidation protocol and the rules they fixed.
- `doc/verification.rst`: what is run, and the tests planned for the parts
  not built or not connected yet.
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
the top-level tests on one, JOBS at a time, with line coverage built in),
`make coverage` (RTL line and branch coverage of those top-level runs,
summed by lcov), `make formal` (the SymbiYosys proofs, run beside the
simulations with its log in `build/formal.log`) and `make mutants` (the
mutant table's rows). Verilator 5.052, slang, Yosys and SymbiYosys
come with the machine image; `.ci/run` installs ccache, lcov and the RISC-V
binutils from Debian.

`make model` runs the Murphi models (rumur from Debian), and `make traces`
rebuilds the test programs and their commit traces (needs
gcc-riscv64-unknown-elf, device-tree-compiler and the PyPI package `spike`,
whose bundled Spike binary gives the `--log-commits` traces; CI replays the
committed traces).

## Measured results

Top-level figures are from `make ci` on seed 1; each recovery figure is the
worst sample of the test's programs.

| Figure | Target | Measured | Make target |
|---|---|---|---|
| Redirect to first micro-op, I-cache hit | at most 9 cycles | 8 cycles (every sample) | `make top-redirect_latency` |
| Redirect to first micro-op, micro-op cache hit | at most 5 cycles | 5 cycles (every sample: 37 in `redirect_latency`, 57 in `redirect_latency_uc`, 326 in `uc_guess_redirect`, 138 of them guess hits of blocks the micro-BTB missed) | `make top-redirect_latency`, `make top-redirect_latency_uc`, `make top-uc_guess_redirect` |
| The same while fills, prefetches and invalidations run | at most 9 / 5 cycles | 9 / 5 cycles | `make top-redirect_latency_traffic` |
| Micro-op delivery on loop kernels | at least 5.5 a cycle | 5.76 (kernel_norvc), 2.00 (kernel_alu), 2.00 (kernel_mixed) | `make top-delivery_upc` |
| Back-end mispredicts per 1,000 instructions, whole run (after the second pass) | none after the second pass | 0.19 (0.00) kernel_alu, 6.64 (0.00) kernel_mixed, 2.50 (0.00) kernel_norvc | `make top-predict_kernel_alu` (and `_mixed`, `_norvc`) |
| Override cost per taken branch on loop kernels, steady state | at most 0.18 cycles | 4.08 (kernel_alu), 4.06 (kernel_mixed), 0.08 (kernel_norvc) | `make top-override_budget` |
| Prediction cycles given up to predictor updates, 12-instruction loop with both blocks in one bank | none | 0 (16 updates dropped, 3.60 micro-ops a cycle) | `make top-bank_loop` |
| Error recovery, ITLB | one L2 round trip + 60 cycles (80) | 61 (APB), 54 (backdoor) | `make top-itlb_inject_apb`, `_backdoor` |
| Error recovery, I-cache tag | 80 cycles | 36 (APB), 50 (backdoor) | `make top-inject_ic_tag_apb`, `_backdoor` |
| Error recovery, I-cache data | 80 cycles | 47 (APB), 56 (backdoor) | `make top-inject_ic_data_apb`, `_backdoor` |
| Error recovery, micro-op cache tag | 80 cycles | 8 (APB), 18 (backdoor) | `make top-inject_uc_tag_apb`, `_backdoor` |
| Error recovery, micro-op cache data | 80 cycles | 11 (APB), 16 (backdoor) | `make top-inject_uc_data_apb`, `_backdoor` |
| Error recovery, micro-op cache error in the cycle of a back-end redirect or an override | 80 cycles | 33 (back end), 32 and 21 (back end, APB tag and data), 33 (override, APB) | `make top-uc_parity_backend_backdoor`, `make top-uc_parity_backend_apb`, `_apb_data`, `make top-uc_parity_override_apb` |
| Error recovery, FTQ | 80 cycles | 63 (APB), 9 (start flipped while its micro-ops wait in the queue); the backdoor test fails on its figure (listed below) | `make top-inject_ftq_apb`, `make top-ftq_queued_start` |
| Error recovery, micro-op queue | 80 cycles | 12 (APB), 12 (backdoor) | `make top-inject_uq_apb`, `_backdoor` |
| Predictor-array errors (micro-BTB, BTB, TAGE, ITTAGE, return stack) | committed stream unchanged | unchanged | `make top-pred_parity`, `make top-inject_btb_apb` (and the other predictor classes) |
| Top-level tests | all pass | 79 of 83 pass on seed 1; delivery_upc, override_budget, inject_ftq_backdoor and uc_branch_flip fail (listed below) | `make test-top` |
| RTL line and branch coverage of the top-level tests | 90% | 93.9% of lines, 92.3% of branches (108 runs, bound checkers left out) | `make coverage` |
| Mutants | all killed or proved equivalent | 28 of 30 killed, 2 waived (M15, M20, each with its reason in `dv/mutants/waivers.tsv`) | `make mutants` |
| FTQ and micro-op queue ordering proofs (SymbiYosys, unbounded) | all proved | FTQ at 4 entries and the queue at 8 entries proved (the queue in 640 s in CI, smtbmc with bitwuzla, 1-induction); every cover reached | `make formal` |
| Setup slack, whole design, slow corner, before placement | no negative slack at 2,500 ps | -2,700.7 ps (796,625 cells), with the micro-op cache connected but before this revision's micro-op cache and predecode timing changes; per unit in `syn/README.rst` | `make synth` |
| Setup slack, units synthesized alone, slow corner, before placement | no negative slack at 2,500 ps | btb +543.4, bpu +122.0, tage +368.3, ittage +856.3, fag +80.9, ftq +81.3, icache +60.8, itlb +66.4, decode +791.5, recovery +551.1, uop_queue +41.1, ras +895.5, predecode +337.9, uop_cache +96.2 ps (several from earlier revisions, see `syn/README.rst`) | `make synth-UNIT` |
| Decoder placed and routed | no negative slack, no DRC | setup +805.3 ps slow / +916.1 ps fast, hold +12.4 / +13.5 ps, 0 DRC | `make pnr-decode` |
| CI duration | 30 minutes | 23.7 minutes on an 8-core host, with the proofs beside the simulations | `.ci/run` |

## Known issues

- Delivery misses 5.5 micro-ops a cycle on two of the three kernels:
  kernel_norvc reaches 5.76, but kernel_alu and kernel_mixed stay at 2.00.
  Their blocks miss the 64-entry micro-BTB (below), so p2 overrides nearly
  every block and prediction restarts after each override. The micro-op
  cache now hits those blocks through the guess flag (2,880 of 5,758
  lookups on kernel_alu), so the overrides, not the delivery paths, set the
  figure. The `delivery_upc` test fails on the figure and is listed in
  `dv/tests/known_failures.txt`.
- Timing is not closed. `make synth` of the design with the micro-op cache
  connected, before this revision's timing changes, missed the 2,500 ps
  clock by 2,700.7 ps at the slow corner (796,625 cells). The failing paths
  form one chain in a single cycle from recovery's registered squash
  through the micro-op queue's ready to the micro-op cache, the cache's
  take of its u2 block, the I-cache fetch queue accept, and the cache's
  build write choice into its data array address. The micro-op cache now
  takes its write choice and data address from flops and registers its
  injection done pulse, which removes the tail of that chain, and
  predecode and the micro-op cache meet the clock on their own (`make
  synth-predecode` +337.9 ps, `make synth-uop_cache` +96.2 ps).
  The squash still reaches the queue's ready and the take into the I-cache
  in one cycle, and the whole design has not been synthesized since. This
  is the second whole-design attempt (the first, before the micro-op cache
  was connected, missed by 664.8 ps), so the miss is listed here.
- A guess hit of a line whose first instruction is a branch that only the
  level-2 BTB predicts can take 6 cycles from the redirect (limit 5). The
  p3 override arrives in the cycle the block is written to the queue, and
  that micro-op waits for its new end mark. It showed up once in 364
  samples of `uc_guess_redirect` on one build; CI's run of the test
  measures 5 in every sample.
- A guess lookup rejects a line that ended just before a third conditional
  branch, although that end does not depend on a prediction, because the
  line does not record why it ended. This costs hits only. The line's
  fixed-end bit has no parity, like its covered end, so a flip makes a
  guess miss or lets a guess hit a line whose end depends on a prediction.
- After a fetch-side correction and a taken p3 override of the same entry,
  the predictor applies the correction's checkpoint repair rather than p3's
  history bit, which costs prediction accuracy only. The recovery compare
  that drops a p3 override made moot by a correction (60 bits) and the
  micro-op cache's fixed-end select have not been through synthesis.
- `uc_branch_flip` fails: once a loop's `beq` turns from taken to not taken,
  the BTB update still writes the committed end at the not-taken branch and
  predecode accepts an early predicted end, so the loop head stays one
  block ending at the `beq` and the loop runs as three blocks an iteration
  (4.0 micro-ops a cycle). Moving such an entry's end back to the window
  broke 19 top-level tests and was not kept. A fix needs predecode to
  report the block's instruction count or to extend such a block with a
  correction.
- `uc_parity_backend_apb` and `uc_parity_backend_apb_data` pass on seeds 1
  to 3 with little margin. A run arms only 8 to 19 errors, because each one
  waits for a build write and then for a lookup of its set a loop pass
  later, so a seed can still end with no sample or without the back-end
  redirect cover. On seeds 4 to 10 the tag test gives no sample on seed 8
  and one sample of 81 cycles (limit 80, at 0x8000100c) on seed 6, and the
  data test misses both on seed 8. Seed 7 fails at cycle 5 on the micro-op
  cache checker's `a_quiet_in_reset`, also in a run of kernel_norvc with no
  plusargs, so it comes from the random initial state and not from the test.
- With APB data errors at 70% rename readiness and 20 per mille
  invalidations (`uc_parity_backend_apb_data` with those two values, seed 2,
  coverage build) the front end delivers the block at 0x80000d54 at cycle 5,278 where the
  predicted path continues at 0x80000d48, and the previous block ends
  without `end_of_block`. The build without coverage passes that run, so
  it depends on the initial state. This has not been analysed and no listed
  test runs that setting.
- An I-cache error is timed only when the fetch that found it is still
  needed, and a squashed fetch counts as needed when a fetch reads its line
  again within 8 cycles of the squash. A fetch of another line of the same
  set, whose read finds the error in a way it does not hit, still opens a
  sample, which then ends on that line's own refill.
- Predecode's checker drops its records of an ended block once predecode
  holds nothing, because FTQ pointers cannot be compared once the entry
  may be freed, so a re-delivery across such a gap is caught only by the
  queue's checker and the top-level model. The predecode unit testbench
  ties `recovery_predecode_cut_valid` low and has no FTQ lap between
  deliveries; both are exercised at the top level only.
- `inject_ftq_backdoor` fails on kernel_mixed, seed 1, on the recovery
  figure alone: five samples measure 86 to 105 cycles against 80, while
  the others are at most 10 (at most 20 on loops_calls). Each long sample
  starts at a flip in an entry whose micro-ops had all gone to rename,
  found by the update read after commit or by an address-table read of a
  stale queue lane. Nothing is fetched again for such an error, so the
  sample ends only when the FTQ index comes round again. The sample's end
  rule, not the design, sets these figures.
- `ftq_queued_start` gives no FTQ recovery sample on loops_calls with
  seeds 2 and 3 (seed 1 passes, and kernel_mixed passes on all three).
  In that program each queued flip is found by the FTQ address read of a
  queue lane that waits behind rename while rename holds its ready low,
  and the testbench opens no recovery sample inside such an idle window.
  Every one of these errors is reported and recovered, so the sample rule
  rather than the design leaves the program without a figure.
- `ras_regs_top` passes on seed 1 in CI's build. On an earlier revision
  of this design it failed on seeds 1 and 2: on priv_sv48 one ITLB
  recovery sample measured 94 cycles (seed 1) and one 88 cycles (seed 2)
  against the limit of 80, and on priv_sv39 with seed 1 the cover point
  `write_meets_report_ce_count` was never hit. Seeds 2 and 3 have not been
  run on this revision, and the long ITLB samples have not been analysed.
  Before the testbench stopped arming forced predictor injections during
  the design's synchronized reset, the run stopped earlier at the bank
  checker's `a_quiet_in_reset`.
- The micro-op queue's unit testbench injects stored-word parity errors
  (through `ras_uq_inject` and the bank backdoor) and FTQ error flags, but
  keeps its random squashes out of the discard cycle, the request cycle and
  an armed injection, and answers every request in the cycle it is raised.
  A check failure meeting a redirect or an override, and a request dropped
  because a squash already covers its point, are therefore checked at the
  top level only (`uq_error_with_override`, `ftq_queued_start`). It flips
  only words that the queue reads back from a bank, and it checks neither
  the conditional-branch mask of the restart prior nor the point's PC after
  a squash that continues its entry.
- The micro-op queue's unit testbench fails on seed 2. Two cuts at the
  same point in consecutive cycles (cycles 47,396 and 47,397, both at entry
  0 offset 0 with a new target each) leave the queue's kept PC at the first
  target, so the FTQ-field request at cycle 47,404 sends 0xffffa9b06cf57878
  instead of the second target 0x00003460866ac9c0. The second squash lands
  at the point, which should move the PC to its target.
- A micro-op cache block cut by a squash reports no block facts to the FTQ,
  and the join's 4-entry facts queue drops its oldest entry when full. Both
  cost prediction accuracy only.
- A completed build waits at most 4 cycles for a write slot, but the bound
  restarts at every squash, so squashes every few cycles can put a build
  write off. The micro-op cache's touch outputs are not connected, so an
  I-cache spill line in which no block of a streaming loop starts can age
  out and cost a rebuild (review row R6 is covered only in part).
- The micro-op cache unit testbench ties `recovery_uc_continue` high, so
  the last-lane end mark of a cut block is checked at the top level only.
- Since recovery samples are timed from the error report, the campaign
  runs draw different injections than before. Both I-cache tag tests pass
  on seeds 1 to 3. On seeds 4 and 5, `inject_ic_tag_backdoor` gets no
  I-cache tag sample on loops_calls, because every error found there needs
  no refetch or lies off the correct path ahead, and `inject_ic_tag_apb`
  misses its cover point `ic_tag_inject_idle` on loops_calls with seed 4.
- The campaign's interrupt handler clears the record before the status
  bit, so an error reported between the two writes raises no interrupt of
  its own. Its record stays valid and the next error only sets the
  overflow bit. Recovery samples take their location from the report, so
  they are not affected, but the handler checks no record for that error.
- An I-cache read that finds two or more failing ways of one class holds
  the array reads for up to 7 cycles, which can delay a redirect's first
  access or an invalidation acknowledge by as much. Nothing protects a line
  while it sits in an MSHR line buffer or the f2 registers, and parity
  finds only an odd number of flipped bits in a word.
- An FTQ entry whose start address fails its check when a micro-op cache
  refetch or an extending correction moves fetch back into it, which is
  not among the last 8 blocks handed to fetch, and whose predecessor is
  released or is not the block that led to it (the first block after a
  redirect), leaves no trusted restart address. The entry is held back
  from fetch and reported, and fetch waits there. A queue restart carries
  the PC of its next undelivered micro-op, from which the start is
  rebuilt, so only these two moves are left.
- The FTQ's parity checks (the f0 read, which now gates the fetch valid,
  the six address ports and the update read) have not been through
  synthesis.
- The clear of history and return stack on a failing FTQ checkpoint is
  checked in the FTQ unit test only up to the flagged restore.
- The FTQ presents one error report a cycle. When two entries fail in one
  cycle the second is reported only if a later read finds it again.
- An ITLB error is found only by a fetch lookup that matches the failing
  entry's stored tag. A flip that changes the tag leaves an entry that no
  lookup uses and that is never reported, until it is replaced or removed
  by SFENCE.VMA.
- The ITLB parity check (an XOR tree over each 99-bit entry beside the f1
  CAM compare) has not been through synthesis.
- A BTB update writes the place its metadata names without reading it
  again, so if that row changed since the lookup the block can overwrite
  another block or briefly sit in two ways (the next lookup that finds the
  copy removes it). A level-2 hit that arrives while the BTB's one own
  write waits is not promoted and is answered at p3 again. Only the first
  failing way of a lookup is reported, and parity errors found by the
  victim-row read are neither reported nor cleared. Tag bits above 21 enter
  through an 8-bit hash, so blocks can alias, at the cost of a
  misprediction.
- The BTB uses 32 `fakeram_256x128` macros, one per way, bank and level,
  where about 12 of 256x256 were planned, and leaves about 19% of each word
  unused.
- The BTB update knows the target only of the block's last instruction and
  of a slot-0 branch the prediction already held, so a conditional branch
  is entered in the BTB only once it has been taken or mispredicted.
- The overrides cost 4.08 (kernel_alu) and 4.06 (kernel_mixed) cycles per
  taken branch against a budget of 0.18 (kernel_norvc 0.08), so
  `override_budget` fails on both (listed in `dv/tests/known_failures.txt`).
  The micro-BTB's size is the cause, as the item on its 64 entries explains.
- A tight loop is predicted from the micro-BTB and level 2 for several
  iterations before its first commit-time update lands: `bank_loop` sees one
  back-end mispredict in the third iteration, which the kernels' two-pass
  warm-up hides.
- TAGE rows are written back from the copy read at prediction, so an update
  of the same row by another block in between is lost. When an allocation
  fails only the next table's usefulness bit is cleared, one update cleans
  only the lowest-numbered failing tagged row, and ITTAGE has no confidence
  counter, because the metadata has room for one row image.
- A predictor update that meets a p0 read of its own bank is ruled out by
  the predictor top and caught only by an assertion in TAGE.
- The predictor top carries the lookup's history to the FTQ in its own
  metadata slice (`HIST_META_W` bits an entry) and hands it back in the
  TAGE and ITTAGE updates, which take their rows from their own metadata
  and do not read it, so those FTQ bits are spent for nothing.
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
- The 64-entry micro-BTB cannot hold the kernels' blocks, so nearly every
  block of kernel_alu and kernel_mixed misses and pays a p2 override. Each
  12-instruction body needs two entries there: its first block ends after 8
  instructions but before start+32 because of compressed code, and its second
  ends at the taken jump. That is 320 entries a pass for kernel_alu and 256
  for kernel_mixed, which round-robin replacement over 64 entries turns into
  no hits at all. kernel_norvc needs one entry a body (64) and passes. In a
  build with 512 entries (not committed) the override cost falls to 0.69
  (kernel_alu) and 0.56 (kernel_mixed) cycles per taken branch, and
  delivery on kernel_alu rises from 1.97 to 3.11 micro-ops a cycle. The rest
  is 120 p3 overrides from level-2 BTB hits on each kernel, which alone
  cost 0.25 cycles per taken branch on kernel_alu. Meeting the 0.18 budget
  needs a larger or differently organized micro-BTB, or kernels within its
  reach.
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
  worst path runs from the level-1 BTB read to the p2 answer port (122.0 ps
  at the slow corner), and the repair keeps 186.1 ps into the return stack
  and 540.8 ps into the TAGE and ITTAGE RAM addresses.
- `lth_bpu` has no mutant rows, and of its parts only `lth_bpu_repair` has
  a unit testbench. The rest is covered by the top-level tests.
- The micro-op queue's order check tells a squash one whole FTQ length away
  from the expected block apart by the expected block's cut bit; it has no
  pointer to the FTQ head.
- Of the Murphi counterexamples in `doc/protocol_model.rst`, traces 2, 5 and
  7 have directed I-cache unit tests; traces 3 and 4 (a fence.i or an
  invalidation in a fill's install cycle) are reached only by random
  traffic, trace 1 cannot happen in this design (an assertion checks it),
  and trace 6 needs the micro-op cache in the top level.
- PMP regions that govern instruction fetch must cover whole 4 KiB pages,
  because the ITLB keeps one PMP answer per page.
- The reset-quiet assertions start at the second clock edge of reset: with
  random initial state a unit whose synchronized reset is low from time
  zero sees no reset edge in simulation before the first clock edge.
- Mutant M15 (reset value of the invalidation probe's compare-valid flop)
  survives and is waived: the flop's value in the first cycle after reset
  is masked by valid bits the same reset clears. It was not proved
  equivalent with eqy.
- `.ci/run` took 23.7 minutes on an 8-core host. Its top-level tests, unit
  testbenches and mutants run JOBS at a time and the proofs beside them, so
  a 2-core host will take well over the 30-minute aim.
- The 8-entry queue proof takes 640 to 811 s in CI and relies on an input
  rule for the override hold (it names a block inside the FTQ window and
  every micro-op the queue holds is older), which the queue's checker
  asserts in simulation (`a_hold_before_block`) but no proof shows at the
  recovery end. Its drain bound allows one more ready cycle for micro-ops
  held in their write cycle, and a cover shows that cycle is used. The rule
  that the output lanes are full but in the cycle after a hold holds only
  without parity errors, so it is a harness invariant and not a checker
  assertion.
- The 16-entry micro-op queue proof takes 20 to 40 minutes and runs only in
  `dv/formal/run.sh long`, so CI proves the queue at 8 entries.
- Only the decoder has been placed and routed; the top and the FTQ need
  more memory than this 23 GB machine has for `make pnr`, and no
  gate-level simulation has been run.
- The micro-op queue forms PCs a cycle before rename sees them. A squash
  that cut a block behind an end-of-block micro-op already in the output
  lanes would leave that micro-op with the old prediction. Predecode's
  timing rules this out and the queue's checker asserts it, and the
  top-level tests with the predictors on pass it, but the micro-op cache's
  shorter path fired it when it was connected.
- A fetch that finds its line still waiting in an MSHR for the install
  takes it from there and marks it not installed, so such a block will not
  be built into the micro-op cache.
- An invalidation's acknowledge bound grows by two cycles for every squash
  while it is in progress, so squashes in every other cycle (back-to-back
  back-end redirects, say) hold it back for as long as they last.
- The I-cache tag word is 65 bits and takes two 256x34 macros a way, where
  one 256x64 macro a way was planned. The FTQ metadata stays in flops
  because each slice is under the 4,096-bit macro threshold.
