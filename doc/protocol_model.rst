=======================================
L1 I-cache fill and invalidation models
=======================================

We model-checked the I-cache's miss, fill and invalidation protocol with
rumur before writing its RTL. There are two models in ``dv/protocol``. The
message model (``l1i_messages.m``) makes every action of the I-cache, the L2
and the core one atomic step, so it covers every interleaving of messages.
The pipeline model (``l1i_pipeline.m``) fires one rule per clock cycle and
follows the fetch pipeline, the MSHRs and the invalidation probe cycle by
cycle, so it covers what can happen within one cycle.

Data is a version number for each line. A store made at the L2 raises the
version and is followed by an invalidation of the line. Both models keep a
ghost value, the floor, which is the oldest version that a fetch starting now
may be given. The floor rises to the store's version when the invalidation is
acknowledged, and to the current version when fence.i is taken. A fetch
records the floor when it starts (in the pipeline model, when it enters f0),
and the data it is given must not be older.

Running
=======

``make model`` runs ``dv/protocol/run.sh``. For each model the script
translates it with rumur, compiles the verifier with ``cc -O2 -mcx16`` under
``/tmp/lth_murphi`` and runs it on two threads. A model fails when it reports
an error, a deadlock, a liveness violation or an unreached cover, when its
output has no state count, or when it does not finish within 300 seconds
(``LTH_MURPHI_TIMEOUT`` changes the limit). The script prints the states
explored and the covers reached, and ends with a ``N passed, N failed`` line.

``run.sh --planted`` runs a copy of each model in which a late miss may attach
to a marked MSHR (the fix of design review finding R10 removed). Each copy
must fail with "stale data delivered to a fetch", and the run fails if a copy
passes or fails for any other reason. The rumur package must be installed
(``apt-get install rumur``).

What is checked
===============

Both models check the same properties.

* A valid I-cache line (and, in the message model, a valid UC line) is never
  older than the floor. So no fetch that starts after an invalidation
  acknowledge or after a fence.i can hit stale data.
* Data handed to a fetch, from the array or from an MSHR line buffer, is never
  older than the floor that the fetch recorded. Poisoned data is exempt,
  because it becomes faults.
* A waiting fetch always waits on a busy MSHR, and each MSHR has at most one
  waiter.
* Invalidations are acknowledged in the order they were taken.
* A message that its receiver does not expect is an error: a beat for an MSHR
  in the wrong state, beat 1 before beat 0, or a request for an MSHR number
  that the L2 still serves.
* From every reachable state, a state can be reached where every MSHR is free,
  every invalidation is acknowledged and no fetch is waiting. This is rumur's
  liveness check, which is weaker than "eventually" under fairness.
* No deadlock, with rumur's stuttering detection (a state whose every
  successor is itself).

Covers show that the cases of interest are reached. Among them are a marked
fill that gives an old line to a fetch that waited before the mark, a miss
that sends a fresh request beside a marked MSHR, a fence.i in an install
cycle, and a fill that rewrites a line its set already holds.

The message model
=================

The message model has one physical line in two alias sets, two MSHRs (MSHR 0
is kept for demand misses), one demand fetch at a time, and one store. The
I-cache is a state machine per MSHR (free, request, sent, half) and per line
copy. The micro-op cache has one line per physical line, keyed by the alias
set it was built from, and one build slot. The L2 serves each MSHR number in
its own one-deep slot, reading memory when it sends a beat, and the beat
arrives later. Beats of different MSHRs therefore arrive in any order, which
covers every order of one response queue. Beat 1 is sent after beat 0 has
arrived, which loses no case because the line's version is that of its older
beat. Invalidations wait in a queue. An invalidation is taken, marks the fills
of its line, probes each alias set in a separate step (removing the copy, the
UC line built from it and a build that read it) and is then acknowledged.
Evictions, prefetches, UC builds, redirects and fence.i can happen at any
step, and either beat can be poisoned.

The pipeline model
==================

The pipeline model has the same line, alias sets, MSHRs and store. Each cycle
picks its inputs: a fetch or a prefetch probe in one alias set, an L2 action
(take the presented request, or send a beat for one MSHR), a store or a valid
invalidation, and a redirect or a fence.i. The fetch pipeline has f0 (entry),
f1 (valid bits and data read) and f2 (compare, and on a miss the MSHR lookup,
allocation or wait). A fetch waits in f2 until its fill completes and then
takes the line buffer. A prefetch reads the tags in its start cycle and takes
an MSHR in the next. Beat 1 is registered, and the fill installs and hands the
line to its waiter in the following cycle, then frees the MSHR. An
invalidation is taken when the probe is idle. The probe reads one alias set a
cycle starting in the cycle after the accept, clears a hit in the cycle after
the read, and gives the acknowledge pulse with its last compare.

Results
=======

The times are from a shared 8-core machine.

=====================  ================  =========  ==========  ==========  ====================
Model                  Size              States     Rules       Time        Result
                                                    fired
=====================  ================  =========  ==========  ==========  ====================
Message                1 line, 2 sets,   1,360,836  11,411,741  about 45 s  no error
                       2 MSHRs, 1 store
Pipeline               1 line, 2 sets,   495,023    7,603,096   about 95 s  no error
                       2 MSHRs, 1 store
Message, R10 removed   as above          stops                  under 1 s   stale data delivered
                                         early
Pipeline, R10 removed  as above          stops                  about 2 s   stale data delivered
                                         early
=====================  ================  =========  ==========  ==========  ====================

The pipeline model first took 378 s, so we removed poisoned beats from it.

What the models leave out
=========================

Larger sizes do not finish in five minutes. The message model with two stores
reached 12.2 million states in 180 s and its liveness check did not end, and
with two line addresses it passed 18 million states unfinished. So the
following are not covered.

* Two invalidations queued at once, and the order of their acknowledges
  (with one store the order check is trivial).
* Two different lines competing for MSHRs, and the next-line prefetch.
* Four MSHRs and four alias sets. We expect no new case from them, because
  every rule acts on all MSHRs or all sets alike.
* In the pipeline model, poisoned beats, the micro-op cache, and the stages
  after f2.
* Port conflicts. Fetch reads, prefetch probes, invalidation probe reads and
  installs may all use the tags in one cycle. The RTL must arbitrate them
  without breaking the rules below.
* The ITLB, SFENCE.VMA, parity errors and replacement policy (an eviction is a
  free action of the message model).

In the pipeline model a fetch held in f1 reads the arrays again in every cycle
it is held, and a miss squashed in its allocation cycle keeps its MSHR as if it
were a prefetch. These are modelling choices, not rules.

Rules we had to decide
======================

The models hold exactly these rules.

#. A miss may attach to an MSHR that holds its physical line, is not marked
   and has not yet received beat 1. The alias set does not matter, and the
   fill installs only in the set of the access that allocated the MSHR.
#. An MSHR in its install cycle takes no new waiter. A miss that finds only
   such an MSHR takes another one and sends a fresh request.
#. A miss with nothing to attach to takes a free MSHR. With none free it
   waits in f2 and tries again every cycle.
#. A prefetch never takes MSHR 0. It is not issued for a line that an unmarked
   MSHR holds, and it may be issued beside a marked one.
#. An install writes the way of its set that already holds the line, if there
   is one, so a set never holds a line twice. Two fills of one line are legal.
#. An accepted invalidation marks every in-flight fill of its line in the
   accept cycle. A fill allocated in that cycle or later is not marked,
   because its request reaches the L2 after the store.
#. The probe reads its first alias set no earlier than the cycle after the
   accept. The invalidation ready stays low from the accept to the
   acknowledge, so acknowledges come in order.
#. A probe clear and an install into the same set in one cycle leave the
   installed line valid. This is safe because that fill is unmarked and its
   data is new.
#. fence.i marks every MSHR that is not free, including one whose request the
   L2 has not taken yet. A fence.i in the install cycle of a fill cancels the
   install.
#. fence.i also drops a micro-op cache build in progress.
#. A marked MSHR keeps its number until beat 1 arrives, and its request is
   still sent. So every beat finds an MSHR that expects it.
#. A redirect of any cause, fence.i included, detaches the waiting fetch. The
   fill then completes with no waiter. A fetch takes an MSHR's data once, in
   the cycle the fill completes.
#. A poisoned fill is not installed, and its waiting fetch still takes the
   line, whose instructions become faults.

The models also assume the interface specification's rules for the
neighbours (its "L2 protocol" section): fence.i comes only after every older
store has been made at the L2, the invalidation comes no earlier than the
cycle after the store, and a beat sent after the store carries the new
data.

Counterexamples
===============

Each trace below is short enough to become a directed test. Traces 1 to 3
were found by the models as first written. Traces 4 to 6 were found by
removing a rule that the models already held, to show the rule is needed.
Trace 7 is the planted R10 bug. Line X is the only line. For the pipeline
traces, cycle 1 is the first cycle after reset.

1. **A second fill of an installed line** (message model, rule 5).

   a. A fetch of X in alias set 1 misses.
   b. Before the miss takes an MSHR, a prefetch of X in set 1 takes MSHR 1,
      the L2 answers it, and X is installed in set 1.
   c. The miss takes MSHR 0 and sends a fresh request. Both beats return and
      the fill installs X in set 1 again.

   Without rule 5 set 1 holds X in two ways. Expected: one copy, and the fetch
   gets the line from MSHR 0.

2. **A miss attaches to an MSHR in its install cycle** (pipeline model,
   rule 2).

   a. Cycle 1: a prefetch probe of X in set 0. Cycle 2: it takes MSHR 1.
      Cycle 3: the L2 takes the request.
   b. Cycle 4: beat 0 for MSHR 1, and a fetch of X in set 0 enters f0.
   c. Cycle 5: beat 1 for MSHR 1. The fetch reads the tags in f1 and finds no
      X.
   d. Cycle 6: MSHR 1 installs X and frees. The fetch misses in f2 and its
      lookup matches MSHR 1.

   Without rule 2 the fetch waits on a free MSHR, and hangs or takes the next
   fill of MSHR 1. Expected: the fetch takes MSHR 0, sends a fresh request,
   and its fill rewrites X in set 0 (rule 5).

3. **fence.i in an install cycle** (pipeline model, rule 9).

   a. Cycles 1 to 3 as in trace 2.
   b. Cycle 4: beat 0 for MSHR 1 (old data).
   c. Cycle 5: beat 1 for MSHR 1 (old data), and a store to X is made at the
      L2 in the same cycle.
   d. Cycle 6: fence.i from the back end, in MSHR 1's install cycle.

   If the install wins over the fence.i clear, the old X stays valid after
   the fence.i. Expected: X is not valid after cycle 6, and the next fetch of
   X misses and gets the new data.

4. **An invalidation taken in an install cycle** (pipeline model, rule 7).

   a. Cycles 1 to 5 as in trace 3.
   b. Cycle 6: the L2's invalidation of X is taken while MSHR 1 installs the
      old X in set 0.
   c. The probe compares both sets and acknowledges.

   If the probe reads set 0 in cycle 6 it misses the install, and the old X
   stays valid after the acknowledge. Expected: the probe reads set 0 in
   cycle 7, finds X and removes it.

5. **Fills marked after the probe** (message model, rule 6).

   a. A prefetch of X in set 1 takes MSHR 1 and the L2 takes the request.
   b. The L2 sends beat 0 (old data). The store to X is made.
   c. Beat 0 arrives. The L2 sends beat 1 (new data).
   d. The invalidation of X is taken, and set 1 is probed (no X yet).
   e. Beat 1 arrives and the fill installs X, whose first half is old, in
      set 1.
   f. Set 0 is probed and the invalidation is acknowledged.

   Without marking at the accept the half-old X survives the acknowledge.
   Expected: MSHR 1 is marked at step d and does not install.

6. **A micro-op cache build across fence.i** (message model, rule 10).

   a. Steps a to c of trace 5, then beat 1 arrives and X is installed in
      set 1 (no invalidation has been taken, so this is legal).
   b. A micro-op cache build starts from X in set 1.
   c. fence.i.
   d. The build writes its micro-op cache line.

   Without rule 10 the old micro-ops are valid after the fence.i. Expected:
   the build is dropped.

7. **Finding R10, planted** (both models).

   a. A prefetch of X in set 1 takes MSHR 1 and the L2 takes the request.
   b. Beat 0 is sent and arrives (old data). The L2 sends beat 1 (old data).
   c. The store to X is made at the L2. fence.i follows and marks MSHR 1.
   d. A fetch of X in set 1 misses and attaches to the marked MSHR 1.
   e. Beat 1 arrives and the old line goes to a fetch that started after the
      fence.i.

   The pipeline model finds the same bug with a demand miss in place of the
   prefetch: the invalidation marks MSHR 0 while a fetch waits on it, fence.i
   squashes that fetch, and the fetch after the fence.i attaches to MSHR 0.
   Expected: the late miss takes another MSHR (or waits for one), sends a
   fresh request and gets the new line.
