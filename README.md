# Lethem-IFU

Lethem-IFU is the instruction-supply front end of an out-of-order RV64GC
server core, written in SystemVerilog for one 400 MHz clock on ASAP7. It
predicts fetch blocks, fetches them through a VIPT L1 instruction cache and
ITLB, predecodes and expands compressed code, decodes four instructions a
cycle and hands micro-ops to a 6-wide rename in program order.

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
 | fetch   |<--------| BTB, TAGE, return stack,  |   (planned)
 | address |-------->| indirect predictor        |
 +---------+   p0    +---------------------------+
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
 +-----------+  8 a cycle (planned)            +------------------+
 | uop cache |-------------------------------->| micro-op queue   |--> rename
 +-----------+                                 | 64, 6 a cycle    |
                                               +------------------+
```

## Features

Only what is listed here works in this release.

- Top level `lth_ifu` with its final ports (rename, back-end redirect and
  commit, L2 read and invalidation channels, L2 TLB, APB, interrupt).
- Shared package `lth_pkg`, RAM wrappers with stored parity, write-side
  error injection and a testbench backdoor, and a reset synchronizer.

## Documents

- `doc/interface.rst`: everything seen at the ports, the micro-op format and
  the targets.
- `doc/architecture.rst`: how the inside works.
- `doc/design_review.rst`: the review findings and what covers each.

## Running

The test command, which CI runs through `.ci/run`, is

    make ci

It runs `make lint` (Verilator -Wall and slang on the design and on the
design with its checkers), `make elab` (Yosys reads the whole design and
reports no latch, combinational loop, undriven or multiply driven net) and
`make test` (unit and top-level tests). Verilator 5.052, slang and Yosys come
with the machine image.

## Measured results

None yet.

## Known issues

- The RAS register bank is not built: every APB access completes with
  PSLVERR set.
