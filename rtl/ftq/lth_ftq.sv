// Fetch target queue
//
// Blocks are written at the tail by p0, handed to the I-cache from the fetch
// pointer, offered for prefetch from the prefetch pointer, and committed at
// the head. A committed entry is released once its predictor update has been
// read out, and only released entries are reused. Recovery cuts the queue at
// a squash point or rewinds only the fetch pointer. A failing address word is
// never fetched, and recovery restarts it from the address the block before
// it gave or from the entry's second copy of its start.
module lth_ftq
  import lth_pkg::*;
  import lth_ftq_pkg::*;
#(
    parameter int unsigned DEPTH = FTQ_DEPTH
) (
    input logic clk,
    input logic rst_n,

    // Recovery
    output lth_ftq_ptr_t ftq_recovery_head,
    input logic recovery_ftq_commit_valid,
    input logic recovery_ftq_restore_valid,
    input logic [FTQ_IDX_W-1:0] recovery_ftq_restore_idx,
    input logic recovery_ftq_cut_valid,
    input lth_fetch_pos_t recovery_ftq_cut_pos,
    input logic recovery_ftq_cut_pred_valid,
    input lth_block_pred_t recovery_ftq_cut_pred,
    input logic recovery_ftq_cut_next_valid,
    input lth_fetch_pos_t recovery_ftq_cut_next_pos,
    input logic recovery_ftq_mispredict_valid,
    input logic [BLOCK_OFFSET_W-1:0] recovery_ftq_mispredict_offset,
    input logic recovery_ftq_rewind_valid,
    input lth_fetch_pos_t recovery_ftq_rewind_pos,
    input logic recovery_ftq_queue_start_valid,
    input logic [VA_W-1:0] recovery_ftq_queue_start,
    input logic [VA_W-1:0] recovery_ftq_restart_va,
    output logic ftq_recovery_read_error_valid,
    output lth_fetch_pos_t ftq_recovery_read_error_pos,
    output lth_block_pred_t ftq_recovery_read_error_pred,

    // Fetch address generation
    output logic ftq_fag_alloc_ready,
    output lth_ftq_ptr_t ftq_fag_alloc_ptr,
    input logic fag_ftq_alloc_valid_p0,
    input lth_ftq_alloc_t fag_ftq_alloc_p0,
    input logic [XLEN-1:0] fag_ftq_fault_pc_p0,
    input logic fag_ftq_guess_p0,
    input logic fag_ftq_final_valid,
    // The final prediction reaches the entry through the recovery cut, which
    // is applied together with its squash, so only the index, checkpoint and
    // metadata are taken here
    /* verilator lint_off UNUSEDSIGNAL */
    input lth_ftq_final_t fag_ftq_final,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic fag_ftq_final_hit,
    output logic ftq_fag_restore_valid,
    output lth_ckpt_t ftq_fag_restore_ckpt,
    output logic ftq_fag_restore_error,
    output logic ftq_predecode_cut_fetched,

    // I-cache
    output logic ftq_icache_req_valid_f0,
    output lth_fetch_req_t ftq_icache_req_f0,
    input logic icache_ftq_req_ready_f0,
    input logic icache_ftq_oldest_valid,
    input lth_ftq_ptr_t icache_ftq_oldest_ptr,
    output logic ftq_uc_req_guess_u0,
    output logic ftq_icache_prefetch_valid,
    output logic [VA_W-1:0] ftq_icache_prefetch_va,
    input logic icache_ftq_prefetch_ready,

    // Predecode
    input logic predecode_ftq_info_valid_f4,
    input lth_block_info_t predecode_ftq_info_f4,

    // Micro-op queue address table
    input logic [FTQ_IDX_W-1:0] uq_ftq_addr_idx_q[RENAME_WIDTH],
    output lth_ftq_addr_t ftq_uq_addr_q[RENAME_WIDTH],
    output logic [XLEN-1:0] ftq_uq_fault_pc,

    // Predictor update
    output logic ftq_pred_update_valid,
    output lth_pred_update_t ftq_pred_update,

    // Register bank
    input lth_inject_t ras_ftq_inject,
    output logic ftq_ras_inject_done,
    output logic ftq_ras_err_valid,
    output lth_err_report_t ftq_ras_err
);

  localparam int unsigned IDX_W = $clog2(DEPTH);
  localparam int unsigned INJECT_W = $bits(lth_inject_t) - $bits(lth_array_e) - 1;

  // Queue pointer with a wrap bit above the index
  typedef logic [IDX_W:0] ptr_t;

  function automatic ptr_t to_ptr(lth_ftq_ptr_t ptr);
    return {ptr.wrap, ptr.idx[IDX_W-1:0]};
  endfunction

  function automatic lth_ftq_ptr_t from_ptr(ptr_t ptr);
    lth_ftq_ptr_t result;
    result.wrap = ptr[IDX_W];
    result.idx  = FTQ_IDX_W'(ptr[IDX_W-1:0]);
    return result;
  endfunction

  // Pointers
  ptr_t tail_q;
  ptr_t fetch_q;
  ptr_t prefetch_q;
  ptr_t head_q;
  ptr_t head_seen_q;
  ptr_t release_q;
  logic [BLOCK_OFFSET_W-1:0] begin_q;
  logic prefetch_second_q;

  // Entries
  logic [VA_W-1:0] start_q[DEPTH];
  lth_block_pred_t pred_q[DEPTH];
  lth_exc_e exc_q[DEPTH];
  logic [DEPTH-1:0] facts_valid_q;
  logic [DEPTH-1:0] mispredict_q;
  logic [DEPTH-1:0] guess_q;
  logic [BLOCK_OFFSET_W-1:0] mispredict_offset_q[DEPTH];
  logic [XLEN-1:0] fault_pc_q;

  // Distances from the oldest entry still held, which order every pointer
  ptr_t tail_age;
  ptr_t fetch_age;
  ptr_t cut_age;
  ptr_t tail_cut_age;
  ptr_t rewind_age;
  ptr_t prefetch_age;
  ptr_t prefetch_candidate_age;
  ptr_t fetch_next_age;
  ptr_t facts_age;

  // Cut and rewind
  ptr_t cut_ptr;
  logic [IDX_W-1:0] cut_idx;
  logic [BLOCK_OFFSET_W-1:0] cut_offset;
  logic [BLOCK_OFFSET_W-1:0] cut_end;
  logic cut_live;
  logic cut_extend;
  logic cut_reaches_fetch;
  logic fetch_past_cut;
  ptr_t tail_cut;
  ptr_t rewind_ptr;
  logic [BLOCK_OFFSET_W-1:0] rewind_offset;
  logic squash_now;

  // Allocation and fetch
  logic alloc_ready_q;
  ptr_t cut_next_ptr;
  logic cut_next_live;
  ptr_t tail_announced;
  logic alloc_room_next;
  ptr_t icache_oldest;
  logic icache_lapped;
  logic alloc;
  logic [IDX_W-1:0] alloc_idx;
  ptr_t tail_next;
  ptr_t fetch_base;
  logic [BLOCK_OFFSET_W-1:0] begin_base;
  logic [IDX_W-1:0] fetch_idx;
  logic fetch_held;
  logic fetch_bypass;
  logic fetch_fire;
  ptr_t fetch_next;
  logic [BLOCK_OFFSET_W-1:0] begin_next;

  // Prefetch
  logic [IDX_W-1:0] prefetch_idx;
  logic [VA_W-1:0] prefetch_start;
  logic prefetch_live;
  logic prefetch_fault;
  logic prefetch_crosses;
  logic prefetch_fire;
  logic prefetch_step;
  ptr_t prefetch_advanced;
  ptr_t prefetch_candidate;
  ptr_t prefetch_next;
  logic prefetch_second_next;

  // Commit, release and update
  ptr_t head_next;
  ptr_t release_next;
  logic update_issue;
  logic [IDX_W-1:0] release_idx;
  logic update_valid_q;
  logic [IDX_W-1:0] update_idx;

  // Predecode facts
  ptr_t facts_ptr;
  logic [IDX_W-1:0] facts_idx;
  logic facts_write;
  lth_ftq_facts_t facts_in;

  // Checkpoint restore
  logic restore_error_valid;
  logic [IDX_W-1:0] restore_error_idx;
  logic store_inject_done;

  // Parity of the address word, and what the reads find
  logic [DEPTH-1:0] start_parity_q;
  logic [DEPTH-1:0] pred_parity_q;
  logic [DEPTH-1:0] final_written_q;
  lth_ftq_addr_word_t alloc_word;
  logic fetch_start_fail;
  logic fetch_pred_fail;
  logic fetch_read_fail;
  lth_ftq_group_e fetch_read_group;
  logic [RENAME_WIDTH-1:0] queue_read_fail;
  lth_ftq_group_e queue_read_group[RENAME_WIDTH];
  logic [IDX_W-1:0] queue_read_idx[RENAME_WIDTH];
  logic [RENAME_WIDTH-1:0] queue_read_held;
  logic release_start_fail;
  logic release_pred_fail;
  logic release_read_fail;
  lth_ftq_group_e release_read_group;
  logic update_addr_fail_q;
  lth_ftq_group_e update_addr_group_q;
  logic update_meta_fail;
  logic update_skip;

  // Address at which fetch continues at the fetch pointer
  logic [VA_W-1:0] continue_va_q;
  logic continue_known_q;
  logic [IDX_W-1:0] move_idx;
  logic [BLOCK_OFFSET_W-1:0] move_offset;
  logic move_start_fail;
  logic move_scrub;
  logic [VA_W-1:0] move_start;
  lth_exc_e move_exc;

  // Injection
  logic inject_addr_arm;
  logic inject_final_arm;
  logic [INJECT_W-1:0] inject_word_bit;

  assign tail_age = tail_q - release_q;
  assign fetch_age = fetch_q - release_q;
  assign cut_age = cut_ptr - release_q;
  assign tail_cut_age = tail_cut - release_q;
  assign rewind_age = rewind_ptr - release_q;
  assign prefetch_age = prefetch_q - release_q;
  assign prefetch_candidate_age = prefetch_candidate - release_q;
  assign fetch_next_age = fetch_next - release_q;
  assign facts_age = facts_ptr - release_q;

  // Cut: the entry keeps its bytes below the cut offset, younger entries go,
  // and an entry left empty is reused
  assign cut_ptr = to_ptr(recovery_ftq_cut_pos.ptr);
  assign cut_idx = cut_ptr[IDX_W-1:0];
  assign cut_offset = recovery_ftq_cut_pos.offset;
  assign cut_live = recovery_ftq_cut_valid && (cut_age < tail_age);
  assign cut_end = recovery_ftq_cut_pred_valid ? recovery_ftq_cut_pred.end_offset : cut_offset;
  assign cut_extend = cut_end > cut_offset;
  assign cut_reaches_fetch = cut_live && (fetch_age >= cut_age);
  assign fetch_past_cut = cut_live &&
      ((fetch_age > cut_age) || ((fetch_q == cut_ptr) && (cut_offset <= begin_q)));

  // Whether any line access of the cut entry can still be on its way
  assign ftq_predecode_cut_fetched = !cut_live || (fetch_age > cut_age) ||
      ((fetch_q == cut_ptr) && (begin_q != '0));

  always_comb begin
    tail_cut = tail_q;
    if (cut_live) begin
      tail_cut = (cut_offset == '0) ? cut_ptr : cut_ptr + 1'b1;
    end
  end

  assign rewind_ptr = to_ptr(recovery_ftq_rewind_pos.ptr);
  assign rewind_offset = recovery_ftq_rewind_pos.offset;
  assign squash_now = cut_live || recovery_ftq_rewind_valid;

  // Fetch pointer after the cut or rewind. A fetch pointer at the cut entry
  // whose remaining bytes all lie past the cut moves on; an extended entry
  // is fetched again from the old end. A rewind names the next micro-op not
  // yet delivered, or the tail when every held entry was delivered.
  always_comb begin
    fetch_base = fetch_q;
    begin_base = begin_q;
    if (fetch_past_cut) begin
      if (cut_extend) begin
        fetch_base = cut_ptr;
        begin_base = cut_offset;
      end else begin
        fetch_base = tail_cut;
        begin_base = '0;
      end
    end
    if (recovery_ftq_rewind_valid) begin
      if (rewind_age >= tail_cut_age) begin
        fetch_base = tail_cut;
        begin_base = '0;
      end else begin
        fetch_base = rewind_ptr;
        begin_base = rewind_offset;
      end
    end
  end

  // Allocation at the tail left by the cut. The ready is registered from
  // the pointers this cycle leaves and the cut that recovery has chosen for
  // the next cycle, so it is exact and the entries a cut frees are offered
  // in the cut's own cycle.
  assign ftq_fag_alloc_ptr = from_ptr(tail_cut);
  assign ftq_fag_alloc_ready = alloc_ready_q;

  assign cut_next_ptr = to_ptr(recovery_ftq_cut_next_pos.ptr);
  assign cut_next_live = recovery_ftq_cut_next_valid &&
      (ptr_t'(cut_next_ptr - release_next) < ptr_t'(tail_next - release_next));

  always_comb begin
    tail_announced = tail_next;
    if (cut_next_live) begin
      tail_announced = (recovery_ftq_cut_next_pos.offset == '0) ? cut_next_ptr :
          cut_next_ptr + 1'b1;
    end
  end

  assign alloc_room_next = ptr_t'(tail_announced - release_next) < ptr_t'(DEPTH);

  // Hold allocation while the I-cache still holds a block of this index
  // from the last lap. A micro-op cache hit can be committed and released
  // while a miss keeps its first I-cache access waiting, and a new block at
  // that index would turn every age compare against the old pointer around.
  // The I-cache's oldest block only gets younger, and a block it takes in
  // this cycle is never older than the released entries, so the check
  // against this cycle's oldest block holds for the next one.
  assign icache_oldest = to_ptr(icache_ftq_oldest_ptr);
  assign icache_lapped = icache_ftq_oldest_valid &&
      (ptr_t'(tail_announced - icache_oldest) == ptr_t'(DEPTH));

  assign alloc = fag_ftq_alloc_valid_p0;
  assign alloc_idx = tail_cut[IDX_W-1:0];
  assign tail_next = alloc ? tail_cut + 1'b1 : tail_cut;

  // f0: the entry at the fetch pointer, or the block being written when the
  // fetch queue is empty. In a cut or rewind cycle only an entry older than
  // the cut, or the first new block, is presented.
  assign fetch_idx = fetch_q[IDX_W-1:0];
  assign fetch_held = !recovery_ftq_rewind_valid && !cut_reaches_fetch && (fetch_age < tail_age);
  assign fetch_bypass = alloc && !recovery_ftq_rewind_valid && (fetch_base == tail_cut);

  always_comb begin
    ftq_icache_req_f0.ptr = from_ptr(fetch_q);
    ftq_icache_req_f0.start_va = start_q[fetch_idx];
    ftq_icache_req_f0.begin_offset = begin_q;
    ftq_icache_req_f0.pred = pred_q[fetch_idx];
    ftq_icache_req_f0.addr_exc = exc_q[fetch_idx];
    if (fetch_bypass) begin
      ftq_icache_req_f0.ptr = from_ptr(tail_cut);
      ftq_icache_req_f0.start_va = fag_ftq_alloc_p0.start_va;
      ftq_icache_req_f0.begin_offset = '0;
      ftq_icache_req_f0.pred = fag_ftq_alloc_p0.pred;
      ftq_icache_req_f0.addr_exc = fag_ftq_alloc_p0.addr_exc;
    end
  end

  assign ftq_uc_req_guess_u0 = fetch_bypass ? fag_ftq_guess_p0 : guess_q[fetch_idx];

  // A held entry that fails its check is not presented. Recovery restarts it
  // from the continue address once that is known.
  assign fetch_start_fail = start_parity_q[fetch_idx] != ftq_start_parity(
      start_q[fetch_idx], exc_q[fetch_idx]
  );
  assign fetch_pred_fail = pred_parity_q[fetch_idx] != ftq_pred_parity(pred_q[fetch_idx]);
  assign fetch_read_fail = fetch_start_fail || fetch_pred_fail;
  assign fetch_read_group = fetch_start_fail ? FTQ_GROUP_START : FTQ_GROUP_PRED;

  assign ftq_recovery_read_error_valid = fetch_held && fetch_read_fail && continue_known_q;
  assign ftq_recovery_read_error_pos.ptr = from_ptr(fetch_q);
  assign ftq_recovery_read_error_pos.offset = begin_q;

  // From offset 0 the entry is dropped and prediction restarts at the continue
  // address. Part of a block already went to rename when fetch reads it from
  // inside, so the entry must end where predecode will mark its end. It gets a
  // not-taken guess to the window end and the rest of it is fetched again.
  always_comb begin
    ftq_recovery_read_error_pred.end_offset = '0;
    ftq_recovery_read_error_pred.taken = 1'b0;
    ftq_recovery_read_error_pred.br_type = BR_NONE;
    ftq_recovery_read_error_pred.next_va = continue_va_q;
    if (begin_q != '0) begin
      ftq_recovery_read_error_pred.end_offset = (begin_q >= BLOCK_OFFSET_W'(BLOCK_WINDOW_BYTES)) ?
          BLOCK_OFFSET_W'(BLOCK_WINDOW_BYTES + 2) : BLOCK_OFFSET_W'(BLOCK_WINDOW_BYTES);
      ftq_recovery_read_error_pred.next_va = continue_va_q +
          VA_W'(ftq_recovery_read_error_pred.end_offset - begin_q);
    end
  end

  assign ftq_icache_req_valid_f0 = (fetch_held && !fetch_read_fail) || fetch_bypass;
  assign fetch_fire = ftq_icache_req_valid_f0 && icache_ftq_req_ready_f0;
  assign fetch_next = fetch_fire ? fetch_base + 1'b1 : fetch_base;
  assign begin_next = fetch_fire ? '0 : begin_base;

  // Prefetch: each entry's start line, and the next line when the block
  // crosses it. Fault blocks are skipped.
  assign prefetch_idx = prefetch_q[IDX_W-1:0];
  assign prefetch_start = start_q[prefetch_idx];
  assign prefetch_live = !squash_now && (prefetch_age < tail_age);
  assign prefetch_fault = exc_q[prefetch_idx] != EXC_NONE;
  assign prefetch_crosses = ({1'b0, prefetch_start[LINE_OFFSET_W-1:0]} +
                             (LINE_OFFSET_W + 1)'(pred_q[prefetch_idx].end_offset)) >
      (LINE_OFFSET_W + 1)'(LINE_BYTES);

  assign ftq_icache_prefetch_valid = prefetch_live && !prefetch_fault;
  assign ftq_icache_prefetch_va = prefetch_second_q ?
      {prefetch_start[VA_W-1:LINE_OFFSET_W] + 1'b1, {LINE_OFFSET_W{1'b0}}} : prefetch_start;
  assign prefetch_fire = ftq_icache_prefetch_valid && icache_ftq_prefetch_ready;
  assign prefetch_step = prefetch_live &&
      (prefetch_fault || (prefetch_fire && (prefetch_second_q || !prefetch_crosses)));
  assign prefetch_advanced = prefetch_step ? prefetch_q + 1'b1 : prefetch_q;
  assign prefetch_candidate = squash_now ? fetch_base : prefetch_advanced;

  // The prefetch pointer never falls behind the fetch pointer
  always_comb begin
    prefetch_next = prefetch_candidate;
    prefetch_second_next = prefetch_second_q;
    if (squash_now || prefetch_step) begin
      prefetch_second_next = 1'b0;
    end else if (prefetch_fire) begin
      prefetch_second_next = 1'b1;
    end
    if (prefetch_candidate_age < fetch_next_age) begin
      prefetch_next = fetch_next;
      prefetch_second_next = 1'b0;
    end
  end

  // Commit and release. An entry is read out for its update one cycle after
  // the head passed it, so that a cut from a redirect presented with the
  // commit has reached the entry first.
  // A commit with no entry held is a back-end error; it is ignored so the
  // pointers stay consistent, and the checker flags it
  assign head_next = (recovery_ftq_commit_valid && (ptr_t'(head_q - release_q) < tail_age)) ?
      head_q + 1'b1 : head_q;
  assign update_issue = release_q != head_seen_q;
  assign release_next = update_issue ? release_q + 1'b1 : release_q;
  assign release_idx = release_q[IDX_W-1:0];
  assign ftq_recovery_head = from_ptr(head_q);

  // Continue address and the second copy of the start
  assign move_idx = recovery_ftq_rewind_valid ? rewind_ptr[IDX_W-1:0] : cut_idx;
  assign move_offset = recovery_ftq_rewind_valid ? rewind_offset : cut_offset;
  assign move_start_fail = start_parity_q[move_idx] != ftq_start_parity(
      start_q[move_idx], exc_q[move_idx]
  );

  lth_ftq_continue #(
      .DEPTH(DEPTH)
  ) u_continue (
      .clk               (clk),
      .rst_n             (rst_n),
      .alloc             (alloc),
      .alloc_idx         (alloc_idx),
      .alloc_start       (fag_ftq_alloc_p0.start_va),
      .alloc_exc         (fag_ftq_alloc_p0.addr_exc),
      .fetch_fire        (fetch_fire),
      .fetch_next_va     (ftq_icache_req_f0.pred.next_va),
      .rewind_valid      (recovery_ftq_rewind_valid),
      .rewind_to_tail    (rewind_age >= tail_cut_age),
      .fetch_past_cut    (fetch_past_cut),
      .cut_extend        (cut_extend),
      .restart_into_empty(recovery_ftq_cut_valid && !cut_live && (fetch_age == tail_age)),
      .restart_va        (recovery_ftq_restart_va),
      .move_idx          (move_idx),
      .move_offset       (move_offset),
      .stored_start      (start_q[move_idx]),
      .stored_exc        (exc_q[move_idx]),
      .stored_start_fail (move_start_fail),
      .queue_start_valid (recovery_ftq_queue_start_valid),
      .queue_start       (recovery_ftq_queue_start),
      .continue_va_q     (continue_va_q),
      .continue_known_q  (continue_known_q),
      .move_scrub        (move_scrub),
      .move_start        (move_start),
      .move_exc          (move_exc)
  );

  // Ready rises the cycle after reset ends
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      alloc_ready_q <= 1'b0;
    end else begin
      alloc_ready_q <= alloc_room_next && !icache_lapped;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tail_q <= '0;
      fetch_q <= '0;
      begin_q <= '0;
      prefetch_q <= '0;
      prefetch_second_q <= 1'b0;
      head_q <= '0;
      head_seen_q <= '0;
      release_q <= '0;
    end else begin
      tail_q <= tail_next;
      fetch_q <= fetch_next;
      begin_q <= begin_next;
      prefetch_q <= prefetch_next;
      prefetch_second_q <= prefetch_second_next;
      head_q <= head_next;
      head_seen_q <= head_q;
      release_q <= release_next;
    end
  end

  // Predecode facts of a held entry. Facts of an entry dropped in this cycle
  // may still be written, because its next allocation clears them.
  assign facts_ptr = to_ptr(predecode_ftq_info_f4.ptr);
  assign facts_idx = facts_ptr[IDX_W-1:0];
  assign facts_write = predecode_ftq_info_valid_f4 && (facts_age < tail_age);

  assign facts_in.end_offset = predecode_ftq_info_f4.end_offset;
  assign facts_in.cond_mask = predecode_ftq_info_f4.cond_mask;
  assign facts_in.last_br_type = predecode_ftq_info_f4.last_br_type;
  assign facts_in.last_br_offset = predecode_ftq_info_f4.last_br_offset;
  assign facts_in.last_br_target = predecode_ftq_info_f4.last_br_target;

  // Address word written at allocation, with an armed flip
  always_comb begin
    alloc_word.start_va = fag_ftq_alloc_p0.start_va;
    alloc_word.exc = fag_ftq_alloc_p0.addr_exc;
    alloc_word.start_parity =
        ftq_start_parity(fag_ftq_alloc_p0.start_va, fag_ftq_alloc_p0.addr_exc);
    alloc_word.pred = fag_ftq_alloc_p0.pred;
    alloc_word.pred_parity = ftq_pred_parity(fag_ftq_alloc_p0.pred);
    if (inject_addr_arm) begin
      alloc_word = alloc_word ^ (FTQ_ADDR_WORD_W'(1) << inject_word_bit);
    end
  end

  // Entry fields
  always_ff @(posedge clk) begin
    for (int e = 0; e < DEPTH; e++) begin
      if (alloc && (alloc_idx == IDX_W'(e))) begin
        start_q[e] <= alloc_word.start_va;
        pred_q[e]  <= alloc_word.pred;
        exc_q[e]   <= alloc_word.exc;
      end else if (cut_live && (cut_idx == IDX_W'(e))) begin
        if (recovery_ftq_cut_pred_valid) begin
          pred_q[e] <= recovery_ftq_cut_pred;
        end else begin
          pred_q[e].end_offset <= cut_offset;
        end
      end
      if (move_scrub && (move_idx == IDX_W'(e))) begin
        start_q[e] <= move_start;
        exc_q[e]   <= move_exc;
      end
      if (cut_live && recovery_ftq_mispredict_valid && (cut_idx == IDX_W'(e))) begin
        mispredict_offset_q[e] <= recovery_ftq_mispredict_offset;
      end
    end
  end

  // A cut that only moves the end updates the parity from the two ends, so an
  // error elsewhere in the prediction is kept
  always_ff @(posedge clk) begin
    for (int e = 0; e < DEPTH; e++) begin
      if (move_scrub && (move_idx == IDX_W'(e))) begin
        start_parity_q[e] <= ftq_start_parity(move_start, move_exc);
      end
      if (alloc && (alloc_idx == IDX_W'(e))) begin
        start_parity_q[e] <= alloc_word.start_parity;
        pred_parity_q[e]  <= alloc_word.pred_parity;
      end else if (cut_live && (cut_idx == IDX_W'(e))) begin
        if (recovery_ftq_cut_pred_valid) begin
          pred_parity_q[e] <= ftq_pred_parity(recovery_ftq_cut_pred);
        end else begin
          pred_parity_q[e] <= pred_parity_q[e] ^ (^pred_q[e].end_offset) ^ (^cut_offset);
        end
      end
    end
  end

  // Checkpoint and metadata are checked only once p2 or p3 wrote them, and
  // only until the entry is released
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      final_written_q <= '0;
    end else begin
      for (int e = 0; e < DEPTH; e++) begin
        if ((alloc && (alloc_idx == IDX_W'(e))) || (update_issue && (release_idx == IDX_W'(e)))) begin
          final_written_q[e] <= 1'b0;
        end else if (fag_ftq_final_valid && (fag_ftq_final.ptr.idx[IDX_W-1:0] == IDX_W'(e))) begin
          final_written_q[e] <= 1'b1;
        end
      end
    end
  end

  // Guess flag. It needs no parity: a wrong flag costs a micro-op cache miss
  // or a block check that the fetch path makes anyway.
  always_ff @(posedge clk) begin
    for (int e = 0; e < DEPTH; e++) begin
      if (alloc && (alloc_idx == IDX_W'(e))) begin
        guess_q[e] <= fag_ftq_guess_p0;
      end else if (fag_ftq_final_valid && fag_ftq_final_hit &&
                   (fag_ftq_final.ptr.idx[IDX_W-1:0] == IDX_W'(e))) begin
        guess_q[e] <= 1'b0;
      end
    end
  end

  // A later cut at or before the mispredicted instruction removes the record
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      facts_valid_q <= '0;
      mispredict_q  <= '0;
    end else begin
      for (int e = 0; e < DEPTH; e++) begin
        if (alloc && (alloc_idx == IDX_W'(e))) begin
          facts_valid_q[e] <= 1'b0;
          mispredict_q[e]  <= 1'b0;
        end else begin
          if (facts_write && (facts_idx == IDX_W'(e))) begin
            facts_valid_q[e] <= 1'b1;
          end
          if (cut_live && (cut_idx == IDX_W'(e))) begin
            if (recovery_ftq_mispredict_valid) begin
              mispredict_q[e] <= 1'b1;
            end else if (cut_offset <= mispredict_offset_q[e]) begin
              mispredict_q[e] <= 1'b0;
            end
          end
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (alloc && (fag_ftq_alloc_p0.addr_exc != EXC_NONE)) begin
      fault_pc_q <= fag_ftq_fault_pc_p0;
    end
  end

  lth_ftq_queue_table #(
      .DEPTH(DEPTH)
  ) u_queue_table (
      .uq_ftq_addr_idx_q(uq_ftq_addr_idx_q),
      .ftq_uq_addr_q    (ftq_uq_addr_q),
      .start_q          (start_q),
      .pred_q           (pred_q),
      .exc_q            (exc_q),
      .start_parity_q   (start_parity_q),
      .pred_parity_q    (pred_parity_q),
      .cut_pred_valid   (recovery_ftq_cut_valid && recovery_ftq_cut_pred_valid),
      .cut_idx          (cut_idx),
      .cut_pred         (recovery_ftq_cut_pred),
      .release_idx      (release_idx),
      .tail_age         (tail_age),
      .queue_read_fail  (queue_read_fail),
      .queue_read_group (queue_read_group),
      .queue_read_idx   (queue_read_idx),
      .queue_read_held  (queue_read_held)
  );

  assign ftq_uq_fault_pc = fault_pc_q;

  // Checkpoint restore, facts and the predictor update
  lth_ftq_update #(
      .DEPTH(DEPTH)
  ) u_update (
      .clk                      (clk),
      .rst_n                    (rst_n),
      .final_valid              (fag_ftq_final_valid),
      .final_idx                (fag_ftq_final.ptr.idx[IDX_W-1:0]),
      .final_ckpt               (fag_ftq_final.ckpt),
      .final_meta               (fag_ftq_final.meta),
      .final_written_q          (final_written_q),
      .inject_final_arm         (inject_final_arm),
      .inject_word_bit          (inject_word_bit),
      .store_inject_done        (store_inject_done),
      .facts_write              (facts_write),
      .facts_idx                (facts_idx),
      .facts_in                 (facts_in),
      .restore_valid            (recovery_ftq_restore_valid),
      .restore_idx              (recovery_ftq_restore_idx[IDX_W-1:0]),
      .ftq_fag_restore_valid    (ftq_fag_restore_valid),
      .ftq_fag_restore_ckpt     (ftq_fag_restore_ckpt),
      .ftq_fag_restore_error    (ftq_fag_restore_error),
      .restore_error_valid      (restore_error_valid),
      .restore_error_idx        (restore_error_idx),
      .update_issue             (update_issue),
      .release_q                (release_q),
      .release_idx              (release_idx),
      .release_start            (start_q[release_idx]),
      .release_pred             (pred_q[release_idx]),
      .release_facts_valid      (facts_valid_q[release_idx]),
      .release_mispredict       (mispredict_q[release_idx]),
      .release_mispredict_offset(mispredict_offset_q[release_idx]),
      .release_read_fail        (release_read_fail),
      .release_read_group       (release_read_group),
      .update_valid_q           (update_valid_q),
      .update_idx               (update_idx),
      .update_addr_fail_q       (update_addr_fail_q),
      .update_addr_group_q      (update_addr_group_q),
      .update_meta_fail         (update_meta_fail),
      .ftq_pred_update          (ftq_pred_update)
  );

  // An entry that fails any check sends no update
  assign release_start_fail = start_parity_q[release_idx] != ftq_start_parity(
      start_q[release_idx], exc_q[release_idx]
  );
  assign release_pred_fail = pred_parity_q[release_idx] != ftq_pred_parity(pred_q[release_idx]);
  assign release_read_fail = release_start_fail || release_pred_fail;
  assign release_read_group = release_start_fail ? FTQ_GROUP_START : FTQ_GROUP_PRED;
  assign update_skip = update_addr_fail_q || update_meta_fail;

  assign ftq_pred_update_valid = update_valid_q && !update_skip;

`ifndef SYNTHESIS
  // Testbench backdoor that flips one bit of an entry's address word,
  // numbered as for injection
  function automatic void backdoor_flip(input int unsigned row, input int unsigned bit_index);
    lth_ftq_addr_word_t word;
    if ((row >= DEPTH) || (bit_index >= FTQ_ADDR_WORD_W)) begin
      return;
    end
    word.start_va = start_q[row];
    word.exc = exc_q[row];
    word.start_parity = start_parity_q[row];
    word.pred = pred_q[row];
    word.pred_parity = pred_parity_q[row];
    word[bit_index] = ~word[bit_index];
    start_q[row] = word.start_va;
    exc_q[row] = word.exc;
    start_parity_q[row] = word.start_parity;
    pred_q[row] = word.pred;
    pred_parity_q[row] = word.pred_parity;
  endfunction
`endif

  // Error reports and injection
  lth_ftq_errors #(
      .DEPTH(DEPTH)
  ) u_errors (
      .clk                (clk),
      .rst_n              (rst_n),
      .alloc              (alloc),
      .alloc_idx          (alloc_idx),
      .final_write        (fag_ftq_final_valid),
      .update_error_valid (update_valid_q && update_skip),
      .update_error_idx   (update_idx),
      .update_error_group (update_addr_fail_q ? update_addr_group_q : FTQ_GROUP_META),
      .restore_error_valid(restore_error_valid),
      .restore_error_idx  (restore_error_idx),
      .fetch_error_valid  ((fetch_held && fetch_read_fail) || move_scrub),
      .fetch_error_idx    (move_scrub ? move_idx : fetch_idx),
      .fetch_error_group  (move_scrub ? FTQ_GROUP_START : fetch_read_group),
      .queue_error_valid  (queue_read_fail & queue_read_held),
      .queue_error_idx    (queue_read_idx),
      .queue_error_group  (queue_read_group),
      .ras_ftq_inject     (ras_ftq_inject),
      .store_inject_done  (store_inject_done),
      .inject_addr_arm    (inject_addr_arm),
      .inject_final_arm   (inject_final_arm),
      .inject_word_bit    (inject_word_bit),
      .ftq_ras_err_valid  (ftq_ras_err_valid),
      .ftq_ras_err        (ftq_ras_err),
      .ftq_ras_inject_done(ftq_ras_inject_done)
  );

endmodule
