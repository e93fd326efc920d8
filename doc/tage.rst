===============================
TAGE and the indirect predictor
===============================

``lth_tage`` predicts the direction of the two branch slots of a fetch block
(slot 0 and slot 1 of the block's BTB entry). It has a bimodal base and six
tagged tables, and it keeps the speculative global history that the tagged
tables and ``lth_ittage`` are indexed with. ``lth_ittage`` predicts the full
target of an indirect jump or call from the block address and the folded
global history. Ports and types are those of the "Prediction units" section of
the architecture document and of ``lth_pkg``.

In this document ``pc`` is the lookup's block start (``pred_tage_req_pc_p0``)
or an update's ``start_va``, ``pc[a:b]`` is a bit field of it, ``^`` is
bitwise XOR and ``{...}`` is concatenation with the first item in the high
bits.

Organization
============

Every array is split into two banks by ``pc[5]`` (``PRED_BANK_BIT``). Each
bank is its own set of RAMs behind ``lth_sram_1p``, so a lookup in one bank
and an update in the other go ahead in the same cycle.

===========================  ================  ==================  ==================
Array                        Entries           Per bank            Row
===========================  ================  ==================  ==================
Bimodal base                 4,096 by 2 slots  2,048 rows, in two  4 bits and parity
                                               RAMs of 1,024
Tagged table k (k = 1 to 6)  1,024             512 rows            17 bits and parity
ITTAGE                       512               256 rows            58 bits and parity
===========================  ================  ==================  ==================

A bimodal row holds a 2-bit counter for each slot, ``{ctr1[1:0],
ctr0[1:0]}``. A counter predicts taken when its upper bit is set.

A tagged row is one block's entry and holds both slots. It has this layout,
low bit first:

====  =========  ==============================================
Bits  Field      Meaning
====  =========  ==============================================
0     ``u``      Usefulness bit.
3:1   ``ctr0``   3-bit counter of slot 0, taken when 4 or more.
6:4   ``ctr1``   3-bit counter of slot 1.
15:7  ``tag``    9-bit partial tag.
16    ``valid``  Set when the row was allocated.
====  =========  ==============================================

The history lengths of tables 1 to 6 are 8, 14, 25, 44, 78 and 138 bits.
Indices and tags of every table come from the same lookup, so one block
reads the same bank in every array.
Every RAM stores one even-parity bit above the data (bit 4 of a bimodal row,
bit 17 of a tagged row, bit 58 of an ITTAGE row).

Global history
==============

The history is a sequence of direction bits, newest first. We write ``h[0]``
for the newest bit and ``h[i]`` for the bit pushed i bits before it. After
reset and after a clear every bit is 0.

The bits sit in a 256-bit circular buffer ``B`` with an 8-bit pointer ``P``
to the next free position, so that ``h[i] = B[(P - 1 - i) mod 256]``. Next to
it we keep two folded copies of the history for every table k, which make
up ``lth_ghist_state_t`` together with ``P``:

* ``fold_idx[k-1]``, 10 bits, is the XOR of ``h[i] << (i mod 10)`` over
  ``0 <= i < L_k``.
* ``fold_tag[k-1]``, 9 bits, is the XOR of ``h[i] << (i mod 9)`` over
  ``0 <= i < L_k``.

A verifier can recompute both from the raw history, and they must match
``tage_pred_hist`` in every cycle.

Push, repair and clear
----------------------

Pushing a bit ``b`` writes ``B[P] = b``, adds 1 to ``P`` and updates every
fold of width W and length L incrementally::

    fold' = rotate_left(fold, 1) ^ b ^ (h[L-1] << (L mod W))

where ``h[L-1]`` is read from the buffer before the push. A block pushes
``count`` bits (0, 1 or 2), ``taken[0]`` first and ``taken[1]`` second, all in
one cycle. The history changes at the clock edge that ends the cycle of the
push, so a lookup in that cycle still sees the old history.

``pred_tage_repair_valid`` wins over a push in the same cycle, which is then
ignored. A repair loads ``P`` and the folds from ``pred_tage_repair.state``
and then pushes ``pred_tage_repair.push`` on top of them. With
``pred_tage_repair.clear`` set, the state is ignored and the whole history is
cleared instead (``B``, ``P`` and every fold become 0), then the push is
applied.

Restoring only ``P`` is exact because the bits older than a checkpoint are
still in the buffer. Blocks pushed after the checkpoint overwrite positions
at and above the checkpoint's ``P``, and the longest history is 138 bits, so
the older bits are safe while fewer than 118 bits are in flight. The FTQ
holds at most 32 blocks of 2 bits, well inside that.

``tage_pred_hist`` shows ``P`` and the folds as they stand in the current
cycle, before this cycle's push or repair. The predictor top takes it as the
block's checkpoint at p2.

Lookup history
--------------

A lookup indexes with the register, except in a cycle with
``pred_tage_repair_valid``. There it indexes with the history the repair
leaves, that is, ``P`` and the folds after the restore (or the clear) and
the repair's push, which the register will only hold from the next cycle.
``tage_pred_lookup_hist_p0`` shows the history the lookup of the current
cycle uses, and the predictor top hands it to ``lth_ittage`` at p0 and
keeps it in the metadata.

We do this for the first lookup after a redirect. The checkpoint arrives
from the FTQ in the cycle of that lookup, and indexing with the register
would read rows chosen by the squashed blocks' bits. For example, take a
register with ``P = 40`` and a repair with checkpoint ``P = 30`` and a push
of two bits (0, 1). The lookup of that cycle uses ``P = 32`` with the folds
of the checkpoint's history followed by 0 and then 1, and the register
shows the same state in the next cycle.

Indices and tags
================

For tagged table k, with ``FI = fold_idx[k-1]`` and ``FT = fold_tag[k-1]``
taken from the lookup history of the p0 cycle:

.. code-block:: text

    bank  = pc[5]
    row_k = pc[14:6] ^ pc[23:15] ^ FI[8:0] ^ {FI[9], 8'b0}
    tag_k = pc[32:24] ^ FT ^ {pc[4:1], 5'b0}

The bimodal index is 12 bits, ``{index, bank}`` with

.. code-block:: text

    index = pc[16:6] ^ {7'b0, pc[4:1]}

and inside a bank ``index[0]`` selects one of the two RAMs and
``index[10:1]`` is the row.

Lookup and answer
=================

A tagged table hits when its row is valid, its tag equals ``tag_k`` and its
parity is good. The provider ``p`` is the hitting table with the longest
history, or 0 (the bimodal base) when none hits. The alternate ``a`` is the
next hitting table below ``p``, or 0. For each slot s:

.. code-block:: text

    prov_s    = p > 0 ? row_p.ctr_s[2] : bim.ctr_s[1]
    alt_s     = a > 0 ? row_a.ctr_s[2] : bim.ctr_s[1]
    weak_s    = row_p.ctr_s is 3 or 4
    use_alt_s = p > 0 and weak_s and row_p.u == 0
    taken[s]  = use_alt_s ? alt_s : prov_s

So a freshly allocated row, whose counters are weak and whose ``u`` is 0,
leaves the answer to the shorter tables until it has learned. Both slots are
always answered. The predictor top uses a slot's answer only when the slot
holds a conditional branch.

A bimodal row that fails parity gives no prediction and reads as weakly
not-taken (``2'b01``) in both slots. A tagged row that fails parity does
not hit, whatever its tag.

Update plan
-----------

The lookup hashes with the history of its p0 cycle, which lacks the bits
that the two blocks ahead push at their p2, so the block's checkpoint
cannot rebuild the lookup's rows and tags. We settle at p1 which rows an
update of this block may write and carry their rows and tags in the
metadata. The predictor top hands back the lookup's p0 history as ``hist``,
and the update does not read it.

The victim is the table that a mispredict will write. The candidates are
the tables above the provider (``p+1`` to 6), and a candidate is free when
the ``u`` bit of the row read is 0 or the row failed parity. If a candidate
is free, the victim is the lowest-numbered free table, marked for
allocation. If none is free and ``p < 6``, the victim is table ``p+1``,
marked for clearing its usefulness. With ``p == 6`` there is no victim.

The answer carries this metadata in ``tage_pred_resp_p2.meta``, low bit
first. A field whose table number is 0 is all zero.

============  ===================  ==========================================
Bits          Field                Content
============  ===================  ==========================================
2:0           ``provider``         ``p``.
11:3          ``provider_index``   ``row_p``.
28:12         ``provider_row``     Row p as read.
30:29         ``alternate_taken``  ``alt_s``, bit 29 for slot 0.
47:31         ``victim_image``     For an allocation, ``tag_j`` in the tag
                                   field and every other field zero. For a
                                   usefulness victim, row ``p+1`` as read.
56:48         ``victim_index``     ``row_j`` of the victim table j.
57            ``victim_allocate``  1 when the victim is free.
60:58         ``victim``           Victim table j, or 0.
69:61         ``perr_index``       Row of the failing table.
72:70         ``perr_table``       The lowest-numbered table whose row failed
                                   parity, or 0.
74:73, 76:75  ``bim``              Bimodal ``ctr0`` and ``ctr1`` as used for
                                   the answer (after the substitution on a
                                   parity error).
77            ``bim_perr``         The bimodal row failed parity.
127:78        Zero
============  ===================  ==========================================

A lookup presented before ``tage_pred_init_done`` reads no RAM. Its answer
is not taken in both slots with the whole metadata zero.

Update
======

An update is taken in a cycle with ``pred_tage_update_valid`` and
``tage_pred_update_ready`` both high, and its writes land at the end of that
cycle. Ready is high from ``tage_pred_init_done`` on. The update must come
in a cycle in which p0 does not read its bank (``start_va[5]``). Every
written row and value comes from the metadata, ``start_va`` (bank and
bimodal index) and the outcome, so nothing is read at update time. A row is
written back from the copy read at prediction, and if another update wrote
the same row in between, that write is lost.

We write ``V_s`` for ``br_valid[s]``, ``A_s`` for ``taken[s]`` (the outcome)
and ``M_s`` for ``mispredict[s]``, which the predictor top sets when the
direction predicted at p2 for slot s differs from the outcome. ``prov_s`` is
found from ``provider_row`` (or ``bim`` when ``provider`` is 0) as in the
lookup, and ``alt_s`` is ``alternate_taken[s]``. ``sat(c, t)`` counts c up
by one when t is set and down by one otherwise, saturating at 0 and at its
top value. The ``keep`` field does not change the writes.

Bimodal base
  When ``provider`` is 0, the new counter of every slot with ``V_s`` is
  ``sat(bim.ctr_s, A_s)``, and every other counter keeps the metadata's
  value. The row at ``bim_index(start_va)`` is written when a counter
  changed or ``bim_perr`` is set (then with the metadata's values when
  ``provider`` is not 0).

Victim
  When ``V_s`` and ``M_s`` are both set for some slot and ``victim`` is not
  0, row ``victim_index`` of table ``victim`` is written. For an allocation
  the row is ``{valid 1, victim_image.tag, init1, init0, u 0}``, where
  ``init_s`` is 4 when ``V_s`` and ``A_s`` are set and 3 otherwise.
  Otherwise it is ``victim_image`` with ``u`` cleared, so the next
  mispredict of the block finds that table free. One update allocates at
  most one row.

Parity rewrite
  When ``perr_table`` is not 0 and the victim step did not write that
  table, row ``perr_index`` of table ``perr_table`` is written all zero.
  Only the lowest failing table is cleaned by one update. A higher one is
  cleaned by a later update of a block that reads it.

Provider
  When ``provider`` is not 0, the new counter of slot s is
  ``sat(provider_row.ctr_s, A_s)`` when ``V_s`` is set, and the old one
  otherwise. For ``u`` we look at the slots with ``V_s`` set and ``prov_s !=
  alt_s``. If the provider was right (``prov_s == A_s``) in any of them,
  ``u`` becomes 1. Otherwise, if there is any such slot, ``u`` becomes 0.
  With none, ``u`` is kept. When a counter or ``u`` changed, row
  ``provider_index`` of table ``provider`` is written with the new values
  and the rest of ``provider_row``.

The three tagged steps never meet in one table. The victim lies above the
provider, and a failing row neither hits nor leaves a table unfree.

An update that writes nothing can be dropped without any effect. The
functions ``tage_update_changes`` and ``ittage_update_changes`` in
``lth_tage_pkg`` tell the predictor top whether an update writes, using the
same logic as the units.

Example. A block's slot 0 is mispredicted with tables 2 and 5 hitting, so
``p = 5`` and ``a = 2``. Row 5's slot 0 counter moves toward the outcome. The
only candidate is table 6. If its row had ``u = 0`` at the lookup, the
victim was table 6 for allocation, and it becomes ``{1, tag_6, 3 or 4, 3 or
4, 0}``. If it had ``u = 1``, it is written back with ``u = 0``, and the
next mispredict of that block allocates it.

Parity, errors and injection
============================

A parity error costs at most a misprediction. It is reported on
``tage_ras_err`` in the cycle of the answer (p2), together with
``tage_ras_err_valid``, as class ``ARRAY_TAGE`` with ``corrected`` set.
When several arrays fail in one lookup we report the bimodal base first,
then the lowest-numbered table. The location is:

=====  =====================================================================
Bits   Field
=====  =====================================================================
15:13  0 for the bimodal base, k for table k.
12     Zero.
11:0   ``{index, bank}`` for the bimodal base, ``{2'b0, row_k, bank}`` for a
       table.
=====  =====================================================================

An injection armed with class ``ARRAY_TAGE`` lands on the next word an
update writes, taking the bimodal base first, then tables 1 to 6 in order,
when one update writes several. The bit index counts from bit 0 of the row
as laid out above, with the parity bit last. A bit index at or above the
stored width flips nothing, and ``tage_ras_inject_done`` still pulses in the
cycle of the write. The reset walk takes no injection.

Testbench backdoor
------------------

Every row sits in an ``lth_sram_1p`` whose simulation build has
``backdoor_flip(row, bit_index)`` to flip one stored bit and
``backdoor_read(row)`` to read the stored word, parity bit included. The bit
index counts as for injection. Below the ``lth_ifu`` instance, with ``b`` the
bank (``pc[5]``):

==============  ===============================================================  ===============
Array           RAM instance                                                     RAM row
==============  ===============================================================  ===============
Bimodal base    ``u_bpu.u_tage.u_bimodal.g_bank[b].g_part[index[0]].u_ram``      ``index[10:1]``
Tagged table k  ``u_bpu.u_tage.g_table[k-1].u_table.g_bank[b].g_part[0].u_ram``  ``row_k``
ITTAGE          ``u_bpu.u_ittage.u_table.g_bank[b].g_part[0].u_ram``             ``row``
==============  ===============================================================  ===============

A tagged or ITTAGE row is in use when its ``valid`` bit is set. A bimodal
row is always in use.

Initialization
==============

After reset every RAM is written clean, one row a cycle in all RAMs at
once. Tagged rows become all zero and bimodal counters ``2'b01``. The
bimodal RAMs have the most rows (1,024), so ``tage_pred_init_done`` is high
after the 1,024th rising clock edge with ``rst_n`` high, within the
specification's 1,100 cycles. It stays high until the next reset.
The global history is cleared by the reset itself and works from the first
cycle.

Timing
======

=====  =======================================================================
Cycle  Work
=====  =======================================================================
p0     Bank, rows and tags from the PC and the lookup history. All RAMs of the
       block's bank are read. The tags go to a p1 register.
p1     Parity check and tag compare of the six rows, provider and alternate
       select, both slots' directions, the update plan, metadata and error
       report. Registered at the end of the cycle.
p2     Answer and error report driven from flops.
=====  =======================================================================

An update's rows and data are computed from its fields in the cycle it is
taken. The history push and repair are registered, and ``tage_pred_hist``
comes from flops. Because the repair reaches the p0 hashes in its own
cycle, a path runs from the repair port through one fold step into the RAM
addresses.

Indirect predictor
==================

``lth_ittage`` is one tagged table of 512 targets, indexed with the block
address and the folded history of table 4 (44 bits), which it takes from
``pred_ittage_req_hist_p0`` at p0. The predictor top drives that port with
TAGE's lookup history, so both units index a lookup with the same history. With
``FI = fold_idx[3]`` and ``FT = fold_tag[3]``:

.. code-block:: text

    bank = pc[5]
    row  = pc[13:6] ^ pc[21:14] ^ FI[7:0] ^ {FI[9:8], 6'b0}
    tag  = pc[30:22] ^ FT ^ {pc[4:1], 5'b0}

A row is ``{valid[57], tag[56:48], target[47:0]}``. The lookup hits when the
row is valid, the tag matches and the parity is good. The answer at p2 has
``hit``, the row's ``target`` when it hits and zero otherwise, and this
``meta``, which again carries the lookup's own row and tag for the update:

=====  ================================
Bits   Field
=====  ================================
0      ``hit``
1      ``perr``, the row failed parity.
9:2    ``row``
18:10  ``tag``
47:19  Zero
=====  ================================

A lookup before ``ittage_pred_init_done`` misses with zero metadata.

``mispredict`` in the update means that the target predicted at p2 for the
block's indirect jump or call was not ``target``, whether it came from this
unit or from the BTB. The update then writes ``{valid 1, meta.tag, target}``
at ``meta.row`` of bank ``start_va[5]``, which allocates on a miss and
replaces the target on a hit. Without a mispredict, a row whose ``perr`` bit
is set is written all zero, and nothing is written otherwise. The update
does not read ``hist``.

Banks, the update rule, the p0 to p2 timing, the walk (256 rows, done after
the 256th edge), error reports (class ``ARRAY_ITTAGE``, location
``{7'b0, row, bank}``) and injection (bit index from bit 0 of the row) work
as in ``lth_tage``.

Checks
======

``lth_tage_checker`` and ``lth_ittage_checker`` are bound to the units. They
assert that an update never meets a p0 read of its bank, that a push and a
repair carry at most two bits, that the lookup history is the register
outside a repair cycle and the register's next value in one, that the
answer valid follows the lookup valid by two cycles, that nothing is
answered, reported or ready during reset, that init done never falls, and
that an update is only taken after init done.
