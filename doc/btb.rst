===
BTB
===

``lth_btb`` is the main branch target buffer. It holds 8,192 fetch blocks
in two levels. Level 1 has 2,048 entries (512 sets by 4 ways) and answers
two cycles after the lookup, at p2. Level 2 has 6,144 entries (1,024 sets by
6 ways) and answers a cycle later, at p3. The levels are exclusive. A
level-2 hit is promoted into level 1, and the level-1 entry it replaces
moves into level 2, normally into the slot that the promoted block left.

Both levels are read at p1 and compared at p2. Level 1 answers straight
from the RAM outputs, while the level-2 answer is registered and leaves at
p3, which keeps the six-way select off the p2 output path.

Every array is split into two banks by bit 5 of the block start
(``PRED_BANK_BIT``). Each way of each bank and level is its own
``lth_sram_1p``, so a write of one way never needs a read-modify-write.
That gives 8 level-1 RAMs of 256 rows and 12 level-2 RAMs of 512 rows, each
storing a 103-bit word plus one parity bit.

Ports
=====

The BTB has the ports that the architecture's "Prediction units" section
gives for every predictor unit, with ``X`` = ``btb``. It adds the level-2
answer, ``btb_pred_resp_valid_p3`` and ``btb_pred_resp_p3``
(``lth_btb_resp_t``), three cycles after the lookup.

Index and tag
=============

A block start ``pc`` (``VA_W`` = 48 bits, bit 0 always zero) gives these
values. The hash ``h`` folds the upper address bits.

=======================  ============================================
Value                    Function
=======================  ============================================
bank ``b``               ``pc[5]``
``h[7:0]``               ``pc[29:22] ^ pc[37:30] ^ pc[45:38] ^ {6'b0,
                         pc[47:46]}``
row ``r1[7:0]``          ``pc[13:6] ^ pc[21:14]``
tag ``tag[19:0]``        ``{pc[4:1], pc[21:14], h[7:0]}``
level-2 row ``r2[8:0]``  ``{tag[0], r1}``
=======================  ============================================

The level-1 set is ``{b, r1}`` (0 to 511) and the level-2 set is
``{b, r2}`` (0 to 1,023). Index and tag together pin down ``pc[21:1]``
exactly, and the upper 26 bits only through ``h``, so two blocks whose
starts differ only above bit 21 can alias. An aliased hit is just a wrong
prediction, which predecode or the back end corrects.

Level-1 set ``{b, r1}`` shares its rows with the two level-2 sets
``{b, 0, r1}`` and ``{b, 1, r1}``. A level-1 entry always belongs to the
level-2 set given by bit 0 of its own stored tag, which is what lets a
victim find its way back into level 2.

Stored entry
============

An entry is stored as a 103-bit word, with the even parity bit of the whole
word above it at bit 103. Fields from bit 0 up:

======  =================  =================================================
Bits    Field              Contents
======  =================  =================================================
0       valid              Entry holds a block.
20:1    tag                ``tag[19:0]`` of the block start.
26:21   end offset         ``entry.end_offset`` as given.
27      slot 0 valid
31:28   slot 0 offset      ``offset[4:1]``.
32      slot 0 rvc
44:33   slot 0 target low  ``target[12:1]``.
46:45   slot 0 region      ``target[47:13]`` against the block start's
                           ``pc[47:13]``: 0 equal, 1 one above, 2 one below.
47      slot 1 valid
51:48   slot 1 offset      ``offset[4:1]``.
54:52   slot 1 type        ``br_type``.
55      slot 1 rvc
102:56  slot 1 target      ``target[47:1]``.
======  =================  =================================================

Slot 1 keeps its full target because it holds jumps, calls and indirect
branches. Slot 0 holds only conditional branches, whose targets always lie
within 4 KiB of the branch, so 12 low bits and a region code are enough for
any real one. When slot 0's target is more than one 8 KiB region away from
the block start, slot 0 is written as not valid. The rest of the entry is
written normally.

Some bits are not stored and read back in a fixed way:

- A slot that is not valid is stored as all zeros and reads back as all
  zeros (valid, offset, type, rvc and target).
- A valid slot 0 always reads back with type ``BR_COND``, whatever type the
  update carried.
- Bit 5 and bit 0 of a slot offset and bit 0 of a target read back as zero.
- Slot 0's target reads back as ``{hi, target[12:1], 1'b0}``, where ``hi``
  is the lookup's ``pc[47:13]`` for region 0, ``pc[47:13] + 1`` for
  region 1 and ``pc[47:13] - 1`` for region 2, all modulo 2^35 (region 3
  is never written and reads like region 0). The update side compares with
  the same modular values.

For example, a block at ``0x0000_1ff0`` with a ``beq`` at offset 8 whose
target is ``0x0000_2010`` stores region 1 and target low ``0x008``, and a
lookup of the same start reads the target back as ``0x0000_2010``.

Lookup and answers
==================

A lookup is live when ``btb_pred_init_done`` is high in its p0 cycle. A
lookup presented before that is answered on time with hit clear, an entry
of zeros and a meta of zero, and it reports nothing and writes nothing.

A live lookup reads row ``r1`` of all four level-1 ways and row ``r2`` of
all six level-2 ways of bank ``b``. Each way's parity is checked whether or
not it is valid. A way matches when its valid bit is set, its tag equals
the lookup's tag and its parity is good. A way with bad parity is never
used.

========  ===================================================================
Cycle     What happens for a lookup presented in cycle t
========  ===================================================================
t (p0)    ``pred_btb_req_valid_p0`` and ``pred_btb_req_pc_p0`` are sampled.
          Bank, rows and tag are computed and registered.
t+1 (p1)  Both levels of bank ``b`` are read.
t+2 (p2)  Tags and parity of all ten ways are checked. ``btb_pred_resp_p2``
          carries the level-1 answer. A promotion or an invalidation may be
          started.
t+3 (p3)  ``btb_pred_resp_p3`` carries the level-2 answer, and a parity error
          found by the lookup is reported.
========  ===================================================================

``btb_pred_resp_valid_p2`` is the lookup's valid two cycles later and
``btb_pred_resp_valid_p3`` the same valid three cycles later. The answers
are:

============  ===============================================================
Field         Value
============  ===============================================================
p2 ``hit``    Some level-1 way matches.
p2 ``entry``  The lowest matching level-1 way's entry as read back, or zeros.
p3 ``hit``    No level-1 way matches and some level-2 way matches.
p3 ``entry``  The lowest matching level-2 way's entry as read back, or zeros
              when p3 ``hit`` is clear.
``meta``      The same value at p2 and p3, see below.
============  ===============================================================

Meta
----

The meta is the lookup's note to its own commit-time update. The FTQ keeps
it and the update hands it back. Bits 15:6 are zero.

====  ==================================================================
Bits  Meaning
====  ==================================================================
1:0   Level the update writes: 0 a miss, 1 level 1, 2 level 2. An update
      treats 3 like 0.
4:2   Way the update writes in that level.
5     The lookup started a promotion (level 1 then names the new way).
====  ==================================================================

The value is chosen as follows, in this order:

1. A level-1 match: level 1 and the lowest matching way.
2. A level-2 match that starts a promotion: level 1, the level-1 way the
   block moves to, and bit 5 set.
3. Any other level-2 match: level 2 and the lowest matching way.
4. A miss: level 0, and as way the lowest level-2 way of row ``r2`` that is
   not valid or has bad parity, or the allocation counter when all six are
   valid and good.

Replacement uses two counters, and a lookup uses their values in its p2
cycle. The allocation counter counts 0 to 5 and wraps. It starts at 0 and
steps by one for every update taken with level 0 or 3 in its meta. The
victim counter counts 0 to 3 and wraps. It starts at 0 and steps by one for
every promotion started while all four level-1 ways of the row were valid
and good. A counter that steps in a cycle shows the new value from the next
cycle on.

Commit-time update
==================

An update is taken in a cycle with ``pred_btb_update_valid`` and
``btb_pred_update_ready`` both high, and it is written exactly one cycle
later. The block's bank, rows and tag come from ``start_va``, and the
stored word is formed from ``entry`` and that tag with its valid bit set.
The meta picks the place:

==========  ===========================================================
Meta level  Write
==========  ===========================================================
1           Level-1 way ``meta[3:2]`` of row ``r1``.
2           Level-2 way ``meta[4:2]`` of row ``r2``. Ways 6 and 7 write
            nothing.
0 or 3      Level-2 way ``meta[4:2]`` of row ``r2`` (ways 6 and 7 write
            nothing), and the allocation counter steps.
==========  ===========================================================

So a new block goes into level 2, overwriting whatever the way held
without moving it to the other level, and moves up to level 1 at its first
hit after that. The
``keep`` bit is for the predictor top's queue and has no effect here.

An update writes without reading, so the location named by the meta can
have changed since the lookup. The block may then replace a different
block, or sit in two places for a while (for example in level 1 after a
promotion and again in level 2). A later lookup that finds such a copy
removes it, as described in the next section.

The predictor top presents an update only in a cycle in which the lookup
at p0, if any, reads the other bank. Since both are one cycle later in the
RAMs (the lookup's read at p1 and the update's write), they never meet on a
RAM.

``btb_pred_update_ready`` is high when ``btb_pred_init_done`` is high and
no own write (a promotion or an invalidation, see below) is waiting. An own
write waits from the cycle after it starts up to and including the cycle
in which its last beat is written. Ready depends on no input in the same
cycle.

Promotion and invalidation
==========================

A live lookup can start one own write, which is either a promotion (with
any invalidations of the same lookup folded in) or invalidations alone.
Only one own write exists at a time.

At p2 the lookup computes:

- ``kill1``, the level-1 ways with bad parity, plus every level-1 match
  above the lowest one.
- ``kill2``, the level-2 ways with bad parity, plus every level-2 match
  when there is a level-1 match, or every level-2 match above the lowest
  one when there is none.
- A promotion, when no level-1 way matches and level-2 way ``w`` is the
  lowest match. The block X moves into level-1 way ``v``, the lowest
  level-1 way that is not valid or has bad parity, or the victim counter
  when all four are valid and good. The victim V is the entry in way
  ``v`` if it was valid with good parity, otherwise there is none.

The own write starts in the lookup's p2 cycle only when all of these hold:

1. There is something to write (a promotion, or a ``kill1`` or ``kill2``
   bit).
2. No own write is waiting, or the one waiting writes its last beat in this
   cycle.
3. No write in this cycle (an update's write or an own write's beat) is to
   the same bank and row ``r1``.

Otherwise nothing is started, the meta shows no promotion, and the failing
or duplicate ways stay until a later lookup finds them again. The lookup's
answers do not depend on this. An update taken in the same p2 cycle is not
checked. It is written in the next cycle, before the own write's first
beat, and the beat overwrites whatever words the two have in common.

A started own write is never dropped. It takes one RAM access, or three
when the victim belongs to the other level-2 set of the row:

==============  ==============================================================
Access          What it does
==============  ==============================================================
Beat 1 (write)  Level 1, row ``r1``: way ``v`` gets X (promotion only) and
                every other way of ``kill1`` gets an all-zero word. Level 2,
                row ``r2``: way ``w`` gets V when V belongs to this row and an
                all-zero word otherwise (promotion only), and every other way
                of ``kill2`` gets an all-zero word.
Read            Only for a promotion whose victim V exists and belongs to the
                other level-2 set, ``{b, tag_V[0], r1}``. All six level-2 ways
                of that row are read.
Beat 2 (write)  V is written into the lowest way of that row that is not valid
                or has bad parity, or into way ``w`` when all six are valid
                and good.
==============  ==============================================================

V belongs to row ``r2`` when bit 0 of its stored tag equals bit 0 of the
lookup's tag. The words are moved exactly as read, tag included. Between
beat 1 and beat 2 V is in neither level, and X is never in both. Parity
errors seen by the read are neither reported nor cleared, although such a
way can be chosen for V.

Each access goes in the first cycle, from the one after the start, in which
no lookup reads bank ``b`` (the p1 stage is empty or reads the other bank)
and no update is written. Beat 2 can go at the earliest two cycles after
the read. The predictor top gives up a p0 cycle once its own queue of
updates has filled, so an access cannot wait forever while commits go on.

Reset and initialization
========================

While ``rst_n`` is low every valid and ready output is low. Counting the
first cycle with ``rst_n`` high as cycle 0, the walk writes an all-zero
word (with its parity) to row i of every level-1 RAM in cycles 0 to 255
and of every level-2 RAM in cycles 0 to 511. ``btb_pred_init_done`` is high
from cycle 512 on, well inside the specification's 1,100 cycles. No update
is taken and no lookup is live before then. The counters start at 0.

Parity and error reports
========================

A lookup reports its first failing way in the order level-1 ways 0 to 3,
then level-2 ways 0 to 5, in its p3 cycle. Further failing ways of the same
lookup are invalidated with it but not reported. A report has
``array = ARRAY_BTB``, ``corrected = 1`` (the error costs at most a
misprediction) and this location:

=====  ===============================================================
Bits   Meaning
=====  ===============================================================
15     0 for level 1, 1 for level 2.
14:13  Zero.
12:3   Set, ``{1'b0, b, r1}`` for level 1 and ``{b, r2}`` for level 2.
2:0    Way.
=====  ===============================================================

For example, a bad level-2 way 4 of row ``r2 = 0x105`` in bank 1 reports
location ``0x8000 | (0x305 << 3) | 4``, which is ``0x982c``.

Error injection
===============

When ``ras_btb_inject.arm`` is high and ``ras_btb_inject.array`` is
``ARRAY_BTB``, the next cycle that writes the BTB flips bit ``bit_index`` of
one stored word (bit 103 is the parity bit) and pulses
``btb_ras_inject_done`` in that cycle. Init walk writes count. When several
RAMs are written in that cycle, the flip goes to the first in this order:
level 1 before level 2, then bank 0 before bank 1, then the lower way. A
``bit_index`` of 104 or more flips nothing but still pulses done. The
injection stays armed until the register bank drops ``arm``, so a second
write while it is still high is flipped as well.

A flipped word fails parity at the next lookup that reads its row, even
when its valid bit is clear, and is then reported and invalidated like any
other error.

Assertions
==========

``lth_btb_checker`` is bound to the unit. It checks the reset values, that
an update never writes the bank the p1 lookup reads, that an own write and
an update are never written in the same cycle, that ready is low while an
own write waits, that the walk ends by the specification's bound, that no
hit is answered and no update taken before the walk ends, and that the p2
and p3 answers never both hit for one lookup.

Timing
======

The longest paths are the level-1 tag compare and way select from the RAM
outputs to ``btb_pred_resp_p2`` and the level-2 compare into the p3
register. ``make synth-btb`` results are in ``syn/README.rst``.
