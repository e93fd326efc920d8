// Fetch target queue
//
// Blocks are written at the tail by p0, handed to the I-cache from the fetch
// pointer, offered for prefetch from the prefetch pointer, and committed at
// the head. A committed entry is released a few cycles later, when its
// predictor update has been read out, so the tail may only reuse released
// entries. Recovery cuts the queue at a squash point (the cut entry keeps the
// bytes before the squash offset) or rewinds only the fetch pointer.
// Start address and prediction carry parity in the entry flops, checked on
// every read. A failing entry is never fetched, and recovery restarts it from
// the address the block before it gave.
module lth_ftq
  import lth_pkg::*;
  import lth_ftq_pkg::*;
#(
    parameter int unsigned DEPTH = FTQ_DEPTH,
    // Blocks handed to fetch whose start is kept, enough for the reach of an
    // extension by p2, p3 or predecode
    parameter int unsigned FETCH_HISTORY = 8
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
  localparam int unsigned CKPT_W = $bits(lth_ckpt_t);
  localparam int unsigned META_W = CKPT_W + PRED_META_W;
  localparam int unsigned INJECT_W = $bits(lth_inject_t) - $bits(lth_array_e) - 1;
  localparam int unsigned META_SLICE_W = FTQ_META_SLICE_W;
  localparam int unsigned META_SLICES = (META_W + META_SLICE_W - 1) / META_SLICE_W;
  localparam int unsigned CKPT_SLICES = (CKPT_W + META_SLICE_W - 1) / META_SLICE_W;

  // Queue pointer with a wrap bit above the index
  typedef logic [IDX_W:0] ptr_t;

  // Block facts from predecode, without the pointer
  typedef struct packed {
    logic [BLOCK_OFFSET_W-1:0] end_offset;
    logic [BLOCK_HALFWORDS-1:0] cond_mask;
    lth_br_type_e last_br_type;
    logic [BLOCK_OFFSET_W-1:0] last_br_offset;
    logic [VA_W-1:0] last_br_target;
  } block_facts_t;

  function automatic ptr_t to_ptr(lth_ftq_ptr_t ptr);
    return {ptr.wrap, ptr.idx[IDX_W-1:0]};
  endfunction

  function automatic lth_ftq_ptr_t from_ptr(ptr_t ptr);
    lth_ftq_ptr_t result;
    result.wrap = ptr[IDX_W];
    result.idx  = FTQ_IDX_W'(ptr[IDX_W-1:0]);
    return result;
  endfunction

  // Even parity of the two groups of the address word
  function automatic logic start_parity(logic [VA_W-1:0] start_va, lth_exc_e exc);
    return ^{exc, start_va};
  endfunction

  function automatic logic pred_parity(lth_block_pred_t pred);
    return ^pred;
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
  block_facts_t facts_q[DEPTH];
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
  logic alloc_open_q;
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
  ptr_t update_ptr_q;
  logic [VA_W-1:0] update_start_q;
  lth_block_pred_t update_pred_q;
  logic update_facts_valid_q;
  block_facts_t update_facts_q;
  logic update_mispredict_q;
  logic [BLOCK_OFFSET_W-1:0] update_mispredict_offset_q;

  // Predecode facts
  ptr_t facts_ptr;
  logic [IDX_W-1:0] facts_idx;
  logic facts_write;
  block_facts_t facts_in;

  // Checkpoint and metadata stores
  logic [META_W-1:0] meta_rd_data;
  logic [CKPT_W-1:0] ckpt_rd_data;
  logic restore_valid_q;
  logic [IDX_W-1:0] restore_idx_q;
  logic meta_inject_done;
  logic ckpt_inject_done;
  logic [META_SLICES-1:0] meta_parity_error;
  logic [CKPT_SLICES-1:0] ckpt_parity_error;

  // Parity of the address word, and what the reads find
  logic [DEPTH-1:0] start_parity_q;
  logic [DEPTH-1:0] pred_parity_q;
  logic [DEPTH-1:0] final_written_q;
  logic [DEPTH-1:0] linked_q;
  logic [IDX_W-1:0] alloc_prev_idx;
  logic [VA_W-1:0] alloc_prev_next_va;
  logic alloc_prev_pass;
  logic alloc_linked;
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
  logic update_written_q;
  logic update_meta_fail;
  logic update_skip;

  // Address at which fetch continues at the fetch pointer
  logic [VA_W-1:0] continue_va_q;
  logic continue_known_q;
  ptr_t move_ptr;
  logic [IDX_W-1:0] move_idx;
  logic [BLOCK_OFFSET_W-1:0] move_offset;
  logic move_start_fail;
  logic [IDX_W-1:0] move_prev_idx;
  logic move_link_valid;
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

  // Allocation at the tail left by the cut
  assign ftq_fag_alloc_ptr = from_ptr(tail_cut);
  assign ftq_fag_alloc_ready = alloc_open_q && (tail_cut_age < ptr_t'(DEPTH)) && !icache_lapped;

  // Hold allocation while the I-cache still holds a block of this index
  // from the last lap. A micro-op cache hit can be committed and released
  // while a miss keeps its first I-cache access waiting, and a new block at
  // that index would turn every age compare against the old pointer around.
  assign icache_oldest = to_ptr(icache_ftq_oldest_ptr);
  assign icache_lapped = icache_ftq_oldest_valid &&
      (ptr_t'(tail_cut - icache_oldest) == ptr_t'(DEPTH));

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
  assign fetch_start_fail = start_parity_q[fetch_idx] != start_parity(
      start_q[fetch_idx], exc_q[fetch_idx]
  );
  assign fetch_pred_fail = pred_parity_q[fetch_idx] != pred_parity(pred_q[fetch_idx]);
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

  // Continue address and the copy of the start of recent fetches
  assign move_ptr = recovery_ftq_rewind_valid ? rewind_ptr : cut_ptr;
  assign move_idx = move_ptr[IDX_W-1:0];
  assign move_offset = recovery_ftq_rewind_valid ? rewind_offset : cut_offset;
  assign move_start_fail = start_parity_q[move_idx] != start_parity(
      start_q[move_idx], exc_q[move_idx]
  );

  // The block before a linked entry says where it starts while it is held
  assign move_prev_idx = move_idx - 1'b1;
  assign move_link_valid = linked_q[move_idx] && (move_ptr != release_q) &&
      (move_offset != '0) && (pred_parity_q[move_prev_idx] == pred_parity(
      pred_q[move_prev_idx]
  ));

  lth_ftq_continue #(
      .DEPTH  (DEPTH),
      .HISTORY(FETCH_HISTORY)
  ) u_continue (
      .clk               (clk),
      .rst_n             (rst_n),
      .fetch_fire        (fetch_fire),
      .fetch_ptr         (ftq_icache_req_f0.ptr),
      .fetch_start       (ftq_icache_req_f0.start_va),
      .fetch_exc         (ftq_icache_req_f0.addr_exc),
      .fetch_next_va     (ftq_icache_req_f0.pred.next_va),
      .rewind_valid      (recovery_ftq_rewind_valid),
      .rewind_to_tail    (rewind_age >= tail_cut_age),
      .fetch_past_cut    (fetch_past_cut),
      .cut_extend        (cut_extend),
      .restart_into_empty(recovery_ftq_cut_valid && !cut_live && (fetch_age == tail_age)),
      .restart_va        (recovery_ftq_restart_va),
      .move_ptr          (move_ptr),
      .move_offset       (move_offset),
      .stored_start      (start_q[move_idx]),
      .stored_exc        (exc_q[move_idx]),
      .stored_start_fail (move_start_fail),
      .link_valid        (move_link_valid),
      .link_start        (pred_q[move_prev_idx].next_va),
      .queue_start_valid (recovery_ftq_queue_start_valid),
      .queue_start       (recovery_ftq_queue_start),
      .cut_live          (cut_live),
      .release_q         (release_q),
      .tail_cut_age      (tail_cut_age),
      .continue_va_q     (continue_va_q),
      .continue_known_q  (continue_known_q),
      .move_scrub        (move_scrub),
      .move_start        (move_start),
      .move_exc          (move_exc)
  );

  // Ready rises the cycle after reset ends
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      alloc_open_q <= 1'b0;
    end else begin
      alloc_open_q <= 1'b1;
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
    alloc_word.start_parity = start_parity(fag_ftq_alloc_p0.start_va, fag_ftq_alloc_p0.addr_exc);
    alloc_word.pred = fag_ftq_alloc_p0.pred;
    alloc_word.pred_parity = pred_parity(fag_ftq_alloc_p0.pred);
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
      if (facts_write && (facts_idx == IDX_W'(e))) begin
        facts_q[e] <= facts_in;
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
        start_parity_q[e] <= start_parity(move_start, move_exc);
      end
      if (alloc && (alloc_idx == IDX_W'(e))) begin
        start_parity_q[e] <= alloc_word.start_parity;
        pred_parity_q[e]  <= alloc_word.pred_parity;
      end else if (cut_live && (cut_idx == IDX_W'(e))) begin
        if (recovery_ftq_cut_pred_valid) begin
          pred_parity_q[e] <= pred_parity(recovery_ftq_cut_pred);
        end else begin
          pred_parity_q[e] <= pred_parity_q[e] ^ (^pred_q[e].end_offset) ^ (^cut_offset);
        end
      end
    end
  end

  // An allocation is linked when the held block before it, passing its check,
  // says it continues at this start. Any later change of that prediction is a
  // cut that drops this entry too.
  assign alloc_prev_idx = alloc_idx - 1'b1;

  always_comb begin
    alloc_prev_next_va = pred_q[alloc_prev_idx].next_va;
    alloc_prev_pass = pred_parity_q[alloc_prev_idx] == pred_parity(pred_q[alloc_prev_idx]);
    if (cut_live && (cut_idx == alloc_prev_idx) && recovery_ftq_cut_pred_valid) begin
      alloc_prev_next_va = recovery_ftq_cut_pred.next_va;
      alloc_prev_pass = 1'b1;
    end
  end

  assign alloc_linked = (tail_cut_age != '0) && alloc_prev_pass &&
      (alloc_prev_next_va == fag_ftq_alloc_p0.start_va);

  always_ff @(posedge clk) begin
    if (alloc) begin
      linked_q[alloc_idx] <= alloc_linked;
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

  // Address table for the micro-op queue. The queue forms PCs a cycle before
  // rename sees them, so a cut passes its new prediction on in its own cycle.
  // A prediction being replaced by the cut is not checked.
  always_comb begin
    for (int k = 0; k < RENAME_WIDTH; k++) begin
      logic [IDX_W-1:0] idx;
      logic start_fail;
      logic pred_fail;
      idx = uq_ftq_addr_idx_q[k][IDX_W-1:0];
      start_fail = start_parity_q[idx] != start_parity(start_q[idx], exc_q[idx]);
      pred_fail = pred_parity_q[idx] != pred_parity(pred_q[idx]);
      ftq_uq_addr_q[k].start_va = start_q[idx];
      ftq_uq_addr_q[k].end_offset = pred_q[idx].end_offset;
      ftq_uq_addr_q[k].taken = pred_q[idx].taken;
      ftq_uq_addr_q[k].next_va = pred_q[idx].next_va;
      ftq_uq_addr_q[k].addr_fault = exc_q[idx] != EXC_NONE;
      if (recovery_ftq_cut_valid && recovery_ftq_cut_pred_valid && (cut_idx == idx)) begin
        ftq_uq_addr_q[k].end_offset = recovery_ftq_cut_pred.end_offset;
        ftq_uq_addr_q[k].taken = recovery_ftq_cut_pred.taken;
        ftq_uq_addr_q[k].next_va = recovery_ftq_cut_pred.next_va;
        pred_fail = 1'b0;
      end
      ftq_uq_addr_q[k].error = start_fail || pred_fail;
      queue_read_idx[k] = idx;
      queue_read_fail[k] = start_fail || pred_fail;
      queue_read_group[k] = start_fail ? FTQ_GROUP_START : FTQ_GROUP_PRED;
      queue_read_held[k] = ptr_t'(IDX_W'(idx - release_q[IDX_W-1:0])) < tail_age;
    end
  end

  assign ftq_uq_fault_pc = fault_pc_q;

  // Checkpoint and metadata, written at p2 and p3. The update reads its own
  // copy of the checkpoint, so a restore in every cycle never holds an update
  // back and each one leaves a fixed three cycles after its commit.
  lth_ftq_meta_store #(
      .DEPTH  (DEPTH),
      .WIDTH  (META_W),
      .SLICE_W(META_SLICE_W)
  ) u_meta_store (
      .clk            (clk),
      .rd_en          (update_issue),
      .rd_addr        (release_idx),
      .rd_data        (meta_rd_data),
      .rd_parity_error(meta_parity_error),
      .wr_en          (fag_ftq_final_valid),
      .wr_addr        (fag_ftq_final.ptr.idx[IDX_W-1:0]),
      .wr_data        ({fag_ftq_final.meta, fag_ftq_final.ckpt}),
      .inject_arm     (inject_final_arm),
      .inject_bit     (inject_word_bit),
      .inject_done    (meta_inject_done)
  );

  // Both copies take the same injected flip, so they stay equal
  lth_ftq_meta_store #(
      .DEPTH  (DEPTH),
      .WIDTH  (CKPT_W),
      .SLICE_W(META_SLICE_W)
  ) u_ckpt_store (
      .clk            (clk),
      .rd_en          (recovery_ftq_restore_valid),
      .rd_addr        (recovery_ftq_restore_idx[IDX_W-1:0]),
      .rd_data        (ckpt_rd_data),
      .rd_parity_error(ckpt_parity_error),
      .wr_en          (fag_ftq_final_valid),
      .wr_addr        (fag_ftq_final.ptr.idx[IDX_W-1:0]),
      .wr_data        (fag_ftq_final.ckpt),
      .inject_arm     (inject_final_arm),
      .inject_bit     (inject_word_bit),
      .inject_done    (ckpt_inject_done)
  );

  // A checkpoint never written (a fault block's) is not restored
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      restore_valid_q <= 1'b0;
    end else begin
      restore_valid_q <= recovery_ftq_restore_valid &&
          final_written_q[recovery_ftq_restore_idx[IDX_W-1:0]];
    end
  end

  always_ff @(posedge clk) begin
    if (recovery_ftq_restore_valid) begin
      restore_idx_q <= recovery_ftq_restore_idx[IDX_W-1:0];
    end
  end

  assign ftq_fag_restore_valid = restore_valid_q;
  assign ftq_fag_restore_ckpt  = ckpt_rd_data;
  assign ftq_fag_restore_error = |ckpt_parity_error;

  // Update read-out
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      update_valid_q <= 1'b0;
    end else begin
      update_valid_q <= update_issue;
    end
  end

  always_ff @(posedge clk) begin
    if (update_issue) begin
      update_ptr_q <= release_q;
      update_start_q <= start_q[release_idx];
      update_pred_q <= pred_q[release_idx];
      update_facts_valid_q <= facts_valid_q[release_idx];
      update_facts_q <= facts_q[release_idx];
      update_mispredict_q <= mispredict_q[release_idx];
      update_mispredict_offset_q <= mispredict_offset_q[release_idx];
      update_addr_fail_q <= release_read_fail;
      update_addr_group_q <= release_read_group;
      update_written_q <= final_written_q[release_idx];
    end
  end

  // An entry that fails any check sends no update
  assign release_start_fail = start_parity_q[release_idx] != start_parity(
      start_q[release_idx], exc_q[release_idx]
  );
  assign release_pred_fail = pred_parity_q[release_idx] != pred_parity(pred_q[release_idx]);
  assign release_read_fail = release_start_fail || release_pred_fail;
  assign release_read_group = release_start_fail ? FTQ_GROUP_START : FTQ_GROUP_PRED;
  assign update_meta_fail = update_written_q && (meta_parity_error != '0);
  assign update_skip = update_addr_fail_q || update_meta_fail;

  always_comb begin
    ftq_pred_update.start_va = update_start_q;
    ftq_pred_update.pred = update_pred_q;
    ftq_pred_update.info = '0;
    ftq_pred_update.info.ptr = from_ptr(update_ptr_q);
    if (update_facts_valid_q) begin
      ftq_pred_update.info.end_offset = update_facts_q.end_offset;
      ftq_pred_update.info.cond_mask = update_facts_q.cond_mask;
      ftq_pred_update.info.last_br_type = update_facts_q.last_br_type;
      ftq_pred_update.info.last_br_offset = update_facts_q.last_br_offset;
      ftq_pred_update.info.last_br_target = update_facts_q.last_br_target;
    end
    ftq_pred_update.mispredict = update_mispredict_q;
    ftq_pred_update.mispredict_offset = update_mispredict_q ? update_mispredict_offset_q : '0;
    ftq_pred_update.actual_taken = update_pred_q.taken;
    ftq_pred_update.actual_target = update_pred_q.next_va;
    ftq_pred_update.ckpt = meta_rd_data[CKPT_W-1:0];
    ftq_pred_update.meta = meta_rd_data[META_W-1:CKPT_W];
  end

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
      .update_error_idx   (update_ptr_q[IDX_W-1:0]),
      .update_error_group (update_addr_fail_q ? update_addr_group_q : FTQ_GROUP_META),
      .restore_error_valid(restore_valid_q && (ckpt_parity_error != '0)),
      .restore_error_idx  (restore_idx_q),
      .fetch_error_valid  ((fetch_held && fetch_read_fail) || move_scrub),
      .fetch_error_idx    (move_scrub ? move_idx : fetch_idx),
      .fetch_error_group  (move_scrub ? FTQ_GROUP_START : fetch_read_group),
      .queue_error_valid  (queue_read_fail & queue_read_held),
      .queue_error_idx    (queue_read_idx),
      .queue_error_group  (queue_read_group),
      .ras_ftq_inject     (ras_ftq_inject),
      .store_inject_done  (meta_inject_done || ckpt_inject_done),
      .inject_addr_arm    (inject_addr_arm),
      .inject_final_arm   (inject_final_arm),
      .inject_word_bit    (inject_word_bit),
      .ftq_ras_err_valid  (ftq_ras_err_valid),
      .ftq_ras_err        (ftq_ras_err),
      .ftq_ras_inject_done(ftq_ras_inject_done)
  );

endmodule
