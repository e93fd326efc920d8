============
Architecture
============

Lethem-IFU keeps a 6-wide rename stage fed. A prediction pipeline runs ahead
and writes fetch blocks into a 32-entry fetch target queue (FTQ). Two
delivery paths drain the FTQ in order. A block that hits in the micro-op
cache streams up to 8 micro-ops a cycle into the micro-op queue. Any other
block goes through the ITLB and the L1 instruction cache, predecode and the
4-wide decoder, and its micro-ops are also built into the micro-op cache.
The micro-op queue hands up to 6 micro-ops a cycle to rename. The back end
sends redirects and commits, and the FTQ keeps what the predictors need for
their update at commit.

Everything runs on one clock at 400 MHz and every array carries parity. The
ports and their rules are in the interface specification; this document
explains how the inside works.

Block diagram
=============

.. code-block:: text

                redirect, commit, context                  APB   ras_irq
                         |                                  |       ^
                         v                                  v       |
    +--------------------------------------+        +-----------------+
    | recovery control                     |<-errors-| RAS registers   |
    +--------------------------------------+        +-----------------+
         | restart            | update
         v                    v
    +---------+  p2/p3  +---------------------------+
    | fetch   |<--------| BTB, TAGE, return stack,  |
    | address |-------->| indirect predictor        |
    | uBTB    |   p0    +---------------------------+
    +---------+
         | blocks
         v
    +---------+ prefetch +------+   +-----------+   L2 request/response
    |  FTQ    |--------->| ITLB |-->| I-cache   |<-----------------------> L2
    | 32      |--+       +------+   +-----------+   invalidation
    +---------+  |          ^ L2 TLB      | lines
         |       |          v             v
         |       |                 +-------------+   +---------+
         |       +---------------->| predecode   |-->| decoder |--+ build
         |                         +-------------+   +---------+  |
         v                                                        |
    +-----------+  stream 8 a cycle      +------------------+     |
    | uop cache |----------------------->| micro-op queue   |<----+
    | 4,096     |<------ build ----------| 64, 6 a cycle    |--> rename
    +-----------+                        +------------------+

Units
=====

.. list-table::
   :header-rows: 1
   :widths: 26 20 54

   * - Unit
     - Module
     - Job
   * - Fetch address generation
     - ``lth_fag``
     - PC register, next-PC select, prediction stages p0 to p3, the
       micro-BTB, and the overrides by the main predictors at p2 and p3.
   * - Predictor top
     - ``lth_bpu``
     - The BTB, TAGE, the indirect predictor and the return stack, the p2
       and p3 answers, history and return-stack repair, and the
       commit-time update queue.
   * - Main BTB
     - ``lth_btb``
     - 2,048 entries at p2 and 6,144 at p3, exclusive, with promotion.
   * - Direction predictor
     - ``lth_tage``
     - Bimodal base, six tagged tables and the speculative global history.
   * - Indirect predictor
     - ``lth_ittage``
     - 512 tagged full targets.
   * - Return stack
     - ``lth_rstack``
     - 32 return addresses in a circular stack.
   * - Fetch target queue
     - ``lth_ftq``
     - 32 blocks with pointers for prediction, fetch, prefetch and commit,
       checkpoints and update metadata.
   * - Recovery control
     - ``lth_recovery``
     - Arbitration of every redirect source, the squash broadcast, the
       fetch context, and commit.
   * - ITLB
     - ``lth_itlb``
     - 48 entries, fully associative, Bare, Sv39 and Sv48, one outstanding
       L2 TLB request.
   * - L1 I-cache
     - ``lth_icache``
     - 64 KiB, 4 ways, 64-byte lines, VIPT with physical tags, 4 MSHRs,
       prefetch, invalidations.
   * - Predecode
     - ``lth_predecode``
     - Fetch buffer, instruction boundaries, RVC expansion, joining of split
       instructions, checks of each block against its prediction.
   * - Decoder
     - ``lth_decode``
     - 4 instructions a cycle into micro-ops.
   * - Micro-op queue
     - ``lth_uop_queue``
     - 64 entries, 8 written and 6 read a cycle, program order, PC forming,
       restart point.
   * - RAS registers
     - ``lth_ras_regs``
     - APB slave for error records, counters and injection.

The micro-op cache (``lth_uop_cache``) is built and described in its own
document, and so are the main BTB (``lth_btb``) and TAGE with the indirect
predictor (``lth_tage``, ``lth_ittage``). In the top level the micro-op
cache sits beside the I-cache with three small modules of its own: a filter
in front of predecode, a join of its corrections and refetches with the
fetch path's, and an order stage in front of the queue.

Shared types sit in ``lth_pkg``. RAMs sit behind ``lth_sram_1p`` (one port,
no write mask, like the platform macros) and ``lth_regfile_1r1w``. Both
store parity per grain, take a one-shot error injection on the next write,
and have a backdoor for the testbench to flip a stored bit. The reset
synchronizer is ``lth_reset_sync``.

Fetch blocks
============

A block is at most 8 instructions that start in the 32 bytes from its start,
and it ends at a predicted-taken branch, after the eighth instruction, after
the last instruction starting in the window, or just before its third
conditional branch. Predecode applies these rules whatever was predicted,
so a block fetched after a BTB miss obeys them too. The last instruction may
end 2 bytes past the window, so every block ends on an instruction boundary.
Because of the 8-instruction limit one block is exactly one micro-op cache
line. A 12-instruction loop body is two blocks of 8 and 4 unless three
conditional branches fall among its first eight instructions, in which case
it takes three blocks. The delivery kernels are written with at most two
conditional branches in each block, as compiled loops mostly are.

To end a block before its third conditional branch, predecode counts the
conditional branches of each block and lets an instruction go, once two
are in, only when it can
see the instruction after it: the next lane, the start after the fourth
lane, the next start in the same access, or the first start of the
block's next access in the fetch buffer. Otherwise the instruction waits a
cycle. A start removed by a squash still counts, so the rule does not
depend on when a squash arrives.

Predecode still checks every block against its prediction. When the block
ends somewhere else (an eighth instruction, a JAL the prediction missed, a
third conditional branch, or a 32-bit instruction across the predicted end)
it sends a fetch-side correction that rewrites the entry, squashes
everything younger and restarts prediction. A predicted end inside an
instruction, which only an aliased BTB entry gives, ends the block after
that instruction. Predecode extends the block to that instruction's end
when the access stops inside it, and corrects the end otherwise. When an
override moves the end of a block that the micro-op cache has already
decided into one of its instructions, the micro-op cache sends the same
correction a cycle after the squash. The queue marks that instruction as
the block's last and shows it not taken, with its own fall-through as the
next PC. Such an end costs a correction, or a mispredict for a jump that
the correction leaves not taken, and never a wrong micro-op. Conditional
branches and indirect jumps are left to the back end.

No block runs past the top of the lower legal range (2^48 in Bare mode,
2^47 under Sv48, 2^38 under Sv39), because the 48-bit addresses the FTQ
keeps would wrap there or change sign. A block that starts in the last
64-byte line below the top ends at the top at p0, and its fall-through goes
to the PC register in 64 bits, so the next block is the fault block at the
top. The micro-BTB and the main predictors are not used for these blocks,
because an entry written in another context, or an aliased BTB row, could
move the end past the top. A 32-bit instruction across the top extends its
block like any instruction across the predicted end. The I-cache faults the
line past the top without a translation, so the instruction carries the
fault in its second half, and recovery forms the restart address of a fix
with a fall-through check that keeps such an address in 64 bits. The queue
forms every PC as the extended block start plus the offset in 64 bits.

Pipelines
=========

Prediction runs one block a cycle. At p0 the PC addresses the micro-BTB and
the predictor arrays, and the FTQ entry is written with the start address and
the micro-BTB's guess, so fetch can start at once. p2 writes the final
prediction, the checkpoint and the update metadata through a second FTQ write
port, and p3 may rewrite them once more on a level-2 BTB hit. An override
corrects its entry in place and squashes only what is younger than the
instruction whose prediction changed, then restarts p0.

.. list-table::
   :header-rows: 1
   :widths: 12 44 44

   * - Cycle
     - I-cache path
     - Micro-op cache path
   * - t+1
     - p0 and f0: PC, FTQ write with bypass, I-cache tag and data address
     - p0 and u0: PC, micro-op cache tag address
   * - t+2
     - f1: ITLB, tag and data read of all 4 ways
     - u1: tag compare, data read
   * - t+3
     - f2: physical tag compare, way select, parity
     - u2: data, mask, parity
   * - t+4
     - f3: fetch buffer, boundaries
     - queue write with bypass
   * - t+5
     - f4: instruction select, RVC expansion
     - first micro-op at rename
   * - t+6
     - d1: decode
     -
   * - t+7
     - queue write with bypass
     -
   * - t+8
     - first micro-op at rename (t+9 when it straddles two lines)
     -

The redirect arrives in cycle t and is registered. Both paths meet their
latency targets with no spare stage, so none may be added.

Flow control between units
==========================

Every ready, accept, take or hold that one unit gives another must come
from flops of the giving unit, either a registered room count that reserves
the entries already on their way or a skid buffer. Recovery registers its
squash once, and each unit then applies it only to its own state, never
through another unit's handshake in the same cycle. A unit may still read a
block that another unit took and drop it a cycle later.

The table lists every such signal between the units of ``lth_ifu``, with
the micro-op cache's filter, join and order stages counted as units. The
ports of ``lth_ifu`` itself are left out. The start points were read from
the RTL of this revision, and no timing report was run for them. None of
the signals adds a cycle to a path.

.. list-table::
   :header-rows: 1
   :widths: 22 13 17 40 8

   * - Signal
     - From
     - To
     - Driven from
     - Added cycle
   * - ``pred_fag_hold_p0``
     - ``lth_bpu``
     - ``lth_fag``
     - Update buffer pointers (flops)
     - None
   * - ``ftq_fag_alloc_ready``
     - FTQ
     - ``lth_fag``
     - Allocation ready flop (``alloc_ready_q``)
     - None
   * - ``icache_ftq_req_ready_f0``
     - I-cache fetch queue
     - FTQ, micro-op cache request valid
     - Fetch queue pointers and entries, and the recovery squash, because
       only blocks that survive it are counted
     - None
   * - ``uc_ftq_req_ready_u0``
     - Micro-op cache u0
     - FTQ, I-cache request valid
     - u1 and u2 valid flops, the recovery squash (u1 kill and the write
       wait release), and ``uq_uc_ready_u2`` through u2 and the output
       register
     - None
   * - ``icache_ftq_prefetch_ready``
     - I-cache prefetch
     - FTQ
     - Prefetch candidate flop
     - None
   * - ``uc_icache_take_valid_u1``
     - Micro-op cache u1
     - Filter, predecode's squash points
     - u1 tag compare, the recovery squash and ``uq_uc_ready_u2``. The
       filter registers it, except for the cut skip it gives predecode in a
       squash cycle.
     - None
   * - ``uc_icache_take_valid_u2``
     - Micro-op cache
     - I-cache fetch queue and lookup
     - Take flop and u2 pointer flops
     - None
   * - ``uc_icache_decide_valid_u1``
     - Micro-op cache u1
     - Filter
     - u1 valid flop, the recovery squash and ``uq_uc_ready_u2``. The
       filter registers it, except for the cut skip it gives predecode in a
       squash cycle.
     - None
   * - ``filter_icache_ready_f2``
     - Filter
     - I-cache f2
     - Filter decision flops, the I-cache's f2 line register and
       ``predecode_icache_ready_f2``
     - None
   * - ``predecode_icache_ready_f2``
     - Predecode
     - Filter, micro-op cache build
     - Fetch buffer room flop (``ready_q``)
     - None
   * - ``decode_predecode_ready_f4``
     - Decoder
     - Predecode
     - Decoder output valid flop and ``uq_decode_ready_d1``
     - None
   * - ``uq_decode_ready_d1``
     - Queue and order stage
     - Decoder, micro-op cache build, order stage
     - The queue's room flop, its path choice (order flops against the
       valid bit and FTQ pointer of the micro-op cache output register) and
       ``order_decode_hold_d1``
     - None
   * - ``uq_uc_ready_u2``
     - Queue
     - Micro-op cache output register, build, order stage
     - The queue's room flop and the same path choice
     - None
   * - ``order_uq_valid_u2``, ``order_decode_hold_d1``
     - Order stage
     - Queue, decoder
     - Order stage hold flops, the micro-op cache output register and the
       decoder's d1 pointer
     - None

Four rows break the rule. The recovery squash reaches
``icache_ftq_req_ready_f0``, ``uc_ftq_req_ready_u0``, and the filter's take
and decision in the cycle it is broadcast. The queue's readies and the
decoder's ready see no squash, but they follow the micro-op cache output
register through the path choice, so they do not come from the queue's
flops alone.

The FTQ sets its allocation ready flop from its pointers after the cycle's
allocation and release, and from the cut of a back-end redirect that
recovery has just accepted for the next cycle (``recovery_ftq_cut_next_valid``
and ``recovery_ftq_cut_next_pos``). The ready is therefore exact in the cut
cycle of a back-end redirect, and its first block is written into a full FTQ
without a lost cycle. The fetch-side cuts (corrections, overrides and the
FTQ's own read restarts) are not announced, because recovery settles them
only late in the cycle, after the override compares. A cut can only move the
tail back, so the ready stays safe, and when the FTQ was full before such a
cut, the first block after it waits one cycle. The FTQ's checker asserts
that every announced cut takes place at its point (``a_cut_announced``).
The I-cache's oldest block only moves on, and a block
it takes in a cycle is never older than the FTQ's released entries, so the
allocation hold against the I-cache's last lap is checked against this
cycle's oldest block and may release one cycle late.

Recovery gives the queue no hold for an override. Lanes loaded in the
override cycle reach rename in the squash cycle, and the queue applies that
squash to its own lanes like any other. The lane that now ends the
overridden block is marked in place from the cut's prediction, which
recovery also sends from flops, as the queue section describes.

The build write no longer waits for the lookup request, and the take
reaches the fetch queue from a flop, but the longest chain still crosses
four units in one cycle. It starts at the recovery squash and at the
queue's room flop and order state, goes through the path choice and u2's
free state to the u0 ready, and ends at the fetch queue's accept and issue
select, through the I-cache's request valid, and at the FTQ's fetch
pointer. The queue's ready also reaches the micro-op cache's data address
and build write choice through the u1 data read.

The redirect budgets were worked through with every handshake registered.
The micro-op cache hit path keeps 5 cycles only when the u0 ready, formed
from the cache's own flops without the squash, is high in t+1. It is low
whenever u1 and u2 both hold lookups in t+1, which happens when a hit waits
in the output register behind older decoded blocks or a full queue. The
first block then enters u0 in t+2 and reaches rename in t+6. A fetch queue
holding 4 blocks in cycle t costs both paths the same cycle at f0, so the
I-cache path takes 9 or 10 cycles. An FTQ ready registered from the FTQ's
own pointers alone would cost p0 the same cycle whenever the FTQ holds 32
entries, which the announced cut avoids for the back-end redirect. Beyond f0 nothing is lost,
because f2, predecode and the decoder are empty after the squash when the
first block reaches them, and the queue's room flop already holds the
squash.

The 8-micro-op delivery path keeps one block a cycle, since the room flop
reserves a whole block. The path choice could be registered from the order
state after the cycle's write and the pointer of the block that the output
register will hold. The take costs no cycle, although it comes from a flop
(see the micro-op cache section).

Squash points
=============

Every instruction has a position: its FTQ pointer (index plus a wrap bit,
so age compares need no head pointer) and its byte offset in the block.
Recovery control broadcasts one squash point a cycle. Every stage drops, in
that cycle, each item at or after the point. The sources, oldest first, are
the back-end redirect, the micro-op queue's restart, a fetch-side
correction, an FTQ parity restart, and the p3 and p2 overrides. An older
source wins the cycle. The one exception is a queue restart meeting an
override: the restart only delivers again and never predicts, so if it won
the override would be lost, and both take effect.

The queue raises one of two requests, never both in a cycle, and both name
the same point, the first micro-op rename has not taken. The parity restart
is delivery-only. An FTQ-field error raises it too when the point is inside
its entry, because micro-ops of that entry were already offered and the
entry must keep its own end of block. The FTQ then checks the entry when
fetch reads it again and repairs it. At the start of an entry the
FTQ-field request is raised instead, and it is handled like a back-end
refetch at that point: the entry is cut before it (and so dropped), its
checkpoint is restored, and prediction restarts at the PC the queue sends. It predicts again, so an
override in the same cycle is dropped (the override's block is younger and
is squashed anyway). Both requests are dropped when the squash in effect
already covers their point.

A back-end mispredict, fence.i or SFENCE.VMA squashes just after its
instruction, and an exception or refetch squashes at it. The entry is cut
there, and an entry left empty is dropped. The back end commits every entry
that had at least one instruction commit, exactly once and in order.

Each commit sends the entry's predictor update (``ftq_pred_update_valid``)
exactly three cycles after the commit is taken, one update a cycle. Every
update is sent and none waits longer. A restore on a redirect reads the
checkpoints in the same cycles, so the update reads its own copy of them.
Otherwise a redirect in every cycle would hold updates back without limit.

L1 I-cache, ITLB and L2
=======================

The cache is indexed by VA[13:6] and tagged with PA[47:12], with valid bits
and tree pseudo-LRU in flops. The pseudo-LRU takes the touches of fills and
hits a cycle late, because the fill grant is decided late in the f0 cycle,
and a fill's victim choice applies the touches still waiting, so it picks
the same way as an immediate update would. Every micro-op cache hit also
touches the I-cache lines it was built from (its start line and its spill
line). The I-cache registers these touches on arrival, so they add no path
from the micro-op cache into the replacement logic, and a loop that streams
from the micro-op cache keeps its I-cache lines young. Touches of one set
in one cycle are all applied, in the order micro-op cache start line,
micro-op cache spill line, fill, fetch hit, so the fetch's own hit is the
most recent. For example, when a micro-op cache touch of way 2 and a fill
into way 1 meet on one set, the fill counts as the later and the next
victim is way 3. Each way's 256x64 tag RAM also holds that line's 16 data
parity bits, and the data sits in eight 256x256 RAMs, one per way and half
line, so a lookup reads the whole line of all four ways. A block that
crosses a line takes a second access.

Four MSHRs hold misses, each with a line buffer, and one is kept for demand.
The waiting fetch reads its line from the MSHR. The fill is written after the
second beat, in one cycle, because the macros have no write mask. A fill is
not installed if an invalidation of its line or a fence.i arrived while it
was outstanding, or if a beat was poisoned. Only a fetch that was already
waiting takes such data, once, and a later miss sends a fresh request. An
invalidation probes the four sets a physical line can occupy. Prefetch is
next-line on a demand miss plus FTQ-directed.

The tag and data RAMs have one port. A fill write goes first, then an
invalidation probe's tag read, then fetch, then a prefetch tag probe. The
exception is the block a redirect fetches, which is the first block the
I-cache takes in or after the squash cycle. Its line accesses, a reissue
included, go ahead of fills and probe reads so that background traffic
does not delay the redirect. They can hold a fill or probe read back in at
most three cycles after each squash, which covers both accesses of a block
that crosses a line and one replay. Squashes every other cycle would then
keep a probe waiting for as long as they last, so we count the cycles in
which the probe's reads wait for fills and redirect accesses, over the
whole invalidation. Once that count reaches 14 the remaining reads take the
port ahead of both. The four reads, 14 waiting cycles, the last compare and
the acknowledge pulse make the 20-cycle bound. A redirect access that meets
such an overdue probe waits for its remaining reads, at most four cycles.

A completed fill keeps its line in the MSHR until the write is granted. A
fetch that misses on the line meanwhile, in the same set, takes it from the
MSHR, so the line never gets a second copy in that set. This includes a
fetch at f2 in the cycle the write is granted. A fill into the set between
a fetch's read and its tag compare makes only the way it wrote stale, so
the compare leaves that way out and the fetch still hits on the others. A
fetch that then misses is replayed from the fetch queue.

The ITLB is a 48-entry CAM of 4 KiB to 512 GiB pages tagged with ASID, global
bit and mode. Bare mode uses identity entries fetched from the L2 TLB, tagged
M or S/U, so PMP results always come from there.

Predecode, decode and the queue
===============================

Predecode joins line accesses into blocks, finds instruction boundaries from
the block start, joins instructions split across lines and pages, expands
compressed instructions, applies the block rule and sends fetch-side
corrections. The decoder turns four instructions a cycle into micro-ops.
The micro-op queue stores them without their PC, in 8 banks with rotated
lanes, and accepts them only in FTQ order. Its six output lanes are flops
that drive rename directly. Each cycle the queue picks the next micro-ops
from the bank read registers, which hold the eight slots behind the output
lanes, or from the lanes being written, reads the FTQ's address table for
them and forms each PC and predicted next PC on the way into the output
lanes. A micro-op written into an empty queue is therefore at rename in the
next cycle.

The queue takes one group a cycle, from the micro-op cache or from the
decoder. Its room flop (``ready_q``) is set when eight slots, a whole block,
are free once the cycle's writes, squash and rename takes are counted, so a
path that sees ready can always write its group in that cycle. Both path
readies are this flop gated by the path choice. The micro-op cache gets
the ready when it offers a block that is next in FTQ order, judged against
the order state held in flops (the expected block and the cut bits), and the
decoder gets it otherwise. The squash of the current cycle reaches neither
ready. A block that the squash removes is still taken and the queue drops
its lanes, which can cost the decoder one cycle. A redirect costs nothing,
because the first block after a squash arrives three or more cycles later,
when the room flop and the order state already hold the squash.

Note that the readies still depend on the block the micro-op cache offers
(its valid bit and FTQ pointer) through that order compare. A ready driven
by a flop alone needs skid registers on both paths that take blocks before
they are next in FTQ order. The micro-op cache would then have to change as
well, because three of its parts read ``uq_uc_ready_u2`` as a write in FTQ
order. The build gives up an unfinished block once a younger one is
reported written, the order stage releases its hold on such a report, and
the output register drops its block on the ready even while the order
stage hides that block from the queue.

Before rename can take a micro-op, the queue checks it in its output lane.
The lane holds two flags loaded with it: the parity check of its stored
word, and the FTQ's error flag for the start address and prediction that
formed its PC. A lane whose flag is set is never offered, and neither is
any lane behind it. In that cycle (the discard cycle) the lanes in front of
it stay in place until rename takes them, because an offered micro-op may
only be withdrawn by a back-end redirect. Everything else the queue holds is
dropped, together with the micro-ops written in that cycle and the next. We
take a failing lane as live whatever its position field says, because that
field may be the bit that flipped.

The restart point is kept in a register at the output: the FTQ position of
the first micro-op behind those rename took, the number of instructions of
its block before it with the halfword mask of their conditional branches,
and its PC (the ``pred_next_pc`` of the micro-op before it). In a discard
cycle the lanes kept in front of the failing one move the point as if
rename had taken them. The queue keeps the number of lanes counted so
(``counted_count_q``), so a counted lane stays counted when rename takes the
lanes in front of it or when the lane is withdrawn and formed again.
In the cycle after the discard the queue raises its request from the
register. A squash that comes from the back end lands at or before the
point. When the squash ends its entry there, the point moves to the start
of the next entry and the PC to the redirect target. When it continues the
entry (an extension), the point is the squash position itself.

For example, rename holds its ready low while lanes 0 to 2 hold the first
three instructions of block 7 and lane 3, the fourth, fails its parity
check. Lanes 0 to 2 stay valid, the point becomes block 7 at the fourth
instruction's offset with a count of 3, and the restart goes to recovery in
the next cycle. When block 7 is fetched again from that offset, predecode
lets it take at most five more instructions.

.. list-table:: Queue signals to and from recovery
   :header-rows: 1
   :widths: 36 12 52

   * - Signal
     - Direction
     - Meaning
   * - ``uq_recovery_restart_valid``
     - out
     - Parity restart, delivery only
   * - ``uq_recovery_ftq_error_valid``
     - out
     - FTQ-field error, cut the entry and predict again
   * - ``uq_recovery_restart_pos``
     - out
     - The point, for both requests
   * - ``uq_recovery_restart_prior``
     - out
     - Instructions of the point's block before it, and the halfwords
       where their conditional branches start
   * - ``uq_recovery_ftq_error_pc``
     - out
     - PC to predict from
   * - ``uq_recovery_restart_va``
     - out
     - The point's PC (low 48 bits), for the FTQ to rebuild a failing
       start
   * - ``recovery_uq_restart_valid``, ``recovery_uq_restart_va``
     - in
     - Target of a squash that predicts again
   * - ``recovery_uq_cut_end``
     - in
     - The squash ends its entry at its point
   * - ``recovery_uq_cut_pred_valid``, ``recovery_uq_cut_taken``,
       ``recovery_uq_cut_next_va``
     - in
     - The squash comes with a cut that carries a new prediction, and that
       prediction's direction and target
   * - ``uq_ras_err_valid``, ``uq_ras_err``
     - out
     - Parity error report (``ARRAY_UQ``, the slot as location)
   * - ``uq_ras_inject_done``
     - out
     - Injected flip written
   * - ``recovery_predecode_rewind_prior``
     - out of recovery
     - The prior count and mask, with ``recovery_ftq_rewind_valid`` and
       ``recovery_ftq_rewind_pos``

Recovery passes the point's prior count and mask to predecode with the
delivery-only squash. Predecode keeps this rewind record until the fetch
that starts at the point arrives, and starts that block's count and
conditional-branch mask from it instead of from zero, so the block ends
where it would have ended without the rewind. The point always lies behind
micro-ops that have left predecode, so no older access of the block is
still there when the record arrives, and one record is enough. Any other
fetch that starts inside a block still assumes the most instructions that
fit before its offset.

A squash is checked against the output lanes and the lanes being loaded,
which withdraws squashed micro-ops in the squash cycle. Only the queue's
tail waits for the full compare of every held slot. A squash inside a block
also rewrites that block's prediction, and the FTQ's address table passes
the new prediction on in the squash cycle, so lanes loaded in that cycle
are formed from it. A micro-op that already sits in an output lane was
formed from the old prediction, and its end mark is wrong in two cases.

A micro-op that ends at the point of a squash that cuts the entry there,
or runs across it, now ends the block. This happens when a p2 or p3
override shortens a block whose micro-ops were loaded in the override
cycle. The lane was formed as a fall-through, so its next PC is right
unless the cut is taken. The queue marks it in place in the squash cycle,
with the cut's direction and target (``recovery_uq_cut_taken``,
``recovery_uq_cut_next_va``), and rename sees it marked in that same
cycle. A lane that runs across the point is marked not taken and keeps its
fall-through. For example, an override that
ends block 5 at offset 8 with a taken branch to A finds lanes 0 to 2 holding
offsets 0, 4 and 8 of block 5. In the squash cycle lane 2 is withdrawn as
squashed, and lane 1 is offered with the end mark, ``pred_taken`` set and
A as its next PC.

An end-of-block micro-op in front of the point may no longer end the block
(a correction that moves the end further on, for example), and a micro-op
with a fetch fault keeps the mark of its delivery path. An illegal
micro-op is marked from the FTQ like any other, because it does not end
its block. The queue withdraws such a lane in the squash cycle but keeps
its slot. Fill steps back to the slot, the bank reads it again, and the
micro-op reaches rename two cycles after the squash with its end mark and
next PC formed from the new prediction.
Everything behind it is younger than the squash point and is dropped. A
lane counted into the restart point in a discard is withdrawn too and
stays counted. An end-of-block micro-op shown not taken that ends exactly
at the point of a cut that is not taken is already right and stays as it
is. This is the micro-op cache's correction of a cut inside an
instruction, which lands after rename may have started holding that lane,
and only a back-end redirect may withdraw a held lane. The queue's checker
asserts that no offered lane keeps an old end mark in a squash cycle
(``a_no_stale_end`` and ``a_no_missing_end``).

Testbench access
----------------

A testbench can flip a stored bit of the queue without going through the
injection register. Queue slot ``s`` (0 to 63) lives in row ``s / 8`` of bank
``s % 8``, and
``lth_ifu.u_uop_queue.g_bank[b].u_bank.backdoor_flip(row, bit)`` inverts one
bit of the 120-bit stored word, bit 119 being the parity bit
(``backdoor_read(row)`` returns the word). A slot is held when
``(s - head_q) mod 64`` is below ``tail_q - head_q``, with ``head_q`` and
``tail_q`` the queue's 7-bit pointers in ``u_uop_queue``. A flip is only
seen if the slot is read from its bank again. Slots 14 or more places from
``head_q`` always are. The output lanes hold copies, and slots 6 to 13
places from the head may already sit in the bank read registers, so a flip
there may go unseen. A flip of a free slot is overwritten by the next write.
Both delivery paths write the queue, so the queue tracks which entry it
expects next and how far that entry has been written. An entry is complete
once its end-of-block micro-op is written. A squash inside an entry either
cuts it or lets it continue, and recovery tells the queue which
(``recovery_uq_continue``). A back-end redirect, a fetch-side correction
that shortens the block and an override that shortens it cut the entry at
the point. Lanes of a cut entry below the point that are still on their way
carry the end mark on their last lane, which is the lane that ends at the
point or runs across it, so the next entry may start once they are
written, or at once when none are left. An entry that was written whole
stays complete after a cut, also when a later cut ends it further on (the
correction after a cut inside its last instruction). A point at the start
of an entry empties it instead, and the FTQ gives that index to the next
block, which must then be written first. A queue restart, a
micro-op cache refetch and a correction that moves the end past the point
let the entry continue, and its lanes from the point must then be written
before the next entry. The write stage clears the end mark of a lane that
ends at or before a continuation point, but not of one that runs across
it, because predecode's extension makes that lane the block's last.

The queue forms ``end_of_block`` and the predicted next PC at its output
from the FTQ entry's end offset, not from the mark the lane was written
with. An override at p2 or p3 can move the end of a block that the
micro-op cache has already handed over, and the entry then still gets
exactly one last micro-op. A micro-op that runs across the end offset
ends the block and is shown not taken, because the predicted direction
belongs to no instruction of the block. A faulting micro-op keeps the
mark it was written with.

Prediction
==========

Micro-BTB
---------

The micro-BTB sits in ``lth_fag`` and answers in the p0 cycle itself, so the
next block can start in the following cycle. It holds 64 entries in flops,
each with the block start (bits 47:1) as its tag, the block's prediction
(``lth_block_pred_t``) and an even parity bit over both. Every entry is
compared and parity-checked at once. A hit gives the end, direction, type
and next address, and a miss guesses a not-taken block to start+32.

We train it from the p2 answer. An entry changes only when the p2 answer
overrides, and then it is written with the final prediction when that ends
in a taken branch or anywhere but start+32, and erased otherwise (an
ordinary block needs no entry). A hit rewrites its own entry and a miss
installs the block in a free entry. Because an override cuts every block
looked up before the write, one block start never sits in two entries.

Replacement keeps a resident set when a loop has more blocks than the
table, instead of letting each pass evict what the next pass needs. Each
entry has two use bits, one for the current epoch and one for the epoch
before, and the current bit is set when the entry is written or when a
block that hit it reaches p2 uncut. An entry is free when it is invalid or
both bits are clear. The victim is the lowest-numbered free entry, chosen a
cycle ahead from the registered bits so that nothing is added to the p0
loop. The entry chosen in the previous cycle is left out of the choice,
because an install may be taking it, unless it is the only free one. A miss
that finds no free entry is not installed, and the lookup keeps missing.

Such refusals are counted, and every 512th one ends the epoch, which moves
the current bits to the previous ones and clears them. An entry that is neither
hit nor rewritten for two whole epochs thus becomes free, so the table
never freezes on an old working set. A loop whose blocks miss at most 512
times a pass hits every pass on the same 64 blocks once its first pass has
filled the table.

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Loop
     - Micro-BTB hits per pass from the second pass
   * - Up to 64 blocks with an entry
     - every block
   * - More than 64, at most 576 blocks
     - 64 blocks
   * - Another loop after the first
     - as above, after at most two epochs (1,024 refusals) and a pass

An entry that fails parity on a lookup is invalidated, the lookup misses,
and ``fag_ras_err`` reports ``ARRAY_UBTB`` with the entry number as the
location. A flipped tag can equal the start of another valid entry, and
the lookup then hits that entry while the failing one is reported and
invalidated. An armed injection flips the chosen bit of the next entry written.

Answers and overrides
---------------------

``lth_bpu`` forms a block's prediction from the BTB entry: the first slot
that is taken (slot 0 by TAGE's answer, slot 1 always unless it is
conditional) gives the end and the target, a return takes the top of the
return stack, an indirect jump or call takes the indirect predictor's
target when it hits, and with no slot taken the block ends at the entry's
end offset. Only the low six bits of the block start are added to an
offset, and the upper part comes from a copy incremented at p1.

At p2 the answer of a level-1 hit is compared with the micro-BTB's guess.
Any difference goes to recovery as an override. At p3 a level-2 hit is
compared with what p2 left and overrides the same way. The predictor top
makes both compares beside its selects (``lth_bpu_compare``), against the
prediction that ``lth_fag`` holds for the block. Every candidate next
address is compared on its own and the taken slot picks the result, so the
override does not wait for the target mux and the fall-through adder. The
same compare against recovery's cut prediction tells recovery whether an
override repeats the correction of the cycle before. The FTQ takes the
final prediction through the override's cut, and the checkpoint and
metadata through its second write port.

An override at p2 throws away the lookups at p0 and p1 and restarts p0 in
the next cycle, which costs 2 cycles. One at p3 costs 3 cycles (p0 to p2).
At the top level the p3 overrides are the cycles with
``fag_pred_override_p3``, and the p2 overrides are the cycles with
``fag_recovery_override_valid`` without it. When both stages differ in one
cycle, only p3 overrides. An override that loses arbitration to an older
redirect is dropped and costs nothing of its own.

An override corrects the entry in place and squashes only what lies at or
after the new end (or the old end, when the block grew). An override that
would grow a micro-op cache block past an end that no prediction can move
(a whole line of eight micro-ops, or a direct jump) is held to that end
with the micro-op cache's prediction for it, as the micro-op cache document
describes. A line access of the block that the I-cache has already started
still carries the old prediction, so predecode keeps the corrected
prediction with each squash point it records and puts it on that access,
and on the fetch buffer entries of the block. The last kept instruction
therefore ends the block. An access that reaches the cut's end becomes the
block's last access, so a 32-bit instruction that the cut runs across is
extended as at a predicted end, also when the access stops at a line
boundary there. Only an access handed to the I-cache before the cut needs
the point, because every later one carries the corrected entry. A point is
therefore recorded only when the FTQ says the entry has been handed to the
I-cache (``ftq_predecode_cut_fetched``) and the I-cache still holds an
access of that entry or an older one. The I-cache reports its oldest access
(``icache_predecode_oldest_valid`` and ``icache_predecode_oldest_ptr``),
taken from its output queue, or from its fetch queue's oldest block when
the output queue is empty. Both come from flops. Predecode keeps up to 8
points.

A point is retired once the I-cache's oldest access is younger than the
point's entry, or the I-cache holds no access, because the I-cache answers
in order. It is also retired by the first access predecode takes at or
after it (of a younger block, or of the same block from the point on), by
a squash at or before it, and by a micro-op cache take of its block,
because the filter then drops every access of that block. A point therefore
lasts only as long as the accesses it was kept for. The FTQ gives no new
block the pointer of a block still in the I-cache's fetch queue, and an
entry with an access in the output queue cannot have been released, since
it has not been delivered (the micro-op cache take covers the one that
has). A point is therefore gone before its pointer can name another block,
however many blocks come from the micro-op cache in the meantime.

For example, an exception redirect at offset 12 of entry 20 whose accesses
have all reached predecode records no point. If the last access of entry 20
still waits for a fill, the point is recorded, that access keeps only the
bytes below offset 12, and the point is retired in the cycle after the
access leaves the I-cache's output queue.

When the block grew, the old access no longer reaches the end, and the
refetch from the old end continues the block. An access that stops at a
kept point inside a 32-bit instruction keeps that instruction's first
half, and the access from the point (the refetch or the extension)
completes it. When the block rule ends the block before the old end (an
eighth instruction, a jump, or a third conditional branch), the refetch can
already wait in the fetch buffer. Predecode therefore keeps a block that it
ended with a correction, or at a fetch fault, ended for a refetch as well,
until a squash reaches the block's end or the buffer head holds another
block. The refetch then gives neither a lane nor a second correction.

Predecode also selects in a squash cycle, from the head as the squash leaves
it, so an override of the second block after a redirect does not cost the
first one a cycle. A squash only removes the starts from its point on, so
select ranks the lanes on the head as it was and then drops the squashed
lanes. The squash input arrives late in the cycle and would otherwise pass
through the lane ranking.

Speculative history and return stack
------------------------------------

At p2 a live block whose level-1 BTB entry hit pushes one bit for each
conditional slot up to the taken one into the global history, and a taken
call pushes its fall-through address onto the return stack, while a taken
return pops. A block that a p3 override is about to cut changes nothing.
The checkpoint written with the block is the history and the return
stack's top pointer and top entry before the block's own effect.

The return stack (``lth_rstack``) is 32 entries in flops with a 5-bit top
pointer, which holds the index of the last entry pushed. Each entry keeps a
48-bit return address, a valid bit and an even parity bit over the address.
After reset the pointer is 0 and every valid bit is clear. Its outputs come
from flops and show the state before the operation or repair of the
current cycle:

* ``rstack_pred_top_valid`` is set when the top entry is valid and passes
  parity, and ``rstack_pred_top_addr`` is its address.
* ``rstack_pred_state`` is the checkpoint, the pointer and the top entry's
  address as stored, whether or not that entry is valid. Bit 0 of the
  address is replaced by a mark that is set when the entry is valid and
  fails parity. Instruction addresses are even, so the bit carries no
  address information.

The stack changes as follows:

.. list-table::
   :header-rows: 1
   :widths: 24 76

   * - Event
     - Effect
   * - Push
     - The pointer goes up by one (32 wraps to 0), and the address is
       written there with its parity and a set valid bit. Past the last
       entry this overwrites the oldest one.
   * - Pop
     - The pointer goes down by one, even on an empty stack. A pop clears no
       valid bit.
   * - Push and pop together
     - Taken as a push. The predictor top never sends both.
   * - Repair
     - The checkpoint's address with bit 0 cleared is written into the entry
       the checkpoint's pointer names, with a set valid bit, and the pointer
       is loaded from the checkpoint. The parity bit is computed so that the
       entry fails its check exactly when the checkpoint's mark is set. The
       repair's own push or pop then follows as above. A p2 operation in
       the same cycle is ignored.
   * - Repair with ``clear``
     - Every valid bit is cleared and the pointer becomes 0, then the
       repair's push or pop follows.

Valid bits are cleared only by reset and by a repair with ``clear``. A p2
pop of a valid entry that fails parity reports ``ARRAY_RSTACK`` in the next
cycle, with the corrected flag set and the popped entry's index as the
location, and the pointer still moves. A repair's pop is never reported.
An armed injection of class ``ARRAY_RSTACK`` flips one address bit (bit
index 0 to 47) of the next push, from p2 or from a repair, and done pulses
in the cycle after that push. A bit index of 48 or more flips nothing, so
the parity bit itself cannot be flipped, and the restore's write takes no
injection. The stack has no backdoor function. A testbench can flip a
stored bit by writing the flops below the ``lth_ifu`` instance directly,
``u_bpu.u_rstack.addr_q[i]`` (address) and ``u_bpu.u_rstack.parity_q[i]``,
and ``u_bpu.u_rstack.valid_q[i]`` tells whether entry i is in use.

Note that the checkpoint carries no valid bit, so a repair marks the
restored entry valid even when it was empty at the checkpoint, and the
stack may then predict a return to a stale address. This costs a
mispredict at most, and the address is even because the repair clears
bit 0. The mark keeps a corrupted entry failing through a repair. Without
it, a flipped address would come back with fresh parity and could be
predicted as a return target, for example an odd target after a flip of
bit 0.

Repair
------

A back-end redirect or a fetch-side correction wins arbitration in cycle t,
and its entry's checkpoint is read from the FTQ in that cycle. In t+1 the
checkpoint arrives together with the cut, and ``lth_bpu`` restores the
history and the return stack and applies the cut block's own effect on top.
The first lookup after the redirect is at p0 in the same cycle, so TAGE and
the indirect predictor index it with the repaired history, which we pass
straight to the p0 hashes, and not with the register. The register still
holds the bits of the squashed blocks in t+1 and takes the repaired state at
the end of that cycle. No stage is added to the redirect path.

The cut block pushes the bits p2 would have pushed for it, had it been
predicted exactly as it ran, with the BTB slots it was predicted with. These
slots and the block start sit in a small table per FTQ entry, written at p2
and rewritten by a p3 override. The predictor top reads it in cycle t with
the index the FTQ reads the checkpoint with (``recovery_ftq_restore_idx``),
so only a short compare is left for t+1.

We call R the end of the cut block. It is the end offset of the cut's
prediction when the redirect carries one (a mispredict or a fetch-side
correction), and the cut offset otherwise (an exception, a refetch,
fence.i or SFENCE.VMA). The bits are then found as follows:

#. Slot 0 and then slot 1 are taken in turn. A slot that holds a
   conditional branch ending at or before R gives one bit.
#. The bit of the slot that ends exactly at R is the direction of the cut's
   prediction when that prediction is a conditional branch. Every other
   slot bit is 0, because the block ran past the branch.
#. When the cut's prediction is a conditional branch and no slot ends at R,
   the BTB did not know the branch, and its direction is pushed after the
   slot bits.
#. At most two bits are pushed, and a third one is dropped. A block that
   obeys the block rule never has three.

The bits go in oldest first, as at p2. A checkpoint that failed parity
clears the history first, and the bits are pushed onto the cleared history.
An exception at an instruction before a branch, or at the branch itself,
pushes nothing for that branch, since the branch never ran.

Some examples, for a block with a beq at offset 0 in slot 0 and a bne at
offset 8 in slot 1, both 4 bytes long:

.. list-table::
   :header-rows: 1
   :widths: 48 12 40

   * - Redirect
     - R
     - Bits pushed, oldest first
   * - bne resolved taken, predicted not taken
     - 12
     - 0, 1
   * - bne resolved not taken, predicted taken
     - 12
     - 0, 0
   * - beq resolved taken, predicted not taken
     - 4
     - 1
   * - Exception at the instruction at offset 4
     - 4
     - 0
   * - Exception at the beq
     - 0
     - None
   * - The same redirects after a level-1 BTB miss that p3 did not
       override (no slots)
     - as above
     - Only the redirecting branch's own bit, if it is conditional
   * - Predecode correction: a JAL at offset 12 the prediction missed
     - 16
     - 0, 0

On the return stack, a taken call of the cut's prediction pushes the block
start plus R, and a taken return pops.

A p3 override repairs from the checkpoint that p3 still holds and pushes
the bits and does the operation of the new answer. The register takes the
result at the end of the override's cycle, so the restart lookup in the
next cycle already sees it. A restore in the same cycle wins, because that
redirect has already cut the block in p3. A p2 override needs no repair,
since nothing younger has touched the state yet. In every cycle with a
repair, the p0 lookup of that cycle indexes with the repaired history. For
an override that lookup is squashed anyway.

Commit-time update
------------------

The FTQ hands each committed block to ``lth_bpu``, which reads the note the
block's prediction left (the BTB slots and TAGE's directions) in the same
cycle and splits the block into unit writes in the next:

* BTB: the committed end, the conditional branches the prediction knew
  before the last instruction in their slots, and the last instruction,
  when it is a transfer, in the free slot with the resolved target. After
  two conditional branches an unconditional transfer gets no slot. The
  write is skipped when the entry hit and nothing differs from the note.
* TAGE: every conditional slot the prediction answered and the block
  reached, its outcome, and whether the p2 direction was wrong. It is
  skipped when no slot was reached, or when every answer was right with its
  counter already saturated toward the outcome, a useful provider and no
  parity error in the metadata.
* Indirect predictor: a taken indirect jump or call at the block's end, only
  when its target was mispredicted or its row failed parity.

A back-end exception, refetch, fence.i or SFENCE.VMA, and a queue's
FTQ-field restart, cut a block where no branch decided, so the committed
end of such a block is never learned. The predictor top marks the entry
when the restore's cut carries no prediction and keeps part of the entry,
and clears the mark when a new block's note is written there. The update
of a marked entry writes no BTB entry and trains neither a taken slot nor
the indirect predictor, since the predicted transfer never ran. Without
this, a refetch at byte 4 of a block would teach the BTB an end at byte 4,
and on a later micro-op cache guess hit the p3 override to that end would
hold the block's first micro-op back a cycle.

The records wait in an 8-entry queue until p0 is not reading their bank
(bit 5 of the block start) and each unit is ready. Once 4 records wait, a
record without a mispredict or a level-2 promotion that meets a p0 read of
its bank is dropped. In a loop whose blocks all read one bank the queue
thus stays at 4 and prediction never stops. Prediction gives up p0 while
more than 4 records wait, in a restart cycle as well, so that the queue
can drain.

The commit port has no ready, so a record of either kind is dropped when 8
records wait. Commits that each need a BTB write fill the queue when they
arrive faster than the BTB takes them. The hold on p0 stops new lookups,
but an own write of the BTB that is waiting, or that a lookup still in
flight starts, keeps the BTB's ready low for a few more cycles.

Initialization
--------------

``pred_fag_init_done`` is the AND of the BTB's, TAGE's and the indirect
predictor's walk. Fetch waits for it, and the p0 lookup and every update
with it.

Signals between the prediction stages and the predictor top
-----------------------------------------------------------

Besides the lookup and the answers, ``lth_fag`` and ``lth_bpu`` share these
signals, and ``lth_bpu`` takes the redirect's checkpoint and cut.

.. list-table::
   :header-rows: 1
   :widths: 34 8 58

   * - Signal
     - From
     - Meaning
   * - ``pred_fag_hold_p0``
     - bpu
     - More than 4 update records wait. p0 does not fire, not even for a
       restart.
   * - ``fag_pred_live_p2``
     - fag
     - The block in p2 is not cut in this cycle, so its answer may change
       the history and the return stack.
   * - ``fag_pred_override_p3``
     - fag
     - The p3 answer overrides in this cycle. The block in p2 changes
       nothing, and the p3 block's own checkpoint is restored.
   * - ``ftq_fag_restore_valid``, ``ftq_fag_restore_ckpt``,
       ``ftq_fag_restore_error``
     - FTQ
     - The checkpoint of the redirect's entry, read in the arbitration
       cycle and valid together with the cut, and its parity result.
   * - ``recovery_ftq_restore_valid``, ``recovery_ftq_restore_idx``
     - recovery
     - The entry whose checkpoint the FTQ reads in this cycle. The
       predictor top reads the entry's slots in the same cycle.
   * - ``recovery_ftq_cut_pos``, ``recovery_ftq_cut_pred_valid``,
       ``recovery_ftq_cut_pred``
     - recovery
     - The cut that goes with the restore: position, and the resolved or
       corrected prediction that gives the redirecting instruction's
       effect.
   * - ``bpu_ras_update_drop``
     - bpu
     - Pulses once for every dropped update record.

Micro-op cache
==============

Every FTQ entry is looked up in the micro-op cache and the I-cache in the
same cycle. A line holds one block and records the end it covers, and a
lookup hits only when the predicted end is at or before that end. A hit is
decided at u1, and its micro-ops leave u2 for the queue a cycle later. The
I-cache path still reads the block, and a filter in front of predecode drops
the line accesses of a block the micro-op cache took. A miss goes down the
I-cache path, and the decoder's micro-ops of that block are built into a new
line.

The table lists the signals between the micro-op cache and the I-cache
path. None of them adds a cycle. The ready comes from logic, not flops. It
follows u1's squash compare and the queue's ready to the output register in
the same cycle. The I-cache gets the take from a flop, a cycle after the
decision, and goes ahead with the block until then. On the take it drops
the block's accesses in f1 and f2, passes over the block at its issue
pointer in the same cycle and retires it from the fetch queue in the next.
Only the filter sees the take in the decision cycle, and it registers it.

For example, block A crosses a line and is accepted in cycle t, and its
first access issues at once. In t+1 the micro-op cache decides A, and the
fetch queue issues A's second access and accepts block B. In t+2 the take
of A drops both of A's accesses, and B's first access issues. In t+3 the
take of B arrives before B's second access, if it has one, can issue, so
the fetch queue issues C's first access instead. The fetch queue now runs a cycle behind
the micro-op cache, and each later block costs the I-cache one read. The
one read lost in t+1 does not lower ``delivery_upc``, which stays at 5.76
micro-ops a cycle on kernel_norvc. A registered take that dropped only a
second access still waiting in the fetch queue took it to 4.91.

.. list-table::
   :header-rows: 1
   :widths: 30 36 34

   * - Signal
     - Meaning
     - Driven by
   * - ``uc_ftq_req_ready_u0``
     - The micro-op cache takes the FTQ request. It gates the I-cache's
       request valid, so both accept the same blocks.
     - Logic on u1's valid flop, the squash compare of u1 and the free
       state of u2 and the output register (``out_valid_q`` and the
       queue's ready), held low by the write wait counter
   * - ``uc_icache_take_valid_u1``, ``uc_icache_take_ptr_u1``
     - The block hit in its decision cycle, for the filter, which drops its
       line accesses at f2, and for predecode, which retires the block's
       squash points.
     - The tag compare in u1 and the same free state as the ready
   * - ``uc_icache_take_valid_u2``, ``uc_icache_take_ptr_u2``
     - The same take a cycle later. The fetch queue drops the block and the
       lookup its accesses in f1 and f2.
     - The take flop and the u2 pointer flops
   * - ``uc_icache_decide_valid_u1``, ``_ptr_u1``, ``_begin_u1``,
       ``_end_u1``
     - The lookup left u1 by its decision, for the filter only, and where
       the micro-op cache's claim on its bytes ends
     - u1 logic, registered in the filter
   * - ``filter_icache_ready_f2``
     - The filter lets the f2 access go, to predecode or dropped
     - The filter's decision flops and predecode's ready
   * - ``icache_uc_purge_valid``, ``_set``, ``_ways``
     - I-cache lines evicted or invalidated in this cycle
     - The I-cache

The build write and the data array address of the micro-op cache do not
depend on the FTQ request, so the I-cache's accept does not reach them.

The I-cache keeps every block in its fetch queue until the block's accesses
have left f2 or the take has dropped it. The FTQ allocates no new block at
an index while the I-cache still holds the block of the previous lap there
(``icache_ftq_oldest_ptr``). The two pointers would differ only in the wrap
bit, and a squash of the new block would then also remove the old one and
every block behind it in the I-cache. A block that the micro-op cache took
does not wait in f2 for an L2 miss, because the take drops it long before
its micro-ops can commit and release the entry.

The queue writes the two paths in FTQ order. A hit waits in the micro-op
cache's output register while the decoder writes older blocks. The block
check of a hit runs in u2 like predecode's, and its correction reaches
recovery in the same cycle as the block is loaded for the queue. It is
ranked there against every other source by position, and the micro-op cache
never writes the FTQ itself. A parity error in a hit line sends the block
back through the I-cache path as a delivery restart.

A fence.i or SFENCE.VMA cancels every build that is being collected or
waiting to be written, including a write in the same cycle, so only blocks
fetched after the redirect can build. An eviction or invalidation of an
I-cache line purges the lines built from it, drops a build that used it,
cancels a build write of it in the same cycle, and clears the installed flag
of an access of that line that is still on its way to predecode.

An access can pass a purge of its way at f2 or in either entry of the
I-cache's output queue, and its build records the way only when the access
leaves the head for predecode. The f2 valid bits still show a way in the
cycle a probe clears it, so the lookup clears the flag of a hit whose way a
clear names in its delivery cycle. The second entry drops its flag on a
clear, a fill into its way or a fence.i, also in the cycle it moves to the
head. The head itself is never changed while predecode holds it off, so the
filter compares each purge with it instead, and remembers a match until the
access leaves. For example, a hit of set 3 way 0 that is queued behind a
stalled head in the cycle an invalidation probe clears that way reaches the
head with the flag clear, and the build that records it is dropped. Each
entry compares its own set and way with the purges of the cycle, so no RAM
is searched. Such an access still hands its old bytes to predecode once,
which the interface allows because its fetch started before the
acknowledge.

A block whose prediction is only p0's default carries a guess flag, so
that the first block after a redirect can hit before p2 has answered. The
FTQ keeps the flag, one bit an entry. It is set at allocation when the
micro-BTB missed and cleared by a p2 or p3 write whose answer came from a
BTB hit, so it means that no predictor that has answered knows the block.
It has no parity, because a wrong flag costs only a miss or a block check
that the I-cache path would make anyway.

A guess lookup takes a line only when the line's end cannot depend on a
prediction, that is when the line holds eight micro-ops or ends at a direct
jump. It also leaves a line alone when a conditional branch in it ends at
or before byte 4. That rule was made for a queue hold on p3 overrides, and
the queue now marks such a first micro-op in place instead, so the rule
may cost guess hits for nothing (see the known issues). The block then ends where the line
ends, and the block check corrects the entry to that end. Its direction is
the instruction's for a direct jump and the not-taken default otherwise,
and in the second case the correction yields to an override at the same
point. A line that ended at a conditional
branch or an indirect jump misses as a guess and is built again. Otherwise a
loop whose first block was built with a taken branch would keep being split
at that branch after the predictors learned it was not taken.

Recovery sees the correction in the load cycle, which after a redirect is
the cycle of the p2 answer for the same entry. The older point wins as
usual. At the same point an override beats a yielding correction, and a
correction from a direct jump or a non-branch beats the override. A p3
answer a cycle later is compared with p2's, not with the corrected entry,
so recovery drops a p3 override of the entry that was corrected in the
cycle before when its end lies past the corrected end or when it repeats
the correction. A p3 override that ends at or before the corrected end is
taken as usual.

Parity errors and the RAS registers
===================================

Every array class of ``lth_array_e`` has exactly one reporter, which
presents at most one ``lth_err_report_t`` a cycle. The top level collects
the reports into one vector indexed by class and hands it to
``lth_ras_regs``, together with each unit's injection done pulse and the
poisoned-fill and dropped-update pulses. The bank applies a report in the
cycle it arrives. The micro-op queue reports a stored-word error once per discard,
with the slot of the oldest failing lane, and leaves errors in the FTQ
fields it reads to the FTQ.

The register bank is small and flat. Each class has a record (valid,
overflow, corrected, location) and a 16-bit corrected-error counter, and
there are two 32-bit event counters, an interrupt status and enable pair and
the injection control. In every register we apply the cycle's APB write
first and the hardware update on top of it, so software that clears a
record or a counter never loses the event that arrives in the same cycle.
For example, if software writes 1 to ``VALID`` of the ITLB record in the
cycle an ITLB error is reported, the record ends up holding the new error.
The bank answers every access without wait states, and only unmapped
offsets raise ``PSLVERR``.

Injection is one shared ``lth_inject_t`` bus, ``ras_all_inject``, that
every unit watches for its own class. The bank raises ``arm`` with the class
and bit, holds all three steady while armed, and drops ``arm`` the cycle
after the armed class pulses its done. A unit takes one flip for each
rising edge of ``arm`` with its class, flips that bit of the next word it
writes, and pulses done once the word is stored. If ``arm`` falls before
that (software cancelled), the unit forgets the flip. Because a write
cannot re-arm a bank that is still armed, ``arm`` is always low for at
least a cycle between two injections, so edge detection is safe. A unit may
register its done pulse, and the bank ignores a done that arrives when it
is no longer armed.

ITLB recovery
-------------

The ITLB keeps its 48 entries in flops, each as a 99-bit word with one
even-parity bit over the whole entry. The parity of every entry is checked
in f1 next to the CAM compare, and a failing entry is never allowed to
match, on the fetch port or the prefetch port. When the fetch lookup's VPN
and context match the stored tag of a failing entry, the entry is
invalidated at the end of that cycle and the error is reported the cycle
after, with the entry number as location and the corrected flag set. The
lookup itself answers as a miss, so the waiting fetch starts a walk and
the L2 TLB supplies a fresh translation. This happens whether or not a
squash arrives in the same cycle, so the entry is gone and logged even
when the redirect sends fetch elsewhere.

We only look for errors on fetch lookups that match the stored tag. A flip
in a tag bit can leave an entry that no lookup ever matches, and it then
sits unused until it is replaced or removed by SFENCE.VMA. The prefetch
port skips a failing entry without reporting it, so the two ports never
report in the same cycle. A fill can choose a failing entry as its victim
in the cycle the error is found, and the fill then wins.

I-cache recovery
----------------

Each way's tag RAM word holds the tag, the line's 16 data parity bits (one
even-parity bit for every 32 bits of the line) and 12 spare bits, and the
RAM wrapper adds one parity bit over the whole 64-bit word. The data halves
have no parity of their own. ``lth_icache_parity`` checks the words of
every array read in the cycle after it, which for a fetch is f1. It checks
the tag word of each valid way on every read, whoever asked for it (a fetch,
a prefetch tag probe or an invalidation probe), and on a fetch read also the
data of each valid way over the halves the read brought in. At f1 we do not
know the hit way yet, so checking every valid way is the cheap way to check
the hit way. A way whose tag word fails counts as a tag error only, because
its data parity bits cannot be trusted.

The failing ways are cleared at the end of the check cycle. The clear goes
through the same path as an invalidation probe's clear, so the micro-op
cache purge sees one set and a mask of ways, and the lines built from a
failing way go with it. A probe's own clear and the parity clear always
name the same set, because both come from the one read. When the fetch gets
to f2 a cycle later the failing way is no longer valid, so the access misses,
takes an MSHR and refetches the line from the L2, and the line reaches
predecode from the MSHR. Nothing from a failing way can reach predecode,
because the only path from the arrays to predecode is a hit at f2. For
example, a fetch of line 0x80001040 reads set 0x41 at cycle t, finds that
way 2's tag word fails at t+1 and clears the way. At t+2 f2 misses and
allocates an MSHR, and at t+2 the report ``ARRAY_IC_TAG`` with location
0x106 reaches the register bank.

A prefetch tag probe does not count a failing way as holding its line, so it
may take an MSHR for the line in the cycle the way is cleared. A fill into
the failing way in the check cycle wins, because the check saw the old word.
The check ignores squashes, so an error found by a read that a redirect made
useless is still cleared and reported, and the redirect decides where fetch
goes.

Reports leave from a two-slot queue per class, the lowest failing way first,
one a cycle. A read that finds a single failing way reports it the cycle
after the check, unless older reports wait. When one read finds two or more
failing ways of a class, the array reads are held (fills are not) until at
most one report of each class waits. One read may already be in the check stage when
the hold starts, which is why each class has a second slot. A hold lasts
at most 7 cycles (four failing ways in slot 0 and four in slot 1). An
invalidation waits one more cycle for each held cycle, and a redirect whose
first access meets a hold is late by as much. A read with a single failing
way never causes a hold.

Nothing covers a line while it sits in an MSHR line buffer, in the f2
registers or in the output queue. These are flops without parity, and the
L2 data is covered only by the poison bit of each beat.

Injection into ``ARRAY_IC_TAG`` or ``ARRAY_IC_DATA`` flips the chosen bit of
the next fill written into the arrays, in the way's tag word or in its line,
and done pulses the cycle after that write. A rising edge of ``arm`` starts
one injection and ``arm`` falling before the fill cancels it. The fetch that
waits on the fill takes the clean line from the MSHR, and the next read of
the set finds the flip.

Recovery, from the check cycle to the first micro-op of the refetched line
at rename, is the MSHR request, one L2 round trip, the line at the I-cache
output and four stages (f3, f4, d1 and q). One MSHR is kept for demand
misses, so only a demand miss still in flight can delay the request. The
I-cache unit testbench measures 27 to 29 cycles from the check to the line
at the output with the L2 at 20 cycles (seeds 1 to 3), and 43 to 46 cycles
when three prefetches and a squashed demand miss hold all four MSHRs, so at
most 50 cycles to rename against the limit of 80.

The testbench reaches the words through the RAM wrappers' backdoor
functions (``backdoor_flip(row, bit)`` and ``backdoor_read(row)``, the row
being the set).

.. list-table::
   :header-rows: 1
   :widths: 50 50

   * - Instance under ``lth_icache``
     - Stored word
   * - ``u_arrays.g_way[w].u_tag_ram``
     - Tag word of way ``w``, 65 bits as in the interface specification
   * - ``u_arrays.g_way[w].g_half[h].u_data_ram``
     - Half ``h`` of the line of way ``w``, 256 bits, line bit
       ``256h + i`` in bit ``i``
   * - ``u_arrays.valid_q[set][w]``
     - Valid bit of way ``w`` (a flop array)

FTQ recovery
------------

Every FTQ entry keeps its start address and fault code (``start_q``,
``exc_q``) and its prediction (``pred_q``) in flops, each group with its own
even-parity bit. Allocation at p0 writes both groups. A cut that carries a
prediction (a mispredict, a fetch-side correction or an override, which is
how the p2 and p3 answers reach the entry) replaces the prediction and its
parity. A cut without one only moves the end, and we update the parity bit
from the old and new end alone, so an error already in the other prediction
bits stays visible. The checkpoint and the update metadata sit in their own
register files with a parity bit per 45-bit slice, written at p2 and p3. The
predecode facts of each entry sit in a register file without parity, read
for the update together with the metadata. All of these are placed in 32x46
register file macros in the layout flow, although each slice is below the
flop threshold, because the unit is too large for layout with them in flops.

.. list-table::
   :header-rows: 1
   :widths: 24 24 52

   * - Read
     - Groups checked
     - Action on an error
   * - f0, the entry at the fetch pointer
     - start, prediction
     - The entry is not handed to fetch. The FTQ raises a read parity
       restart at (entry, begin offset) with the continue address.
   * - Micro-op queue output stage, six ports
     - start, prediction
     - ``error`` is set in that port's ``lth_ftq_addr_t`` in the same cycle.
       On the first micro-op of an entry the queue cuts the entry there and
       restarts prediction from the PC it keeps. Later in an entry it only
       delivers again from that micro-op and sends the PC with its restart.
   * - Checkpoint restore on a redirect
     - checkpoint
     - ``ftq_fag_restore_error`` goes with the checkpoint, and ``lth_bpu``
       clears the history and empties the return stack.
   * - Update read after commit
     - start, prediction, metadata
     - The predictor update of that entry is not sent.

A block handed to fetch in the cycle it is allocated comes straight from
p0 and is not read, so it needs no check there. The checkpoint and metadata
of an entry are checked only once p2 or p3 has written them. A fault block
never gets them, so a restore of one is not passed on and no error is
reported for it.

The continue address (``continue_va_q``) is the address of the first byte at
the fetch pointer, as the block before it said. Each block handed to fetch
loads its own next address, and a restart loads the restart address. When a
rewind or an extension moves fetch back into a held entry, the register
loads that entry's start plus the offset. A block handed to fetch straight
from p0 was never read, so a flip in its stored start can first show up at
such a move, and a queue rewind or a micro-op cache refetch can come long
after the block was fetched. We therefore keep a second copy of every
entry's start and fault code (``copy_start_q`` in ``lth_ftq_continue``),
with its own parity bit, written at allocation together with the address
word. If the entry's start fails at a move, the move takes the copy,
rewrites the entry with it and reports the error, and fetch goes on with no
restart. This works from any offset and for any held entry, whether or not
the block before it is still held or led to it. An injection through
``INJECT`` never reaches the copy, so the copy fails only when a second
flip lands in it.

A queue restart also comes with the queue's PC of its next undelivered
micro-op (``uq_recovery_restart_va``), which was formed from the start while
it still passed. Recovery subtracts the offset and registers the result with
the rewind (``recovery_ftq_queue_start``), and the move takes it only when
the copy fails too. From inside the entry the move rewrites the start with
it, with no fault code, because a block left from inside has more than one
instruction. At offset 0 the entry might be a fault block, so we do not
rewrite it. The value only becomes the continue address, and the read error
at f0 drops the entry and predicts again from there. The PC goes with the
restart only when the queue's own point wins against a micro-op cache
refetch in the top level, since the refetch names another position. With
both copies failing and no PC the register is marked unknown.

For example, entry 5 is the first block after a redirect, starts at 0x1000
and was handed to fetch straight from p0. Its micro-ops at offsets 0 to 8
have reached rename when a flip in its start makes the micro-op at offset 12
fail at the queue output. The queue restarts at (5, 12), the move rewrites
entry 5 with 0x1000 from the copy and reports the error, and fetch reads the
rest of the block from offset 12 with no prediction restart.

A read parity restart squashes at (entry, begin offset). From offset 0 no
micro-op of the entry has been delivered, so the entry is dropped and
prediction restarts at the continue address. For example, if entry 7 fails
when fetch reads it from offset 0, the squash is at (7, 0), entry 7 is
dropped, and the next block is allocated into entry 7 at the next address
of entry 6.

Fetch reads an entry from inside only after a rewind or an extension, when
its first micro-ops may already be at rename without an end-of-block mark.
Cutting the entry there would leave it with no last micro-op, and the back
end could never commit it. The entry therefore keeps its bytes and gets a
not-taken guess that ends at the window end (offset 32, or 34 when fetch
reads from 32 on), the rest of it is fetched again from the begin offset,
and prediction restarts at start plus that end. Predecode then checks the
rest of the block against the guess as usual. The start is trusted here,
because a failing start found by the move was rewritten from the copy or
the queue's PC, or left the continue address unknown. The checkpoint of the entry is restored
when p2 has written it. Otherwise the block had not reached p2, so the
history and the return stack do not include it yet and need no repair.

Recovery ranks the read parity restart below the fetch-side correction and
above the overrides, and it waits while a correction is alive, also one that
an older override beats. The checkpoint index of a restore is then chosen
without the override, which only decides whether the read is used. An override whose own point is at or before the read
error's point squashes the failing entry too, so it wins and the read error
is dropped. The FTQ raises the restart again in every cycle in which the
entry is presented and not yet squashed, so a restart that loses to an older
source is not lost.

The FTQ reports on its ``ARRAY_FTQ`` slot one cycle after the detection, at
most one report a cycle and one per entry between its allocation and its
reuse. When several reads fail in one cycle, the update read wins, then the
restore, then f0, then the queue ports in port order. Injection follows the
register bank protocol. The FTQ takes one flip for each rising edge of
``arm`` with its class and flips either the next address word or the next
checkpoint and metadata word, as ``BIT`` selects, and both register files
take a checkpoint flip so that the two copies stay equal.

Testbenches can flip stored FTQ bits directly. Inside ``lth_ifu``,
``u_ftq.backdoor_flip(row, bit)`` flips bit ``bit`` (0 to 109, numbered as
the injection's address word) of entry ``row``. The checkpoint and metadata
word sits in ``u_ftq.u_meta_store.g_slice[S].u_regfile`` (S from 0 to 10)
and its checkpoint copy in ``u_ftq.u_ckpt_store.g_slice[S].u_regfile`` (S
from 0 to 3). The register-file backdoor ``backdoor_flip(row, bit)`` takes
``bit`` from 0 to 45, where 45 is the slice's parity bit. A flip of the
metadata copy alone is a single error too, and only the update is skipped.
A flip in an entry that is not held has no effect, because allocation
rewrites the address word and p2 the other.

Micro-op cache rules from the design review
===========================================

* Builds. A fence.i or SFENCE.VMA cancels every build that is being
  collected or waiting to be written, including a write in the same cycle,
  so only blocks fetched after the redirect can build. An eviction or
  invalidation of an I-cache line purges the lines built from it and drops
  a build in progress that used it.
* Lookups. Each line records the end it covers, and a lookup hits only when
  the predicted end is at or before it. When no predictor has an entry for
  the block (the guess flag), the line's covered end sets the block end
  instead, but only for a line of eight micro-ops or one that ends at a
  direct jump, so the first block after a redirect to such a line hits.
* FTQ read. The micro-op cache looks up the same f0 request that the FTQ's
  read check gates, so an entry that fails its check raises the read parity
  restart and is never looked up.

Prediction units
================

The main predictors sit behind one predictor top, ``lth_bpu``, which talks
to ``lth_fag`` through the lookup at p0 and the answers at p2 and p3, and
takes the commit-time update from the FTQ. Inside it the level-1 and level-2
BTB (``lth_btb``), TAGE with the speculative global history (``lth_tage``),
the indirect predictor (``lth_ittage``) and the return stack
(``lth_rstack``) each run a fixed pipeline with no stall: a lookup presented
at p0 is answered two cycles later at p2, and the level-2 BTB a cycle after
that. The shared types are in ``lth_pkg``.

A BTB entry describes one block with two branch slots. Slot 0 holds the
block's first conditional branch, and slot 1 its second conditional branch
or its unconditional transfer, which always ends the block. A block whose
two conditional branches are followed by an unconditional transfer has no
slot for the transfer. It is then corrected by predecode when it is direct
and by the back end when it is indirect, which costs a redirect each time
but never a wrong micro-op. TAGE answers a direction for
each slot, and the block's final prediction is the first slot that is
predicted taken (an unconditional transfer is always taken), with its target
taken from the return stack for a return, from the indirect predictor for an
indirect jump or call when it hits, and from the BTB otherwise. With no slot
taken the block ends at the entry's fall-through end.

A lookup at p0 indexes with the global history as it stands in that cycle
(with a repair of the same cycle already applied), which lacks the bits of
the two blocks still in p1 and p2, while the
checkpoint taken at p2 holds the history from before the block itself. The
two differ, so the predictor top carries the lookup's history in its own
slice of the metadata (``HIST_META_LSB``, ``HIST_META_W``) and hands it back
as ``hist`` in the TAGE and ITTAGE updates. The two units record in their
own metadata, at p1, the rows an update may write, so they do not read
``hist`` today. The checkpoint is used only for repair.

Every array is split into two banks by bit 5 of the block start
(``PRED_BANK_BIT``). A commit-time update is presented to a unit only in a
cycle in which p0 reads the other bank or nothing, and a unit that also
writes for its own reasons (a level-2 promotion, a parity rewrite) may hold
its update ready low. The predictor top queues updates that have to wait.

.. list-table:: Ports common to ``lth_btb``, ``lth_tage`` and ``lth_ittage``
   :header-rows: 1
   :widths: 30 8 24 38

   * - Port
     - Dir
     - Type
     - Meaning
   * - ``pred_X_req_valid_p0``, ``pred_X_req_pc_p0``
     - in
     - 1, ``VA_W``
     - Lookup of the block that starts at the address.
   * - ``X_pred_resp_valid_p2``, ``X_pred_resp_p2``
     - out
     - 1, unit type
     - Answer two cycles after the lookup. Valid follows the lookup's
       valid.
   * - ``pred_X_update_valid``, ``pred_X_update``, ``X_pred_update_ready``
     - in, in, out
     - 1, unit type, 1
     - Commit-time write, taken in a cycle with valid and ready.
   * - ``X_pred_init_done``
     - out
     - 1
     - The reset walk has written every row clean. No lookup is answered
       with a hit and no update is taken before it.
   * - ``X_ras_err_valid``, ``X_ras_err``
     - out
     - 1, ``lth_err_report_t``
     - A parity error was found in a lookup.
   * - ``ras_X_inject``, ``X_ras_inject_done``
     - in, out
     - ``lth_inject_t``, 1
     - Injection armed for this unit's array class flips the chosen bit of
       the next word written, and done pulses once it has been written.

The BTB adds ``btb_pred_resp_valid_p3`` and ``btb_pred_resp_p3``, the
level-2 answer, which hits only when level 1 missed. TAGE adds the history
ports: ``tage_pred_hist`` (``lth_ghist_state_t``), the history register
for checkpoints; ``tage_pred_lookup_hist_p0`` (``lth_ghist_state_t``), the
history the lookup of this cycle indexes with, for the indirect
predictor's lookup and the metadata; ``pred_tage_hist_push_valid_p2``
with ``pred_tage_hist_push_p2`` (``lth_hist_push_t``), the final
prediction's direction bits of the block at p2; and
``pred_tage_repair_valid`` with ``pred_tage_repair``
(``lth_ghist_repair_t``), which wins over a push in the same cycle. The
indirect predictor takes the history at p0 on ``pred_ittage_req_hist_p0``.

The return stack has no lookup. ``rstack_pred_top_valid`` and
``rstack_pred_top_addr`` give the top entry (valid clear when the stack is
empty or the entry fails parity), ``rstack_pred_state``
(``lth_rstack_state_t``) the checkpoint, ``pred_rstack_op_valid_p2`` with
``pred_rstack_op_p2`` (``lth_rstack_op_t``) the block's push or pop at p2,
and ``pred_rstack_repair_valid`` with ``pred_rstack_repair``
(``lth_rstack_repair_t``) the restore, which wins over an operation in the
same cycle.

Error reports use ``lth_err_report_t``: the array class, the failing row
(with its way in the low bits where the array has ways) and whether it was
corrected. Every class has one reporter and at most one report a cycle.
