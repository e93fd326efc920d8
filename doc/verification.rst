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
     - Unit testbenches on three seeds: FTQ with fetch address generation
       and recovery control (random traffic against a model of the FTQ,
       plus directed cases from the design review), I-cache (own L2 model,
       misses, MSHR reuse, invalidation races, alias probes, fence.i with a
       fill in flight, poison, squashes), ITLB, predecode, decoder, micro-op
       queue, and the reference model's cross-check of the decoder and the
       RVC expander over every halfword and a few million 32-bit words.
   * - ``make test-top``
     - The tests of ``dv/tests/top_tests.txt`` on seed 1: every program
       end to end with rename backpressure and random L2 and L2 TLB latency,
       every redirect cause back to back and with a commit in the same
       cycle, the redirect latency measurement, a 32-bit instruction across
       a page whose second half misses in the ITLB and whose second page
       faults, fence.i with fills in flight, SFENCE.VMA during a pending
       ITLB miss, M and S/U fetches of Bare pages under PMP, poisoned fills
       on the correct and a wrong path, invalidations of lines in use and
       of aliases, reset in mid-traffic, and a redirect, an invalidation and
       an APB access in the first cycle after reset. With the predictors on,
       the kernels must reach a steady state with no back-end mispredict,
       deep recursion must overflow the return stack and mispredict a
       return after it, indirect jumps must be predicted by the indirect
       predictor, a one-bank loop must never give prediction cycles up to
       updates, and single-bit errors injected into every predictor array
       must leave the committed stream unchanged.
   * - ``make mutants``
     - The rows of ``dv/mutants/mutants.tsv`` for the units built so far,
       each a deliberate test bug applied to a copy and run against its
       unit test.
   * - ``make model``
     - The Murphi models of the I-cache fill and invalidation protocol, and
       their planted fault (not in CI).

Planned tests
=============

These cases wait for units that are not built yet.

* A micro-op cache build waiting behind lookups when an SFENCE.VMA or
  fence.i is taken: no line of the old translation becomes valid.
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
* Every single-bit error injected into each protected array, with the
  committed stream unchanged and recovery within one L2 round trip plus 60
  cycles.
