==============
Micro-op cache
==============

The micro-op cache (``lth_uop_cache``) keeps the decoded micro-ops of recently
fetched blocks, so a block that hits is written into the micro-op queue eight
micro-ops a cycle and never goes through predecode or the decoder. It holds 4,096 micro-ops as 64 sets by 8 ways by 8 micro-ops, and one
line holds exactly one fetch block. Every FTQ entry that the fetch path takes
is also looked up here. A miss goes down the I-cache path as before, and the
decoder's micro-ops of that block are collected and written back as a new
line. The cache stays inclusive of the I-cache, because every line remembers
which I-cache lines it was built from and is purged with them.

``lth_uop_cache`` holds the lookup stages, the output register and the
choice of the build write. The line state flops sit in
``lth_uop_cache_lines``, and the tag register files, the data array and the
error injection in ``lth_uop_cache_arrays``. Builds, the block check, the
correction of a cut inside an instruction, the filter, the join and the
order stage have modules of their own.

Organization
============

A line is indexed by bits 11:6 of the block's start address and tagged with
the rest of the start address and the fetch context. The tag word is
``lth_uc_tag_t`` in ``lth_uop_cache_pkg``, 61 bits plus one stored parity bit.

.. list-table::
   :header-rows: 1
   :widths: 20 10 70

   * - Tag field
     - Bits
     - Contents
   * - ``va_high``
     - 36
     - Start address bits 47:12
   * - ``va_low``
     - 5
     - Start address bits 5:1
   * - ``priv``
     - 2
     - Privilege of the context (``lth_priv_e``)
   * - ``mode``
     - 2
     - Effective translation mode, ``ctx_mode(ctx)``: 0 Bare, 1 Sv39, 2 Sv48
   * - ``asid``
     - 16
     - ASID of the context, kept whatever the mode

The tags sit in one ``lth_regfile_1r1w`` per way (64 rows by 61 bits with one
parity bit, a fakeregfile_64x64 on ASAP7). The micro-ops sit in one
``lth_sram_1p`` of 512 rows, addressed by ``set * 8 + way``. A row holds eight
slots of ``lth_uc_slot_t`` (115 bits each) with one parity bit per slot, so
the stored row is 928 bits. Slot k occupies bits ``115k`` to ``115k + 114``
and its parity bit is bit ``920 + k``.

.. list-table::
   :header-rows: 1
   :widths: 20 10 70

   * - Slot field
     - Bits
     - Contents
   * - ``valid``
     - 1
     - The slot holds a micro-op. Valid slots are packed from slot 0 in
       program order.
   * - ``offset``
     - 6
     - Byte offset of the instruction from the block start
   * - ``rvc``
     - 1
     - 16-bit instruction
   * - ``raw``
     - 32
     - Instruction bits as fetched
   * - ``dec``
     - 70
     - ``lth_decoded_t`` from the decoder
   * - ``exc``
     - 2
     - ``EXC_NONE`` or ``EXC_ILLEGAL``
   * - ``br_type``
     - 3
     - Predecode bits: the control-transfer type of the instruction, as
       predecode classifies it

Valid bits, covered ends, purge keys and replacement state are flops, one set
of them per line or per set.

.. list-table::
   :header-rows: 1
   :widths: 22 12 66

   * - Flop state
     - Bits
     - Contents
   * - valid
     - 1 a line
     - The line may hit. Cleared by reset.
   * - covered end
     - 6 a line
     - Byte offset just past the line's last instruction (2 to 34)
   * - fixed end
     - 1 a line
     - The line holds eight micro-ops or ends at a direct jump (``BR_JAL``
       or ``BR_CALL``), so no prediction can move its end, and no
       conditional branch in it ends at or before byte 4
   * - start key
     - 4 a line
     - Bits 13:12 of the start address (the two I-cache set bits above the
       UC index) and the I-cache way of the start line
   * - spill key
     - 3 a line
     - Whether the block runs into the next 64-byte line, and that line's
       I-cache way
   * - replacement
     - 7 a set
     - Tree pseudo-LRU, cleared by reset

The I-cache set of a line's start line is ``{start key bits, UC set}``, and the
spill line sits in the next I-cache set (one higher, modulo 256).

Ports
=====

All types are in ``lth_pkg`` unless they start with ``lth_uc_``. Stage
suffixes follow the lookup pipeline below.

.. list-table::
   :header-rows: 1
   :widths: 30 6 22 42

   * - Port
     - Dir
     - Type
     - Meaning
   * - ``clk``, ``rst_n``
     - in
     - 1, 1
     - Clock and active-low asynchronous reset
   * - ``recovery_uc_ctx``
     - in
     - ``lth_ctx_t``
     - Fetch context of every lookup accepted in this cycle
   * - ``recovery_uc_squash_valid``
     - in
     - 1
     - A squash point is broadcast
   * - ``recovery_uc_squash``
     - in
     - ``lth_squash_t``
     - The squash point. A delivery-only squash removes lookups and lanes
       like any other.
   * - ``recovery_uc_continue``
     - in
     - 1
     - The squashed entry goes on from the point (a delivery restart or a
       correction that moves the end past it) instead of ending there
   * - ``recovery_uc_clear_valid``
     - in
     - 1
     - A fence.i or SFENCE.VMA redirect is taken in this cycle
   * - ``ftq_uc_req_valid_u0``
     - in
     - 1
     - A lookup is presented
   * - ``ftq_uc_req_u0``
     - in
     - ``lth_fetch_req_t``
     - The FTQ entry: pointer, start address, begin offset, prediction,
       address fault
   * - ``ftq_uc_req_guess_u0``
     - in
     - 1
     - No predictor that has answered for the entry had an entry for the
       block, so its prediction is p0's not-taken default
   * - ``uc_ftq_req_ready_u0``
     - out
     - 1
     - The lookup is accepted in a cycle with valid and ready. Ready does not
       depend on ``ftq_uc_req_valid_u0``.
   * - ``uc_icache_decide_valid_u1``
     - out
     - 1
     - Pulses once per lookup that leaves u1 by its decision, hit or miss (a
       lookup removed by a squash gives no pulse)
   * - ``uc_icache_decide_ptr_u1``, ``uc_icache_decide_begin_u1``
     - out
     - ``lth_ftq_ptr_t``, 6
     - FTQ pointer and begin offset of that lookup
   * - ``uc_icache_decide_end_u1``
     - out
     - 6
     - The point of a squash that reached the lookup while it waited in u1,
       or 63. The filter drops no access of the entry from that point on,
       because a squash that lets the entry grow there refetches it through
       the I-cache path.
   * - ``uc_icache_take_valid_u1``
     - out
     - 1
     - Pulses once per hitting lookup, in its decision cycle: the micro-op
       cache delivers this block and the I-cache path must not
   * - ``uc_icache_take_ptr_u1``
     - out
     - ``lth_ftq_ptr_t``
     - FTQ pointer of that block
   * - ``uc_icache_take_valid_u2``, ``uc_icache_take_ptr_u2``
     - out
     - 1, ``lth_ftq_ptr_t``
     - The same take and pointer one cycle later, from flops
   * - ``uc_icache_touch_valid``
     - out
     - 2
     - Pseudo-LRU touches of the hit line's start line (bit 0) and spill
       line (bit 1), one cycle after the decision
   * - ``uc_icache_touch_set``
     - out
     - 2 x 8
     - I-cache set of each touch
   * - ``uc_icache_touch_way``
     - out
     - 2 x 2
     - I-cache way of each touch
   * - ``icache_uc_purge_valid``
     - in
     - 2
     - Purge port p is used: I-cache lines of one set are evicted or
       invalidated. Both ports may be used in one cycle.
   * - ``icache_uc_purge_set``, ``icache_uc_purge_ways``
     - in
     - 2 x 8, 2 x 4
     - The I-cache set of port p and a mask of its ways
   * - ``icache_uc_line_valid_f2``
     - in
     - 1
     - A line access leaves the I-cache for predecode (valid and ready at
       that interface)
   * - ``icache_uc_line_f2``
     - in
     - ``lth_fetch_line_t``
     - That access. Only ``ptr``, ``line_va``, ``exc``, ``poison``,
       ``installed`` and ``way`` are used.
   * - ``decode_uc_valid_d1``
     - in
     - 4
     - Lane k of the decoder is written into the micro-op queue in this cycle
   * - ``decode_uc_entry_d1``
     - in
     - 4 x ``lth_uq_entry_t``
     - The decoder's micro-ops
   * - ``uc_uq_valid_u2``
     - out
     - 8
     - Micro-ops of one hitting block, packed from lane 0
   * - ``uc_uq_entry_u2``
     - out
     - 8 x ``lth_uq_entry_t``
     - The micro-ops, lane 0 oldest
   * - ``uq_uc_ready_u2``
     - in
     - 1
     - The queue writes every valid lane in this cycle. The ready does not
       wait for the squash, so lanes that this cycle's squash removes are
       taken and dropped.
   * - ``uc_ftq_fix_valid``, ``uc_ftq_fix``
     - out
     - 1, ``lth_fetch_fix_t``
     - The block check's correction, in the cycle the block is loaded into
       the output register, for the FTQ entry's prediction, or a cycle after
       a squash the correction of a cut inside an instruction
   * - ``uc_ftq_fix_yield``
     - out
     - 1
     - With ``uc_ftq_fix_valid``: the correction comes from a guess hit whose
       last instruction is a conditional branch or an indirect jump, so its
       direction is only the default and an override at the same point
       takes precedence
   * - ``uc_ftq_info_valid``
     - out
     - 1
     - Block facts of a delivered block, as predecode would report them
   * - ``uc_ftq_info``
     - out
     - ``lth_block_info_t``
     - The facts
   * - ``uc_recovery_fix_valid``
     - out
     - 1
     - Fetch-side correction found from the line's predecode bits
   * - ``uc_recovery_fix``
     - out
     - ``lth_fetch_fix_t``
     - The correction, in predecode's format
   * - ``uc_recovery_refetch_valid``
     - out
     - 1
     - A hit was refused after its decision (data parity error, an end that
       cuts an instruction, or a fixed end that a squash lets grow).
       Delivery must restart at the position through the I-cache path, with
       no new prediction.
   * - ``uc_recovery_refetch_pos``
     - out
     - ``lth_fetch_pos_t``
     - The block's pointer and begin offset 0
   * - ``uc_recovery_fixed_valid``, ``uc_recovery_fixed_ptr``,
       ``uc_recovery_fixed_pred``
     - out
     - 1, ``lth_ftq_ptr_t``, ``lth_block_pred_t``
     - The block in u2 has a fixed end that no squash has cut, and the block
       check's prediction for that end
   * - ``uc_ras_tag_err_valid``, ``uc_ras_tag_err``
     - out
     - 1, ``lth_err_report_t``
     - A tag parity error (``ARRAY_UC_TAG``)
   * - ``uc_ras_data_err_valid``, ``uc_ras_data_err``
     - out
     - 1, ``lth_err_report_t``
     - A data parity error (``ARRAY_UC_DATA``)
   * - ``ras_uc_inject``
     - in
     - ``lth_inject_t``
     - Error injection
   * - ``uc_ras_inject_done``
     - out
     - 1
     - The armed flip has been written

Lookup
======

A lookup goes through three stages. In u0 the request is accepted and the
tag register files of all 8 ways are read at the set. In u1 the tags are
compared and the hit is decided, and a hit reads its data row. In u2 the row
is checked and masked, and the micro-ops are loaded into the output register,
which drives ``uc_uq_valid_u2``. Without stalls a lookup accepted in cycle c
is decided in c+1 and its micro-ops are presented in c+3, so after a redirect
in cycle t (u0 in t+1) the first micro-op is written into the queue in t+4 and
is at rename in t+5.

A stage holds its block while the next one is full. The output register
empties when ``uq_uc_ready_u2`` is high or when a squash removes every lane.
The decision cycle is the cycle the block moves from u1 to u2. The data row is
read only in that cycle, and only for a hit.

Hit rule
--------

A lookup is eligible when its begin offset is 0, its address fault is
``EXC_NONE`` and bit 0 of its start address is clear. The tag leaves that
bit out, and only a corrupted predictor target sets it. Otherwise the
lookup never hits and never starts a build. In the decision cycle, way w
matches when its valid bit is set, its stored tag equals the tag formed
from the start address and the context that was on ``recovery_uc_ctx``
when the lookup was accepted, and its tag word has no parity error. A matching way hits when

* ``ftq_uc_req_guess_u0`` was clear and the predicted end
  (``pred.end_offset``) is at or before the line's covered end, or
* ``ftq_uc_req_guess_u0`` was set and the line's fixed-end bit is set.

A guess lookup carries p0's default prediction, which says nothing about
where the block ends, so it may only take a line whose end would be the same
under any prediction. That is a line of eight micro-ops or one that ends at
a direct jump. A line that reaches the window end always holds eight
micro-ops, because no instruction is longer than 4 bytes. A shorter line
that ended at a conditional branch, at an indirect jump or return, or before
a branch it had no slot for misses as a guess and is built again through the
decode path into the same way.

A guess also misses on a line in which a conditional branch (``BR_COND``)
ends at or before byte 4 of the line, that is a 32-bit branch at offset 0
or a compressed branch at offset 0 or 2. If the level-2 BTB is the only
predictor that knows such a branch, its p3 override arrives in the cycle
the guess hit is written to the queue, and the queue's hold (see Guess
lookups) then keeps the block's first micro-op from rename for a cycle, which
would make the hit take 6 cycles from the redirect. The miss goes down the
I-cache path instead, whose limit is 9 cycles. A branch that ends at byte 6
or later is held from offset 2 on, so the first micro-op still leaves on
time and the line stays open to guesses.

The fixed-end bit is worked out from the row when the line is written and
costs one flop a line (512 flops) next to the covered end.

When any valid way of the set has a tag parity error the lookup misses,
whatever the other ways hold. A lookup hits at most one way. A hit touches
the set's replacement state in its decision cycle and pulses
``uc_icache_take_valid_u1``. One cycle later ``uc_icache_take_valid_u2``
repeats the take and ``uc_icache_touch_valid`` names
the I-cache start line and, when the line has a spill key, the spill line.

A miss is handed to the I-cache path and may start a build (below). A lookup
that a squash removes from u1 neither hits nor builds.

Delivered micro-ops
-------------------

The block end ``E`` is the line's covered end when the guess flag was set,
and the predicted end otherwise. The block gets every valid slot whose offset
is below ``E``, in order, in lanes 0 upward. Each lane carries the block's
FTQ pointer, the slot's offset, ``rvc``, ``raw``, ``dec`` and ``exc``, with
``exc_second_half`` clear and ``end_of_block`` set on the last lane only.

The last delivered instruction must end exactly at ``E``. When it ends past
``E`` (a 32-bit instruction at ``E - 2``), the hit is refused: the line is
invalidated, nothing is written to the queue, and
``uc_recovery_refetch_valid`` is raised for the block. Predecode then deals
with the block through the I-cache path.

For example, line A at 0x8000_1010 holds ``add, lw, beq, sub, jal`` with
offsets 0, 4, 8, 12, 16 (all 32-bit), covered end 20. A lookup of A predicted
taken at the ``beq`` (end 12) hits and delivers three micro-ops with
``end_of_block`` on the ``beq``. A lookup predicted to end at 32 misses,
unless the guess flag is set, in which case it delivers all five because the
line ends at a direct jump. A prediction ending at 14 hits and is then
refused, because the ``sub`` spans offsets 12 to 16. Had line A been built
while the ``beq`` was taken (covered end 12), a guess would miss on it,
since the ``beq`` alone decides whether the block ends there. A line built
from a block that starts at the ``beq`` misses as a guess whatever its end,
because the ``beq`` then ends at byte 4.

Block check
-----------

The UC repeats predecode's check of the block against its prediction, using
the stored ``br_type`` of the last delivered instruction. With ``L`` that
instruction, the corrected prediction is

* taken, with the target ``start + L.offset + jump distance``, when ``L`` is
  a ``BR_JAL`` or ``BR_CALL``,
* taken with the predicted target when the prediction was taken, ends at
  ``E`` and ``L`` is ``BR_COND``, ``BR_JALR``, ``BR_CALL_IND`` or
  ``BR_RET``,
* not taken with the fall-through ``start + E`` otherwise.

Its ``end_offset`` is ``E`` and its ``br_type`` is ``L.br_type``. When its end
differs from the FTQ's predicted end, its taken bit differs, or ``L`` is a
direct jump whose target differs from ``pred.next_va``, the UC raises
``uc_recovery_fix_valid`` with ``extend`` clear, ``old_end_offset`` the
predicted end and ``pred`` the corrected prediction. The jump distance is the
one predecode computes from ``raw``.

On a guess hit the prediction is p0's default (not taken, end 32), so the
correction moves the end to the line's ``E``. For a direct jump it is taken
to the target computed from the instruction. Otherwise it is not taken to
``start + E``, which is only a default when ``L`` is a conditional branch or
an indirect jump, and ``uc_ftq_fix_yield`` is raised with it.

Every delivered block also raises ``uc_ftq_info_valid``. The info carries the
pointer, ``end_offset`` ``E``, a ``cond_mask`` with bit ``offset / 2`` set
for each delivered ``BR_COND``, and ``last_br_type``, ``last_br_offset`` and
``last_br_target`` of ``L`` (the target is ``start + L.offset + jump
distance`` for ``BR_COND``, ``BR_JAL`` and ``BR_CALL``, zero otherwise).

The fix and the info are registered with the output. Both are valid for
exactly one cycle, the first cycle the block is presented on
``uc_uq_valid_u2``. The same correction is also given one cycle earlier, on
``uc_ftq_fix_valid``, in the cycle the block is loaded. In the top level that
earlier copy goes to recovery, whose squash and cut then land while the
block is written into the queue, so the queue reads the corrected end, taken
bit and target from the FTQ when the block's last micro-op reaches rename.

A squash point in the block's entry while the block is in u1 or u2 cuts the
block when it lies below the block end ``E``. A cut block delivers only its
lanes before the point, the end check and its refusal do not apply, and it
raises neither a block check correction nor block facts. A point at or
past ``E`` leaves the block whole. When the cutting squash ends the entry
(``recovery_uc_continue`` low), the last lane the block keeps carries
``end_of_block``, also when the cut lands while the lanes wait in the output
register. The queue needs that mark before it lets the next entry in.

Cut inside an instruction
-------------------------

An override from an aliased BTB entry can end the entry at a point inside
a 32-bit instruction of a block that has already hit. The block keeps that
instruction, since it starts before the point, and it becomes the block's
last. The entry must then end after it, so ``lth_uop_cache_cut_fix`` sends
a correction with ``end_offset`` the point plus 2, not taken, ``br_type``
``BR_NONE`` and the fall-through as ``next_va``. It looks for such a point
in three places, because a p3 override can reach the block as late as the
cycle after the queue took it:

* the block that u2 loads into the output register, with the point that cut
  it in u1 or u2,
* the block in the output register, with this cycle's squash,
* the block the queue took in the cycle before, with this cycle's squash.

Only a squash that ends the entry counts. The correction goes out on
``uc_ftq_fix_valid`` in the next cycle, ahead of a block check correction
in that cycle, which belongs to a younger block that the squash removes
anyway. For example, block 7 at 0x8000_30B4 holds ``c.addi``, ``c.addi``
and a 32-bit ``add`` at offsets 0, 2 and 4. A p3 override ends entry 7 at
offset 6 in the cycle after the queue took the block, and a cycle later
the correction ends entry 7 at offset 8, so the next block starts at
0x8000_30BC.

Fixed ends
----------

No prediction can move the end of a block that is a whole line of eight
micro-ops or that ends at a direct jump (the line's fixed-end bit, with
the block end at the covered end). An override that moves such an end
further comes from an aliased BTB entry, and the block rule still ends the
block there. The block in u2 reports its fixed end and the block check's
prediction for it on ``uc_recovery_fixed_valid``, and recovery holds an
override of that entry whose end lies past it to the fixed end, with that
prediction, in this cycle and the next (a p3 answer can come a cycle after
the block left u2). An override that reached the block earlier, in u1 or
u2, has already let the entry go on from its end, so the hit is refused
when it leaves u2 and the block goes through the decode path. The line
stays valid. For example, a line of eight micro-ops ends at offset 26, and
an aliased level-1 entry says the block ends at 28. Without this the
decode path would fetch on from 26 and add a ninth instruction to the
block.

A squash that continues the entry (``recovery_uc_continue`` high) clears
``end_of_block`` on every lane of the block, wherever its point lies. This
holds for a point at or past ``E`` that leaves the block whole, and for a
squash that reaches the block in u1, in u2 or in the output register. The
entry now ends further on, and the micro-ops refetched from the point bring
their own mark. We cannot leave the clearing to the queue, because the queue
keeps only the latest squash point, and a younger squash that arrives before
the block is written replaces it. For example, p2 moves the end of entry E
from 16 to 32 while E's hit waits in the output register with the mark on
its lane at 12. The continuing squash at (E, 16) clears that mark. Without
it, a p2 override of the next entry a few cycles later would leave the queue
treating E as complete, and the next entry's micro-ops would be written
before E's micro-ops from 16 on.

While the block is in u1 or u2 the unit keeps one point per block, the
oldest one of its entry. A later squash at the same point replaces the
continue flag, so an entry that grew at its old end and is then ended there
again gets its mark back. In the output register each squash acts in its own
cycle: a continuing squash clears the marks of the lanes it keeps, and one
that ends the entry marks the kept lane that ends exactly at the point as
well as the last lane before a removed one.

Streaming and build modes
=========================

The unit keeps no mode register. The mode follows from the lookups, and the
queue enforces FTQ order between the two paths.

In streaming mode consecutive FTQ entries hit. Each is taken from the
I-cache path by ``uc_icache_take_valid_u1`` and written to the queue in one
cycle, eight micro-ops at most, so a new block can be accepted every cycle.

A miss switches to build mode. The block goes down the I-cache path, and
lookups carry on for the younger entries. A later hit switches back: its
micro-ops stay in the output register until the queue raises
``uq_uc_ready_u2``, which the queue does only once the decode path has written
every older micro-op. Younger lookups wait behind the held output.

Build
=====

Starting a build
----------------

A build is started in the decision cycle of an eligible lookup that misses,
unless one of these holds, in which case nothing is built:

* a build in flight has the same start address and context (a duplicate),
* all four build slots are busy,
* the lookup is squashed in that cycle, or ``recovery_uc_clear_valid`` is
  high.

The slot records the FTQ pointer, the start address, the context and the set.
When a valid way with a good tag matches but its covered end is short of the
prediction (or, for a guess, its end is not fixed), the slot also records
that way, and the build will overwrite it.
This holds also when a tag parity error in another way made the lookup
miss. A tag is present in at most one
valid line, so a build is never started for a tag that is already present in
any other way, and no build for such a tag is ever written.

Collection
----------

A slot collects its block from two inputs, both matched on the FTQ pointer.

Line accesses on ``icache_uc_line_valid_f2``: an access whose ``line_va`` is
the start line records the start way, and an access of the next line records
the spill way. An access with ``exc`` other than ``EXC_NONE``, any
``poison`` bit set, or ``installed`` clear marks the slot bad.

Micro-ops on ``decode_uc_valid_d1``: each lane whose pointer matches is
appended in lane order. A lane that the squash of the same cycle removes is
ignored, because the queue does not write it. A micro-op with ``EXC_PAGE_FAULT`` or
``EXC_ACCESS_FAULT`` marks the slot bad, and ``EXC_ILLEGAL`` is kept. The
micro-op with ``end_of_block`` completes the slot, and its offset plus its size
is the covered end.

A completed slot is written when it is good, has a recorded start way, and
has a recorded spill way whenever ``start[5:0] + covered end`` exceeds 64. A
completed slot failing any of these is dropped.

Ending a build
--------------

A slot is dropped, whatever its state, when

* ``recovery_uc_clear_valid`` is high (this includes a slot being written in
  that cycle, whose write is cancelled),
* a squash point is older than its pointer, is at offset 0 of its entry
  (the entry is gone and its index will be given to another block), or lies
  in its entry at or before the offset of a micro-op it has already
  collected (a fetch-side correction that ends the block early leaves the
  rest of it coming),
* a purge names its recorded start line or spill line,
* it is not complete and a micro-op of a younger entry is written to the
  queue, by the decoder (``decode_uc_valid_d1``) or by the UC itself (its
  output taken with ``uq_uc_ready_u2``). The queue is written in FTQ order,
  so such a block can no longer complete (a fetch fault ends a block without
  an ``end_of_block`` micro-op, for example). A lane of the decoder that
  completes the slot in the same cycle as a younger lane counts as complete.

Write
-----

One completed slot is written a cycle, the lowest-numbered first. The slot
is chosen from the state at the start of the cycle, so a drop of that slot
in the cycle cancels the write, and the next slot is written a cycle later.
We do this to keep the squash and purge compares off the way choice and the
data array address. The write waits while a hit in u1 reads the data array,
but never for the lookup request in u0, so the I-cache's ready (which gates
that request) does not reach the write choice or the data address. A write
of the set of the lookup in u1, made in the cycle that lookup reads its tags
or while it is held there, is missing from the tag word it read. u1
therefore keeps that write's way and tag, with the parity error of an
injected flip, and compares against them for that way. A second such write
waits until the lookup has left u1. A loop whose blocks hit every cycle can
keep the data array busy, so once a completed slot has waited
``UC_WRITE_WAIT`` cycles (4) with no squash, ``uc_ftq_req_ready_u0`` is
held low until the write is done. Ready is never held in a squash cycle,
so the first lookup after a redirect keeps its latency. A purge that names
the slot's start or spill line drops the slot in that cycle, which cancels
a write in the same cycle. The written way is the
recorded way when there is one, otherwise the lowest-numbered invalid way of
the set, otherwise the pseudo-LRU victim. The write fills the tag, the data
row (unused slots with ``valid`` clear), the valid bit, the covered end and
both keys, and touches the set's replacement state. The slot is free in the
next cycle.

Replacement
-----------

Each set has a 7-bit tree. Node 0 chooses between ways 0 to 3 and 4 to 7,
nodes 1 and 2 choose between pairs of those halves, and nodes 3 to 6 choose
within the pairs (0/1, 2/3, 4/5, 6/7). A node bit of 0 points to its lower
half. The victim is found by following the bits from node 0. A touch of way w
sets every node on w's path to point away from w.

Purge and clear
===============

A purge port with I-cache set S names every way W whose bit is set in its
mask. For each such (S, W) it clears, in that cycle,

* every valid line of UC set ``S[5:0]`` whose start key is ``(S[7:6], W)``,
* every valid line of UC set ``(S - 1)[5:0]`` that has a spill key with way W
  and a start key whose set bits are ``(S - 1)[7:6]``,

and drops every build slot whose start or spill line is (S, W). The cleared
lines miss for lookups decided in a later cycle. The I-cache acknowledges an
L2 invalidation no earlier than the cycle after its purges.

For example, a line built from a block at 0x8000_3ff0 (UC set 63) whose 32
bytes run into the line at 0x8000_4000 has the start key (3, way of the
start line) and a spill key with the way of the second line, which sits in
I-cache set 0. A purge of I-cache set 0 then checks UC set 63 for spill keys
with start set bits 3.

``recovery_uc_clear_valid`` clears every valid bit and drops every build slot
in that cycle, and a build write in the same cycle leaves its line invalid.
Only lookups accepted after the clear start builds. A clear comes with the
redirect's squash, which removes every lookup in flight.

Squash
======

A squash removes every lookup in u1 or u2 whose first position,
``(ptr, begin offset)``, is at or after the point, and every output lane at
or after the point. A lookup whose entry holds the point further in keeps its
lanes before the point. A lookup accepted in the squash cycle is not affected,
because the FTQ presents only blocks that survive it. A squash has no effect
on the arrays.

Parity
======

Tag parity is checked on every way whose valid bit is set, in the cycle the
lookup leaves u1, by its decision or by a squash. Each failing way is invalidated and the lookup misses. The lowest
failing way is reported on ``uc_ras_tag_err`` in the next cycle, with
``array`` ``ARRAY_UC_TAG``, ``location`` ``set * 8 + way`` and ``corrected``
set.

Data parity is checked on all eight slots of the row in u2, before any of
its micro-ops reach the output register. A failing row is handled in the
cycle the block leaves u2, or is removed from u2 by a squash: the line is
invalidated, and the error is reported on ``uc_ras_data_err`` in the next
cycle with ``ARRAY_UC_DATA``, location ``set * 8 + way`` and ``corrected``
set. Unless the block was squashed, nothing is written to the output
register and ``uc_recovery_refetch_valid`` is raised in that next cycle for
the block's pointer with offset 0. A parity error in the same cycle as a
redirect is therefore still invalidated and reported, and the redirect
decides where fetch goes.

Error injection
===============

When ``ras_uc_inject.arm`` rises with ``array`` ``ARRAY_UC_TAG``, the bit
``bit_index`` of the next tag word written after that cycle (0 to 61, bit 61
being the parity bit) is flipped. A write in the cycle in which arm rises is
not flipped. With ``ARRAY_UC_DATA`` it is bit ``bit_index`` of the
next data row written (0 to 927). ``uc_ras_inject_done`` pulses in the cycle
after that write, from a flop, because the write decision comes late in the
cycle. An index past the word flips nothing and still completes. If ``arm``
falls before the write, the flip is forgotten.

Testbench backdoor
==================

``lth_uop_cache`` has three functions for testbenches, left out of synthesis.

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Function
     - Effect
   * - ``backdoor_read_line(set, way)``
     - Returns ``lth_uc_line_view_t``: the valid bit, the start address
       (48 bits), the context, the covered end, the start and spill keys,
       the tag and data parity status, and the eight slots.
   * - ``backdoor_flip_tag(set, way, bit_index)``
     - Flips one bit of the stored tag word (0 to 61)
   * - ``backdoor_flip_data(set, way, bit_index)``
     - Flips one bit of the stored data row (0 to 927)

A top-level checker can sweep every set and way each few cycles and compare
each valid line with the decode of memory at its start address.

In the top level
================

``lth_ifu`` instantiates the unit as ``u_uop_cache`` beside the I-cache.
The FTQ hands each entry to both in the same cycle, and the handshake
completes only when both are ready. The I-cache goes ahead with every block
as if the UC had not taken it, until the registered take
(``uc_icache_take_valid_u2``) reaches its fetch queue a cycle after the
decision. The fetch queue then drops the block, the lookup drops its
accesses in f1 and f2, and an access that has not issued never does. After
the first block that crosses a line the fetch queue runs a cycle behind the
UC, so the take of each later block arrives before its second access
issues, and a streaming loop costs the I-cache one read a block. A
filter (``lth_uop_cache_filter``) between the I-cache and predecode holds
each line access until the UC has decided its entry, and drops the
accesses of a block the UC took. For a squash inside such an entry, also
one that the UC takes in the squash cycle, the filter tells predecode to
keep no cut point. No access of that entry reaches predecode to retire the
point, so it would stay until the FTQ pointer came round and then cut
another block. A squash that reaches the entry while its lookup waits in u1
still leaves a point, and predecode retires it when the UC takes the block
(``uc_icache_take_valid_u1``). The I-cache's own lookup touches a line only
when the access gets through f2, which an access of a taken block seldom
does. The ``uc_icache_touch`` outputs therefore touch the start and spill
lines of every hit in the I-cache's pseudo-LRU, so the lines of a streaming
loop stay young.

The queue writes whichever path holds the next block in FTQ order. A UC block
goes first when it is next, and otherwise waits in the output register while
the decoder writes the older blocks. The queue forms ``end_of_block`` and the
predicted next PC from the FTQ entry at its output, so an override that moves
the end of a block the UC has already handed over still leaves the entry
with exactly one last micro-op.

Guess lookups
-------------

The guess flag comes from the FTQ, which keeps one bit an entry. ``lth_fag``
sets it at the p0 allocation when the micro-BTB missed
(``fag_ftq_guess_p0``), and a p2 or p3 write whose answer came from a BTB hit
clears it (``fag_ftq_final_hit``). The FTQ presents the bit with the f0
request, or ``fag_ftq_guess_p0`` itself when the request bypasses the queue.
The bit has no parity. A wrong flag costs a miss, or a block check that the
I-cache path would make anyway.

A guess matters most for the first block after a redirect. With the redirect
in cycle t, the block is allocated and looked up in t+1, decided in t+2 and
loaded in t+3, the same cycle in which p2 answers for it, and p3 answers in
t+4. Recovery ranks the UC correction and a p2 override of the same entry by
position, older first, with these outcomes when both arrive in one cycle:

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - Override point against ``E``
     - Outcome
   * - Before ``E``
     - The override wins. Its squash cuts the block in the output register,
       and the UC raises nothing more for it.
   * - At ``E``, and ``uc_ftq_fix_yield`` set
     - The override wins, so the entry keeps the predictor's direction and
       target and the UC's end.
   * - At ``E``, and ``uc_ftq_fix_yield`` clear
     - The correction wins, because the instruction bits decide (a direct
       jump, or no branch at all).
   * - Past ``E``
     - The correction wins and the override is dropped.

A p3 override comes a cycle after the correction and compares its answer
with p2's, not with the corrected entry. When its end lies past ``E``
recovery drops it, because the bytes after ``E`` were never fetched, and
it drops one that repeats the correction as well. Any other p3 override is
taken as usual. The queue then keeps the entry's micro-ops from 4 bytes
before the override's point on out of its output lanes for a cycle, since
only they can gain or lose the end mark. The block's first micro-op
is held only when the override's point is at or before byte 4, which for
a guess hit would be a conditional branch in the line's first 4 bytes.
The hit rule keeps guesses off such lines. The BTB does not learn an end
from a back-end refetch or exception cut, so an end that early and not at
a branch can only come from an aliased entry.
A squash that reaches the entry while the block is in u1 or u2, at a point
below ``E``, cuts the block and suppresses the correction, so a correction
never names a position that an older point has already removed.

For example, take a redirect to S whose line ends at a 32-bit ``bne`` at
offset 28 after eight instructions. The guess hit delivers all eight and
corrects nothing, because the end is 32 either way. If TAGE says the ``bne``
is taken, p2 overrides with end 32 and the branch target, and the queue reads
that prediction from the FTQ when the ``bne`` reaches rename.

Corrections and refetches go through ``lth_uop_cache_join`` to recovery:

* The block check's correction (``uc_ftq_fix``) reaches recovery in the
  cycle the block is loaded, as a fetch-side correction. The UC never writes
  the FTQ itself. Recovery writes the corrected prediction through its cut
  and broadcasts the squash while the block is written, so the queue reads
  the new end and target. When an older source wins that cycle, it squashes
  the block too, and the block's next delivery raises the correction again,
  so a correction is never lost. The registered copy
  ``uc_recovery_fix`` is not used.
* A predecode correction and a UC correction in the same cycle are ranked by
  FTQ position, and recovery then ranks the winner against overrides by
  position as well. ``uc_ftq_fix_yield`` goes with the winner and makes it
  lose a tie with an override (above).
* A refetch is joined with the queue's parity restart, the older of the two
  is passed on, and recovery ranks it against a fetch-side correction by
  position. An older correction squashes the refetched block as well.
* The correction of a cut inside an instruction uses the block check's
  port and is ranked like it.
* After a refetch, ``lth_uop_cache_order`` keeps younger UC blocks out of the
  queue until the decoder has written the refetched entry's last micro-op,
  a squash ends the entry, or the entry comes back through the UC. A
  refetch that the squash of its own cycle already covers is dropped by
  recovery and holds nothing.

Block facts share predecode's FTQ port. Predecode's go first, and the UC's
wait in a queue of 4 from which a squash removes its blocks. When that queue
is full the oldest facts are dropped.

The I-cache's eviction and invalidation ports drive the purge ports. An
access whose line a purge names between its I-cache read and the cycle it
leaves for predecode reaches the UC with ``installed`` clear, so the build
of that block is dropped. The I-cache clears the flag while the access is
at f2 or behind the head of its output queue, and the filter while the
access is presented. A fence.i or SFENCE.VMA redirect drives
``recovery_uc_clear_valid``. Tag and data errors and the injection done are
reported in the ``ARRAY_UC_TAG`` and ``ARRAY_UC_DATA`` slots of the RAS bank.

Testbench access
================

A top-level testbench reaches the unit at ``lth_tb_top.u_dut.u_uop_cache``
and may read, never drive, its ports under the names of the port table
(``uc_uq_valid_u2``, ``uq_uc_ready_u2``, ``uc_icache_take_valid_u1``,
``uc_recovery_refetch_valid`` and so on). The three backdoor functions keep
the signatures given above. ``backdoor_read_line`` returns
``lth_uc_line_view_t`` with these fields:

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Field
     - Contents
   * - ``valid``
     - The line may hit
   * - ``start_va``
     - Block start address, 48 bits
   * - ``priv``, ``mode``, ``asid``
     - Context of the tag
   * - ``covered_end``
     - Covered end of the line
   * - ``start_key``, ``spill_key``
     - Purge keys
   * - ``tag_parity_ok``, ``data_parity_ok``
     - The stored tag word and data row pass their parity checks
   * - ``slot[k]``
     - Slot k with ``valid``, ``offset``, ``rvc``, ``raw``, ``dec``, ``exc``
       and ``br_type``

The tag word is 62 bits with the parity bit at index 61, and the data row is
928 bits with the slot parity bits at 920 to 927. Both flips take an index
that includes the parity bits.

Reset
=====

While ``rst_n`` is low ``uc_ftq_req_ready_u0`` and every valid output are
low, every valid bit and build slot is cleared and the replacement state is
zero. Tags and data are not reset.

Assertions
==========

``lth_uop_cache_checker`` is bound to the unit. It checks that a lookup hits
at most one way, that the output lanes are packed, in offset order and held
while not taken, that a row with a data parity error never reaches the output
register, that the ready and valid outputs are low in reset, that a clear
leaves no valid bit and no build slot behind, that a guess hit takes only a
line with its fixed-end bit set, and that ``uc_ftq_fix_yield`` comes only
with the correction of a guess hit.
