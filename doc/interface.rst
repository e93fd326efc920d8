=====================================
Lethem-IFU interface specification
=====================================

Lethem-IFU is the instruction-supply front end of an out-of-order RV64GC
core. It predicts fetch blocks, fetches them through the ITLB and the L1
instruction cache, decodes them into micro-ops and hands those to rename in
program order, six a cycle. The back end tells it where it went wrong and
when blocks commit, an L2 serves cache lines and invalidates them, and an L2
TLB answers translation misses. This document specifies everything seen at
the ports of the top level ``lth_ifu``, fully enough to build a testbench and
a reference model from. Every type named here is declared in ``lth_pkg``
(``rtl/pkg/lth_pkg.sv``), and struct fields are listed from the most
significant end.

Clock and reset
===============

The block runs on one clock, ``clk``, with a target of 400 MHz. ``rst_n`` is
active low and asynchronous. It is synchronized inside the top level, so its
release takes effect two clock edges after ``rst_n`` rises.

While reset is asserted, and until its synchronized release, no port accepts
a transfer and every valid and ready output is low. Every control state is
reset. The cache, micro-op cache and ITLB valid bits are flops and come out
of reset cleared. Predictor and BTB arrays keep their valid state in RAMs, so
after reset they are walked and written clean, one row a cycle, in at most
1,100 cycles. The longest walk, TAGE's bimodal base, ends 1,024 cycles
after the synchronized release. The micro-BTB and the return stack are
flops and come out of reset empty.

A redirect, a commit, an invalidation request and an APB access may be
presented in the first cycle after ``rst_n`` rises. Each is held by its
sender until the ready rises, which happens within three cycles, and is then
accepted like any other. Nothing is fetched before the first back-end
redirect. A redirect taken before the walk ends sets the fetch address, and
fetch starts when the walk is done. The first redirect after reset names no
instruction: its ``cause``, ``ftq_idx``, ``offset`` and ``rvc`` are ignored,
and the first block has FTQ index 0.

Ports
=====

Rename
------

====================  ===  =================  ================================
Port                  Dir  Width              Meaning
====================  ===  =================  ================================
``ifu_rename_valid``  out  6                  Lane k holds a micro-op. Valid
                                              lanes are packed from lane 0.
``ifu_rename_uop``    out  6 x ``lth_uop_t``  Micro-ops, lane 0 oldest.
``rename_ifu_ready``  in   1                  Rename takes every valid lane in
                                              a cycle where ready is high. It
                                              never takes part of them.
====================  ===  =================  ================================

Micro-ops reach rename in program order. While ready is low a valid lane
keeps its micro-op, and more lanes may become valid behind the valid ones. A
squash may withdraw micro-ops that are valid and not yet taken. From the cycle
after a redirect is taken, no micro-op at or after its squash point is
presented, so micro-ops that rename takes in that cycle or later are all on
the redirect's side of it.

Back end
--------

=========================  ===  ==================  ============================
Port                       Dir  Width               Meaning
=========================  ===  ==================  ============================
``be_ifu_redirect_valid``  in   1                   A redirect is presented.
``be_ifu_redirect``        in   ``lth_redirect_t``  The redirect, fields below.
``ifu_be_redirect_ready``  out  1                   High in every cycle out of
                                                    reset. The redirect is taken
                                                    in a cycle with valid and
                                                    ready.
``be_ifu_commit_valid``    in   1                   One FTQ entry commits.
``be_ifu_commit_ftq_idx``  in   5                   Its index, always the oldest
                                                    uncommitted entry.
``ifu_be_commit_ready``    out  1                   High in every cycle out of
                                                    reset.
=========================  ===  ==================  ============================

L2
--

=====================  ===  =================  ===============================
Port                   Dir  Width              Meaning
=====================  ===  =================  ===============================
``ifu_l2_req_valid``   out  1                  A line read request. Held with
                                               its payload until ready.
``ifu_l2_req``         out  ``lth_l2_req_t``   ``line_addr`` (42 bits,
                                               physical address bits 47:6) and
                                               ``mshr`` (2 bits).
``l2_ifu_req_ready``   in   1                  The L2 takes the request.
``l2_ifu_resp_valid``  in   1                  A response beat.
``l2_ifu_resp``        in   ``lth_l2_resp_t``  ``data`` (256 bits, byte 0 in
                                               bits 7:0), ``beat`` (0 for line
                                               bytes 0 to 31, 1 for 32 to 63),
                                               ``mshr`` and ``poison``.
``ifu_l2_resp_ready``  out  1                  High in every cycle out of
                                               reset.
``l2_ifu_inv_valid``   in   1                  An invalidation request. Held
                                               until ready.
``l2_ifu_inv_line``    in   42                 Physical line address (bits
                                               47:6).
``ifu_l2_inv_ready``   out  1                  The request is taken.
``ifu_l2_inv_ack``     out  1                  One-cycle pulse, one per taken
                                               invalidation, in the order they
                                               were taken.
=====================  ===  =================  ===============================

L2 TLB
------

========================  ===  ====================  ==============================
Port                      Dir  Width                 Meaning
========================  ===  ====================  ==============================
``ifu_l2tlb_req_valid``   out  1                     A translation request. Held
                                                     until ready.
``ifu_l2tlb_req``         out  ``lth_l2tlb_req_t``   ``vpn`` (36 bits), VA[47:12]
                                                     of the fetch address. Under
                                                     Sv39 its bits 35:27 repeat
                                                     VA[38], and the L2 TLB
                                                     translates bits 26:0.
                                                     ``mode``
                                                     (``SATP_BARE``, ``SATP_SV39``,
                                                     ``SATP_SV48``), ``asid`` (16
                                                     bits), ``priv`` (``PRIV_U``,
                                                     ``PRIV_S``, ``PRIV_M``).
``l2tlb_ifu_req_ready``   in   1                     The L2 TLB takes the request.
``l2tlb_ifu_resp_valid``  in   1                     The answer to the one
                                                     outstanding request.
``l2tlb_ifu_resp``        in   ``lth_l2tlb_resp_t``  ``ppn`` (36 bits),
                                                     ``page_size`` (``PAGE_4K`` to
                                                     ``PAGE_512G``), ``perm_x``,
                                                     ``perm_u``, ``global_map``,
                                                     ``page_fault``,
                                                     ``access_fault``.
``ifu_l2tlb_resp_ready``  out  1                     High in every cycle out of
                                                     reset.
========================  ===  ====================  ==============================

APB and interrupt
-----------------

``apb_psel``, ``apb_penable``, ``apb_pwrite``, ``apb_paddr`` (12 bits),
``apb_pwdata`` (32), ``apb_pstrb`` (4), ``apb_prdata`` (32), ``apb_pready``
and ``apb_pslverr`` follow the AMBA APB protocol (APB4, with strobes) on
``clk``. ``ras_irq`` is a level interrupt. The registers behind the port are
given in the section on the RAS register bank below.

Micro-op format
===============

Every instruction becomes exactly one micro-op. The fields of ``lth_uop_t``
are these.

===================  =================  ======================================
Field                Bits               Meaning
===================  =================  ======================================
``pc``               64                 Virtual address of the instruction:
                                        the block's start, zero-extended when
                                        the fetch context is Bare (and in
                                        M-mode) and sign-extended from bit 47
                                        under Sv39 and Sv48, plus the
                                        instruction's offset, added in 64
                                        bits. For a fetch at an illegal
                                        address (below) it is the full
                                        address.
``ftq_idx``          5                  FTQ entry of the instruction's fetch
                                        block.
``offset``           6                  Byte offset of the instruction from
                                        the block's start address (0 to 30,
                                        even).
``rvc``              1                  The instruction is 16 bits long. Its
                                        size is 2 when set and 4 when clear.
``raw``              32                 The instruction as fetched. A
                                        compressed instruction sits in bits
                                        15:0 with bits 31:16 zero. Zero for a
                                        fetch fault.
``end_of_block``     1                  Last instruction of its fetch block.
``pred_taken``       1                  Predicted taken. Only the last
                                        instruction of a block can be set.
``pred_next_pc``     64                 Predicted address of the next
                                        instruction: the block's predicted
                                        target when ``pred_taken`` is set,
                                        otherwise ``pc`` plus the size.
``dec``              ``lth_decoded_t``  Decoded fields, below.
``exc``              2                  ``EXC_NONE``, ``EXC_PAGE_FAULT``
                                        (instruction page fault),
                                        ``EXC_ACCESS_FAULT`` (instruction
                                        access fault) or ``EXC_ILLEGAL``.
``exc_second_half``  1                  The fetch fault belongs only to the
                                        second half of a 32-bit instruction:
                                        its page faults while the first
                                        half's does not, or its beat is
                                        poisoned while the first half's is
                                        not. The trap value is then
                                        ``pc + 2``, otherwise it is ``pc`` for
                                        a fetch fault and ``raw`` for an
                                        illegal instruction.
===================  =================  ======================================

The back end raises the exception only if the instruction commits. A fetch
fault or a poisoned byte can therefore reach rename on a wrong path and
leave no trace.

Decoded fields
--------------

Decode is a function of the instruction bits alone. A compressed instruction
is expanded to its 32-bit form as the RISC-V Unprivileged ISA ("C" Standard
Extension, RV64C) defines it, and its micro-op is that of the expansion with
``rvc`` set and ``raw`` holding the 16 bits. HINT encodings decode as their
expansion. Every encoding that the "C" chapter marks reserved is illegal,
among them ``c.addi4spn`` with a zero immediate, ``c.addi16sp`` and
``c.lui`` with a zero immediate, ``c.lwsp`` and ``c.ldsp`` with rd = x0,
``c.jr`` with rs1 = x0, ``c.addiw`` with rd = x0 and the all-zero halfword.
RV32-only forms do not exist in RV64C; their encodings are ``c.addiw``,
``c.ld``, ``c.sd``, ``c.ldsp`` and ``c.sdsp``.

==================================  ==========================================
Field                               Rule
==================================  ==========================================
``op`` (8 bits)                     The instruction's operation, numbered as
                                    in the table below.
``rd_valid``, ``rd_fp``, ``rd``     ``rd_valid`` is set when the instruction
                                    writes a destination and that destination
                                    is not the integer register x0. ``rd_fp``
                                    says the destination is an FP register.
                                    ``rd`` is inst[11:7] when ``rd_valid`` is
                                    set and zero otherwise.
``rs1_valid``, ``rs1_fp``, ``rs1``  Set when the instruction reads rs1 (x0
                                    included). ``rs1`` is inst[19:15] when
                                    valid, zero otherwise. CSRRWI, CSRRSI and
                                    CSRRCI have ``rs1_valid`` clear and carry
                                    their 5-bit immediate in ``rs1``.
``rs2_valid``, ``rs2_fp``, ``rs2``  The same for inst[24:20]. Stores and
                                    SFENCE.VMA read rs2. FSQRT, FCVT, FMV and
                                    FCLASS have no rs2.
``rs3_valid``, ``rs3``              The four fused multiply-add forms read rs3
                                    = inst[31:27], an FP register. Zero
                                    otherwise.
``imm`` (32 bits)                   I-type (loads, register-immediate
                                    arithmetic, JALR, FLW, FLD): the
                                    sign-extended inst[31:20]. S-type: the
                                    sign-extended {inst[31:25], inst[11:7]}.
                                    B-type: the sign-extended {inst[31],
                                    inst[7], inst[30:25], inst[11:8], 0}.
                                    U-type: {inst[31:12], 12'b0}. J-type: the
                                    sign-extended {inst[31], inst[19:12],
                                    inst[20], inst[30:21], 0}. SLLI, SRLI,
                                    SRAI: inst[25:20] zero-extended. SLLIW,
                                    SRLIW, SRAIW: inst[24:20] zero-extended.
                                    CSR instructions: the CSR number,
                                    inst[31:20] zero-extended. FENCE and
                                    FENCE.I: inst[31:20] zero-extended. LR, SC
                                    and AMOs: {aq, rl} = inst[26:25]
                                    zero-extended. Zero for everything else.
``rm`` (3 bits)                     inst[14:12] for FP instructions with a
                                    rounding-mode field (FADD, FSUB, FMUL,
                                    FDIV, FSQRT, the fused multiply-adds,
                                    every FCVT). Zero otherwise.
==================================  ==========================================

Register roles follow the ISA. FP loads write an FP rd. FCVT to an integer
format, FMV.X.W, FMV.X.D, FEQ, FLT, FLE and FCLASS read an FP rs1 and write an
integer rd. FCVT from an integer format, FMV.W.X and FMV.D.X read an integer
rs1 and write an FP rd. Other FP arithmetic reads FP sources and writes an FP
rd. FSW and FSD read an integer rs1 and an FP rs2. FENCE, FENCE.I, ECALL,
EBREAK, MRET, SRET and WFI use no register. LR reads rs1 only.

An instruction is illegal unless it is exactly one of the covered
instructions (RV64I, M, A, F, D, Zicsr, Zifencei, ECALL, EBREAK, MRET, SRET,
WFI and SFENCE.VMA) with every fixed field matching: opcode, funct3, funct7,
funct5 and fmt, the fixed rs2 values of FSQRT, FCVT, FMV and FCLASS, a zero
shamt[5] in the word shifts, rs2 = x0 for LR, the fixed rd and rs1 of ECALL,
EBREAK, MRET, SRET and WFI, and rd = x0 for SFENCE.VMA. A rounding mode of 5
or 6 is illegal, while 7 (dynamic) is legal at decode. FENCE ignores its rd,
rs1 and fm fields, so FENCE.TSO and PAUSE decode as FENCE, and FENCE.I
ignores rd, rs1 and its immediate. Encodings with inst[4:2] = 111 (48 bits
and longer) are illegal. An illegal micro-op, and one with a fetch fault, has
``dec`` all zero (``op`` is ``none``). A fetch fault wins over illegal.

Privilege, ``mstatus.FS`` and similar state are checked by the back end, not
here.

=======  =====================================================================
Value    Operation
=======  =====================================================================
0-7      none, lui, auipc, jal, jalr, beq, bne, blt
8-15     bge, bltu, bgeu, lb, lh, lw, ld, lbu
16-23    lhu, lwu, sb, sh, sw, sd, addi, slti
24-31    sltiu, xori, ori, andi, slli, srli, srai, add
32-39    sub, sll, slt, sltu, xor, srl, sra, or
40-47    and, addiw, slliw, srliw, sraiw, addw, subw, sllw
48-55    srlw, sraw, fence, ecall, ebreak, fence.i, csrrw, csrrs
56-63    csrrc, csrrwi, csrrsi, csrrci, mret, sret, wfi, sfence.vma
64-71    mul, mulh, mulhsu, mulhu, div, divu, rem, remu
72-79    mulw, divw, divuw, remw, remuw, lr.w, sc.w, amoswap.w
80-87    amoadd.w, amoxor.w, amoand.w, amoor.w, amomin.w, amomax.w, amominu.w,
         amomaxu.w
88-95    lr.d, sc.d, amoswap.d, amoadd.d, amoxor.d, amoand.d, amoor.d,
         amomin.d
96-103   amomax.d, amominu.d, amomaxu.d, flw, fsw, fmadd.s, fmsub.s, fnmsub.s
104-111  fnmadd.s, fadd.s, fsub.s, fmul.s, fdiv.s, fsqrt.s, fsgnj.s, fsgnjn.s
112-119  fsgnjx.s, fmin.s, fmax.s, fcvt.w.s, fcvt.wu.s, fmv.x.w, feq.s, flt.s
120-127  fle.s, fclass.s, fcvt.s.w, fcvt.s.wu, fmv.w.x, fcvt.l.s, fcvt.lu.s,
         fcvt.s.l
128-135  fcvt.s.lu, fld, fsd, fmadd.d, fmsub.d, fnmsub.d, fnmadd.d, fadd.d
136-143  fsub.d, fmul.d, fdiv.d, fsqrt.d, fsgnj.d, fsgnjn.d, fsgnjx.d, fmin.d
144-151  fmax.d, fcvt.s.d, fcvt.d.s, feq.d, flt.d, fle.d, fclass.d, fcvt.w.d
152-159  fcvt.wu.d, fcvt.d.w, fcvt.d.wu, fcvt.l.d, fcvt.lu.d, fmv.x.d,
         fcvt.d.l, fcvt.d.lu
160-160  fmv.d.x
=======  =====================================================================

Operation values follow the declaration order of ``lth_op_e``. A name with
a dot is written with an underscore there (``fence.i`` is ``OP_FENCE_I``).

Fetch blocks
============

The front end predicts and fetches in fetch blocks, and each block has one
FTQ entry. A block starts at any 2-byte aligned address and holds at most 8
instructions, all starting in the 32 bytes from its start, in program order.
It ends after the first instruction predicted taken, after its eighth
instruction, after the last instruction that starts in the 32-byte window,
or just before its third conditional branch, whatever was predicted, because
a BTB entry has room for two. It may also end earlier, wherever the
prediction says it ends. A prediction that ends inside an instruction,
which only an aliased BTB entry gives, ends the block after that
instruction. A 32-bit instruction at offset 30 ends at offset 34, so the
fall-through address is always an instruction boundary and no instruction
belongs to two blocks.

For example, a block at 0x8000_0010 holding sixteen compressed instructions
ends after the eighth, at 0x8000_0020. A block at 0x8000_0040 holding 32-bit
instructions, the third of which is a ``beq`` predicted taken, ends at
0x8000_004c with ``pred_taken`` set on the ``beq``. A block at 0x8000_0080
whose second, fourth and sixth instructions are not-taken ``bne`` ends
after its fifth instruction, and the next block starts with the third
``bne``.

A conditional branch counts toward the two when its first halfword could be
fetched, even if its second half faults. When the micro-op queue delivers a
block again from the middle after an error, the instructions before the
restart point still count toward the 8 and the two, so the block ends
exactly where it would have ended without the error. For example, if the
third of five 32-bit instructions fails its queue check and the first
instruction was a not-taken ``beq``, the refetch from offset 8 can add at
most one more conditional branch and six more instructions. The refetch of an
extended block continues its count in the same way.

The back end sees the blocks through ``ftq_idx``, ``offset`` and
``end_of_block``. The FTQ has 32 entries and the index wraps. An index names
one live entry at any time.

Fetch addresses
---------------

A fetch address that is not legal for the current context is fetched as a
block with one instruction, which carries the fault. Under Sv39 bits 63:38
must all be equal and under Sv48 bits 63:47, otherwise the micro-op carries
``EXC_PAGE_FAULT``. In Bare mode, which includes every M-mode fetch, bits
63:48 must be zero, otherwise the micro-op carries ``EXC_ACCESS_FAULT``. Its
``pc`` is the full 64-bit address. Prediction stops after such a block until
the next redirect.

A block that starts below the top of the lower legal range holds no
instruction that starts at or past the top, which is 0x0001_0000_0000_0000 in
Bare mode, 0x0000_8000_0000_0000 under Sv48 and 0x0000_0040_0000_0000 under
Sv39. Sequential fetch ends a block there, so the first instruction at the top
is fetched as the fault block above. For example, an M-mode redirect to
0x0000_FFFF_FFFF_FFF2 followed by straight code gives a block that ends 14
bytes later and then a block with one micro-op at 0x0001_0000_0000_0000 that
carries ``EXC_ACCESS_FAULT``. A 32-bit instruction whose second half lies past
the top carries the fault with ``exc_second_half`` set, and fetch goes on at
``pc + 4``, which is again a fault block.

Translation faults and PMP results come from the L2 TLB. A micro-op whose
bytes lie in a page that the L2 TLB faults, or that the ITLB's own check
refuses, carries the fault. The ITLB checks X on every fetch, and under Sv39
and Sv48 it checks U against the privilege (a U-mode fetch needs U set, an
S-mode fetch needs U clear). After a fetch fault no later instruction of that
block is delivered. The fault's micro-op ends its block. An illegal
instruction is not a fetch fault, so its block goes on after it, and its
micro-op carries ``end_of_block`` only when it is the block's last. Younger
blocks may follow until the next redirect, and their PCs need not continue
from the fault's ``pred_next_pc``.

Back-end redirect
=================

A redirect names an instruction by its ``ftq_idx`` and ``offset``, gives its
size in ``rvc``, and tells the front end where to continue and in which
context. The fields of ``lth_redirect_t``:

==========================================  =============  ==============================
Field                                       Bits           Meaning
==========================================  =============  ==============================
``cause``                                   3              ``CAUSE_MISPREDICT``,
                                                           ``CAUSE_EXCEPTION`` (an
                                                           exception or an interrupt),
                                                           ``CAUSE_REFETCH``,
                                                           ``CAUSE_FENCE_I`` or
                                                           ``CAUSE_SFENCE_VMA``.
``ftq_idx``, ``offset``, ``rvc``            5, 6, 1        The instruction, as its
                                                           micro-op carried them.
``target``                                  64             Address of the next
                                                           instruction to fetch.
``br_taken``, ``br_type``                   1, 3           For a mispredict, the resolved
                                                           direction and the
                                                           control-transfer type
                                                           (``BR_COND``, ``BR_JAL``,
                                                           ``BR_JALR``, ``BR_CALL``,
                                                           ``BR_CALL_IND``, ``BR_RET``,
                                                           or ``BR_NONE`` for an
                                                           instruction that is no control
                                                           transfer).
``sfence_rs1_valid``, ``sfence_rs2_valid``  1, 1           For SFENCE.VMA, whether rs1
                                                           and rs2 are registers other
                                                           than x0.
``sfence_vaddr``, ``sfence_asid``           64, 16         Their values.
``ctx``                                     ``lth_ctx_t``  Privilege, ``satp`` mode and
                                                           ASID for every fetch from
                                                           ``target`` on.
==========================================  =============  ==============================

The redirect squashes the front end from a squash point onward, in every
stage, and fetch continues at ``target`` in the new context. The context
changes only with a redirect.

==========  ========================  ========================================
Cause       Squash point              Use
==========  ========================  ========================================
Mispredict  Just after the            A branch or jump whose direction or
            instruction               target was predicted wrongly, or any
                                      instruction whose ``pred_next_pc`` was
                                      wrong.
Fence.i     Just after the            FENCE.I commits. Every I-cache and
            instruction               micro-op cache line is dropped.
SFENCE.VMA  Just after the            SFENCE.VMA commits. ITLB entries are
            instruction               removed under the RISC-V rules (below)
                                      and every micro-op cache line is
                                      dropped.
Exception   At the instruction        The instruction traps or is interrupted
                                      and does not commit.
Refetch     At the instruction        The instruction is fetched again from
                                      ``target``. The offset may also be the
                                      block's end offset, naming the position
                                      just after the block's last instruction;
                                      the back end does this to restart after
                                      an instruction that changed the context,
                                      such as MRET or a write of ``satp``.
==========  ========================  ========================================

Every instruction at or after the squash point is removed, and so is every
younger block. The entry of the redirect is cut at the squash point. An
entry that is left with no instruction (a squash at offset 0) is dropped
and its index is used again by the next block. After a mispredict the
entry's prediction becomes the resolved one, which the commit-time update
uses.

Under SFENCE.VMA, ``sfence_rs1_valid`` clear removes entries for every
address and set removes those whose page holds ``sfence_vaddr``;
``sfence_rs2_valid`` clear removes entries of every address space, global
ones included, and set removes non-global entries of ``sfence_asid`` only.

Every later redirect names an instruction that was delivered and that
survived every earlier redirect.

Commit
======

The back end commits every FTQ entry of which at least one instruction
committed, exactly once, in FTQ order, at most one a cycle. An entry commits
once its last surviving instruction has committed. When a redirect cuts an
entry after instructions that have all committed already (an exception on
the fourth instruction, say, after the first three committed), the entry is
committed in the redirect's cycle or later. An entry none of whose
instructions committed, such as one whose first instruction traps, was
dropped by the redirect and is never committed. FENCE.I and SFENCE.VMA
commit, so their entry is committed.

A commit frees the entry and sends its prediction, corrected by predecode
and by any mispredict into it, to the predictor update.

Rename port timing
==================

``pred_next_pc`` of a block's last micro-op is the block's prediction as it
stands after every override. A block's micro-ops reach rename only after
the block has left the last prediction stage (p3), so no later override can
change them.

No micro-op that failed a parity check reaches rename. The micro-op queue
checks each micro-op in its output lanes, before rename can take it: its
stored word must pass parity, and the FTQ start address and prediction it
was given its PC from must have passed the FTQ's own check. A failing
micro-op and every younger one are never offered. The micro-ops in front of
it are offered as usual and stay valid until rename takes them, so the
rename handshake is the same as without the error. Delivery then goes on
with the failing micro-op, which is fetched again, and rename sees the same
stream as without the error, with a gap of some cycles. A stored-word
error keeps the FTQ entries and the predictions, and so does an FTQ-field
error on a micro-op that follows offered micro-ops of the same entry. An
FTQ-field error on the first micro-op of an entry drops the entry and
predicts again from that micro-op's PC, which the queue keeps from the
micro-op before it.

The back end can rely on one rule for every FTQ entry. Once a micro-op of
the entry has reached rename, the entry delivers the rest of its micro-ops
in order, with PCs that continue from the last one delivered, up to exactly
one marked end-of-block, unless a back-end redirect cuts it first. A parity
error never ends an entry early and never delivers a micro-op twice. For
example, if entry 12 has delivered offsets 0 to 8 and the start address
fails when the micro-op at offset 10 is read, rename sees the micro-op at
offset 10 a few cycles later with the PC of offset 8 plus its size, and
entry 12 still ends with its own end-of-block micro-op.

L2 protocol
===========

Each request owns one of four MSHRs, named by ``mshr``, and at most one
request per MSHR is outstanding. One MSHR is kept for demand misses. The L2
answers each request with two beats, beat 0 (line bytes 0 to 31) and then beat
1 (bytes 32 to 63), each with the same ``mshr``. Beats of different MSHRs may
interleave, and MSHRs may be answered in any order. A beat's ``poison`` bit
marks its 32 bytes as unusable. An instruction that uses a poisoned byte
becomes a micro-op with ``EXC_ACCESS_FAULT``. A line with a poisoned beat is
never installed.

The fill is installed after its second beat unless the MSHR is marked. An
MSHR is marked when an invalidation of its line is taken while it is
outstanding, when a fence.i redirect is taken while it is outstanding, or
when a beat is poisoned. Only a fetch that was waiting on the MSHR before it
was marked takes the marked data, once. A fetch that misses later never
attaches to a marked MSHR: it takes another MSHR, or waits for that one to
free, and sends a fresh request.

The L2 must send the invalidation of a store's line no earlier than the cycle
after it has made the store at its memory, so a request sent after the
invalidation returns the new data. The back end sends a fence.i redirect only
after every older store has been made at the L2. ``ifu_l2_inv_ready`` is
low from the cycle after an invalidation is taken and high again in the cycle
of its acknowledge, when the next one can be taken, so one invalidation is in
progress at a time. The acknowledge comes at most 20 cycles
after the cycle the invalidation is taken, however often the front end is
squashed meanwhile (by back-end redirects or by its own corrections). It waits
one more cycle for every cycle in which the I-cache holds its array reads for
parity reports, which happens only when one read finds two or more failing
ways of a class, for at most 7 cycles each time. For example, an invalidation
taken at cycle 100 is acknowledged by cycle 120, or by cycle 123 if a hold of
3 cycles falls in between.

An invalidation names a physical line. The front end removes every copy of
it from the I-cache (a physical line can sit in four sets, because the cache
is indexed by virtual address bits 13:6) and from the micro-op cache, and
marks every outstanding fill of it. ``ifu_l2_inv_ack`` then pulses. After
the acknowledge no fetch that starts later returns data of the line from
before the invalidation.

L2 TLB protocol
===============

The ITLB has at most one request outstanding. The request carries the VPN,
the effective mode (``SATP_BARE`` for every M-mode fetch), the ASID and the
privilege. The answer gives the leaf's PPN and page size, its X, U and G
bits, and a page fault or an access fault. In Bare mode the L2 TLB answers
with an identity entry whose ``perm_x`` is the PMP result for that
privilege. The ITLB tags Bare entries as M or S/U, because PMP treats M-mode
differently, so an M-mode identity entry is never used for an S or U fetch.
Faults are passed to the waiting fetch and never cached, so a later fetch of
the same page asks again. The ITLB keeps the answer for a whole 4 KiB page
(or the superpage), so the PMP result the L2 TLB gives must hold for every
byte of that page. A PMP region boundary inside a page that is fetched is not
supported.

RAS register bank
=================

The register bank sits behind the APB port. It keeps an error record and a
corrected-error counter for each array class, counts poisoned fills and
dropped predictor updates, arms error injection and drives ``ras_irq``.
Every register is 32 bits wide and resets to zero.

Register map
------------

Offsets are from the base of the bank. Address bits 1:0 are ignored. The
records and counters of class ``k`` (the value of ``lth_array_e``, 0 to 11)
sit at ``0x100 + 4k`` and ``0x200 + 4k``.

==============  =================  ============  =====  ==============================
Offset          Register           Access        Reset  Contents
==============  =================  ============  =====  ==============================
0x000           ``IRQ_STATUS``     W1C           0x0    Bit ``k`` (11:0) is set by
                                                        every error report of class
                                                        ``k``, corrected or not. Bit
                                                        12 (``POISON``) is set by
                                                        every poisoned fill. Bits
                                                        31:13 read zero.
0x004           ``IRQ_ENABLE``     RW            0x0    The same bit positions. Bits
                                                        31:13 read zero and ignore
                                                        writes.
0x008           ``INJECT``         RW, ``ARM``   0x0    Error injection control,
                                   cleared by           fields below.
                                   hardware
0x00C           ``POISON_COUNT``   RW,           0x0    Fills with a poisoned beat, 32
                                   saturating           bits.
0x010           ``DROP_COUNT``     RW,           0x0    Commit-time predictor updates
                                   saturating           that were dropped, 32 bits.
0x100 to 0x12C  ``ERR_RECORD[k]``  fields below  0x0    Error record of class ``k``.
0x200 to 0x22C  ``CE_COUNT[k]``    RW,           0x0    Corrected errors of class
                                   saturating           ``k`` in bits 15:0. Bits 31:16
                                                        read zero and ignore writes.
==============  =================  ============  =====  ==============================

``ras_irq`` is high in exactly the cycles in which ``IRQ_STATUS`` and
``IRQ_ENABLE`` have a set bit in common. It is a flop output and changes in
the same cycle as the registers.

.. table:: ``ERR_RECORD[k]``

   =====  =============  ======  =============================================
   Bits   Field          Access  Meaning
   =====  =============  ======  =============================================
   31     ``VALID``      W1C     An error of the class is recorded. Writing 1
                                 clears the whole record except ``OVERFLOW``.
   30     ``OVERFLOW``   W1C     Another error of the class was reported while
                                 ``VALID`` was set. Its details were not kept.
   29:17  reserved       RO      Zero.
   16     ``CORRECTED``  RO      The recorded error was recovered (by
                                 invalidation and refetch, or at the cost of a
                                 misprediction).
   15:0   ``LOCATION``   RO      Where the recorded error was found, in the
                                 class's own format (table below).
   =====  =============  ======  =============================================

A report of class ``k`` while ``VALID`` is clear sets ``VALID`` and loads
``CORRECTED`` and ``LOCATION`` from the report. A report while ``VALID`` is
set only sets ``OVERFLOW``, so the record keeps the first error until
software clears it. For example, two ITLB errors at entries 5 and 9 leave
``ERR_RECORD[4]`` at 0xC001_0005 and ``CE_COUNT[4]`` at 2.

.. table:: ``INJECT``

   =====  =========  =======================  ===============================
   Bits   Field      Access                   Meaning
   =====  =========  =======================  ===============================
   25:16  ``BIT``    RW                       Bit of the stored word to flip,
                                              bit 0 being its least
                                              significant bit.
   7:4    ``ARRAY``  RW                       Array class (``lth_array_e``).
   0      ``ARM``    RW, cleared by hardware  The injection is armed.
   =====  =========  =======================  ===============================

Other bits read zero and ignore writes. Writing ``ARM`` as 1 arms a one-shot
flip: the next word written into an array of class ``ARRAY`` is stored with
bit ``BIT`` inverted, parity bits included, and ``ARM`` reads 0 once that
word has been written. A ``BIT`` beyond the stored word's width leaves the
word unchanged, and the injection still completes. While ``ARM`` is set, a
write can only clear it, which cancels the injection, and its other fields
are ignored. A write that sets ``ARM`` with an ``ARRAY`` value of 12 or more
stores ``ARRAY`` and ``BIT`` and leaves ``ARM`` clear.

.. table:: Array classes

   =======  ==================  ==========================  ========================
   Value    Class               Stored word                 ``LOCATION``
   =======  ==================  ==========================  ========================
   0        ``ARRAY_IC_TAG``    65 bits of one way's tag    Set in bits 9:2 and way
                                word: spare bits (11:0,     in bits 1:0 (set times 4
                                written as zero), the       plus way). Always
                                line's 16 data parity bits  corrected.
                                (27:12), the tag PA[47:12]
                                (63:28) and even parity
                                over bits 63:0 (64)
   1        ``ARRAY_IC_DATA``   512 bits of one way's       Set in bits 9:2 and way
                                line, bit ``i`` being bit   in bits 1:0. Always
                                ``i mod 8`` of line byte    corrected.
                                ``i / 8``. Data parity bit
                                ``g`` of the tag word is
                                the even parity of line
                                bytes ``4g`` to ``4g + 3``
   2        ``ARRAY_UC_TAG``    62 bits: the 61-bit tag     ``set * 8 + way``, 0 to
                                (``lth_uc_tag_t``) and its  511. Always corrected.
                                even parity in bit 61
   3        ``ARRAY_UC_DATA``   928 bits: eight 115-bit     ``set * 8 + way``, 0 to
                                slots in bits 0 to 919 and  511. Always corrected.
                                one parity bit per slot in
                                bits 920 to 927
   4        ``ARRAY_ITLB``      99 bits: even parity in     Entry number, 0 to 47.
                                bit 0, then ``perm_u``      Always corrected.
                                (1), ``perm_x`` (2),
                                ``ppn`` (38:3),
                                ``machine`` (39),
                                ``global_map`` (40),
                                ``asid`` (56:41), ``mode``
                                (60:57), ``page_size``
                                (62:61) and ``vpn``
                                (98:63)
   5        ``ARRAY_FTQ``       Two words, chosen by        Entry index in bits 4:0
                                ``BIT`` (below)             and the field group in
                                                            bits 9:8 (0 start
                                                            address, 1 prediction, 2
                                                            checkpoint, 3 update
                                                            metadata), other bits
                                                            zero. Always corrected.
   6        ``ARRAY_UQ``        120 bits: the micro-op as   Queue slot of the oldest
                                ``lth_uq_entry_t`` packs    failing micro-op in the
                                it in 118:0 (``pos``        output lanes, 0 to 63.
                                118:107, ``rvc`` 106,       Always corrected. An
                                ``raw`` 105:74,             error in the FTQ fields
                                ``end_of_block`` 73,        that the queue reads is
                                ``dec`` 72:3, ``exc`` 2:1,  reported by the FTQ
                                ``exc_second_half`` 0) and  under ``ARRAY_FTQ``.
                                even parity over them in
                                bit 119
   7 to 11  ``ARRAY_BTB``,      The stored words and        Always corrected,
            ``ARRAY_UBTB``,     locations that the BTB      because a predictor
            ``ARRAY_TAGE``,     document, the TAGE          error costs at most a
            ``ARRAY_ITTAGE``,   document and the            misprediction.
            ``ARRAY_RSTACK``    architecture (micro-BTB
                                and return stack) give.
   =======  ==================  ==========================  ========================

The FTQ keeps two words per entry. The address word is 110 bits and is
written when a block is allocated: ``start_va`` (47:0), ``addr_exc``
(49:48), the even parity of those two fields (50), the prediction
``lth_block_pred_t`` (108:51, ``next_va`` in 98:51) and the even parity of
the prediction (109). The checkpoint and metadata word is written when the
block's final prediction is written, and is stored as 11 slices of 46 bits,
each holding 45 bits of ``{meta, ckpt}`` (``ckpt`` from bit 0) and an even
parity bit in its bit 45. An injection with ``BIT`` below 110 flips bit
``BIT`` of the next address word. One with ``BIT`` from 110 to 615 flips bit
``BIT - 110`` of the next checkpoint and metadata word, counted across the
slices (slice ``(BIT - 110) / 46``, bit ``(BIT - 110) mod 46``). A larger
``BIT`` flips nothing and completes with the next write of either word.

Each FTQ entry reports at most one error between its allocation and its reuse,
with the field group that failed first. The start address and the prediction
are checked when fetch reads the entry, when the micro-op queue reads them to
form PCs, and when the committed entry is read for its predictor update. The
checkpoint is checked when a redirect restores it, and the update metadata
when it is read for the update. Every FTQ error is recovered. A failing entry
is never handed to fetch, and prediction restarts at the address the block
before it gave. When fetch goes back into a block it already took (a queue
restart, a micro-op cache refetch or a correction that extends the block), a
failing start is rewritten from a second copy that no injection reaches, as
the architecture's "FTQ recovery" section describes. A failing prediction is
replaced by a not-taken guess to the end of the block's 32-byte window, so the
block keeps the micro-ops already delivered and still ends with one marked
end-of-block. A failing checkpoint restarts prediction with cleared history
and an empty return stack, and a committed entry with a failing field sends no
predictor update. An error in an entry whose micro-ops have all been delivered
refetches nothing, whichever read finds it (the update read after commit, or
an address-table read for a queue lane that holds no micro-op). For example, a
flip of ``BIT`` 60 lands in the ``next_va`` of the next block allocated, and
if that block sits in entry 9 its first read reports ``LOCATION`` 0x0109.

An error is in the registers by the second cycle after the lookup that
found it. An ITLB error is found by a fetch lookup of the entry. The
prefetch lookup never uses a failing entry, but leaves it for the next fetch
lookup to find and report.

An I-cache error is found in the cycle after the array read that returns
the failing word, and is in the registers by the second cycle after that.
Every read checks the tag word of each valid way: fetch reads, prefetch tag
reads and the four reads of an invalidation probe. A fetch read also checks the
data of each valid way against the parity bits in its tag word, over the
half lines that the read brings in (bytes 0 to 31 and 32 to 63 of the line
are the two halves). A failing tag word is reported as ``ARRAY_IC_TAG``
only, even when the data of the way fails too. The failing way is
invalidated, together with the micro-op cache lines built from it, and the
fetch that read it misses and refetches the line from the L2. Data on its
way to predecode is never from a failing way. When one read finds several
failing ways of a class, they are reported one a cycle in increasing way
order, and array reads wait until at most one report of each class is left.
Parity finds an odd number of flipped bits in a word (the tag word, or one
32-bit group of the line). A word that takes a second flip before any read
checks it passes, and its line stays valid with the wrong tag or data, so a
test that flips stored bits flips only words whose parity is still good.

For the I-cache classes the injected word is written by the next fill that
installs a line in the arrays. Fills that are not installed (marked by an
invalidation or a fence.i, or poisoned) write nothing and take no flip. The
fetch that waits on that fill gets the line from its MSHR, which is not
affected, and the flip is found by the next read of that set. The unit
pulses its done in the cycle after the fill's write.

For the micro-op cache classes the injected word is the tag word or the
data row of the next line that a build writes. The micro-op cache also
pulses its done in the cycle after that write, and ``ARM`` reads 0 from the
second cycle after the line is written.

Counters
--------

``CE_COUNT[k]`` counts the reports of class ``k`` that have ``CORRECTED``
set, and holds at 0xFFFF. For classes 7 to 11 a failing word is reported by
each lookup that reads it until it is written again, so ``CE_COUNT`` counts
reports, not flips. ``POISON_COUNT`` counts fills of which either beat
came back poisoned, whether or not a fetch used the data, and
``DROP_COUNT`` counts the commit-time predictor updates that were dropped,
for the reasons the architecture's "Commit-time update" section gives. Both
hold at 0xFFFF_FFFF. Software clears a counter by writing zero, and can
preset it to any value.

Access rules
------------

Every access phase completes in its first cycle, apart from the cycles after
reset described under Clock and reset. A read returns the register as it was
at the start of the access cycle. A write takes effect at the end of it and
honours ``apb_pstrb``: a byte lane whose strobe is low is not written, and a 1
in such a lane clears no W1C bit. Writes to read-only fields are ignored and
no register has a side effect on a read. Only unmapped offsets raise
``apb_pslverr``: the access completes, a read returns zero and a write changes
nothing.

In a cycle where an APB write and a hardware update reach the same register,
the write applies first and the hardware update applies to its result.

=================  ========================  =================================
Register           In one cycle              Outcome
=================  ========================  =================================
``IRQ_STATUS``     1 written to bit ``k``    The bit stays set.
                   and a report of class
                   ``k``
``ERR_RECORD[k]``  1 written to ``VALID``    The record holds the new error
                   and a report              with ``VALID`` set. ``OVERFLOW``
                                             is as the write left it.
``ERR_RECORD[k]``  1 written to              ``OVERFLOW`` stays set.
                   ``OVERFLOW`` alone and a
                   report while ``VALID``
                   is set
Any counter        A value written and an    The written value plus one, held
                   event                     at the maximum.
``INJECT``         Any write and the         ``ARM`` is clear, and the write's
                   completion of the armed   other fields are ignored.
                   injection
=================  ========================  =================================

Where requests meet
===================

.. list-table::
   :header-rows: 1
   :widths: 34 66

   * - Case
     - Outcome
   * - Redirect and commit in one cycle
     - Both take effect. The committed entry is at or older than the
       redirect's entry, and survives it.
   * - Two redirects in consecutive cycles
     - Applied in order. The second names an instruction that survived the
       first, so it is at or older than the first's squash point.
   * - Redirect and invalidation in one cycle
     - Independent. The invalidation completes and is acknowledged whatever
       the redirect squashes.
   * - Invalidation and an outstanding fill of the same line
     - The fill is marked and not installed. A fetch that was waiting for it
       before the invalidation takes the data once. The acknowledge does not
       wait for the fill to return.
   * - Fence.i and outstanding fills
     - Every outstanding fill is marked and not installed. A fetch after the
       fence.i that misses on the same line sends a fresh request.
   * - SFENCE.VMA and a pending ITLB miss
     - The pending answer is dropped and the walk is requested again if
       fetch still needs it.
   * - Parity error and redirect in one cycle
     - The failing entry is invalidated and the error is recorded. The
       redirect decides where fetch goes. An I-cache read that the redirect
       made useless is still checked.
   * - I-cache parity error and a fill of the failing way in one cycle
     - The fill wins: its line is valid, and the error is still reported.
   * - Invalidation and a micro-op cache build of the same line
     - The build is dropped, also when the invalidation meets the build's
       write or an access of the line held between the I-cache read and
       predecode.
   * - Fence.i or SFENCE.VMA and a micro-op cache build
     - Every build that is being collected or waiting to be written is
       cancelled, including a write in the same cycle. Only blocks fetched
       after the redirect build.
   * - Micro-op queue parity restart and a p2 or p3 override in one cycle
     - Both take effect. The restart delivers again from its point and the
       override corrects its entry and squashes what is younger.
   * - Micro-op queue check failure and a redirect or override in the same
       cycle
     - The failing micro-op is not offered and the error is recorded
       whatever the redirect squashes. The older of the two points wins. A back-end
       redirect names a delivered instruction, so it is older and fetch goes
       to its target. A fetch-side correction or an override is younger, so
       delivery restarts at the queue's point first.
   * - Micro-op queue FTQ-field error and a p2 or p3 override in one cycle
     - The queue's request wins and the override is dropped, because the
       request predicts again from the failing micro-op and so squashes
       the overridden block.
   * - Micro-op cache hit on a block no predictor knew, and a p2 or p3
       answer for the same block
     - The block ends where the micro-op cache line ends. Its last micro-op
       carries ``pred_taken`` and ``pred_next_pc`` from the predictor when
       the last instruction is a conditional branch or an indirect jump, and
       from the instruction when it is a direct jump (taken) or not a branch
       (not taken). An answer that ends the block earlier cuts it there. An
       answer that ends it later is ignored.

Targets and how they are measured
=================================

====================================  ================  ==============================
Target                                Limit             Measurement
====================================  ================  ==============================
Micro-op cache delivery               at least 5.5      On loop kernels that fit in
                                      micro-ops a       the micro-op cache, with a
                                      cycle             taken branch every 12
                                                        instructions: micro-ops taken
                                                        by rename divided by cycles,
                                                        counted over the kernel's
                                                        steady state after the first
                                                        two iterations.
Redirect latency, micro-op cache hit  at most 5 cycles  From the cycle a redirect is
                                                        presented to the cycle the
                                                        target's micro-op is valid at
                                                        rename, with rename ready.
Redirect latency, I-cache hit         at most 9 cycles  The same, with the target's
                                                        line in the I-cache and not in
                                                        the micro-op cache (8 cycles,
                                                        or 9 when the first
                                                        instruction crosses two
                                                        lines), whatever fills,
                                                        prefetches, invalidations and
                                                        earlier redirects are in
                                                        progress.
Error recovery                        within one L2     With the L2 model at 20
                                      round trip plus   cycles: from the cycle a
                                      60 cycles         parity error is detected to
                                                        the first correct micro-op of
                                                        the refetched instruction at
                                                        rename, for every single-bit
                                                        error injected into a
                                                        protected array, with no
                                                        difference in the committed
                                                        stream.
====================================  ================  ==============================
