// Fetch address generation
//
// p0 picks the start of the next fetch block (a restart from recovery or the
// running address), looks it up in the micro-BTB, writes the block into the
// FTQ and asks the main predictors about it. A micro-BTB hit supplies the
// block end and next address in the same cycle, so a taken branch costs no
// bubble. p1 to p3 carry the block until the main predictors answer. An answer
// that differs from the block's prediction goes to recovery as an override,
// and the p2 answer trains the micro-BTB. A start address that is not a legal
// fetch address makes a one-instruction fault block, and prediction then
// waits for a restart. A block in the last line below the top of the legal
// range ends at the top, so the next block faults there.
module lth_fag
  import lth_pkg::*;
#(
    parameter bit UBTB_ENABLE = 1'b1
) (
    input logic clk,
    input logic rst_n,

    // Recovery
    input lth_ctx_t recovery_fag_ctx,
    input logic recovery_fag_restart_valid,
    input logic [XLEN-1:0] recovery_fag_restart_va,
    input logic recovery_fag_cut_valid,
    input lth_fetch_pos_t recovery_fag_cut_pos,
    output logic fag_recovery_override_valid,
    output lth_fetch_fix_t fag_recovery_override,
    output logic fag_recovery_override_repeat,

    // FTQ
    input logic ftq_fag_alloc_ready,
    input lth_ftq_ptr_t ftq_fag_alloc_ptr,
    output logic fag_ftq_alloc_valid_p0,
    output lth_ftq_alloc_t fag_ftq_alloc_p0,
    output logic [XLEN-1:0] fag_ftq_fault_pc_p0,
    output logic fag_ftq_guess_p0,
    output logic fag_ftq_final_valid,
    output lth_ftq_final_t fag_ftq_final,
    output logic fag_ftq_final_hit,

    // Main predictors
    output logic fag_pred_req_valid_p0,
    output lth_pred_req_t fag_pred_req_p0,
    input logic pred_fag_hold_p0,
    output logic fag_pred_live_p2,
    output logic fag_pred_override_p3,
    input logic pred_fag_resp_valid_p2,
    input lth_pred_resp_t pred_fag_resp_p2,
    input logic pred_fag_resp_valid_p3,
    input lth_pred_resp_t pred_fag_resp_p3,
    output lth_block_pred_t fag_pred_held_p2,
    output lth_block_pred_t fag_pred_held_p3,
    input logic pred_fag_differ_p2,
    input logic pred_fag_differ_p3,
    input logic pred_fag_repeat_p2,
    input logic pred_fag_repeat_p3,
    input logic pred_fag_init_done,

    // Micro-BTB parity events and error injection
    output logic fag_ras_err_valid,
    output lth_err_report_t fag_ras_err,
    input lth_inject_t ras_fag_inject,
    output logic fag_ras_inject_done
);

  localparam logic [BLOCK_OFFSET_W-1:0] FALLTHROUGH_END = BLOCK_OFFSET_W'(BLOCK_WINDOW_BYTES);
  localparam logic [BLOCK_OFFSET_W-1:0] FAULT_BLOCK_END = BLOCK_OFFSET_W'(2);
  // Highest address bit translated by Sv39 and Sv48; every bit above it
  // must equal it
  localparam int unsigned SV39_TOP_BIT = 38;
  localparam int unsigned SV48_TOP_BIT = 47;
  localparam int unsigned WINDOW_BIT = $clog2(BLOCK_WINDOW_BYTES);
  localparam int unsigned UBTB_IDX_W = $clog2(UBTB_ENTRIES);
  // Refused installs in one replacement epoch. A loop keeps its resident
  // entries while it misses at most this many times a pass.
  localparam int unsigned UBTB_EPOCH_REFUSALS = 512;
  localparam int unsigned UBTB_EPOCH_W = $clog2(UBTB_EPOCH_REFUSALS);
  localparam int unsigned INJECT_W = $bits(lth_inject_t) - $bits(lth_array_e) - 1;

  // Micro-BTB word: the block start (2-byte aligned) and its prediction
  typedef struct packed {
    logic [VA_W-1:1] tag;
    lth_block_pred_t pred;
  } ubtb_word_t;

  localparam int unsigned UBTB_WORD_W = $bits(ubtb_word_t);
  localparam int unsigned UBTB_BIT_W = $clog2(UBTB_WORD_W);

  // Block carried through p1 and p2
  typedef struct packed {
    lth_ftq_ptr_t ptr;
    logic [VA_W-1:1] tag;
    lth_block_pred_t pred;
    logic ubtb_hit;
    logic [UBTB_IDX_W-1:0] ubtb_idx;
    logic top_line;
  } stage_block_t;

  // A block cut by recovery leaves its stage in the cut cycle
  function automatic logic stage_killed(lth_ftq_ptr_t ptr, logic cut_valid,
                                        lth_fetch_pos_t cut_pos);
    lth_fetch_pos_t pos;
    pos.ptr = ptr;
    pos.offset = '0;
    return cut_valid && pos_squashed(pos, cut_pos);
  endfunction

  lth_satp_mode_e mode;
  logic translated;

  logic running_q;
  logic [XLEN-1:0] next_pc_q;
  logic [XLEN-1:0] start_pc_p0;
  logic [XLEN-1:0] seq_pc_p0;
  logic active_p0;
  logic fire_p0;
  logic legal_p0;
  logic top_line_p0;
  logic clip_p0;
  logic [LINE_OFFSET_W-1:0] line_left_p0;
  logic [XLEN-1:0] seq_next_p0;
  lth_block_pred_t pred_p0;

  // Micro-BTB
  logic [UBTB_ENTRIES-1:0] ubtb_valid_q;
  // Packed, so that synthesis keeps the entries in flops for the compare
  ubtb_word_t [UBTB_ENTRIES-1:0] ubtb_word_q;
  logic [UBTB_ENTRIES-1:0] ubtb_parity_q;
  logic [UBTB_ENTRIES-1:0] ubtb_recent_q;
  logic [UBTB_ENTRIES-1:0] ubtb_older_q;
  logic [UBTB_ENTRIES-1:0] ubtb_free;
  logic [UBTB_ENTRIES-1:0] ubtb_candidate;
  logic [UBTB_IDX_W-1:0] ubtb_victim_q;
  logic ubtb_victim_valid_q;
  logic [UBTB_IDX_W-1:0] ubtb_next_victim;
  logic ubtb_next_victim_valid;
  logic [UBTB_EPOCH_W-1:0] ubtb_refusals_q;
  logic ubtb_install;
  logic ubtb_refuse;
  logic ubtb_epoch_end;
  logic ubtb_used_p2;
  logic [UBTB_ENTRIES-1:0] ubtb_match_p0;
  logic [UBTB_ENTRIES-1:0] ubtb_bad_p0;
  logic [UBTB_ENTRIES-1:0] ubtb_good_p0;
  logic ubtb_hit_p0;
  logic [UBTB_IDX_W-1:0] ubtb_idx_p0;
  lth_block_pred_t ubtb_pred_p0;
  logic ubtb_error_p0;
  logic [UBTB_IDX_W-1:0] ubtb_error_idx_p0;
  logic ubtb_write;
  logic ubtb_erase;
  logic [UBTB_IDX_W-1:0] ubtb_write_idx;
  ubtb_word_t ubtb_write_word;
  logic [UBTB_WORD_W-1:0] ubtb_write_flip;
  logic ubtb_keep_p2;
  logic inject_request;
  logic inject_seen_q;
  logic inject_armed_q;
  logic inject_flip;
  logic [INJECT_W-1:0] inject_bit_q;
  logic err_valid_q;
  logic [UBTB_IDX_W-1:0] err_idx_q;
  logic inject_done_q;

  logic valid_p1_q;
  logic valid_p2_q;
  logic valid_p3_q;
  stage_block_t block_p1_q;
  stage_block_t block_p2_q;
  lth_ftq_ptr_t ptr_p3_q;
  lth_block_pred_t pred_p3_q;
  logic top_line_p3_q;
  logic killed_p1;
  logic killed_p2;
  logic killed_p3;
  logic live_p1;
  logic live_p2;
  logic live_p3;

  logic hit_p2;
  logic hit_p3;
  lth_block_pred_t final_pred_p2;
  logic override_p2;
  logic override_p3;
  logic final_from_p3;

  assign mode = ctx_mode(recovery_fag_ctx);
  assign translated = (mode == SATP_SV39) || (mode == SATP_SV48);

  // p0 address select
  assign start_pc_p0 = recovery_fag_restart_valid ? recovery_fag_restart_va : next_pc_q;
  assign seq_pc_p0 = start_pc_p0 + XLEN'(BLOCK_WINDOW_BYTES);

  // Legal fetch address for the effective translation mode
  always_comb begin
    case (mode)
      SATP_SV39:
      legal_p0 = (&start_pc_p0[XLEN-1:SV39_TOP_BIT]) || !(|start_pc_p0[XLEN-1:SV39_TOP_BIT]);
      SATP_SV48:
      legal_p0 = (&start_pc_p0[XLEN-1:SV48_TOP_BIT]) || !(|start_pc_p0[XLEN-1:SV48_TOP_BIT]);
      default: legal_p0 = !(|start_pc_p0[XLEN-1:VA_W]);
    endcase
  end

  // Blocks near the top of the legal range. The predictors are not used
  // there, because an entry written for another context or an aliased BTB
  // row could carry the block past the top. The window is cut at the top,
  // and the fall-through stays in 64 bits.
  assign top_line_p0 = legal_p0 && va_in_top_line(start_pc_p0[VA_W-1:LINE_OFFSET_W], mode);
  assign clip_p0 = top_line_p0 && start_pc_p0[WINDOW_BIT];
  assign line_left_p0 = LINE_OFFSET_W'(0) - start_pc_p0[LINE_OFFSET_W-1:0];
  assign seq_next_p0 = {
    seq_pc_p0[XLEN-1:WINDOW_BIT], clip_p0 ? WINDOW_BIT'(0) : seq_pc_p0[WINDOW_BIT-1:0]
  };

  // The predictor top's hold delays a restart too, so that a run of
  // redirects cannot keep the update queue past half full
  assign active_p0 = recovery_fag_restart_valid || running_q;
  assign fire_p0 = active_p0 && pred_fag_init_done && ftq_fag_alloc_ready && !pred_fag_hold_p0;

  // Micro-BTB lookup. Parity is checked on every entry beside its tag
  // compare, so a failing entry never reaches the hit mux.
  always_comb begin
    for (int e = 0; e < UBTB_ENTRIES; e++) begin
      ubtb_match_p0[e] = UBTB_ENABLE && ubtb_valid_q[e] &&
          (ubtb_word_q[e].tag == start_pc_p0[VA_W-1:1]);
      ubtb_bad_p0[e] = ^{ubtb_word_q[e], ubtb_parity_q[e]};
    end
  end

  assign ubtb_good_p0 = ubtb_match_p0 & ~ubtb_bad_p0;
  assign ubtb_hit_p0  = |ubtb_good_p0 && !top_line_p0;

  always_comb begin
    ubtb_pred_p0 = '0;
    ubtb_idx_p0 = '0;
    ubtb_error_idx_p0 = '0;
    for (int e = 0; e < UBTB_ENTRIES; e++) begin
      if (ubtb_good_p0[e]) begin
        ubtb_pred_p0 |= ubtb_word_q[e].pred;
        ubtb_idx_p0 |= UBTB_IDX_W'(e);
      end
      if (ubtb_match_p0[e] && ubtb_bad_p0[e]) begin
        ubtb_error_idx_p0 = UBTB_IDX_W'(e);
      end
    end
  end

  assign ubtb_error_p0 = fire_p0 && legal_p0 && |(ubtb_match_p0 & ubtb_bad_p0);

  // p0 block: the micro-BTB's prediction, the whole window, or a fault block
  always_comb begin
    pred_p0.end_offset = clip_p0 ? BLOCK_OFFSET_W'(line_left_p0) : FALLTHROUGH_END;
    pred_p0.taken = 1'b0;
    pred_p0.br_type = BR_NONE;
    pred_p0.next_va = seq_next_p0[VA_W-1:0];
    if (ubtb_hit_p0) begin
      pred_p0 = ubtb_pred_p0;
    end
  end

  always_comb begin
    fag_ftq_alloc_p0.start_va = start_pc_p0[VA_W-1:0];
    fag_ftq_alloc_p0.pred = pred_p0;
    fag_ftq_alloc_p0.addr_exc = EXC_NONE;
    if (!legal_p0) begin
      fag_ftq_alloc_p0.pred.end_offset = FAULT_BLOCK_END;
      fag_ftq_alloc_p0.pred.taken = 1'b0;
      fag_ftq_alloc_p0.pred.br_type = BR_NONE;
      fag_ftq_alloc_p0.pred.next_va = '0;
      fag_ftq_alloc_p0.addr_exc = translated ? EXC_PAGE_FAULT : EXC_ACCESS_FAULT;
    end
  end

  assign fag_ftq_alloc_valid_p0 = fire_p0;
  assign fag_ftq_fault_pc_p0 = start_pc_p0;

  // No predictor has answered for the block yet, and the micro-BTB missed
  assign fag_ftq_guess_p0 = legal_p0 && !ubtb_hit_p0;

  assign fag_pred_req_valid_p0 = fire_p0 && legal_p0;
  assign fag_pred_req_p0.pc = start_pc_p0[VA_W-1:0];
  assign fag_pred_req_p0.ptr = ftq_fag_alloc_ptr;

  // Running state: a fault block stops prediction until the next restart
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      running_q <= 1'b0;
    end else if (fire_p0) begin
      running_q <= legal_p0;
    end else if (recovery_fag_restart_valid) begin
      running_q <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (fire_p0) begin
      next_pc_q <= ubtb_hit_p0 ? va_extend(ubtb_pred_p0.next_va, mode) : seq_next_p0;
    end else if (recovery_fag_restart_valid) begin
      next_pc_q <= recovery_fag_restart_va;
    end
  end

  assign killed_p1 = stage_killed(block_p1_q.ptr, recovery_fag_cut_valid, recovery_fag_cut_pos);
  assign killed_p2 = stage_killed(block_p2_q.ptr, recovery_fag_cut_valid, recovery_fag_cut_pos);
  assign killed_p3 = stage_killed(ptr_p3_q, recovery_fag_cut_valid, recovery_fag_cut_pos);
  assign live_p1 = valid_p1_q && !killed_p1;
  assign live_p2 = valid_p2_q && !killed_p2;
  assign live_p3 = valid_p3_q && !killed_p3;

  // p2 answer. The predictor top compares it with the block's prediction
  // beside its own select, which is faster than a compare of its result.
  assign fag_pred_held_p2 = block_p2_q.pred;
  assign hit_p2 = pred_fag_resp_valid_p2 && pred_fag_resp_p2.hit && !block_p2_q.top_line;
  assign final_pred_p2 = hit_p2 ? pred_fag_resp_p2.pred : block_p2_q.pred;
  assign override_p2 = live_p2 && hit_p2 && pred_fag_differ_p2;

  // p3 answer, compared with what p2 left in the entry
  assign fag_pred_held_p3 = pred_p3_q;
  assign hit_p3 = pred_fag_resp_valid_p3 && pred_fag_resp_p3.hit && !top_line_p3_q;
  assign override_p3 = live_p3 && hit_p3 && pred_fag_differ_p3;

  assign fag_pred_live_p2 = live_p2;
  assign fag_pred_override_p3 = override_p3;

  // Stage registers
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_p1_q <= 1'b0;
      valid_p2_q <= 1'b0;
      valid_p3_q <= 1'b0;
    end else begin
      valid_p1_q <= fire_p0 && legal_p0;
      valid_p2_q <= live_p1;
      valid_p3_q <= live_p2;
    end
  end

  always_ff @(posedge clk) begin
    if (fire_p0) begin
      block_p1_q.ptr <= ftq_fag_alloc_ptr;
      block_p1_q.tag <= start_pc_p0[VA_W-1:1];
      block_p1_q.pred <= fag_ftq_alloc_p0.pred;
      block_p1_q.ubtb_hit <= ubtb_hit_p0;
      block_p1_q.ubtb_idx <= ubtb_idx_p0;
      block_p1_q.top_line <= top_line_p0;
    end
    if (live_p1) begin
      block_p2_q <= block_p1_q;
    end
    if (live_p2) begin
      ptr_p3_q <= block_p2_q.ptr;
      pred_p3_q <= final_pred_p2;
      top_line_p3_q <= block_p2_q.top_line;
    end
  end

  // Micro-BTB training from the p2 answer. Only an override changes an
  // entry, and an override cuts every block looked up before the write, so
  // a block start is never written into two entries. A block that ends at
  // start+32 without a taken branch needs no entry.
  assign ubtb_keep_p2 = final_pred_p2.taken || (final_pred_p2.end_offset != FALLTHROUGH_END);
  assign ubtb_install = override_p2 && ubtb_keep_p2 && !block_p2_q.ubtb_hit && ubtb_victim_valid_q;
  assign ubtb_refuse = override_p2 && ubtb_keep_p2 && !block_p2_q.ubtb_hit && !ubtb_victim_valid_q;
  assign ubtb_write = (override_p2 && ubtb_keep_p2 && block_p2_q.ubtb_hit) || ubtb_install;
  assign ubtb_erase = override_p2 && !ubtb_keep_p2 && block_p2_q.ubtb_hit;
  assign ubtb_write_idx = block_p2_q.ubtb_hit ? block_p2_q.ubtb_idx : ubtb_victim_q;
  assign ubtb_write_word.tag = block_p2_q.tag;
  assign ubtb_write_word.pred = final_pred_p2;

  // One flip per rising edge of the injection request, on the next entry
  // written. Dropping the request before that cancels the flip.
  assign inject_request = ras_fag_inject.arm && (ras_fag_inject.array == ARRAY_UBTB);
  assign inject_flip = inject_armed_q && inject_request;

  always_comb begin
    ubtb_write_flip = '0;
    if (inject_flip && (inject_bit_q < INJECT_W'(UBTB_WORD_W))) begin
      ubtb_write_flip[inject_bit_q[UBTB_BIT_W-1:0]] = 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ubtb_valid_q <= '0;
    end else begin
      if (ubtb_error_p0) begin
        ubtb_valid_q[ubtb_error_idx_p0] <= 1'b0;
      end
      if (ubtb_write) begin
        ubtb_valid_q[ubtb_write_idx] <= 1'b1;
      end else if (ubtb_erase) begin
        ubtb_valid_q[ubtb_write_idx] <= 1'b0;
      end
    end
  end

  // Replacement. An entry that was used or written in this epoch or the one
  // before is kept, and a miss that finds no free entry is not installed.
  // Ending the epoch after a fixed number of such refusals ages out entries
  // that stopped hitting, so the table never freezes.
  assign ubtb_used_p2 = live_p2 && block_p2_q.ubtb_hit;
  assign ubtb_epoch_end = ubtb_refuse && (&ubtb_refusals_q);
  assign ubtb_free = ~ubtb_valid_q | ~(ubtb_recent_q | ubtb_older_q);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ubtb_recent_q   <= '0;
      ubtb_older_q    <= '0;
      ubtb_refusals_q <= '0;
    end else begin
      if (ubtb_refuse) begin
        ubtb_refusals_q <= ubtb_refusals_q + 1'b1;
      end

      if (ubtb_epoch_end) begin
        ubtb_older_q  <= ubtb_recent_q;
        ubtb_recent_q <= '0;
      end

      if (ubtb_used_p2) begin
        ubtb_recent_q[block_p2_q.ubtb_idx] <= 1'b1;
      end

      if (ubtb_install) begin
        ubtb_recent_q[ubtb_victim_q] <= 1'b1;
        ubtb_older_q[ubtb_victim_q]  <= 1'b0;
      end
    end
  end

  // The victim is chosen a cycle ahead from the registered state. The
  // current victim is left out of the next choice because an install may
  // take it in this cycle, and it is kept only when no other entry is free.
  assign ubtb_candidate = ubtb_free & ~(UBTB_ENTRIES'(1) << ubtb_victim_q);

  always_comb begin
    ubtb_next_victim = ubtb_victim_q;
    ubtb_next_victim_valid = ubtb_victim_valid_q && ubtb_free[ubtb_victim_q] && !ubtb_install;
    for (int e = UBTB_ENTRIES - 1; e >= 0; e--) begin
      if (ubtb_candidate[e]) begin
        ubtb_next_victim = UBTB_IDX_W'(e);
        ubtb_next_victim_valid = 1'b1;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ubtb_victim_q <= '0;
      ubtb_victim_valid_q <= 1'b0;
    end else begin
      ubtb_victim_q <= ubtb_next_victim;
      ubtb_victim_valid_q <= ubtb_next_victim_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (ubtb_write) begin
      ubtb_word_q[ubtb_write_idx]   <= ubtb_write_word ^ ubtb_write_flip;
      ubtb_parity_q[ubtb_write_idx] <= ^ubtb_write_word;
    end
  end

  // Parity event report and one-shot injection
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      err_valid_q <= 1'b0;
      err_idx_q <= '0;
      inject_seen_q <= 1'b0;
      inject_armed_q <= 1'b0;
      inject_bit_q <= '0;
      inject_done_q <= 1'b0;
    end else begin
      err_valid_q <= ubtb_error_p0;
      if (ubtb_error_p0) begin
        err_idx_q <= ubtb_error_idx_p0;
      end
      inject_seen_q <= inject_request;
      inject_done_q <= inject_flip && ubtb_write;
      if (inject_request && !inject_seen_q) begin
        inject_armed_q <= 1'b1;
        inject_bit_q   <= ras_fag_inject.bit_index;
      end else if (ubtb_write || !inject_request) begin
        inject_armed_q <= 1'b0;
      end
    end
  end

  assign fag_ras_err_valid = err_valid_q;
  assign fag_ras_err.array = ARRAY_UBTB;
  assign fag_ras_err.location = ERR_LOCATION_W'(err_idx_q);
  assign fag_ras_err.corrected = 1'b1;
  assign fag_ras_inject_done = inject_done_q;

  // Final prediction into the FTQ. A p3 override wins the write port because
  // it cuts the block in p2, which is younger. The fields are picked by their
  // own select, which also takes p3 when p2 writes nothing. It differs from
  // the override, so synthesis cannot merge the two, and the write port's
  // load stays off the override that recovery uses.
  assign final_from_p3 = live_p3 && hit_p3 && (pred_fag_differ_p3 || !live_p2);

  always_comb begin
    fag_ftq_final_valid = override_p3 || live_p2;
    fag_ftq_final_hit   = hit_p2;
    fag_ftq_final.ptr   = block_p2_q.ptr;
    fag_ftq_final.pred  = final_pred_p2;
    fag_ftq_final.ckpt  = pred_fag_resp_valid_p2 ? pred_fag_resp_p2.ckpt : '0;
    fag_ftq_final.meta  = pred_fag_resp_valid_p2 ? pred_fag_resp_p2.meta : '0;
    if (final_from_p3) begin
      fag_ftq_final_hit  = 1'b1;
      fag_ftq_final.ptr  = ptr_p3_q;
      fag_ftq_final.pred = pred_fag_resp_p3.pred;
      fag_ftq_final.ckpt = pred_fag_resp_p3.ckpt;
      fag_ftq_final.meta = pred_fag_resp_p3.meta;
    end
  end

  // Override request, the older block first
  always_comb begin
    fag_recovery_override_valid = override_p3 || override_p2;
    fag_recovery_override.ptr = block_p2_q.ptr;
    fag_recovery_override.old_end_offset = block_p2_q.pred.end_offset;
    fag_recovery_override.pred = pred_fag_resp_p2.pred;
    if (override_p3) begin
      fag_recovery_override.ptr = ptr_p3_q;
      fag_recovery_override.old_end_offset = pred_p3_q.end_offset;
      fag_recovery_override.pred = pred_fag_resp_p3.pred;
    end
    fag_recovery_override.extend =
        fag_recovery_override.pred.end_offset > fag_recovery_override.old_end_offset;
  end

  // The override repeats the cut of the squash in effect
  assign fag_recovery_override_repeat = override_p3 ? pred_fag_repeat_p3 : pred_fag_repeat_p2;

endmodule
