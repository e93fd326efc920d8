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

| Unit | What it does |
|---|---|
| Fetch address generation | p0 to p3 stages, 64-entry micro-BTB in flops with parity, holding taken blocks and blocks that do not end at start+32, with use bits that keep a resident set when a loop has more blocks than entries |
| Predictors | Two-level BTB (2,048 + 6,144 blocks), TAGE with a bimodal base and six tagged tables, ITTAGE, 32-entry return stack, p2 and p3 overrides that correct their block in place, exact repair on every redirect, banked commit-time update queue |
| FTQ | 32 entries, fetch, prefetch and commit pointers, checkpoints and update metadata, rewind at (entry, offset), parity checked at every read with restart from a trusted address |
| Recovery control | Every back-end cause (mispredict, exception or interrupt, refetch, fence.i, SFENCE.VMA), fetch-side corrections, queue and FTQ parity restarts, overrides, the fetch context, in-order commit |
| ITLB | 48 entries, Bare, Sv39 and Sv48, 4 KiB to 512 GiB pages, SFENCE.VMA by the RISC-V rules, one L2 TLB walk, parity with invalidate and walk again |
| I-cache | 64 KiB, 4 ways, VIPT, 4 MSHRs, fills not installed after an invalidation, fence.i or poison, alias probes with a bounded acknowledge, pseudo-LRU also touched by micro-op cache hits, next-line and FTQ-directed prefetch, tag and data parity with invalidate and refill |
| Predecode and decode | RVC expansion, instructions split across lines and pages, the fetch-block rules and their corrections, 4-wide decode of RV64IMAFDC, Zicsr, Zifencei and the privileged instructions |
| Micro-op cache | 64 sets by 8 ways of 8-micro-op lines tagged with block start and fetch context, hit rule against the covered end, duplicate-free builds, exact purges, parity checked before any micro-op leaves (`doc/uop_cache.rst`) |
| Micro-op queue | 64 entries in 8 banks, written in FTQ order, 6 a cycle to rename from registered lanes, parity and FTQ-field checks at dequeue with restart after the last micro-op taken |
| RAS registers | APB bank with an error record and saturating counter per array class, poisoned-fill and dropped-update counters, one-shot error injection, interrupt; C header `include/lth_ifu_ras.h` |

RAMs sit behind wrappers with stored parity, write-side error injection and
a testbench backdoor, and the reset release goes through a synchronizer.

## Documents

| Document | Contents |
|---|---|
| `doc/interface.rst` | Ports, micro-op format, register map and targets |
| `doc/architecture.rst` | How the inside works |
| `doc/btb.rst`, `doc/tage.rst`, `doc/uop_cache.rst` | The main BTB, TAGE and ITTAGE, and the micro-op cache, each specified fully enough to model |
| `doc/design_review.rst` | Review findings and the test that covers each |
| `doc/protocol_model.rst` | Murphi models of the I-cache fill and invalidation protocol |
| `doc/verification.rst` | What is run and how |
| `doc/known_issues.rst` | Everything missed, failing or weak |
| `dv/tb/README.rst`, `dv/formal/README.rst`, `syn/README.rst`, `dv/gate/README.rst` | Testbench, proofs, synthesis and layout, gate-level checks |

## Running

CI runs `.ci/run`, which installs ccache, lcov and the RISC-V binutils from
Debian and then runs the test command

    make ci

That is `make lint` (Verilator -Wall and slang), `make elab` (Yosys finds no
latch, loop, undriven or multiply driven net), `make test` (unit and
top-level tests), `make coverage`, `make formal` and `make mutants`.
Verilator 5.052, slang, Yosys and SymbiYosys come with the machine image.
Outside CI, `make model` runs the Murphi models and `make traces` rebuilds
the test programs and their Spike commit traces. `make synth`, `make
synth-UNIT` and `make pnr-UNIT` run the ASAP7 flow (`syn/README.rst`), and
`make gate-reset` and `make gate-test` check its netlist
(`dv/gate/README.rst`).

## Measured results

Top-level figures are from `make ci` on seed 1 (the coverage build), and
each recovery figure is the worst sample of the test's programs.

| Figure | Target | Measured | Make target |
|---|---|---|---|
| Redirect to first micro-op, I-cache hit | at most 9 cycles | 8 cycles (mean 8.00) | `make top-redirect_latency` |
| Redirect to first micro-op, micro-op cache hit | at most 5 cycles | 5 cycles in all 1,770 samples of `redirect_latency`, `redirect_latency_uc`, `uc_guess_redirect` (311 guess hits), `uc_level2_guess` and `uc_eob_squash_latency` | `make top-redirect_latency_uc`, `make top-uc_guess_redirect`, `make top-uc_level2_guess`, `make top-uc_eob_squash_latency` |
| The same while fills, prefetches and invalidations run, redirects apart | at most 9 / 5 cycles | 9 / 5 cycles | `make top-redirect_latency_traffic` |
| The same after a storm of refetches while an invalidation waits | at most 9 / 5 cycles | 10 / 5 cycles (9 on seeds 1 to 3 of the plain build); missed, listed | `make top-probe_storm_latency` |
| The same with the redirect taken 13 to 17 cycles after the invalidation | at most 9 / 5 cycles | up to 12 / 5 cycles, 13 when the first instruction crosses two lines (the design's bound); 11 across two lines on this seed, and 11, 12 and 10 on seeds 1 to 3 of the plain build; missed, listed | `make top-probe_window_latency` |
| The same while wrong-path fills of the target's set complete | at most 9 / 5 cycles | 9 / 5 cycles | `make top-fill_storm_latency` |
| Invalidation acknowledge under back-to-back redirects | 20 cycles (specification) | 20 cycles | `make top-inv_ack_redirect_storm` |
| Micro-op delivery, kernels that fit the micro-BTB | at least 5.5 a cycle | 5.76 (kernel_norvc), 5.76 (kernel_mixed_small), 5.82 (kernel_norvc_small) | `make top-delivery_upc` |
| Micro-op delivery, kernels past the micro-BTB's 64 entries | at least 5.5 a cycle | 2.27 (kernel_alu), 2.37 (kernel_mixed) | `make top-delivery_upc` |
| Override cost per taken branch, steady state | at most 0.18 cycles | 0.082, 0.094, 0.059 on the three kernels above; 3.37 and 3.12 on kernel_alu and kernel_mixed | `make top-override_budget` |
| Back-end mispredicts per 1,000 instructions after the second pass | none | 0.00 on every kernel | `make top-predict_kernel_alu` (and `_mixed`, `_norvc`) |
| Prediction cycles given up to predictor updates, one-bank loop | none | 0 (3.60 micro-ops a cycle) | `make top-bank_loop` |
| Error recovery, ITLB | one L2 round trip + 60 cycles (80) | 61 (APB), 80 (backdoor) | `make top-itlb_inject_apb`, `_backdoor` |
| Error recovery, I-cache tag | 80 cycles | 37 (APB), 41 (backdoor) | `make top-inject_ic_tag_apb`, `_backdoor` |
| Error recovery, I-cache data | 80 cycles | 46 (APB), 64 (backdoor) | `make top-inject_ic_data_apb`, `_backdoor` |
| Error recovery, micro-op cache tag | 80 cycles | 12 (APB), 18 (backdoor) | `make top-inject_uc_tag_apb`, `_backdoor` |
| Error recovery, micro-op cache data | 80 cycles | 13 (APB), 15 (backdoor) | `make top-inject_uc_data_apb`, `_backdoor` |
| Error recovery, micro-op cache error in the cycle of a back-end redirect or an override | 80 cycles | 30 (back end, backdoor), 25 and 27 (back end, APB tag and data), 7 and 10 (override, APB tag and data) | `make top-uc_parity_backend_backdoor`, `_apb`, `_apb_data`, `make top-uc_parity_override_apb`, `_apb_data` |
| Error recovery, FTQ | 80 cycles | 60 (APB), 38 (backdoor), 11 (start flipped while its micro-ops wait in the queue), 10, 11, 10 and 12 (start flipped as fetch moves back into any, an old, the oldest held and a first entry) | `make top-inject_ftq_apb`, `_backdoor`, `make top-ftq_queued_start`, `make top-ftq_move_start_any` (and `_old`, `_released`, `_first`) |
| Error recovery, micro-op queue | 80 cycles | 12 (APB), 12 (backdoor) | `make top-inject_uq_apb`, `_backdoor` |
| Predictor-array errors (micro-BTB, BTB, TAGE, ITTAGE, return stack) | committed stream unchanged | unchanged | `make top-pred_parity`, `make top-inject_btb_apb` (and the other predictor classes) |
| Top-level tests | all pass | 107 of 112 pass; `delivery_upc` and `override_budget` on kernel_alu and kernel_mixed, `uc_branch_flip`, `probe_storm_latency` and `probe_window_latency` fail (listed) | `make test-top` |
| RTL line and branch coverage of the top-level tests | 90% | 94.6% of lines, 91.9% of branches (151 runs) | `make coverage` |
| Mutants | all killed or proved equivalent | 28 of 30 killed; M15 and M20 survive and are waived with their reasons (eqy proves neither) | `make mutants` |
| FTQ and micro-op queue ordering proofs (SymbiYosys, unbounded) | all proved | all proved: queue at 8 entries (903 s), FTQ at 4 (80 s), every cover reached, 5 seeded faults caught | `make formal` |
| Setup slack, whole design, slow corner, before placement | no negative slack at 2,500 ps | -335.4 ps (700,079 cells); +727.8 ps at the fast corner; missed, listed | `make synth` |
| Setup slack, units synthesized alone, slow corner, before placement | no negative slack at 2,500 ps | ftq -51.0 ps (101,092 cells); btb +543.4, bpu +122.0, tage +368.3, ittage +856.3, fag +80.9, icache +60.8, itlb +66.4, decode +791.5, recovery +551.1, uop_queue +41.1, ras +895.5, predecode +337.9, uop_cache +96.2 ps from earlier revisions | `make synth-UNIT` |
| Units placed and routed, the large ones at reduced sizes (`syn/layout_sizes.tsv`) | every unit, no negative slack, no DRC | 8 of 15 pass (decode, recovery, ras, rstack, ittage, tage, ftq at 4 entries, predecode); fag -15.4 ps, itlb, btb, bpu, icache, uop_queue and uop_cache fail or were not placed; listed | `make pnr` |
| Gate-level reset from X and one top-level test | pass | not run on a netlist (none produced); both pass on the RTL stand-in | `make gate-reset`, `make gate-test` |
| CI duration | 30 minutes | 20.6 minutes (1,236 s) on 8 cores; not measured on 2 cores | `.ci/run` |

## Known issues

The known issues are listed in `doc/known_issues.rst`, one line each.
