// Directed and random testbench for lth_fag, lth_ftq and lth_recovery together
module tb_lth_ftq;
  import lth_pkg::*;
  import ftq_ref_pkg::*;

  localparam int CLOCK_HALF = 5;
  localparam int WATCHDOG_CYCLES = 3000;
  localparam int UPDATE_DEADLINE = 3;
  localparam int BYPASS_SLACK = 24;
  localparam int STIMULUS_DELAY = 1;
  localparam int CASE_DELAY = 2;
  localparam int OBSERVE_DELAY = 3;
  localparam int CHECK_DELAY = 4;

  // Item between the I-cache and predecode stand-ins
  typedef struct {
    int seq;
    int uid;
    int begin_offset;
    int end_offset;
    int ready_cycle;
  } fetch_item_t;

  // Predictor request history, by cycle modulo 4
  typedef struct {
    bit valid;
    int seq;
    int uid;
    lth_block_pred_t carried;
  } request_t;

  typedef struct {
    int seq;
    int cycle;
  } update_item_t;

  // Logs kept during directed cases
  typedef struct {
    int cycle;
    int seq;
    lth_ftq_ptr_t ptr;
    logic [VA_W-1:0] start_va;
  } alloc_record_t;

  typedef struct {
    int cycle;
    bit fired;
    lth_fetch_req_t req;
  } fetch_record_t;

  logic clk;
  logic rst_n;

  // Back end
  logic be_ifu_redirect_valid;
  lth_redirect_t be_ifu_redirect;
  logic ifu_be_redirect_ready;
  logic be_ifu_commit_valid;
  logic [FTQ_IDX_W-1:0] be_ifu_commit_ftq_idx;
  logic ifu_be_commit_ready;

  // Other sources
  logic uq_recovery_restart_valid;
  lth_fetch_pos_t uq_recovery_restart_pos;
  logic uq_recovery_restart_va_valid;
  logic [VA_W-1:0] uq_recovery_restart_va;
  logic predecode_recovery_fix_valid_f4;
  lth_fetch_fix_t predecode_recovery_fix_f4;
  logic predecode_ftq_info_valid_f4;
  lth_block_info_t predecode_ftq_info_f4;

  // Broadcasts
  lth_ctx_t recovery_all_ctx;
  logic recovery_all_squash_valid;
  lth_squash_t recovery_all_squash;
  logic recovery_icache_fencei_valid;
  logic recovery_itlb_sfence_valid;
  lth_sfence_t recovery_itlb_sfence;

  // I-cache
  logic ftq_icache_req_valid_f0;
  lth_fetch_req_t ftq_icache_req_f0;
  logic icache_ftq_req_ready_f0;
  logic icache_ftq_oldest_valid;
  lth_ftq_ptr_t icache_ftq_oldest_ptr;
  logic ftq_icache_prefetch_valid;
  logic [VA_W-1:0] ftq_icache_prefetch_va;
  logic icache_ftq_prefetch_ready;

  // Micro-op queue
  logic [FTQ_IDX_W-1:0] uq_ftq_addr_idx_q[RENAME_WIDTH];
  lth_ftq_addr_t ftq_uq_addr_q[RENAME_WIDTH];
  logic [XLEN-1:0] ftq_uq_fault_pc;

  // Predictors
  logic fag_pred_req_valid_p0;
  lth_pred_req_t fag_pred_req_p0;
  logic pred_fag_resp_valid_p2;
  lth_pred_resp_t pred_fag_resp_p2;
  logic pred_fag_resp_valid_p3;
  lth_pred_resp_t pred_fag_resp_p3;
  logic pred_fag_init_done;
  logic ftq_pred_update_valid;
  lth_pred_update_t ftq_pred_update;
  lth_inject_t ras_all_inject;

  // Among the three units
  lth_ftq_ptr_t ftq_recovery_head;
  logic recovery_ftq_commit_valid;
  logic recovery_ftq_restore_valid;
  logic [FTQ_IDX_W-1:0] recovery_ftq_restore_idx;
  logic recovery_ftq_cut_valid;
  lth_fetch_pos_t recovery_ftq_cut_pos;
  logic recovery_ftq_cut_pred_valid;
  lth_block_pred_t recovery_ftq_cut_pred;
  logic recovery_ftq_cut_next_valid;
  lth_fetch_pos_t recovery_ftq_cut_next_pos;
  logic recovery_ftq_mispredict_valid;
  logic [BLOCK_OFFSET_W-1:0] recovery_ftq_mispredict_offset;
  logic recovery_ftq_rewind_valid;
  lth_fetch_pos_t recovery_ftq_rewind_pos;
  logic recovery_ftq_queue_start_valid;
  logic [VA_W-1:0] recovery_ftq_queue_start;
  logic recovery_fag_restart_valid;
  logic [XLEN-1:0] recovery_fag_restart_va;
  logic recovery_fag_cut_valid;
  lth_fetch_pos_t recovery_fag_cut_pos;
  logic fag_recovery_override_valid;
  lth_fetch_fix_t fag_recovery_override;
  logic fag_recovery_override_repeat;
  lth_block_pred_t fag_pred_held_p2;
  lth_block_pred_t fag_pred_held_p3;
  logic ftq_fag_alloc_ready;
  lth_ftq_ptr_t ftq_fag_alloc_ptr;
  logic fag_ftq_alloc_valid_p0;
  lth_ftq_alloc_t fag_ftq_alloc_p0;
  logic [XLEN-1:0] fag_ftq_fault_pc_p0;
  logic fag_ftq_guess_p0;
  logic fag_ftq_final_valid;
  lth_ftq_final_t fag_ftq_final;
  logic fag_ftq_final_hit;
  logic ftq_uc_req_guess_u0;
  logic ftq_fag_restore_valid;
  lth_ckpt_t ftq_fag_restore_ckpt;
  logic ftq_fag_restore_error;
  logic ftq_recovery_read_error_valid;
  lth_fetch_pos_t ftq_recovery_read_error_pos;
  lth_block_pred_t ftq_recovery_read_error_pred;
  logic ftq_ras_inject_done;
  logic ftq_ras_err_valid;
  lth_err_report_t ftq_ras_err;

  lth_recovery u_recovery (
      .clk                            (clk),
      .rst_n                          (rst_n),
      .be_ifu_redirect_valid          (be_ifu_redirect_valid),
      .be_ifu_redirect                (be_ifu_redirect),
      .ifu_be_redirect_ready          (ifu_be_redirect_ready),
      .be_ifu_commit_valid            (be_ifu_commit_valid),
      .be_ifu_commit_ftq_idx          (be_ifu_commit_ftq_idx),
      .ifu_be_commit_ready            (ifu_be_commit_ready),
      .uq_recovery_restart_valid      (uq_recovery_restart_valid),
      .uq_recovery_restart_pos        (uq_recovery_restart_pos),
      .uq_recovery_restart_prior      ('0),
      .uq_recovery_ftq_error_valid    (1'b0),
      .uq_recovery_ftq_error_pc       ('0),
      .uq_recovery_restart_va_valid   (uq_recovery_restart_va_valid),
      .uq_recovery_restart_va         (uq_recovery_restart_va),
      .predecode_recovery_fix_valid_f4(predecode_recovery_fix_valid_f4),
      .predecode_recovery_fix_f4      (predecode_recovery_fix_f4),
      .predecode_recovery_fix_yield_f4(1'b0),
      .fag_recovery_override_valid    (fag_recovery_override_valid),
      .fag_recovery_override          (fag_recovery_override),
      .fag_recovery_override_repeat   (fag_recovery_override_repeat),
      .uc_recovery_fixed_valid        (1'b0),
      .uc_recovery_fixed_ptr          ('0),
      .uc_recovery_fixed_pred         ('0),
      .ftq_recovery_read_error_valid  (ftq_recovery_read_error_valid),
      .ftq_recovery_read_error_pos    (ftq_recovery_read_error_pos),
      .ftq_recovery_read_error_pred   (ftq_recovery_read_error_pred),
      .recovery_all_ctx               (recovery_all_ctx),
      .recovery_all_squash_valid      (recovery_all_squash_valid),
      .recovery_all_squash            (recovery_all_squash),
      .recovery_icache_fencei_valid   (recovery_icache_fencei_valid),
      .recovery_itlb_sfence_valid     (recovery_itlb_sfence_valid),
      .recovery_itlb_sfence           (recovery_itlb_sfence),
      .ftq_recovery_head              (ftq_recovery_head),
      .recovery_ftq_commit_valid      (recovery_ftq_commit_valid),
      .recovery_ftq_restore_valid     (recovery_ftq_restore_valid),
      .recovery_ftq_restore_idx       (recovery_ftq_restore_idx),
      .recovery_ftq_cut_valid         (recovery_ftq_cut_valid),
      .recovery_ftq_cut_pos           (recovery_ftq_cut_pos),
      .recovery_ftq_cut_pred_valid    (recovery_ftq_cut_pred_valid),
      .recovery_ftq_cut_pred          (recovery_ftq_cut_pred),
      .recovery_ftq_cut_next_valid    (recovery_ftq_cut_next_valid),
      .recovery_ftq_cut_next_pos      (recovery_ftq_cut_next_pos),
      .recovery_ftq_mispredict_valid  (recovery_ftq_mispredict_valid),
      .recovery_ftq_mispredict_offset (recovery_ftq_mispredict_offset),
      .recovery_ftq_rewind_valid      (recovery_ftq_rewind_valid),
      .recovery_ftq_rewind_pos        (recovery_ftq_rewind_pos),
      .recovery_ftq_queue_start_valid (recovery_ftq_queue_start_valid),
      .recovery_ftq_queue_start       (recovery_ftq_queue_start),
      .recovery_predecode_rewind_prior(),
      .recovery_fag_restart_valid     (recovery_fag_restart_valid),
      .recovery_fag_restart_va        (recovery_fag_restart_va),
      .recovery_fag_cut_valid         (recovery_fag_cut_valid),
      .recovery_fag_cut_pos           (recovery_fag_cut_pos)
  );

  lth_ftq u_ftq (
      .clk                           (clk),
      .rst_n                         (rst_n),
      .ftq_recovery_head             (ftq_recovery_head),
      .recovery_ftq_commit_valid     (recovery_ftq_commit_valid),
      .recovery_ftq_restore_valid    (recovery_ftq_restore_valid),
      .recovery_ftq_restore_idx      (recovery_ftq_restore_idx),
      .recovery_ftq_cut_valid        (recovery_ftq_cut_valid),
      .recovery_ftq_cut_pos          (recovery_ftq_cut_pos),
      .recovery_ftq_cut_pred_valid   (recovery_ftq_cut_pred_valid),
      .recovery_ftq_cut_pred         (recovery_ftq_cut_pred),
      .recovery_ftq_cut_next_valid   (recovery_ftq_cut_next_valid),
      .recovery_ftq_cut_next_pos     (recovery_ftq_cut_next_pos),
      .recovery_ftq_mispredict_valid (recovery_ftq_mispredict_valid),
      .recovery_ftq_mispredict_offset(recovery_ftq_mispredict_offset),
      .recovery_ftq_rewind_valid     (recovery_ftq_rewind_valid),
      .recovery_ftq_rewind_pos       (recovery_ftq_rewind_pos),
      .recovery_ftq_queue_start_valid(recovery_ftq_queue_start_valid),
      .recovery_ftq_queue_start      (recovery_ftq_queue_start),
      .recovery_ftq_restart_va       (recovery_fag_restart_va[VA_W-1:0]),
      .ftq_recovery_read_error_valid (ftq_recovery_read_error_valid),
      .ftq_recovery_read_error_pos   (ftq_recovery_read_error_pos),
      .ftq_recovery_read_error_pred  (ftq_recovery_read_error_pred),
      .ftq_fag_alloc_ready           (ftq_fag_alloc_ready),
      .ftq_fag_alloc_ptr             (ftq_fag_alloc_ptr),
      .fag_ftq_alloc_valid_p0        (fag_ftq_alloc_valid_p0),
      .fag_ftq_alloc_p0              (fag_ftq_alloc_p0),
      .fag_ftq_fault_pc_p0           (fag_ftq_fault_pc_p0),
      .fag_ftq_guess_p0              (fag_ftq_guess_p0),
      .fag_ftq_final_valid           (fag_ftq_final_valid),
      .fag_ftq_final                 (fag_ftq_final),
      .fag_ftq_final_hit             (fag_ftq_final_hit),
      .ftq_fag_restore_valid         (ftq_fag_restore_valid),
      .ftq_fag_restore_ckpt          (ftq_fag_restore_ckpt),
      .ftq_fag_restore_error         (ftq_fag_restore_error),
      .ftq_icache_req_valid_f0       (ftq_icache_req_valid_f0),
      .ftq_icache_req_f0             (ftq_icache_req_f0),
      .icache_ftq_req_ready_f0       (icache_ftq_req_ready_f0),
      .icache_ftq_oldest_valid       (icache_ftq_oldest_valid),
      .icache_ftq_oldest_ptr         (icache_ftq_oldest_ptr),
      .ftq_uc_req_guess_u0           (ftq_uc_req_guess_u0),
      .ftq_icache_prefetch_valid     (ftq_icache_prefetch_valid),
      .ftq_icache_prefetch_va        (ftq_icache_prefetch_va),
      .icache_ftq_prefetch_ready     (icache_ftq_prefetch_ready),
      .predecode_ftq_info_valid_f4   (predecode_ftq_info_valid_f4),
      .predecode_ftq_info_f4         (predecode_ftq_info_f4),
      .uq_ftq_addr_idx_q             (uq_ftq_addr_idx_q),
      .ftq_uq_addr_q                 (ftq_uq_addr_q),
      .ftq_uq_fault_pc               (ftq_uq_fault_pc),
      .ftq_pred_update_valid         (ftq_pred_update_valid),
      .ftq_pred_update               (ftq_pred_update),
      .ras_ftq_inject                (ras_all_inject),
      .ftq_ras_inject_done           (ftq_ras_inject_done),
      .ftq_ras_err_valid             (ftq_ras_err_valid),
      .ftq_ras_err                   (ftq_ras_err)
  );

  // The model predicts every block sequentially, so the micro-BTB is left out
  lth_fag #(
      .UBTB_ENABLE(1'b0)
  ) u_fag (
      .clk                         (clk),
      .rst_n                       (rst_n),
      .recovery_fag_ctx            (recovery_all_ctx),
      .recovery_fag_restart_valid  (recovery_fag_restart_valid),
      .recovery_fag_restart_va     (recovery_fag_restart_va),
      .recovery_fag_cut_valid      (recovery_fag_cut_valid),
      .recovery_fag_cut_pos        (recovery_fag_cut_pos),
      .fag_recovery_override_valid (fag_recovery_override_valid),
      .fag_recovery_override       (fag_recovery_override),
      .fag_recovery_override_repeat(fag_recovery_override_repeat),
      .ftq_fag_alloc_ready         (ftq_fag_alloc_ready),
      .ftq_fag_alloc_ptr           (ftq_fag_alloc_ptr),
      .fag_ftq_alloc_valid_p0      (fag_ftq_alloc_valid_p0),
      .fag_ftq_alloc_p0            (fag_ftq_alloc_p0),
      .fag_ftq_fault_pc_p0         (fag_ftq_fault_pc_p0),
      .fag_ftq_guess_p0            (fag_ftq_guess_p0),
      .fag_ftq_final_valid         (fag_ftq_final_valid),
      .fag_ftq_final               (fag_ftq_final),
      .fag_ftq_final_hit           (fag_ftq_final_hit),
      .fag_pred_req_valid_p0       (fag_pred_req_valid_p0),
      .fag_pred_req_p0             (fag_pred_req_p0),
      .pred_fag_hold_p0            (1'b0),
      .fag_pred_live_p2            (),
      .fag_pred_override_p3        (),
      .pred_fag_resp_valid_p2      (pred_fag_resp_valid_p2),
      .pred_fag_resp_p2            (pred_fag_resp_p2),
      .pred_fag_resp_valid_p3      (pred_fag_resp_valid_p3),
      .pred_fag_resp_p3            (pred_fag_resp_p3),
      .fag_pred_held_p2            (fag_pred_held_p2),
      .fag_pred_held_p3            (fag_pred_held_p3),
      .pred_fag_differ_p2          (pred_fag_resp_p2.pred != fag_pred_held_p2),
      .pred_fag_differ_p3          (pred_fag_resp_p3.pred != fag_pred_held_p3),
      .pred_fag_repeat_p2          (pred_fag_resp_p2.pred == recovery_ftq_cut_pred),
      .pred_fag_repeat_p3          (pred_fag_resp_p3.pred == recovery_ftq_cut_pred),
      .pred_fag_init_done          (pred_fag_init_done),
      .fag_ras_err_valid           (),
      .fag_ras_err                 (),
      .ras_fag_inject              ('0),
      .fag_ras_inject_done         ()
  );

  // Test state
  ftq_model model;
  fetch_item_t fetch_items[$];
  update_item_t updates[$];
  request_t requests[4];
  int cycle;
  int last_commit_cycle;
  int init_wait;
  int commit_phase;
  int ready_phase;
  bit redirect_hold;
  bit redirect_prev;
  lth_redirect_t held_redirect;
  int fix_seq;
  int uq_seq;
  int info_seq;
  int info_uid;
  bit info_driven;
  int fetch_seq_before;
  bit stale_valid;
  fetch_item_t stale_item;
  bit last_redirect_valid;
  int last_redirect_seq;
  lth_redirect_t last_redirect;
  bit rewind_now;
  int rewind_seq;
  int rewind_offset;
  int alloc_seq_now;
  int read_error_seq;

  // Register bank stand-in for injection: arm is held until done, then low
  // for at least a cycle; the model follows the FTQ's side of the protocol
  lth_inject_t inject_cmd;
  bit inject_done_seen;
  int inject_armed_cycles;
  bit inject_random;
  bit inject_hold;
  bit inject_arm_prev;
  bit inject_pending;
  int inject_bit;
  int inject_done_expect;
  int inject_flips;
  int inject_last_seq;
  int inject_last_group;

  // Injected errors that may be reported, by entry index
  typedef struct {
    int idx;
    int uid;
    bit [3:0] groups;
    bit reported;
  } error_record_t;
  error_record_t error_records[$];
  int reports_seen;

  // Directed cases: stimulus is set by the case between the cycle halves
  bit engine_on;
  bit directed_mode;
  bit directed_ready;
  bit directed_commit;
  bit illegal_commit;
  int illegal_commits_taken;
  bit expect_bypass;
  alloc_record_t alloc_log[$];
  fetch_record_t fetch_log[$];
  lth_pred_update_t update_log[$];

  // Coverage
  int cover_cause[5];
  int cover_same_cycle_commit;
  int cover_back_to_back;
  int cover_fix_shrink;
  int cover_fix_extend;
  int cover_uq_restart;
  int cover_override;
  int cover_fault_block;
  int cover_top_fault;
  int cover_guess;
  int cover_known;
  int cover_updates;
  int cover_full;
  int cover_bypass;
  int cover_prefetch;
  int cover_resets;
  int cover_empty_redirect;
  int cover_stale;
  int cover_rewind_redirect;
  int cover_same_instruction;
  int cover_restore;
  int cover_read_restart;
  int cover_read_restart_mid;
  int cover_update_skip;
  int cover_restore_error;
  int cover_queue_error;
  int cover_inject_done;
  int cover_read_with_redirect;
  int cover_read_with_override;
  int max_occupancy;

  initial clk = 1'b0;
  always #CLOCK_HALF clk = ~clk;

  function automatic request_t no_request();
    request_t req;
    req.valid = 0;
    req.seq = 0;
    req.uid = 0;
    req.carried = '0;
    return req;
  endfunction

  function automatic int unsigned pick(int unsigned n);
    return (n <= 1) ? 0 : $urandom_range(n - 1, 0);
  endfunction

  function automatic bit chance(int unsigned percent_x10);
    return $urandom_range(999, 0) < percent_x10;
  endfunction

  // Target for a redirect or a taken prediction in a mode
  function automatic logic [XLEN-1:0] random_target(lth_satp_mode_e mode);
    logic [XLEN-1:0] va;
    int unsigned kind;
    kind = pick(100);
    va = {$urandom(), $urandom()};
    va[0] = 1'b0;
    case (mode)
      SATP_SV39: begin
        if (kind < 80) va = {{25{va[38]}}, va[38:0]};
        else if (kind < 92) va = 64'h0000_003F_FFFF_FF00 + XLEN'(2 * pick(64));
        else va = 64'h0000_0040_0000_0000 | {32'h0, va[31:0]};
      end
      SATP_SV48: begin
        if (kind < 80) va = {{16{va[47]}}, va[47:0]};
        else if (kind < 92) va = 64'h0000_7FFF_FFFF_FF00 + XLEN'(2 * pick(64));
        else va = 64'h0001_0000_0000_0000 | {32'h0, va[31:0]};
      end
      default: begin
        if (kind < 80) va = {16'h0, va[47:0]};
        else if (kind < 92) va = 64'h0000_FFFF_FFFF_FF00 + XLEN'(2 * pick(64));
        else va = 64'h0004_0000_0000_0000 | {32'h0, va[31:0]};
      end
    endcase
    return va;
  endfunction

  function automatic lth_ctx_t random_ctx();
    lth_ctx_t ctx;
    int unsigned kind;
    kind = pick(4);
    ctx.priv = (kind == 0) ? PRIV_M : (kind == 1) ? PRIV_S : PRIV_U;
    kind = pick(3);
    ctx.mode = (kind == 0) ? SATP_BARE : (kind == 1) ? SATP_SV39 : SATP_SV48;
    ctx.asid = ASID_W'($urandom());
    return ctx;
  endfunction

  function automatic lth_block_pred_t random_pred(logic [VA_W-1:0] start_va, int min_end,
                                                  int max_end);
    lth_block_pred_t pred;
    int unsigned kind;
    pred.end_offset = BLOCK_OFFSET_W'(min_end + 2 * pick((max_end - min_end) / 2 + 1));
    pred.taken = chance(500);
    kind = pick(5);
    if (pred.taken) begin
      pred.br_type = (kind == 0) ? BR_JAL : (kind == 1) ? BR_COND : (kind == 2) ? BR_CALL :
          (kind == 3) ? BR_RET : BR_JALR;
      pred.next_va = random_target(ctx_mode(model.ctx)) [VA_W-1:0];
    end else begin
      pred.br_type = (kind == 0) ? BR_COND : BR_NONE;
      pred.next_va = start_va + VA_W'(pred.end_offset);
    end
    return pred;
  endfunction

  function automatic lth_pred_resp_t random_resp();
    lth_pred_resp_t resp;
    resp.hit  = 1'b0;
    resp.pred = '0;
    resp.ckpt = {$urandom(), $urandom(), $urandom(), $urandom(), $urandom(), $urandom()};
    resp.meta = {$urandom(), $urandom(), $urandom(), $urandom()};
    return resp;
  endfunction

  // First position not yet delivered to the back end
  function automatic void frontier(output int seq, output int offset);
    seq = model.tail;
    offset = 0;
    for (int s = model.head; s < model.tail; s++) begin
      if (model.ent[s].delivered_end < int'(model.ent[s].pred.end_offset)) begin
        seq = s;
        offset = model.ent[s].delivered_end;
        return;
      end
    end
  endfunction

  function automatic bit complete(int seq);
    return model.held(seq) &&
        (model.ent[seq].delivered_end == int'(model.ent[seq].pred.end_offset));
  endfunction

  // Every stage drops what the squash covers; a block kept at the squash
  // entry loses its bytes from the squash offset
  function automatic void apply_squash_to_stand_ins(model_squash_t sq);
    fetch_item_t kept[$];
    foreach (fetch_items[i]) begin
      fetch_item_t item;
      item = fetch_items[i];
      if ((item.seq < sq.seq) || ((item.seq == sq.seq) && (item.begin_offset < sq.offset))) begin
        if ((item.seq == sq.seq) && (item.end_offset > sq.offset)) begin
          item.end_offset = sq.offset;
        end
        kept.push_back(item);
      end else if (!directed_mode && (i == 0) && (item.ready_cycle <= cycle) && chance(300)) begin
        // Predecode was presenting this block when the squash came: its
        // outputs in this cycle must be ignored
        stale_valid = 1;
        stale_item  = item;
      end
    end
    fetch_items = kept;
    foreach (model.ent[s]) begin
      if (s > sq.seq) begin
        model.ent[s].delivered_end = 0;
      end else if ((s == sq.seq) && (model.ent[s].delivered_end > sq.offset)) begin
        model.ent[s].delivered_end = sq.offset;
      end
    end
  endfunction

  task automatic clear_inputs();
    be_ifu_redirect_valid = 1'b0;
    be_ifu_redirect = '0;
    be_ifu_commit_valid = 1'b0;
    be_ifu_commit_ftq_idx = '0;
    uq_recovery_restart_valid = 1'b0;
    uq_recovery_restart_pos = '0;
    uq_recovery_restart_va_valid = 1'b0;
    uq_recovery_restart_va = '0;
    predecode_recovery_fix_valid_f4 = 1'b0;
    predecode_recovery_fix_f4 = '0;
    predecode_ftq_info_valid_f4 = 1'b0;
    predecode_ftq_info_f4 = '0;
    icache_ftq_req_ready_f0 = 1'b0;
    icache_ftq_oldest_valid = 1'b0;
    icache_ftq_oldest_ptr = '0;
    icache_ftq_prefetch_ready = 1'b0;
    pred_fag_resp_valid_p2 = 1'b0;
    pred_fag_resp_p2 = '0;
    pred_fag_resp_valid_p3 = 1'b0;
    pred_fag_resp_p3 = '0;
    ras_all_inject = '0;
  endtask

  task automatic reset_test_state();
    model.reset();
    fetch_items.delete();
    updates.delete();
    foreach (requests[i]) requests[i] = no_request();
    redirect_hold = 0;
    redirect_prev = 0;
    stale_valid = 0;
    last_redirect_valid = 0;
    rewind_now = 0;
    inject_pending = 0;
    inject_arm_prev = 0;
    inject_cmd = '0;
    inject_done_seen = 0;
    inject_armed_cycles = 0;
    inject_done_expect = -1;
    error_records.delete();
    init_wait = int'(pick(20));
    last_commit_cycle = cycle;
  endtask

  // Outputs that must be low while reset is held
  task automatic check_reset_outputs();
    if (ifu_be_redirect_ready || ifu_be_commit_ready || ftq_fag_alloc_ready ||
        ftq_icache_req_valid_f0 || ftq_icache_prefetch_valid || fag_pred_req_valid_p0 ||
        ftq_pred_update_valid || recovery_all_squash_valid || recovery_icache_fencei_valid ||
        recovery_itlb_sfence_valid || fag_ftq_alloc_valid_p0) begin
      model.fail("valid or ready output high in reset");
    end
  endtask

  // Address table for the queue, against the entries held before this cycle
  task automatic check_address_table();
    for (int k = 0; k < RENAME_WIDTH; k++) begin
      int seq;
      seq = model.seq_of_idx(uq_ftq_addr_idx_q[k]);
      if (model.held(seq)) begin
        lth_ftq_addr_t exp_addr;
        exp_addr.start_va = model.ent[seq].start_va;
        exp_addr.end_offset = model.ent[seq].pred.end_offset;
        exp_addr.taken = model.ent[seq].pred.taken;
        exp_addr.next_va = model.ent[seq].pred.next_va;
        exp_addr.addr_fault = model.ent[seq].exc != EXC_NONE;
        exp_addr.error = model.ent[seq].start_fail || model.ent[seq].pred_fail;
        // A cut shows its new prediction in its own cycle; the broadcast
        // itself is checked against the model separately
        if (recovery_ftq_cut_valid && recovery_ftq_cut_pred_valid &&
            (recovery_ftq_cut_pos.ptr.idx == uq_ftq_addr_idx_q[k])) begin
          exp_addr.end_offset = recovery_ftq_cut_pred.end_offset;
          exp_addr.taken   = recovery_ftq_cut_pred.taken;
          exp_addr.next_va = recovery_ftq_cut_pred.next_va;
          exp_addr.error   = model.ent[seq].start_fail;
        end
        // The fields of a failing entry are not to be used
        if (exp_addr.error) begin
          if (!ftq_uq_addr_q[k].error) begin
            model.fail($sformatf("address table port %0d entry %0d: error flag missing", k, seq));
          end
          cover_queue_error++;
        end else if (ftq_uq_addr_q[k] != exp_addr) begin
          model.fail($sformatf(
                     "address table port %0d entry %0d: %0h, expected %0h",
                     k,
                     seq,
                     ftq_uq_addr_q[k],
                     exp_addr
                     ));
        end
        if (exp_addr.addr_fault && (ftq_uq_fault_pc != model.ent[seq].fault_pc)) begin
          model.fail($sformatf(
                     "fault pc %0h, expected %0h", ftq_uq_fault_pc, model.ent[seq].fault_pc));
        end
      end
    end
  endtask

  // Broadcast expected from the action chosen last cycle
  task automatic check_broadcast(model_action_t act);
    if (recovery_all_squash_valid != model.squash_now.valid) begin
      model.fail($sformatf(
                 "squash valid %0b, expected %0b", recovery_all_squash_valid, model.squash_now.valid
                 ));
    end else if (model.squash_now.valid) begin
      if ((recovery_all_squash.pos.ptr != model.ptr_of(
              model.squash_now.seq
          )) || (int'(recovery_all_squash.pos.offset) != model.squash_now.offset) ||
              (recovery_all_squash.delivery_only != model.squash_now.delivery_only)) begin
        model.fail($sformatf(
                   "squash %0h, expected entry %0d offset %0d delivery_only %0b",
                   recovery_all_squash,
                   model.squash_now.seq,
                   model.squash_now.offset,
                   model.squash_now.delivery_only
                   ));
      end
    end
    if (recovery_all_ctx != model.ctx) begin
      model.fail($sformatf("ctx %0h, expected %0h", recovery_all_ctx, model.ctx));
    end
    if (recovery_icache_fencei_valid != (act.be_valid && (act.be.cause == CAUSE_FENCE_I))) begin
      model.fail("fence.i pulse mismatch");
    end
    if (recovery_itlb_sfence_valid != (act.be_valid && (act.be.cause == CAUSE_SFENCE_VMA))) begin
      model.fail("sfence pulse mismatch");
    end else if (recovery_itlb_sfence_valid) begin
      if ((recovery_itlb_sfence.rs1_valid != act.be.sfence_rs1_valid) ||
          (recovery_itlb_sfence.rs2_valid != act.be.sfence_rs2_valid) ||
          (recovery_itlb_sfence.vaddr != act.be.sfence_vaddr[VA_W-1:0]) ||
          (recovery_itlb_sfence.asid != act.be.sfence_asid)) begin
        model.fail("sfence operands mismatch");
      end
    end
  endtask

  // Predictor stand-in: answers at p2 and p3 for the blocks requested at p0
  task automatic drive_predictor_answers();
    request_t req2;
    request_t req3;
    req2 = requests[(cycle+2)%4];
    req3 = requests[(cycle+1)%4];
    pred_fag_resp_valid_p2 = 1'b0;
    pred_fag_resp_p2 = random_resp();
    pred_fag_resp_valid_p3 = 1'b0;
    pred_fag_resp_p3 = random_resp();
    if (req2.valid) begin
      pred_fag_resp_valid_p2 = chance(900);
      if (pred_fag_resp_valid_p2 && !directed_mode && chance(250)) begin
        pred_fag_resp_p2.hit  = 1'b1;
        pred_fag_resp_p2.pred = req2.carried;
        if (chance(200) && model.held(req2.seq)) begin
          pred_fag_resp_p2.pred = random_pred(model.ent[req2.seq].start_va, 2, 34);
        end
        requests[(cycle+2)%4].carried = pred_fag_resp_p2.pred;
      end
    end
    if (req3.valid) begin
      pred_fag_resp_valid_p3 = chance(900);
      if (pred_fag_resp_valid_p3 && !directed_mode && chance(250)) begin
        pred_fag_resp_p3.hit  = 1'b1;
        pred_fag_resp_p3.pred = req3.carried;
        if (chance(120) && model.held(req3.seq)) begin
          pred_fag_resp_p3.pred = random_pred(model.ent[req3.seq].start_va, 2, 34);
        end
      end
    end
  endtask

  // Predecode stand-in: one block part a cycle, with fixes and block facts
  task automatic drive_predecode();
    fetch_item_t item;
    lth_block_pred_t pred;
    int entry_end;
    predecode_recovery_fix_valid_f4 = 1'b0;
    predecode_recovery_fix_f4 = '0;
    predecode_ftq_info_valid_f4 = 1'b0;
    predecode_ftq_info_f4 = '0;
    info_driven = 0;
    if (stale_valid) begin
      stale_valid = 0;
      if ((stale_item.end_offset - stale_item.begin_offset) >= 4) begin
        predecode_recovery_fix_valid_f4 = 1'b1;
        predecode_recovery_fix_f4.ptr = model.ptr_of(stale_item.seq);
        predecode_recovery_fix_f4.old_end_offset = BLOCK_OFFSET_W'(stale_item.end_offset);
        predecode_recovery_fix_f4.pred =
            random_pred('0, stale_item.begin_offset + 2, stale_item.end_offset - 2);
        predecode_recovery_fix_f4.extend = 1'b0;
        fix_seq = stale_item.seq;
      end
      predecode_ftq_info_valid_f4 = 1'b1;
      predecode_ftq_info_f4.ptr = model.ptr_of(stale_item.seq);
      predecode_ftq_info_f4.end_offset = BLOCK_OFFSET_W'(stale_item.end_offset);
      predecode_ftq_info_f4.last_br_target = {$urandom(), $urandom()};
      info_driven = 1;
      info_seq = stale_item.seq;
      info_uid = stale_item.uid;
      cover_stale++;
      return;
    end
    while ((fetch_items.size() > 0) && (!model.alive(
        fetch_items[0].seq, fetch_items[0].uid
    ) || (fetch_items[0].begin_offset >= fetch_items[0].end_offset))) begin
      void'(fetch_items.pop_front());
    end
    if ((fetch_items.size() == 0) || (fetch_items[0].ready_cycle > cycle)) begin
      return;
    end
    item = fetch_items.pop_front();
    entry_end = int'(model.ent[item.seq].pred.end_offset);
    if (model.ent[item.seq].exc != EXC_NONE) begin
      model.ent[item.seq].delivered_end = item.end_offset;
      return;
    end
    if (!directed_mode && (item.end_offset == entry_end) && ((entry_end - item.begin_offset) >= 4) &&
        chance(
            60
        )) begin
      // Shrink: the block ends earlier
      pred = random_pred(model.ent[item.seq].start_va, item.begin_offset + 2, entry_end - 2);
      predecode_recovery_fix_valid_f4 = 1'b1;
      predecode_recovery_fix_f4.ptr = model.ptr_of(item.seq);
      predecode_recovery_fix_f4.old_end_offset = BLOCK_OFFSET_W'(entry_end);
      predecode_recovery_fix_f4.pred = pred;
      predecode_recovery_fix_f4.extend = 1'b0;
      fix_seq = item.seq;
      model.ent[item.seq].delivered_end = int'(pred.end_offset);
      entry_end = int'(pred.end_offset);
    end else if (!directed_mode && (item.end_offset == BLOCK_WINDOW_BYTES) &&
                 (entry_end == BLOCK_WINDOW_BYTES) &&
                 (item.begin_offset < BLOCK_WINDOW_BYTES - 2) && chance(
            40
        )) begin
      // Extend: a 32-bit instruction starts 2 bytes before the end
      pred =
          random_pred(model.ent[item.seq].start_va, BLOCK_WINDOW_BYTES + 2, BLOCK_WINDOW_BYTES + 2);
      predecode_recovery_fix_valid_f4 = 1'b1;
      predecode_recovery_fix_f4.ptr = model.ptr_of(item.seq);
      predecode_recovery_fix_f4.old_end_offset = BLOCK_OFFSET_W'(entry_end);
      predecode_recovery_fix_f4.pred = pred;
      predecode_recovery_fix_f4.extend = 1'b1;
      fix_seq = item.seq;
      model.ent[item.seq].delivered_end = BLOCK_WINDOW_BYTES - 2;
      return;
    end else begin
      model.ent[item.seq].delivered_end = item.end_offset;
      if (item.end_offset != entry_end) begin
        return;
      end
    end
    // Facts of the completed block
    predecode_ftq_info_valid_f4 = 1'b1;
    predecode_ftq_info_f4.ptr = model.ptr_of(item.seq);
    predecode_ftq_info_f4.end_offset = BLOCK_OFFSET_W'(entry_end);
    predecode_ftq_info_f4.cond_mask = BLOCK_HALFWORDS'($urandom());
    predecode_ftq_info_f4.last_br_type = lth_br_type_e'(pick(7));
    predecode_ftq_info_f4.last_br_offset = BLOCK_OFFSET_W'(entry_end - 2);
    predecode_ftq_info_f4.last_br_target = {$urandom(), $urandom()};
    info_driven = 1;
    info_seq = item.seq;
    info_uid = item.uid;
  endtask

  // Micro-op queue stand-in: an occasional restart from the first position
  // not yet delivered
  task automatic drive_queue_restart();
    int seq;
    int offset;
    uq_recovery_restart_valid = 1'b0;
    uq_recovery_restart_pos   = '0;
    uq_recovery_restart_va_valid = 1'b0;
    uq_recovery_restart_va = VA_W'({$urandom(), $urandom()});
    if (chance(model.squash_now.valid ? 50 : 4)) begin
      frontier(seq, offset);
      uq_recovery_restart_valid = 1'b1;
      uq_recovery_restart_pos.ptr = model.ptr_of(seq);
      uq_recovery_restart_pos.offset = BLOCK_OFFSET_W'(offset);
      uq_seq = seq;
      // A micro-op cache refetch, which wins the join, sends no PC
      if (model.held(seq) && chance(750)) begin
        uq_recovery_restart_va_valid = 1'b1;
        uq_recovery_restart_va = model.ent[seq].start_va + VA_W'(offset);
      end
    end
    for (int k = 0; k < RENAME_WIDTH; k++) begin
      uq_ftq_addr_idx_q[k] = FTQ_IDX_W'($urandom());
    end
  endtask

  // Back end: commits in order, redirects at delivered instructions
  task automatic drive_back_end();
    bit commit;
    int head_seq;
    int seq;
    int delivered;
    lth_redirect_t redirect;
    int unsigned kind;
    int size;
    int point;
    bit want;
    lth_satp_mode_e mode;

    be_ifu_commit_valid = 1'b0;
    be_ifu_commit_ftq_idx = model.ptr_of(model.head).idx;
    head_seq = model.head;
    seq = model.tail;

    // Commit rate by phase, so the queue fills at times
    commit = complete(head_seq) && (model.ent[head_seq].exc == EXC_NONE) &&
        chance((commit_phase == 0) ? 600 : (commit_phase == 1) ? 950 : 20);
    if (commit) begin
      be_ifu_commit_valid = 1'b1;
    end

    if (redirect_hold) begin
      be_ifu_redirect_valid = 1'b1;
      be_ifu_redirect = held_redirect;
      return;
    end
    be_ifu_redirect_valid = 1'b0;

    // Pick an instruction already delivered and not committed
    want = chance(redirect_prev ? 300 : 20);
    redirect = '0;
    redirect.ctx = chance(800) ? model.ctx : random_ctx();
    mode = ctx_mode(redirect.ctx);
    redirect.target = random_target(mode);
    redirect.sfence_rs1_valid = chance(500);
    redirect.sfence_rs2_valid = chance(500);
    redirect.sfence_vaddr = {$urandom(), $urandom()};
    redirect.sfence_asid = ASID_W'($urandom());

    if ((model.head == model.tail) && !model.gen_running) begin
      // Empty and stopped: restart from any index
      if (chance(200)) begin
        redirect.cause   = CAUSE_REFETCH;
        redirect.ftq_idx = FTQ_IDX_W'($urandom());
        redirect.offset  = '0;
        cover_empty_redirect++;
        be_ifu_redirect_valid = 1'b1;
      end
    end else if (model.held(
            head_seq
        ) && (model.ent[head_seq].exc != EXC_NONE) && (model.ent[head_seq].delivered_end > 0) &&
            chance(
            200
        )) begin
      // A fault block at the head takes its exception
      redirect.cause = CAUSE_EXCEPTION;
      redirect.ftq_idx = model.ptr_of(head_seq).idx;
      redirect.offset = '0;
      be_ifu_redirect_valid = !commit;
    end else if (rewind_now && (rewind_offset >= 4) && model.held(
            rewind_seq
        ) && (rewind_seq >= model.head) && (model.ent[rewind_seq].exc == EXC_NONE) && chance(
            500
        )) begin
      // The instruction just before a queue restart point is redirected
      // while fetch is being rewound there
      redirect.cause = CAUSE_MISPREDICT;
      redirect.ftq_idx = model.ptr_of(rewind_seq).idx;
      redirect.rvc = 1'b0;
      redirect.offset = BLOCK_OFFSET_W'(rewind_offset - 4);
      redirect.br_taken = 1'b1;
      redirect.br_type = BR_JAL;
      seq = rewind_seq;
      be_ifu_redirect_valid = !(commit && (seq == head_seq) && (rewind_offset == 0));
      cover_rewind_redirect++;
    end else if (redirect_prev && last_redirect_valid && model.held(
            last_redirect_seq
        ) && (last_redirect_seq >= model.head) && cause_after(
            last_redirect.cause
        ) && chance(
            500
        )) begin
      // The same instruction again: a second mispredict or an interrupt
      redirect.cause = chance(500) ? CAUSE_EXCEPTION : CAUSE_MISPREDICT;
      redirect.ftq_idx = model.ptr_of(last_redirect_seq).idx;
      redirect.rvc = last_redirect.rvc;
      redirect.offset = last_redirect.offset;
      redirect.br_taken = 1'b1;
      redirect.br_type = BR_JALR;
      seq = last_redirect_seq;
      point = int'(redirect.offset) + (cause_after(redirect.cause) ? size_of(redirect.rvc) : 0);
      be_ifu_redirect_valid = !(commit && (seq == head_seq) && (point == 0));
      cover_same_instruction++;
    end else if (want && (model.tail > model.head)) begin
      seq = model.head + int'(pick(model.tail - model.head));
      delivered = model.ent[seq].delivered_end;
      kind = pick(100);
      redirect.ftq_idx = model.ptr_of(seq).idx;
      redirect.rvc = chance(500);
      size = size_of(redirect.rvc);
      if (model.ent[seq].exc != EXC_NONE) begin
        // The only instruction of a fault block takes the exception
        redirect.cause = CAUSE_EXCEPTION;
      end else if (kind < 45) begin
        redirect.cause = CAUSE_MISPREDICT;
      end else if (kind < 65) begin
        redirect.cause = CAUSE_EXCEPTION;
      end else if (kind < 85) begin
        redirect.cause = CAUSE_REFETCH;
      end else if (kind < 92) begin
        redirect.cause = CAUSE_FENCE_I;
        redirect.rvc = 1'b0;
        size = 4;
      end else begin
        redirect.cause = CAUSE_SFENCE_VMA;
        redirect.rvc = 1'b0;
        size = 4;
      end
      if (redirect.cause == CAUSE_REFETCH) begin
        if (delivered >= 2) begin
          redirect.offset = BLOCK_OFFSET_W'(2 * pick(delivered / 2 + 1));
          be_ifu_redirect_valid = 1'b1;
        end
      end else if (redirect.cause == CAUSE_EXCEPTION) begin
        if (delivered >= 2) begin
          redirect.offset = BLOCK_OFFSET_W'(2 * pick(delivered / 2));
          be_ifu_redirect_valid = 1'b1;
        end
      end else if (delivered >= size) begin
        redirect.offset = BLOCK_OFFSET_W'(2 * pick((delivered - size) / 2 + 1));
        be_ifu_redirect_valid = 1'b1;
        if (redirect.cause == CAUSE_MISPREDICT) begin
          redirect.br_taken = chance(600);
          redirect.br_type  = redirect.br_taken ? BR_JAL : BR_COND;
          if (!redirect.br_taken) begin
            redirect.target = va_extend(model.ent[seq].start_va, mode) +
                XLEN'(int'(redirect.offset) + size);
          end
        end
      end
      // A redirect at the entry committed in the same cycle leaves it alive
      point = int'(redirect.offset) + (cause_after(redirect.cause) ? size : 0);
      if (be_ifu_redirect_valid && commit && (seq == head_seq)) begin
        if (point == 0) begin
          be_ifu_redirect_valid = 1'b0;
        end else begin
          cover_same_cycle_commit++;
        end
      end
    end

    if (be_ifu_redirect_valid) begin
      be_ifu_redirect = redirect;
      last_redirect = redirect;
      last_redirect_seq = seq;
      last_redirect_valid = (redirect.ftq_idx == model.ptr_of(seq).idx);
    end
  endtask

  // Blocks written at p0 and their predictor requests
  task automatic observe_allocation();
    requests[cycle%4] = no_request();
    alloc_seq_now = -1;
    if (fag_ftq_alloc_valid_p0) begin
      int seq;
      seq = model.allocate(ftq_fag_alloc_ptr, fag_ftq_alloc_p0);
      alloc_seq_now = seq;
      // With the micro-BTB left out every legal block starts as a guess
      model.ent[seq].guess = model.ent[seq].exc == EXC_NONE;
      inject_on_alloc(seq);
      if ((seq - model.head + 1) > max_occupancy) begin
        max_occupancy = seq - model.head + 1;
      end
      if ((seq - model.head + 1) >= FTQ_DEPTH - 2) begin
        cover_full++;
      end
      if (model.ent[seq].exc != EXC_NONE) begin
        cover_fault_block++;
        if (model.ent[seq].fault_pc == legal_top(model.mode())) begin
          cover_top_fault++;
        end
        if (fag_pred_req_valid_p0) begin
          model.fail("predictor request for a fault block");
        end
      end else begin
        if (!fag_pred_req_valid_p0 || (fag_pred_req_p0.ptr != model.ptr_of(
                seq
            )) || (fag_pred_req_p0.pc != model.ent[seq].start_va)) begin
          model.fail("predictor request does not match the block written");
        end
        requests[cycle%4] = '{1, seq, model.ent[seq].uid, model.ent[seq].pred};
      end
    end else if (fag_pred_req_valid_p0) begin
      model.fail("predictor request without a block");
    end
  endtask

  // Injection words: the 110-bit address word (start and its fault code
  // with their parity in bit 50, then the prediction with its parity in bit
  // 109), and the checkpoint and metadata word of 11 slices of 46 bits, the
  // first 4 of which hold the checkpoint
  localparam int ADDR_WORD_BITS = 110;
  localparam int START_GROUP_BITS = 51;
  localparam int FINAL_WORD_BITS = 11 * 46;
  localparam int CKPT_WORD_BITS = 4 * 46;

  function automatic bit inject_live();
    return inject_pending && ras_all_inject.arm && (ras_all_inject.array == ARRAY_FTQ);
  endfunction

  function automatic void record_error(int seq, bit [3:0] groups);
    error_records.push_back('{seq % FTQ_DEPTH, model.ent[seq].uid, groups, 0});
    inject_last_seq = seq;
  endfunction

  function automatic void inject_complete();
    inject_pending = 0;
    inject_done_expect = cycle + 1;
    inject_flips++;
  endfunction

  // Allocation takes an armed flip aimed at the address word
  function automatic void inject_on_alloc(int seq);
    if (!inject_live()) return;
    if (inject_bit < ADDR_WORD_BITS) begin
      if (inject_bit < START_GROUP_BITS) begin
        model.ent[seq].start_fail = 1;
        record_error(seq, 4'b0001);
        inject_last_group = 0;
      end else begin
        model.ent[seq].pred_fail = 1;
        record_error(seq, 4'b0010);
        inject_last_group = 1;
      end
      inject_complete();
    end else if (inject_bit >= ADDR_WORD_BITS + FINAL_WORD_BITS) begin
      inject_complete();
    end
  endfunction

  // A final write replaces the checkpoint and metadata word, and takes an
  // armed flip aimed at it
  function automatic void final_write(int seq, lth_ckpt_t ckpt, logic [PRED_META_W-1:0] meta);
    model.ent[seq].ckpt = ckpt;
    model.ent[seq].meta = meta;
    model.ent[seq].ckpt_fail = 0;
    model.ent[seq].meta_fail = 0;
    if (model.ent[seq].final_cycle < 0) model.ent[seq].final_cycle = cycle;
    if (!inject_live() || (inject_bit < ADDR_WORD_BITS)) return;
    if (inject_bit < ADDR_WORD_BITS + FINAL_WORD_BITS) begin
      model.ent[seq].meta_fail = 1;
      model.ent[seq].ckpt_fail = (inject_bit - ADDR_WORD_BITS) < CKPT_WORD_BITS;
      record_error(seq, model.ent[seq].ckpt_fail ? 4'b1100 : 4'b1000);
      inject_last_group = model.ent[seq].ckpt_fail ? 2 : 3;
    end
    inject_complete();
  endfunction

  // Overrides expected from the answers given this cycle, and the final
  // prediction written into the entry
  task automatic observe_override(output bit valid, output lth_fetch_fix_t ovr, output int ovr_seq);
    request_t req2;
    request_t req3;
    bit alive2;
    bit alive3;
    bit hit2;
    bit hit3;
    req2 = requests[(cycle+2)%4];
    req3 = requests[(cycle+1)%4];
    alive2 = req2.valid && model.alive(req2.seq, req2.uid);
    alive3 = req3.valid && model.alive(req3.seq, req3.uid);
    // Blocks just below the top of the legal range take no predictor answer
    hit2 = pred_fag_resp_valid_p2 && pred_fag_resp_p2.hit &&
        !(alive2 && below_top(model.ent[req2.seq].fault_pc, model.mode()));
    hit3 = pred_fag_resp_valid_p3 && pred_fag_resp_p3.hit &&
        !(alive3 && below_top(model.ent[req3.seq].fault_pc, model.mode()));
    valid = 0;
    ovr = '0;
    ovr_seq = 0;
    if (alive3 && hit3 &&
        (pred_fag_resp_p3.pred != model.ent[req3.seq].pred)) begin
      valid = 1;
      ovr_seq = req3.seq;
      ovr.ptr = model.ptr_of(req3.seq);
      ovr.old_end_offset = model.ent[req3.seq].pred.end_offset;
      ovr.pred = pred_fag_resp_p3.pred;
      final_write(req3.seq, pred_fag_resp_p3.ckpt, pred_fag_resp_p3.meta);
      model.ent[req3.seq].guess = 0;
    end else begin
      if (alive2 && hit2 && (pred_fag_resp_p2.pred != model.ent[req2.seq].pred)) begin
        valid = 1;
        ovr_seq = req2.seq;
        ovr.ptr = model.ptr_of(req2.seq);
        ovr.old_end_offset = model.ent[req2.seq].pred.end_offset;
        ovr.pred = pred_fag_resp_p2.pred;
      end
      if (alive2) begin
        final_write(req2.seq, pred_fag_resp_valid_p2 ? pred_fag_resp_p2.ckpt : '0,
                    pred_fag_resp_valid_p2 ? pred_fag_resp_p2.meta : '0);
        if (hit2) begin
          model.ent[req2.seq].guess = 0;
        end
      end
    end
    ovr.extend = ovr.pred.end_offset > ovr.old_end_offset;
    if (fag_recovery_override_valid != valid) begin
      model.fail($sformatf("override valid %0b, expected %0b", fag_recovery_override_valid, valid));
    end else if (valid && (fag_recovery_override != ovr)) begin
      model.fail($sformatf("override %0h, expected %0h", fag_recovery_override, ovr));
    end
  endtask

  task automatic observe_fetch();
    if (ftq_icache_req_valid_f0) begin
      model.check_fetch(ftq_icache_req_f0);
      if (ftq_uc_req_guess_u0 !== model.ent[model.fetch_seq].guess) begin
        model.fail($sformatf("guess flag %0b for entry %0d, expected %0b", ftq_uc_req_guess_u0,
                             model.fetch_seq, model.ent[model.fetch_seq].guess));
      end
      if (model.ent[model.fetch_seq].guess) cover_guess++;
      else if (model.ent[model.fetch_seq].exc == EXC_NONE) cover_known++;
      if (model.addr_fails(model.fetch_seq) && (model.fetch_seq != alloc_seq_now)) begin
        model.fail($sformatf("entry %0d fails parity and was presented to fetch", model.fetch_seq));
      end
      if (icache_ftq_req_ready_f0 && model.held(model.fetch_seq)) begin
        int ready_cycle;
        model.continue_va = model.ent[model.fetch_seq].pred.next_va;
        model.continue_known = 1;
        ready_cycle = cycle + 5 + int'(pick(4));
        if ((fetch_items.size() > 0) && (fetch_items[$].ready_cycle > ready_cycle)) begin
          ready_cycle = fetch_items[$].ready_cycle;
        end
        fetch_items.push_back('{model.fetch_seq, model.ent[model.fetch_seq].uid, model.fetch_begin,
                              int'(model.ent[model.fetch_seq].pred.end_offset), ready_cycle});
        model.fetch_seq++;
        model.fetch_begin = 0;
      end
    end
  endtask

  // A prefetch names an entry between the fetch pointer and the tail
  task automatic observe_prefetch();
    bit found;
    if (!ftq_icache_prefetch_valid) begin
      return;
    end
    found = 0;
    for (int s = fetch_seq_before; s < model.tail; s++) begin
      logic [VA_W-1:0] start;
      start = model.ent[s].start_va;
      if ((ftq_icache_prefetch_va == start) ||
          ((ftq_icache_prefetch_va == {start[VA_W-1:LINE_OFFSET_W] + 1'b1, 6'b0}) &&
           ((int'(start[LINE_OFFSET_W-1:0]) + int'(model.ent[s].pred.end_offset)) >
            LINE_BYTES))) begin
        found = 1;
      end
    end
    // A flipped start or end moves the prefetch, which is harmless
    for (int s = fetch_seq_before; s < model.tail; s++) begin
      if (model.addr_fails(s)) found = 1;
    end
    if (!found) begin
      model.fail($sformatf("prefetch %0h names no entry ahead of fetch", ftq_icache_prefetch_va));
    end
    if (icache_ftq_prefetch_ready) begin
      cover_prefetch++;
    end
  endtask

  // An entry whose start, prediction or written metadata fails sends no
  // update in its slot
  function automatic bit update_skipped(int seq);
    return model.ent[seq].start_fail || model.ent[seq].pred_fail ||
        ((model.ent[seq].final_cycle >= 0) && model.ent[seq].meta_fail);
  endfunction

  task automatic observe_update();
    while ((updates.size() > 0) && ((cycle - updates[0].cycle) >= UPDATE_DEADLINE) &&
           update_skipped(updates[0].seq)) begin
      if (ftq_pred_update_valid && ((cycle - updates[0].cycle) == UPDATE_DEADLINE)) begin
        model.fail($sformatf("update of entry %0d sent although it fails parity", updates[0].seq));
        model.ent.delete(updates[0].seq);
        void'(updates.pop_front());
        return;
      end
      model.ent.delete(updates[0].seq);
      void'(updates.pop_front());
      cover_update_skip++;
    end
    if (updates.size() > 0) begin
      if ((cycle - updates[0].cycle) > UPDATE_DEADLINE) begin
        model.fail($sformatf("update of entry %0d missing", updates[0].seq));
        void'(updates.pop_front());
      end
    end
    if (ftq_pred_update_valid) begin
      lth_pred_update_t exp_update;
      model_entry_t e;
      update_item_t item;
      if (updates.size() == 0) begin
        model.fail("update without a commit");
        return;
      end
      item = updates.pop_front();
      e = model.ent[item.seq];
      exp_update.start_va = e.start_va;
      exp_update.pred = e.pred;
      exp_update.info = e.facts_valid ? e.facts : '0;
      exp_update.info.ptr = model.ptr_of(item.seq);
      exp_update.mispredict = e.mispredict;
      exp_update.mispredict_offset = e.mispredict ? e.mispredict_offset : '0;
      exp_update.actual_taken = e.pred.taken;
      exp_update.actual_target = e.pred.next_va;
      exp_update.ckpt = e.ckpt;
      exp_update.meta = e.meta;
      if (ftq_pred_update != exp_update) begin
        model.fail($sformatf(
                   "update of entry %0d: %0h, expected %0h", item.seq, ftq_pred_update, exp_update
                   ));
      end
      model.ent.delete(item.seq);
      cover_updates++;
    end
  endtask

  // First half of a cycle: the checks of what was registered at the edge
  task automatic begin_cycle();
    model_action_t act;

    cycle++;
    // Entries whose update slot is this cycle were read out the cycle before
    foreach (updates[u]) begin
      if (((cycle - updates[u].cycle) >= UPDATE_DEADLINE) && (updates[u].seq + 1 > model.release_seq))
      begin
        model.release_seq = updates[u].seq + 1;
      end
    end

    // State of the previous cycle
    check_address_table();
    act = model.pending;
    model.apply_pending();
    check_broadcast(act);
    if (model.squash_now.valid) begin
      apply_squash_to_stand_ins(model.squash_now);
    end
    if (act.be_valid) cover_cause[act.be.cause]++;
    if (act.corr_valid && act.corr_is_fix && !act.corr.fix.extend) cover_fix_shrink++;
    if (act.corr_valid && act.corr_is_fix && act.corr.fix.extend) cover_fix_extend++;
    if (act.corr_valid && !act.corr_is_fix) cover_override++;
    if (act.uq_valid) cover_uq_restart++;
    rewind_now = act.uq_valid;
    rewind_seq = act.uq_seq;
    rewind_offset = act.uq_offset;

    // Checkpoint read for the redirect, fix or read restart that won last
    // cycle, as it stood when it was read
    if (ftq_fag_restore_valid != act.restore) begin
      model.fail($sformatf("checkpoint restore valid %0b, expected %0b", ftq_fag_restore_valid,
                           act.restore));
    end else if (ftq_fag_restore_valid) begin
      if (ftq_fag_restore_error != act.restore_fail) begin
        model.fail($sformatf("checkpoint restore error %0b, expected %0b", ftq_fag_restore_error,
                             act.restore_fail));
      end else if (act.restore_fail) begin
        cover_restore_error++;
      end else if (ftq_fag_restore_ckpt != act.restore_ckpt) begin
        model.fail("restored checkpoint mismatch");
      end else begin
        cover_restore++;
      end
    end
    if (act.ftq_valid) begin
      cover_read_restart++;
      if (act.ftq_offset != 0) cover_read_restart_mid++;
    end

    // The FTQ's ready sees only an announced cut, so after a fetch-side cut
    // the queue must have had room before the cut as well
    expect_bypass = model.restart_now && (model.fetch_seq == model.tail) &&
        (init_wait == 0) && ((model.tail - model.head) <= BYPASS_SLACK) &&
        (model.restart_announced || ((model.tail_before_cut - model.head) <= BYPASS_SLACK));

    if (init_wait > 0) init_wait--;
    pred_fag_init_done = (init_wait == 0);
  endtask

  // Register bank stand-in. A new injection is armed at random when allowed,
  // held until the FTQ's done, then dropped; one for another class, or a
  // random cancel, drops it early.
  task automatic drive_injection(bit allow_new);
    if (inject_cmd.arm) begin
      inject_armed_cycles++;
      if ((inject_done_seen && !inject_hold) || ((inject_cmd.array != ARRAY_FTQ) && (inject_armed_cycles > 20)) ||
          (allow_new && chance(3))) begin
        inject_cmd.arm = 1'b0;
      end
    end else if (allow_new && inject_random && chance(6)) begin
      int unsigned kind;
      kind = pick(10);
      inject_cmd.arm = 1'b1;
      inject_cmd.array = chance(850) ? ARRAY_FTQ : ARRAY_UQ;
      inject_cmd.bit_index = (kind < 4) ? 10'(pick(ADDR_WORD_BITS)) :
          (kind < 9) ? 10'(ADDR_WORD_BITS + pick(FINAL_WORD_BITS)) :
          10'(ADDR_WORD_BITS + FINAL_WORD_BITS + pick(1024 - ADDR_WORD_BITS - FINAL_WORD_BITS));
      inject_armed_cycles = 0;
    end
    inject_done_seen = 0;
    ras_all_inject = inject_cmd;
  endtask

  // The FTQ side of the protocol: a flip is taken from the cycle after a
  // rising edge of arm for the class, until arm falls; done follows the flip
  task automatic observe_injection();
    if (ftq_ras_inject_done != (inject_done_expect == cycle)) begin
      model.fail($sformatf("injection done %0b, expected %0b", ftq_ras_inject_done,
                           inject_done_expect == cycle));
    end
    if (ftq_ras_inject_done) begin
      inject_done_seen = 1;
      cover_inject_done++;
    end
  endtask

  // After this cycle's writes took any flip
  task automatic update_injection_edge();
    bit request;
    request = ras_all_inject.arm && (ras_all_inject.array == ARRAY_FTQ);
    if (request && !inject_arm_prev) begin
      inject_pending = 1;
      inject_bit = int'(ras_all_inject.bit_index);
    end else if (!request) begin
      inject_pending = 0;
    end
    inject_arm_prev = request;
  endtask

  // Error reports: each names an injected entry and a group its flip can
  // show as, once
  task automatic observe_reports();
    bit matched;
    int idx;
    int group;
    if (!ftq_ras_err_valid) return;
    reports_seen++;
    idx = int'(ftq_ras_err.location[4:0]);
    group = int'(ftq_ras_err.location[9:8]);
    if ((ftq_ras_err.array != ARRAY_FTQ) || !ftq_ras_err.corrected ||
        (ftq_ras_err.location[15:10] != '0) || (ftq_ras_err.location[7:5] != '0)) begin
      model.fail($sformatf("FTQ error report %0h malformed", ftq_ras_err));
    end
    matched = 0;
    foreach (error_records[r]) begin
      if (!matched && !error_records[r].reported && (error_records[r].idx == idx) &&
          error_records[r].groups[group]) begin
        error_records[r].reported = 1;
        matched = 1;
      end
    end
    if (!matched) begin
      model.fail($sformatf("FTQ error report of entry %0d group %0d matches no injected error",
                           idx, group));
    end
  endtask

  // Random stimulus of one cycle
  task automatic random_stimulus();
    if ((cycle % 1500) == 0) commit_phase = int'(pick(3));
    if ((cycle % 700) == 0) ready_phase = int'(pick(4));
    icache_ftq_req_ready_f0 = (ready_phase == 0) ? chance(300) : chance(900);
    icache_ftq_prefetch_ready = chance(500);
    drive_injection(1);
    drive_predictor_answers();
    drive_queue_restart();
    drive_back_end();
    drive_predecode();
  endtask

  // A read parity restart names the entry at the fetch pointer, which fails,
  // with its begin offset and the continue address. It must be raised when
  // that entry is presented in a cycle with no squash.
  task automatic check_read_error();
    read_error_seq = model.fetch_seq;
    if (ftq_recovery_read_error_valid) begin
      if ((ftq_recovery_read_error_pos.ptr != model.ptr_of(model.fetch_seq)) ||
          (int'(ftq_recovery_read_error_pos.offset) != model.fetch_begin) ||
          !model.addr_fails(model.fetch_seq)) begin
        model.fail($sformatf("read restart %0h, expected entry %0d offset %0d failing %0b",
                             ftq_recovery_read_error_pos, model.fetch_seq, model.fetch_begin,
                             model.addr_fails(model.fetch_seq)));
      end else begin
        // From offset 0 the entry goes and prediction restarts at the
        // continue address. From inside, the entry gets a not-taken guess to
        // the window end (or 2 past it) and the rest is fetched again.
        lth_block_pred_t exp_pred;
        exp_pred.end_offset = '0;
        exp_pred.taken = 1'b0;
        exp_pred.br_type = BR_NONE;
        exp_pred.next_va = model.continue_va;
        if (model.fetch_begin != 0) begin
          exp_pred.end_offset = BLOCK_OFFSET_W'((model.fetch_begin >= BLOCK_WINDOW_BYTES) ?
                                                BLOCK_WINDOW_BYTES + 2 : BLOCK_WINDOW_BYTES);
          exp_pred.next_va = model.ent[model.fetch_seq].start_va + VA_W'(exp_pred.end_offset);
        end
        if (!model.continue_known || (ftq_recovery_read_error_pred != exp_pred)) begin
          model.fail($sformatf("read restart prediction %0h, expected %0h (known %0b)",
                               ftq_recovery_read_error_pred, exp_pred, model.continue_known));
        end
      end
    end else if (model.addr_fails(model.fetch_seq) && model.continue_known &&
                 (model.fetch_seq != alloc_seq_now) && !model.squash_now.valid &&
                 !model.cut_now.valid) begin
      model.fail($sformatf("entry %0d fails at the fetch pointer and no read restart is raised",
                           model.fetch_seq));
    end
  endtask

  // Second half of a cycle: the outputs it produced, and what the model
  // takes from its inputs
  task automatic end_cycle();
    bit ovr_valid;
    lth_fetch_fix_t ovr;
    int ovr_seq;
    bit redirect_accepted;

    // Outputs of this cycle
    model.snapshot_checkpoints();
    observe_injection();
    observe_reports();
    observe_allocation();
    if (expect_bypass) begin
      if (!fag_ftq_alloc_valid_p0 || !ftq_icache_req_valid_f0 ||
          (ftq_icache_req_f0.ptr != model.ptr_of(
              model.tail - 1
          ))) begin
        model.fail("first block after a restart not bypassed to f0 in the restart cycle");
      end else begin
        cover_bypass++;
      end
    end
    if (directed_mode) begin
      if (fag_ftq_alloc_valid_p0) begin
        alloc_log.push_back('{cycle, model.tail - 1, ftq_fag_alloc_ptr, fag_ftq_alloc_p0.start_va});
      end
      if (ftq_icache_req_valid_f0) begin
        fetch_log.push_back('{cycle, icache_ftq_req_ready_f0, ftq_icache_req_f0});
      end
      if (ftq_pred_update_valid) begin
        update_log.push_back(ftq_pred_update);
      end
    end
    fetch_seq_before = model.fetch_seq;
    observe_prefetch();
    check_read_error();
    observe_fetch();
    observe_override(ovr_valid, ovr, ovr_seq);
    update_injection_edge();

    // Ready is high from the second cycle after reset on
    if (!ifu_be_redirect_ready || !ifu_be_commit_ready) begin
      model.fail("back-end ready low out of reset");
    end
    redirect_accepted = be_ifu_redirect_valid && ifu_be_redirect_ready;
    if ($test$plusargs("trace")) begin
      $write("T %0t c%0d head %0d tail %0d fetch %0d/%0d be %0b %0h uq %0b %0h", $time, cycle,
             model.head, model.tail, model.fetch_seq, model.fetch_begin, redirect_accepted,
             be_ifu_redirect, uq_recovery_restart_valid, uq_recovery_restart_pos);
      $display(" fix %0b %0h ovr %0b %0h sq %0b %0h cut %0b %0h", predecode_recovery_fix_valid_f4,
               predecode_recovery_fix_f4, ovr_valid, ovr, recovery_all_squash_valid,
               recovery_all_squash, recovery_ftq_cut_valid, recovery_ftq_cut_pos);
    end
    if (ftq_recovery_read_error_valid && redirect_accepted) cover_read_with_redirect++;
    if (ftq_recovery_read_error_valid && ovr_valid) cover_read_with_override++;
    model.arbitrate(redirect_accepted, be_ifu_redirect, uq_recovery_restart_valid,
                    uq_recovery_restart_pos, uq_seq, predecode_recovery_fix_valid_f4,
                    predecode_recovery_fix_f4, fix_seq, ovr_valid, ovr, ovr_seq,
                    ftq_recovery_read_error_valid, read_error_seq,
                    int'(ftq_recovery_read_error_pos.offset), ftq_recovery_read_error_pred, cycle);
    if (model.pending.uq_valid) model.pending.uq_pc_valid = uq_recovery_restart_va_valid;
    if (be_ifu_redirect_valid && !ifu_be_redirect_ready) begin
      redirect_hold = 1;
      held_redirect = be_ifu_redirect;
    end else begin
      redirect_hold = 0;
    end
    if (redirect_accepted && redirect_prev) cover_back_to_back++;
    redirect_prev = redirect_accepted;

    if (info_driven && model.alive(info_seq, info_uid)) begin
      model.ent[info_seq].facts_valid = 1;
      model.ent[info_seq].facts = predecode_ftq_info_f4;
    end

    // A commit that names no entry is a back-end error: the model keeps
    // its queue as it was
    if (be_ifu_commit_valid && ifu_be_commit_ready) begin
      if (illegal_commit) begin
        illegal_commits_taken++;
      end else begin
        updates.push_back('{model.head, cycle});
        model.head++;
      end
      last_commit_cycle = cycle;
    end
    observe_update();

    if ((cycle - last_commit_cycle) > WATCHDOG_CYCLES) begin
      model.fail("watchdog: no commit");
      last_commit_cycle = cycle;
    end
    if (directed_mode) begin
      check_allocation_stall();
    end
  endtask

  // Every cycle runs through this one process, so that Verilator, which
  // inlines every task, builds the checking code once. Inputs are driven
  // at STIMULUS_DELAY past the edge, a directed case may change them at
  // CASE_DELAY, and the outputs are observed at OBSERVE_DELAY.
  initial begin
    forever begin
      @(posedge clk);
      if (engine_on) begin
        #(STIMULUS_DELAY);
        begin_cycle();
        if (directed_mode) begin
          quiet_stimulus();
        end else begin
          random_stimulus();
        end
        #(OBSERVE_DELAY - STIMULUS_DELAY);
        end_cycle();
      end
    end
  end

  // Reset in the middle of traffic; the first cycle after it carries a
  // redirect, held until ready
  task automatic run_reset();
    @(posedge clk);
    #2;
    rst_n = 1'b0;
    clear_inputs();
    for (int i = 0; i < 3; i++) begin
      @(posedge clk);
      #1;
      cycle++;
      check_reset_outputs();
    end
    @(posedge clk);
    #1;
    cycle++;
    reset_test_state();
    rst_n = 1'b1;
    cover_resets++;
    cover_empty_redirect++;
    redirect_hold = 1;
    held_redirect = '0;
    held_redirect.cause = CAUSE_REFETCH;
    held_redirect.ftq_idx = FTQ_IDX_W'($urandom());
    held_redirect.target = 64'h0000_0000_8000_0000;
    held_redirect.ctx.priv = PRIV_M;
    held_redirect.ctx.mode = SATP_BARE;
    be_ifu_redirect_valid = 1'b1;
    be_ifu_redirect = held_redirect;
    #1;
    if (ifu_be_redirect_ready) begin
      model.arbitrate(1'b1, held_redirect, 1'b0, '0, 0, 1'b0, '0, 0, 1'b0, '0, 0);
      redirect_hold = 0;
    end
  endtask

  `include "tb_lth_ftq_cases.svh"

  initial begin
    int seed;
    int cycles;
    int reset_points[3];
    string test;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("cycles=%d", cycles)) cycles = 30000;
    if (!$value$plusargs("test=%s", test)) test = "all";
    void'($urandom(seed));
    model = new();
    cycle = 0;
    commit_phase = 0;
    ready_phase = 0;
    max_occupancy = 0;
    foreach (cover_cause[i]) cover_cause[i] = 0;
    {cover_same_cycle_commit, cover_back_to_back, cover_fix_shrink, cover_fix_extend,
     cover_uq_restart, cover_override, cover_fault_block, cover_top_fault, cover_guess, cover_known,
     cover_updates, cover_full, cover_bypass, cover_prefetch, cover_resets, cover_empty_redirect, cover_stale,
     cover_rewind_redirect, cover_same_instruction, cover_restore,
     cover_read_restart, cover_read_restart_mid, cover_update_skip, cover_restore_error,
     cover_queue_error, cover_inject_done, cover_read_with_redirect, cover_read_with_override} = '0;
    inject_pending = 0;
    inject_arm_prev = 0;
    inject_cmd = '0;
    inject_done_seen = 0;
    inject_done_expect = -1;
    inject_random = 0;
    inject_hold = 0;
    inject_flips = 0;
    reports_seen = 0;
    alloc_seq_now = -1;
    stale_valid = 0;
    last_redirect_valid = 0;
    rewind_now = 0;
    engine_on = 0;
    directed_mode = 0;
    directed_ready = 1;
    directed_commit = 0;
    illegal_commit = 0;
    illegal_commits_taken = 0;
    expect_bypass = 0;
    for (int i = 0; i < 3; i++) begin
      reset_points[i] = (i + 1) * cycles / 4 + int'(pick(100));
    end

    // Reset is asserted with an edge so that the asynchronous reset acts
    rst_n = 1'b1;
    clear_inputs();
    pred_fag_init_done = 1'b0;
    #1;
    rst_n = 1'b0;
    for (int k = 0; k < RENAME_WIDTH; k++) uq_ftq_addr_idx_q[k] = '0;
    repeat (3) begin
      @(posedge clk);
      #1;
      check_reset_outputs();
    end

    // Directed cases first, then random traffic
    if (test == "empty_commit") begin
      case_empty_commit();
    end else if ((test == "all") || (test == "directed")) begin
      run_directed_cases();
    end else begin
      model.fail($sformatf("unknown test %s", test));
    end
    engine_on = 0;
    if (test == "all") begin
      run_random_phase(cycles, reset_points);
    end

    // These cases run after the random phase, so they do not move its draws
    if ((test == "all") || (test == "directed")) begin
      run_copy_cases();
    end

    if (model.errors != 0) begin
      $display("FAIL tb_lth_ftq seed %0d test %s: %0d errors", seed, test, model.errors);
      $fatal(1, "tb_lth_ftq failed");
    end
    $display("PASS tb_lth_ftq seed %0d test %s cycles %0d", seed, test, cycle);
    $finish;
  end

  // Random traffic with resets in the middle, and the cases it must reach
  task automatic run_random_phase(int cycles, int reset_points[3]);
    directed_mode = 0;
    inject_random = 1;
    cover_resets--;
    run_reset();
    engine_on = 1;

    while (cycle < cycles) begin
      @(posedge clk);
      #(CHECK_DELAY);
      if (model.errors > 20) begin
        break;
      end
      if ((cycle == reset_points[0]) || (cycle == reset_points[1]) ||
          (cycle == reset_points[2])) begin
        engine_on = 0;
        run_reset();
        engine_on = 1;
      end
    end
    engine_on = 0;

    $display("COVER causes mispredict %0d exception %0d refetch %0d fence_i %0d sfence %0d",
             cover_cause[CAUSE_MISPREDICT], cover_cause[CAUSE_EXCEPTION],
             cover_cause[CAUSE_REFETCH], cover_cause[CAUSE_FENCE_I], cover_cause[CAUSE_SFENCE_VMA]);
    $display("COVER commit_with_redirect %0d back_to_back %0d empty_redirect %0d",
             cover_same_cycle_commit, cover_back_to_back, cover_empty_redirect);
    $display("COVER fix_shrink %0d fix_extend %0d uq_restart %0d override %0d fault_block %0d",
             cover_fix_shrink, cover_fix_extend, cover_uq_restart, cover_override,
             cover_fault_block);
    $display("COVER guess_presented %0d known_presented %0d", cover_guess, cover_known);
    $display("COVER fault_block_at_legal_top %0d", cover_top_fault);
    $display("COVER injections %0d done %0d reports %0d restores %0d", inject_flips,
             cover_inject_done, reports_seen, cover_restore);
    $display("COVER read_restarts %0d mid_block %0d skipped_updates %0d restore_errors %0d",
             cover_read_restart, cover_read_restart_mid, cover_update_skip, cover_restore_error);
    $display("COVER queue_port_errors %0d read_restart_with_redirect %0d with_override %0d",
             cover_queue_error, cover_read_with_redirect, cover_read_with_override);
    $display("COVER stale_outputs %0d redirect_at_rewind %0d same_instruction %0d", cover_stale,
             cover_rewind_redirect, cover_same_instruction);
    $display("COVER updates %0d near_full %0d max_occupancy %0d bypass %0d prefetch %0d resets %0d",
             cover_updates, cover_full, max_occupancy, cover_bypass, cover_prefetch, cover_resets);
    if ((cover_fix_shrink == 0) || (cover_fix_extend == 0) || (cover_uq_restart == 0) ||
        (cover_override == 0) || (cover_fault_block == 0) || (cover_same_cycle_commit == 0) ||
        (cover_guess == 0) || (cover_known == 0) ||
        (cover_back_to_back == 0) || (max_occupancy < FTQ_DEPTH - 2) || (cover_bypass == 0) ||
        (cover_cause[CAUSE_FENCE_I] == 0) || (cover_cause[CAUSE_SFENCE_VMA] == 0) ||
        (cover_stale == 0) || (inject_flips == 0) || (cover_restore == 0) ||
        (cover_read_restart == 0) || (cover_update_skip == 0) || (cover_restore_error == 0) ||
        (cover_queue_error == 0) || (reports_seen == 0) ||
        (cover_rewind_redirect == 0) || (cover_same_instruction == 0)) begin
      model.fail("a required case was not reached");
    end
  endtask

endmodule
