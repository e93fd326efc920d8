// Reference model of the FTQ, recovery arbitration and block generation,
// written from the interface rules. Entries are named by a sequence number
// that only grows, except that a cut gives the dropped numbers back.
package ftq_ref_pkg;
  import lth_pkg::*;

  localparam int MODEL_DEPTH = FTQ_DEPTH;
  localparam int PTR_SPAN = 2 * FTQ_DEPTH;

  typedef struct {
    int uid;
    logic [VA_W-1:0] start_va;
    lth_block_pred_t pred;
    lth_exc_e exc;
    logic [XLEN-1:0] fault_pc;
    bit facts_valid;
    lth_block_info_t facts;
    bit mispredict;
    logic [BLOCK_OFFSET_W-1:0] mispredict_offset;
    lth_ckpt_t ckpt;
    logic [PRED_META_W-1:0] meta;
    // Environment view: bytes delivered to the back end so far
    int delivered_end;
    // Parity state: groups whose stored word carries a flip, and the cycle
    // of the first checkpoint and metadata write
    bit start_fail;
    bit pred_fail;
    bit ckpt_fail;
    bit meta_fail;
    // The second copy of the start carries a flip
    bit copy_fail;
    int final_cycle;
    // The block before said this block starts here, when it was written
    bit linked;
    // No predictor answer with a BTB hit has been written yet
    bit guess;
    // Checkpoint as it stood at the start of the current cycle
    lth_ckpt_t ckpt_before;
    bit ckpt_fail_before;
    int final_cycle_before;
  } model_entry_t;

  // Correction of one entry by predecode or by a predictor override
  typedef struct {
    int seq;
    lth_fetch_fix_t fix;
  } model_correction_t;

  // Recovery action chosen in one cycle and applied in the next
  typedef struct {
    bit be_valid;
    lth_redirect_t be;
    int be_seq;
    int be_point;
    bit uq_valid;
    int uq_seq;
    int uq_offset;
    // The queue sent the PC of its restart point
    bit uq_pc_valid;
    bit corr_valid;
    bit corr_is_fix;
    model_correction_t corr;
    // FTQ read parity restart: squash at (seq, offset), the entry's new
    // prediction, whose next address is the restart address
    bit ftq_valid;
    int ftq_seq;
    int ftq_offset;
    lth_block_pred_t ftq_pred;
    // The checkpoint read in the arbitration cycle had been written, and
    // what the read returns
    bit restore;
    bit restore_fail;
    lth_ckpt_t restore_ckpt;
  } model_action_t;

  // Squash seen by the stages, in sequence numbers
  typedef struct {
    bit valid;
    int seq;
    int offset;
    bit delivery_only;
  } model_squash_t;

  function automatic model_action_t no_action();
    model_action_t act;
    act.be_valid = 0;
    act.be = '0;
    act.be_seq = 0;
    act.be_point = 0;
    act.uq_valid = 0;
    act.uq_seq = 0;
    act.uq_offset = 0;
    act.uq_pc_valid = 0;
    act.corr_valid = 0;
    act.corr_is_fix = 0;
    act.corr.seq = 0;
    act.corr.fix = '0;
    act.ftq_valid = 0;
    act.ftq_seq = 0;
    act.ftq_offset = 0;
    act.ftq_pred = '0;
    act.restore = 0;
    act.restore_fail = 0;
    act.restore_ckpt = '0;
    return act;
  endfunction

  function automatic int size_of(bit rvc);
    return rvc ? 2 : 4;
  endfunction

  function automatic bit cause_after(lth_cause_e cause);
    return (cause == CAUSE_MISPREDICT) || (cause == CAUSE_FENCE_I) || (cause == CAUSE_SFENCE_VMA);
  endfunction

  // Legal fetch address: Sv39 bits 63:38 equal, Sv48 bits 63:47 equal,
  // Bare bits 63:48 clear
  function automatic bit fetch_legal(logic [XLEN-1:0] va, lth_satp_mode_e mode);
    logic [XLEN-1:0] upper;
    case (mode)
      SATP_SV39: begin
        upper = va >> 38;
        return (upper == 0) || (upper == (64'hFFFF_FFFF_FFFF_FFFF >> 38));
      end
      SATP_SV48: begin
        upper = va >> 47;
        return (upper == 0) || (upper == (64'hFFFF_FFFF_FFFF_FFFF >> 47));
      end
      default: return (va >> 48) == 0;
    endcase
  endfunction

  // First address past the lower legal range. Sequential blocks end there,
  // and blocks that start in the 64 bytes below it are not predicted.
  function automatic logic [XLEN-1:0] legal_top(lth_satp_mode_e mode);
    case (mode)
      SATP_SV39: return 64'h0000_0040_0000_0000;
      SATP_SV48: return 64'h0000_8000_0000_0000;
      default:   return 64'h0001_0000_0000_0000;
    endcase
  endfunction

  function automatic bit below_top(logic [XLEN-1:0] va, lth_satp_mode_e mode);
    return (va < legal_top(mode)) && (va + 64'd64 >= legal_top(mode));
  endfunction

  // End of a sequential block from its start: the window or the top
  function automatic logic [XLEN-1:0] window_end(logic [XLEN-1:0] start, lth_satp_mode_e mode);
    if ((start < legal_top(mode)) && (start + XLEN'(BLOCK_WINDOW_BYTES) > legal_top(mode))) begin
      return legal_top(mode);
    end
    return start + XLEN'(BLOCK_WINDOW_BYTES);
  endfunction

  function automatic bit pos_before(int seq_a, int off_a, int seq_b, int off_b);
    return (seq_a < seq_b) || ((seq_a == seq_b) && (off_a < off_b));
  endfunction

  class ftq_model;
    model_entry_t ent[int];
    int head;
    int tail;
    int fetch_seq;
    int fetch_begin;
    int next_uid;

    logic [XLEN-1:0] gen_pc;
    bit gen_running;
    lth_ctx_t ctx;

    model_action_t pending;
    model_squash_t squash_now;
    model_squash_t cut_now;
    bit restart_now;
    logic [VA_W-1:0] restart_va_now;
    // Whether recovery announced this cycle's cut a cycle ahead (only a
    // back-end redirect), and the tail before the cut
    bit restart_announced;
    int tail_before_cut;

    // Address at which fetch continues at the fetch pointer
    logic [VA_W-1:0] continue_va;
    bit continue_known;
    // Entries below this one have been read out for their update
    int release_seq;

    int errors;

    function new();
      errors = 0;
      reset();
    endfunction

    function void reset();
      ent.delete();
      head = 0;
      tail = 0;
      fetch_seq = 0;
      fetch_begin = 0;
      gen_pc = '0;
      gen_running = 0;
      ctx.priv = PRIV_M;
      ctx.mode = SATP_BARE;
      ctx.asid = '0;
      pending = no_action();
      squash_now = '{default: '0};
      cut_now = '{default: '0};
      restart_now = 0;
      restart_va_now = '0;
      restart_announced = 0;
      tail_before_cut = 0;
      continue_va = '0;
      continue_known = 0;
      release_seq = 0;
    endfunction

    function void fail(string msg);
      errors++;
      $display("ERROR %0t: %s", $time, msg);
    endfunction

    function lth_ftq_ptr_t ptr_of(int seq);
      lth_ftq_ptr_t ptr;
      ptr.idx  = FTQ_IDX_W'(seq % MODEL_DEPTH);
      ptr.wrap = ((seq / MODEL_DEPTH) % 2) != 0;
      return ptr;
    endfunction

    // A 5-bit index names the entry in the window starting at the head
    function int seq_of_idx(logic [FTQ_IDX_W-1:0] idx);
      return head + ((int'(idx) - (head % MODEL_DEPTH) + MODEL_DEPTH) % MODEL_DEPTH);
    endfunction

    function bit held(int seq);
      return ent.exists(seq) && (seq < tail);
    endfunction

    function bit alive(int seq, int uid);
      return held(seq) && (ent[seq].uid == uid);
    endfunction

    function lth_satp_mode_e mode();
      return ctx_mode(ctx);
    endfunction

    function bit addr_fails(int seq);
      return held(seq) && (ent[seq].start_fail || ent[seq].pred_fail);
    endfunction

    function bit written_before(int seq, int cycle);
      return held(seq) && (ent[seq].final_cycle_before >= 0) &&
          (ent[seq].final_cycle_before < cycle);
    endfunction

    // Register files return the old word to a read in the cycle of a write
    function void snapshot_checkpoints();
      foreach (ent[s]) begin
        ent[s].ckpt_before = ent[s].ckpt;
        ent[s].ckpt_fail_before = ent[s].ckpt_fail;
        ent[s].final_cycle_before = ent[s].final_cycle;
      end
    endfunction

    // Fetch moves back into a held entry: the continue address is its start
    // plus the offset, known only if the start passes its check
    function bit prev_says_start(int seq);
      return held(seq - 1) && (seq - 1 >= release_seq) && !ent[seq-1].pred_fail;
    endfunction

    function void continue_from_entry(int seq, int offset, bit queue_pc = 0);
      continue_va = ent[seq].start_va + VA_W'(offset);
      continue_known = !ent[seq].start_fail;
      // The second copy rewrites a failing start from any offset
      if (ent[seq].start_fail && !ent[seq].copy_fail) begin
        continue_known = 1;
        ent[seq].start_fail = 0;
      end
      // With both failing, the queue's PC gives the start back from inside
      // the block. At offset 0 it gives only the continue address, and the
      // entry keeps failing.
      if (ent[seq].start_fail && queue_pc) begin
        continue_known = 1;
        if (offset != 0) ent[seq].start_fail = 0;
      end
    endfunction

    // Cut at (seq, offset): the entry keeps its bytes below the offset,
    // younger entries go, an entry left empty is reused. An extended entry
    // that was already fetched is fetched again from the offset.
    function void cut(int seq, int offset, bit extend);
      int new_tail;
      new_tail = (offset == 0) ? seq : seq + 1;
      for (int s = new_tail; s < tail; s++) begin
        ent.delete(s);
      end
      if ((fetch_seq > seq) || ((fetch_seq == seq) && (offset <= fetch_begin))) begin
        if (extend) begin
          fetch_seq   = seq;
          fetch_begin = offset;
          continue_from_entry(seq, offset);
        end else begin
          fetch_seq   = new_tail;
          fetch_begin = 0;
          continue_va = restart_va_now;
          continue_known = 1;
        end
      end
      tail = new_tail;
    endfunction

    // Apply the action chosen last cycle; fills squash_now and cut_now
    function void apply_pending();
      model_action_t act;
      act = pending;
      pending = no_action();
      squash_now = '{default: '0};
      cut_now = '{default: '0};
      restart_now = 0;
      restart_announced = act.be_valid;
      tail_before_cut = tail;
      if (act.be_valid) begin
        squash_now = '{1, act.be_seq, act.be_point, 0};
        cut_now = squash_now;
        restart_va_now = act.be.target[VA_W-1:0];
        if (held(act.be_seq)) begin
          if (act.be.cause == CAUSE_MISPREDICT) begin
            ent[act.be_seq].pred.end_offset = BLOCK_OFFSET_W'(act.be_point);
            ent[act.be_seq].pred_fail = 0;
            ent[act.be_seq].pred.taken = act.be.br_taken;
            ent[act.be_seq].pred.br_type = act.be.br_type;
            ent[act.be_seq].pred.next_va = act.be.target[VA_W-1:0];
            ent[act.be_seq].mispredict = 1;
            ent[act.be_seq].mispredict_offset = act.be.offset;
          end else begin
            ent[act.be_seq].pred.end_offset = BLOCK_OFFSET_W'(act.be_point);
            if (ent[act.be_seq].mispredict &&
                (act.be_point <= int'(ent[act.be_seq].mispredict_offset))) begin
              ent[act.be_seq].mispredict = 0;
            end
          end
          cut(act.be_seq, act.be_point, 0);
        end else if (fetch_seq == tail) begin
          continue_va = restart_va_now;
          continue_known = 1;
        end
        ctx = act.be.ctx;
        gen_pc = act.be.target;
        gen_running = 1;
        restart_now = 1;
      end
      if (act.corr_valid) begin
        int point;
        point = act.corr.fix.extend ? int'(act.corr.fix.old_end_offset) :
            int'(act.corr.fix.pred.end_offset);
        cut_now = '{1, act.corr.seq, point, 0};
        squash_now = cut_now;
        restart_va_now = act.corr.fix.pred.next_va;
        if (!held(act.corr.seq)) begin
          fail($sformatf("model: correction of entry %0d that is not held", act.corr.seq));
        end else begin
          ent[act.corr.seq].pred = act.corr.fix.pred;
          ent[act.corr.seq].pred_fail = 0;
          cut(act.corr.seq, point, act.corr.fix.extend);
        end
        gen_pc = next_pc(act.corr.seq, act.corr.fix.pred);
        gen_running = 1;
        restart_now = 1;
      end
      if (act.ftq_valid) begin
        lth_block_pred_t pred;
        cut_now = '{1, act.ftq_seq, act.ftq_offset, 0};
        squash_now = cut_now;
        pred = act.ftq_pred;
        restart_va_now = pred.next_va;
        if (!held(act.ftq_seq)) begin
          fail($sformatf("model: read restart of entry %0d that is not held", act.ftq_seq));
        end else begin
          ent[act.ftq_seq].pred = pred;
          ent[act.ftq_seq].pred_fail = 0;
          if (ent[act.ftq_seq].mispredict &&
              (act.ftq_offset <= int'(ent[act.ftq_seq].mispredict_offset))) begin
            ent[act.ftq_seq].mispredict = 0;
          end
          cut(act.ftq_seq, act.ftq_offset, int'(pred.end_offset) > act.ftq_offset);
        end
        gen_pc = next_pc(act.ftq_seq, pred);
        gen_running = 1;
        restart_now = 1;
      end
      if (act.uq_valid) begin
        squash_now = '{1, act.uq_seq, act.uq_offset, 1};
        if (act.uq_seq >= tail) begin
          if ((fetch_seq != tail) || (fetch_begin != 0)) begin
            continue_va = restart_va_now;
            continue_known = 1;
          end
          fetch_seq   = tail;
          fetch_begin = 0;
        end else begin
          fetch_seq   = act.uq_seq;
          fetch_begin = act.uq_offset;
          continue_from_entry(act.uq_seq, act.uq_offset, act.uq_pc_valid);
        end
      end
    endfunction

    // Address after a block in 64 bits: a taken target is extended, and a
    // fall-through is the entry's 64-bit start plus its end. A fall-through
    // that does not follow from the start (a stale fix) and the FTQ's
    // restart at an entry's own start are extended from their 48 bits.
    function logic [XLEN-1:0] next_pc(int seq, lth_block_pred_t pred);
      if (!pred.taken && (pred.end_offset != '0) && held(seq) &&
          (pred.next_va == ent[seq].start_va + VA_W'(pred.end_offset))) begin
        return ent[seq].fault_pc + XLEN'(pred.end_offset);
      end
      return va_extend(pred.next_va, mode());
    endfunction

    // Block expected from the generator at p0
    function void expected_block(output lth_ftq_alloc_t blk, output bit legal);
      logic [XLEN-1:0] block_end;
      legal = fetch_legal(gen_pc, mode());
      blk.start_va = gen_pc[VA_W-1:0];
      if (legal) begin
        block_end = window_end(gen_pc, mode());
        blk.pred.end_offset = BLOCK_OFFSET_W'(block_end - gen_pc);
        blk.pred.taken = 1'b0;
        blk.pred.br_type = BR_NONE;
        blk.pred.next_va = block_end[VA_W-1:0];
        blk.addr_exc = EXC_NONE;
      end else begin
        blk.pred.end_offset = BLOCK_OFFSET_W'(2);
        blk.pred.taken = 1'b0;
        blk.pred.br_type = BR_NONE;
        blk.pred.next_va = '0;
        blk.addr_exc = ((mode() == SATP_SV39) || (mode() == SATP_SV48)) ?
            EXC_PAGE_FAULT : EXC_ACCESS_FAULT;
      end
    endfunction

    // p0 allocation seen on the FTQ write port
    function int allocate(lth_ftq_ptr_t ptr, lth_ftq_alloc_t blk);
      lth_ftq_alloc_t exp_blk;
      bit legal;
      model_entry_t e;
      if (!gen_running) begin
        fail("alloc while prediction is stopped");
      end
      if ((tail - head) >= MODEL_DEPTH) begin
        fail($sformatf("alloc into a full queue (head %0d tail %0d)", head, tail));
      end
      if (ptr != ptr_of(tail)) begin
        fail($sformatf("alloc ptr %0h, expected %0h", ptr, ptr_of(tail)));
      end
      expected_block(exp_blk, legal);
      if (blk != exp_blk) begin
        fail($sformatf("alloc block %0h, expected %0h (gen_pc %0h)", blk, exp_blk, gen_pc));
      end
      e.uid = next_uid++;
      e.start_va = exp_blk.start_va;
      e.pred = exp_blk.pred;
      e.exc = exp_blk.addr_exc;
      e.fault_pc = gen_pc;
      e.facts_valid = 0;
      e.facts = '0;
      e.mispredict = 0;
      e.mispredict_offset = '0;
      e.ckpt = '0;
      e.meta = '0;
      e.delivered_end = 0;
      e.start_fail = 0;
      e.pred_fail = 0;
      e.ckpt_fail = 0;
      e.meta_fail = 0;
      e.copy_fail = 0;
      e.final_cycle = -1;
      e.linked = prev_says_start(tail) && (ent[tail-1].pred.next_va == exp_blk.start_va);
      e.ckpt_before = '0;
      e.ckpt_fail_before = 0;
      e.final_cycle_before = -1;
      ent[tail] = e;
      tail++;
      if (legal) begin
        gen_pc = window_end(gen_pc, mode());
      end else begin
        gen_running = 0;
      end
      return tail - 1;
    endfunction

    // Block the FTQ must present at f0
    function void check_fetch(lth_fetch_req_t req);
      lth_fetch_req_t exp_req;
      if (!held(fetch_seq)) begin
        fail($sformatf("f0 valid with an empty fetch queue (fetch %0d tail %0d)", fetch_seq, tail));
        return;
      end
      exp_req.ptr = ptr_of(fetch_seq);
      exp_req.start_va = ent[fetch_seq].start_va;
      exp_req.begin_offset = BLOCK_OFFSET_W'(fetch_begin);
      exp_req.pred = ent[fetch_seq].pred;
      exp_req.addr_exc = ent[fetch_seq].exc;
      if (req != exp_req) begin
        fail($sformatf("f0 block %0h, expected %0h", req, exp_req));
      end
    endfunction

    // Arbitration of the sources presented this cycle
    function void arbitrate(bit be_valid, lth_redirect_t be, bit uq_valid, lth_fetch_pos_t uq_pos,
                            int uq_seq, bit fix_valid, lth_fetch_fix_t fix, int fix_seq,
                            bit ovr_valid, lth_fetch_fix_t ovr, int ovr_seq, bit ftq_valid = 0,
                            int ftq_seq = 0, int ftq_offset = 0, lth_block_pred_t ftq_pred = '0,
                            int cycle = 0);
      bit uq_alive;
      bit fix_alive;
      bit ftq_alive;
      int fix_point;
      int ovr_point;
      int restore_seq;
      model_action_t act;
      act = no_action();
      ovr_point = ovr.extend ? int'(ovr.old_end_offset) : int'(ovr.pred.end_offset);
      // A read error that an override of this cycle also squashes is left to it
      ftq_alive = ftq_valid && !(squash_now.valid && !pos_before(
                                 ftq_seq, ftq_offset, squash_now.seq, squash_now.offset)) &&
          !(cut_now.valid && !pos_before(ftq_seq, ftq_offset, cut_now.seq, cut_now.offset)) &&
          !(ovr_valid && !pos_before(ftq_seq, ftq_offset, ovr_seq, ovr_point));
      fix_point = fix.extend ? int'(fix.old_end_offset) : int'(fix.pred.end_offset);
      uq_alive = uq_valid && !(squash_now.valid && !pos_before(
                               uq_seq, int'(uq_pos.offset), squash_now.seq, squash_now.offset)) &&
          !(cut_now.valid && !pos_before(uq_seq, int'(uq_pos.offset), cut_now.seq, cut_now.offset));
      fix_alive = fix_valid && !(
          squash_now.valid && !pos_before(fix_seq, fix_point, squash_now.seq, squash_now.offset)) &&
          !(cut_now.valid && !pos_before(fix_seq, fix_point, cut_now.seq, cut_now.offset));
      if (be_valid) begin
        act.be_valid = 1;
        act.be = be;
        act.be_seq = seq_of_idx(be.ftq_idx);
        act.be_point = int'(be.offset) + (cause_after(be.cause) ? size_of(be.rvc) : 0);
      end else begin
        if (uq_alive) begin
          act.uq_valid = 1;
          act.uq_seq = uq_seq;
          act.uq_offset = int'(uq_pos.offset);
        end
        if (!uq_alive && fix_alive) begin
          act.corr_valid = 1;
          act.corr_is_fix = 1;
          act.corr.seq = fix_seq;
          act.corr.fix = fix;
        end else if (!uq_alive && ftq_alive) begin
          act.ftq_valid = 1;
          act.ftq_seq = ftq_seq;
          act.ftq_offset = ftq_offset;
          act.ftq_pred = ftq_pred;
        end else if (ovr_valid) begin
          act.corr_valid = 1;
          act.corr_is_fix = 0;
          act.corr.seq = ovr_seq;
          act.corr.fix = ovr;
        end
      end
      // The checkpoint is restored only if p2 or p3 wrote it before this cycle
      restore_seq = act.be_valid ? act.be_seq : act.ftq_valid ? act.ftq_seq : act.corr.seq;
      act.restore = (act.be_valid || act.ftq_valid || (act.corr_valid && act.corr_is_fix)) &&
          written_before(restore_seq, cycle);
      if (act.restore) begin
        act.restore_fail = ent[restore_seq].ckpt_fail_before;
        act.restore_ckpt = ent[restore_seq].ckpt_before;
      end
      pending = act;
    endfunction

  endclass

endpackage
