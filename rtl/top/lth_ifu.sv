// Lethem-IFU top level
//
// Prediction writes fetch blocks into the FTQ, the fetch path turns them into
// micro-ops through the ITLB, I-cache, predecode and decoder, and the micro-op
// queue hands them to rename in program order. Recovery control arbitrates
// every redirect and broadcasts the squash point to all stages.
module lth_ifu
  import lth_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Rename
    output logic [RENAME_WIDTH-1:0] ifu_rename_valid,
    output lth_uop_t [RENAME_WIDTH-1:0] ifu_rename_uop,
    input logic rename_ifu_ready,

    // Back-end redirect and commit
    input logic be_ifu_redirect_valid,
    input lth_redirect_t be_ifu_redirect,
    output logic ifu_be_redirect_ready,
    input logic be_ifu_commit_valid,
    input logic [FTQ_IDX_W-1:0] be_ifu_commit_ftq_idx,
    output logic ifu_be_commit_ready,

    // L2 read request and response
    output logic ifu_l2_req_valid,
    output lth_l2_req_t ifu_l2_req,
    input logic l2_ifu_req_ready,
    input logic l2_ifu_resp_valid,
    input lth_l2_resp_t l2_ifu_resp,
    output logic ifu_l2_resp_ready,

    // L2 invalidation request and acknowledge
    input logic l2_ifu_inv_valid,
    input logic [LINE_ADDR_W-1:0] l2_ifu_inv_line,
    output logic ifu_l2_inv_ready,
    output logic ifu_l2_inv_ack,

    // L2 TLB
    output logic ifu_l2tlb_req_valid,
    output lth_l2tlb_req_t ifu_l2tlb_req,
    input logic l2tlb_ifu_req_ready,
    input logic l2tlb_ifu_resp_valid,
    input lth_l2tlb_resp_t l2tlb_ifu_resp,
    output logic ifu_l2tlb_resp_ready,

    // APB register bank
    input logic apb_psel,
    input logic apb_penable,
    input logic apb_pwrite,
    input logic [APB_ADDR_W-1:0] apb_paddr,
    input logic [APB_DATA_W-1:0] apb_pwdata,
    input logic [APB_STRB_W-1:0] apb_pstrb,
    output logic [APB_DATA_W-1:0] apb_prdata,
    output logic apb_pready,
    output logic apb_pslverr,
    output logic ras_irq
);

  logic rst_sync_n;

  // Recovery broadcasts
  lth_ctx_t recovery_all_ctx;
  logic recovery_all_squash_valid;
  lth_squash_t recovery_all_squash;
  logic recovery_icache_fencei_valid;
  logic recovery_itlb_sfence_valid;
  lth_sfence_t recovery_itlb_sfence;

  // FTQ to fetch
  logic ftq_icache_req_valid_f0;
  lth_fetch_req_t ftq_icache_req_f0;
  logic icache_ftq_req_ready_f0;
  logic icache_ftq_oldest_valid;
  lth_ftq_ptr_t icache_ftq_oldest_ptr;
  logic ftq_icache_prefetch_valid;
  logic [VA_W-1:0] ftq_icache_prefetch_va;
  logic icache_ftq_prefetch_ready;

  // I-cache and ITLB
  logic icache_itlb_req_valid_f1;
  logic [VPN_W-1:0] icache_itlb_vpn_f1;
  lth_itlb_resp_t itlb_icache_resp_f1;
  logic icache_itlb_pf_valid;
  logic [VPN_W-1:0] icache_itlb_pf_vpn;
  lth_itlb_resp_t itlb_icache_pf_resp;

  // I-cache to predecode
  logic icache_predecode_valid_f2;
  lth_fetch_line_t icache_predecode_line_f2;
  logic icache_predecode_oldest_valid;
  lth_ftq_ptr_t icache_predecode_oldest_ptr;
  logic predecode_icache_ready_f2;

  // Predecode to recovery, FTQ and decode
  logic predecode_recovery_fix_valid_f4;
  lth_fetch_fix_t predecode_recovery_fix_f4;
  logic predecode_ftq_info_valid_f4;
  lth_block_info_t predecode_ftq_info_f4;
  logic [DECODE_WIDTH-1:0] predecode_decode_valid_f4;
  lth_fetch_inst_t [DECODE_WIDTH-1:0] predecode_decode_inst_f4;
  logic decode_predecode_ready_f4;

  // Decode to the micro-op queue
  logic [DECODE_WIDTH-1:0] decode_uq_valid_d1;
  lth_uq_entry_t [DECODE_WIDTH-1:0] decode_uq_entry_d1;
  logic uq_decode_ready_d1;
  logic queue_decode_ready_d1;
  logic order_decode_hold_d1;

  // Micro-op cache path into the queue
  logic [UC_WIDTH-1:0] uc_uq_valid_u2;
  logic [UC_WIDTH-1:0] order_uq_valid_u2;
  lth_ftq_ptr_t [DECODE_WIDTH-1:0] decode_order_ptr_d1;
  logic [DECODE_WIDTH-1:0] decode_order_end_d1;
  lth_uq_entry_t [UC_WIDTH-1:0] uc_uq_entry_u2;
  logic uq_uc_ready_u2;

  // Micro-op cache lookups beside the I-cache, and its share of the fetch path
  logic fetch_req_ready_f0;
  logic ftq_uc_req_guess_u0;
  logic uc_ftq_req_ready_u0;
  logic uc_icache_decide_valid_u1;
  lth_ftq_ptr_t uc_icache_decide_ptr_u1;
  logic [BLOCK_OFFSET_W-1:0] uc_icache_decide_begin_u1;
  logic [BLOCK_OFFSET_W-1:0] uc_icache_decide_end_u1;
  logic uc_icache_take_valid_u1;
  // The filter goes by the decision's pointer, and the fetch queue takes
  // the registered take
  /* verilator lint_off UNUSEDSIGNAL */
  lth_ftq_ptr_t uc_icache_take_ptr_u1;
  /* verilator lint_on UNUSEDSIGNAL */
  logic uc_icache_take_valid_u2;
  lth_ftq_ptr_t uc_icache_take_ptr_u2;
  // Hits keep the I-cache lines they were built from young
  logic [1:0] uc_icache_touch_valid;
  logic [IC_SET_W-1:0] uc_icache_touch_set[2];
  logic [IC_WAY_W-1:0] uc_icache_touch_way[2];
  logic [1:0] icache_uc_purge_valid;
  logic [1:0][IC_SET_W-1:0] icache_uc_purge_set;
  logic [1:0][IC_WAYS-1:0] icache_uc_purge_ways;
  logic filter_predecode_cut_skip;
  logic filter_predecode_valid_f2;
  lth_fetch_line_t filter_predecode_line_f2;
  lth_fetch_line_t filter_uc_line_f2;
  logic filter_icache_ready_f2;
  logic uc_ftq_fix_valid;
  lth_fetch_fix_t uc_ftq_fix;
  logic uc_ftq_fix_yield;
  logic uc_ftq_info_valid;
  lth_block_info_t uc_ftq_info;
  // Recovery takes the correction from the load cycle instead
  // verilator lint_off UNUSEDSIGNAL
  logic uc_recovery_fix_valid;
  lth_fetch_fix_t uc_recovery_fix;
  // verilator lint_on UNUSEDSIGNAL
  logic uc_recovery_refetch_valid;
  lth_fetch_pos_t uc_recovery_refetch_pos;
  logic uc_recovery_fixed_valid;
  lth_ftq_ptr_t uc_recovery_fixed_ptr;
  lth_block_pred_t uc_recovery_fixed_pred;
  logic join_recovery_fix_valid;
  lth_fetch_fix_t join_recovery_fix;
  logic join_recovery_fix_yield;
  logic join_recovery_restart_valid;
  lth_fetch_pos_t join_recovery_restart_pos;
  logic join_ftq_info_valid;
  lth_block_info_t join_ftq_info;

  // Micro-op cache parity reports
  logic uc_ras_tag_err_valid;
  lth_err_report_t uc_ras_tag_err;
  logic uc_ras_data_err_valid;
  lth_err_report_t uc_ras_data_err;
  logic uc_ras_inject_done;

  // Queue output stage and the FTQ address table
  logic [FTQ_IDX_W-1:0] uq_ftq_addr_idx_q[RENAME_WIDTH];
  lth_ftq_addr_t ftq_uq_addr_q[RENAME_WIDTH];
  logic [XLEN-1:0] ftq_uq_fault_pc;
  logic uq_recovery_restart_valid;
  lth_fetch_pos_t uq_recovery_restart_pos;
  lth_block_prior_t uq_recovery_restart_prior;
  logic uq_recovery_ftq_error_valid;
  logic [XLEN-1:0] uq_recovery_ftq_error_pc;
  lth_block_prior_t recovery_predecode_rewind_prior;
  logic uq_ras_err_valid;
  lth_err_report_t uq_ras_err;
  logic uq_ras_inject_done;
  logic recovery_uq_cut_end;
  lth_block_prior_t join_recovery_restart_prior;
  logic [VA_W-1:0] uq_recovery_restart_va;
  logic join_recovery_restart_va_valid;

  // Main predictors
  logic fag_pred_req_valid_p0;
  lth_pred_req_t fag_pred_req_p0;
  logic pred_fag_hold_p0;
  logic fag_pred_live_p2;
  logic fag_pred_override_p3;
  logic pred_fag_resp_valid_p2;
  lth_pred_resp_t pred_fag_resp_p2;
  logic pred_fag_resp_valid_p3;
  lth_pred_resp_t pred_fag_resp_p3;
  lth_block_pred_t fag_pred_held_p2;
  lth_block_pred_t fag_pred_held_p3;
  logic pred_fag_differ_p2;
  logic pred_fag_differ_p3;
  logic pred_fag_repeat_p2;
  logic pred_fag_repeat_p3;
  logic pred_fag_init_done;
  logic ftq_pred_update_valid;
  lth_pred_update_t ftq_pred_update;

  // Error reports, injection and event counts of the register bank
  lth_inject_t ras_all_inject;
  logic [ARRAY_CLASSES-1:0] all_ras_err_valid;
  lth_err_report_t [ARRAY_CLASSES-1:0] all_ras_err;
  logic [ARRAY_CLASSES-1:0] all_ras_inject_done;
  logic itlb_ras_err_valid;
  lth_err_report_t itlb_ras_err;
  logic itlb_ras_inject_done;
  logic icache_ras_poison_fill;
  logic icache_ras_tag_err_valid;
  lth_err_report_t icache_ras_tag_err;
  logic icache_ras_tag_inject_done;
  logic icache_ras_data_err_valid;
  lth_err_report_t icache_ras_data_err;
  logic icache_ras_data_inject_done;
  logic bpu_ras_update_drop;

  // Predictor parity events and injection
  logic fag_ras_err_valid;
  lth_err_report_t fag_ras_err;
  logic fag_ras_inject_done;
  logic btb_ras_err_valid;
  lth_err_report_t btb_ras_err;
  logic btb_ras_inject_done;
  logic tage_ras_err_valid;
  lth_err_report_t tage_ras_err;
  logic tage_ras_inject_done;
  logic ittage_ras_err_valid;
  lth_err_report_t ittage_ras_err;
  logic ittage_ras_inject_done;
  logic rstack_ras_err_valid;
  lth_err_report_t rstack_ras_err;
  logic rstack_ras_inject_done;
  lth_inject_t ras_fag_inject;
  lth_inject_t ras_btb_inject;
  lth_inject_t ras_tage_inject;
  lth_inject_t ras_ittage_inject;
  lth_inject_t ras_rstack_inject;

  lth_reset_sync u_reset_sync (
      .clk      (clk),
      .rst_in_n (rst_n),
      .rst_out_n(rst_sync_n)
  );

  // Prediction side

  // Recovery to the FTQ and fetch address generation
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
  logic recovery_uq_continue;
  lth_fetch_fix_t fag_recovery_override;
  logic fag_recovery_override_repeat;

  // Fetch address generation to the FTQ
  logic ftq_fag_alloc_ready;
  lth_ftq_ptr_t ftq_fag_alloc_ptr;
  logic fag_ftq_alloc_valid_p0;
  lth_ftq_alloc_t fag_ftq_alloc_p0;
  logic [XLEN-1:0] fag_ftq_fault_pc_p0;
  logic fag_ftq_guess_p0;
  logic fag_ftq_final_valid;
  lth_ftq_final_t fag_ftq_final;
  logic fag_ftq_final_hit;
  logic ftq_fag_restore_valid;
  lth_ckpt_t ftq_fag_restore_ckpt;
  logic ftq_fag_restore_error;
  logic ftq_predecode_cut_fetched;
  logic recovery_predecode_cut_valid;

  // FTQ read parity restart and FTQ errors
  logic ftq_recovery_read_error_valid;
  lth_fetch_pos_t ftq_recovery_read_error_pos;
  lth_block_pred_t ftq_recovery_read_error_pred;
  logic ftq_ras_err_valid;
  lth_err_report_t ftq_ras_err;
  logic ftq_ras_inject_done;

  lth_recovery u_recovery (
      .clk                            (clk),
      .rst_n                          (rst_sync_n),
      .be_ifu_redirect_valid          (be_ifu_redirect_valid),
      .be_ifu_redirect                (be_ifu_redirect),
      .ifu_be_redirect_ready          (ifu_be_redirect_ready),
      .be_ifu_commit_valid            (be_ifu_commit_valid),
      .be_ifu_commit_ftq_idx          (be_ifu_commit_ftq_idx),
      .ifu_be_commit_ready            (ifu_be_commit_ready),
      .uq_recovery_restart_valid      (join_recovery_restart_valid),
      .uq_recovery_restart_pos        (join_recovery_restart_pos),
      .uq_recovery_restart_prior      (join_recovery_restart_prior),
      .uq_recovery_ftq_error_valid    (uq_recovery_ftq_error_valid),
      .uq_recovery_ftq_error_pc       (uq_recovery_ftq_error_pc),
      .uq_recovery_restart_va_valid   (join_recovery_restart_va_valid),
      .uq_recovery_restart_va         (uq_recovery_restart_va),
      .predecode_recovery_fix_valid_f4(join_recovery_fix_valid),
      .predecode_recovery_fix_f4      (join_recovery_fix),
      .predecode_recovery_fix_yield_f4(join_recovery_fix_yield),
      .fag_recovery_override_valid    (fag_recovery_override_valid),
      .fag_recovery_override          (fag_recovery_override),
      .fag_recovery_override_repeat   (fag_recovery_override_repeat),
      .uc_recovery_fixed_valid        (uc_recovery_fixed_valid),
      .uc_recovery_fixed_ptr          (uc_recovery_fixed_ptr),
      .uc_recovery_fixed_pred         (uc_recovery_fixed_pred),
      .ftq_recovery_read_error_valid  (ftq_recovery_read_error_valid),
      .ftq_recovery_read_error_pos    (ftq_recovery_read_error_pos),
      .ftq_recovery_read_error_pred   (ftq_recovery_read_error_pred),
      .recovery_all_ctx               (recovery_all_ctx),
      .recovery_all_squash_valid      (recovery_all_squash_valid),
      .recovery_all_squash            (recovery_all_squash),
      .recovery_icache_fencei_valid   (recovery_icache_fencei_valid),
      .recovery_itlb_sfence_valid     (recovery_itlb_sfence_valid),
      .recovery_itlb_sfence           (recovery_itlb_sfence),
      .recovery_uq_continue           (recovery_uq_continue),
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
      .recovery_predecode_rewind_prior(recovery_predecode_rewind_prior),
      .recovery_fag_restart_valid     (recovery_fag_restart_valid),
      .recovery_fag_restart_va        (recovery_fag_restart_va),
      .recovery_fag_cut_valid         (recovery_fag_cut_valid),
      .recovery_fag_cut_pos           (recovery_fag_cut_pos)
  );

  lth_fag u_fag (
      .clk                         (clk),
      .rst_n                       (rst_sync_n),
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
      .pred_fag_hold_p0            (pred_fag_hold_p0),
      .fag_pred_live_p2            (fag_pred_live_p2),
      .fag_pred_override_p3        (fag_pred_override_p3),
      .pred_fag_resp_valid_p2      (pred_fag_resp_valid_p2),
      .pred_fag_resp_p2            (pred_fag_resp_p2),
      .pred_fag_resp_valid_p3      (pred_fag_resp_valid_p3),
      .pred_fag_resp_p3            (pred_fag_resp_p3),
      .fag_pred_held_p2            (fag_pred_held_p2),
      .fag_pred_held_p3            (fag_pred_held_p3),
      .pred_fag_differ_p2          (pred_fag_differ_p2),
      .pred_fag_differ_p3          (pred_fag_differ_p3),
      .pred_fag_repeat_p2          (pred_fag_repeat_p2),
      .pred_fag_repeat_p3          (pred_fag_repeat_p3),
      .pred_fag_init_done          (pred_fag_init_done),
      .fag_ras_err_valid           (fag_ras_err_valid),
      .fag_ras_err                 (fag_ras_err),
      .ras_fag_inject              (ras_fag_inject),
      .fag_ras_inject_done         (fag_ras_inject_done)
  );

  lth_bpu u_bpu (
      .clk                         (clk),
      .rst_n                       (rst_sync_n),
      .fag_pred_req_valid_p0       (fag_pred_req_valid_p0),
      .fag_pred_req_p0             (fag_pred_req_p0),
      .pred_fag_hold_p0            (pred_fag_hold_p0),
      .fag_pred_live_p2            (fag_pred_live_p2),
      .fag_pred_override_p3        (fag_pred_override_p3),
      .pred_fag_resp_valid_p2      (pred_fag_resp_valid_p2),
      .pred_fag_resp_p2            (pred_fag_resp_p2),
      .pred_fag_resp_valid_p3      (pred_fag_resp_valid_p3),
      .pred_fag_resp_p3            (pred_fag_resp_p3),
      .fag_pred_held_p2            (fag_pred_held_p2),
      .fag_pred_held_p3            (fag_pred_held_p3),
      .pred_fag_differ_p2          (pred_fag_differ_p2),
      .pred_fag_differ_p3          (pred_fag_differ_p3),
      .pred_fag_repeat_p2          (pred_fag_repeat_p2),
      .pred_fag_repeat_p3          (pred_fag_repeat_p3),
      .pred_fag_init_done          (pred_fag_init_done),
      .recovery_pred_restore_valid (recovery_ftq_restore_valid),
      .recovery_pred_restore_idx   (recovery_ftq_restore_idx),
      .ftq_pred_restore_valid      (ftq_fag_restore_valid),
      .ftq_pred_restore_ckpt       (ftq_fag_restore_ckpt),
      .ftq_pred_restore_error      (ftq_fag_restore_error),
      .recovery_pred_cut_pos       (recovery_ftq_cut_pos),
      .recovery_pred_cut_pred_valid(recovery_ftq_cut_pred_valid),
      .recovery_pred_cut_pred      (recovery_ftq_cut_pred),
      .ftq_pred_update_valid       (ftq_pred_update_valid),
      .ftq_pred_update             (ftq_pred_update),
      .bpu_ras_update_drop         (bpu_ras_update_drop),
      .btb_ras_err_valid           (btb_ras_err_valid),
      .btb_ras_err                 (btb_ras_err),
      .ras_btb_inject              (ras_btb_inject),
      .btb_ras_inject_done         (btb_ras_inject_done),
      .tage_ras_err_valid          (tage_ras_err_valid),
      .tage_ras_err                (tage_ras_err),
      .ras_tage_inject             (ras_tage_inject),
      .tage_ras_inject_done        (tage_ras_inject_done),
      .ittage_ras_err_valid        (ittage_ras_err_valid),
      .ittage_ras_err              (ittage_ras_err),
      .ras_ittage_inject           (ras_ittage_inject),
      .ittage_ras_inject_done      (ittage_ras_inject_done),
      .rstack_ras_err_valid        (rstack_ras_err_valid),
      .rstack_ras_err              (rstack_ras_err),
      .ras_rstack_inject           (ras_rstack_inject),
      .rstack_ras_inject_done      (rstack_ras_inject_done)
  );

  lth_ftq u_ftq (
      .clk                           (clk),
      .rst_n                         (rst_sync_n),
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
      .ftq_predecode_cut_fetched     (ftq_predecode_cut_fetched),
      .ftq_icache_req_valid_f0       (ftq_icache_req_valid_f0),
      .ftq_icache_req_f0             (ftq_icache_req_f0),
      .icache_ftq_req_ready_f0       (fetch_req_ready_f0),
      .icache_ftq_oldest_valid       (icache_ftq_oldest_valid),
      .icache_ftq_oldest_ptr         (icache_ftq_oldest_ptr),
      .ftq_uc_req_guess_u0           (ftq_uc_req_guess_u0),
      .ftq_icache_prefetch_valid     (ftq_icache_prefetch_valid),
      .ftq_icache_prefetch_va        (ftq_icache_prefetch_va),
      .icache_ftq_prefetch_ready     (icache_ftq_prefetch_ready),
      .predecode_ftq_info_valid_f4   (join_ftq_info_valid),
      .predecode_ftq_info_f4         (join_ftq_info),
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

  lth_itlb u_itlb (
      .clk                       (clk),
      .rst_n                     (rst_sync_n),
      .recovery_itlb_ctx         (recovery_all_ctx),
      .recovery_itlb_squash_valid(recovery_all_squash_valid),
      .recovery_itlb_sfence_valid(recovery_itlb_sfence_valid),
      .recovery_itlb_sfence      (recovery_itlb_sfence),
      .icache_itlb_req_valid_f1  (icache_itlb_req_valid_f1),
      .icache_itlb_vpn_f1        (icache_itlb_vpn_f1),
      .itlb_icache_resp_f1       (itlb_icache_resp_f1),
      .icache_itlb_pf_valid      (icache_itlb_pf_valid),
      .icache_itlb_pf_vpn        (icache_itlb_pf_vpn),
      .itlb_icache_pf_resp       (itlb_icache_pf_resp),
      .itlb_l2tlb_req_valid      (ifu_l2tlb_req_valid),
      .itlb_l2tlb_req            (ifu_l2tlb_req),
      .l2tlb_itlb_req_ready      (l2tlb_ifu_req_ready),
      .l2tlb_itlb_resp_valid     (l2tlb_ifu_resp_valid),
      .l2tlb_itlb_resp           (l2tlb_ifu_resp),
      .itlb_l2tlb_resp_ready     (ifu_l2tlb_resp_ready),
      .ras_itlb_inject           (ras_all_inject),
      .itlb_ras_inject_done      (itlb_ras_inject_done),
      .itlb_ras_err_valid        (itlb_ras_err_valid),
      .itlb_ras_err              (itlb_ras_err)
  );

  lth_icache u_icache (
      .clk                         (clk),
      .rst_n                       (rst_sync_n),
      .recovery_icache_ctx         (recovery_all_ctx),
      .recovery_icache_squash_valid(recovery_all_squash_valid),
      .recovery_icache_squash      (recovery_all_squash),
      .recovery_icache_fencei_valid(recovery_icache_fencei_valid),
      .ftq_icache_req_valid_f0     (ftq_icache_req_valid_f0 && uc_ftq_req_ready_u0),
      .ftq_icache_req_f0           (ftq_icache_req_f0),
      .icache_ftq_req_ready_f0     (icache_ftq_req_ready_f0),
      .icache_ftq_oldest_valid     (icache_ftq_oldest_valid),
      .icache_ftq_oldest_ptr       (icache_ftq_oldest_ptr),
      .ftq_icache_prefetch_valid   (ftq_icache_prefetch_valid),
      .ftq_icache_prefetch_va      (ftq_icache_prefetch_va),
      .icache_ftq_prefetch_ready   (icache_ftq_prefetch_ready),
      .icache_itlb_req_valid_f1    (icache_itlb_req_valid_f1),
      .icache_itlb_vpn_f1          (icache_itlb_vpn_f1),
      .itlb_icache_resp_f1         (itlb_icache_resp_f1),
      .icache_itlb_pf_valid        (icache_itlb_pf_valid),
      .icache_itlb_pf_vpn          (icache_itlb_pf_vpn),
      .itlb_icache_pf_resp         (itlb_icache_pf_resp),
      .icache_predecode_valid_f2   (icache_predecode_valid_f2),
      .icache_predecode_line_f2    (icache_predecode_line_f2),
      .predecode_icache_ready_f2   (filter_icache_ready_f2),
      .icache_predecode_oldest_valid(icache_predecode_oldest_valid),
      .icache_predecode_oldest_ptr (icache_predecode_oldest_ptr),
      .icache_l2_req_valid         (ifu_l2_req_valid),
      .icache_l2_req               (ifu_l2_req),
      .l2_icache_req_ready         (l2_ifu_req_ready),
      .l2_icache_resp_valid        (l2_ifu_resp_valid),
      .l2_icache_resp              (l2_ifu_resp),
      .icache_l2_resp_ready        (ifu_l2_resp_ready),
      .l2_icache_inv_valid         (l2_ifu_inv_valid),
      .l2_icache_inv_line          (l2_ifu_inv_line),
      .icache_l2_inv_ready         (ifu_l2_inv_ready),
      .icache_l2_inv_ack           (ifu_l2_inv_ack),
      .icache_uc_purge_valid       (icache_uc_purge_valid),
      .icache_uc_purge_set         (icache_uc_purge_set),
      .icache_uc_purge_ways        (icache_uc_purge_ways),
      .uc_icache_take_valid_u2     (uc_icache_take_valid_u2),
      .uc_icache_take_ptr_u2       (uc_icache_take_ptr_u2),
      .uc_icache_touch_valid       (uc_icache_touch_valid),
      .uc_icache_touch_set         (uc_icache_touch_set),
      .uc_icache_touch_way         (uc_icache_touch_way),
      .ras_icache_inject           (ras_all_inject),
      .icache_ras_poison_fill      (icache_ras_poison_fill),
      .icache_ras_tag_err_valid    (icache_ras_tag_err_valid),
      .icache_ras_tag_err          (icache_ras_tag_err),
      .icache_ras_tag_inject_done  (icache_ras_tag_inject_done),
      .icache_ras_data_err_valid   (icache_ras_data_err_valid),
      .icache_ras_data_err         (icache_ras_data_err),
      .icache_ras_data_inject_done (icache_ras_data_inject_done)
  );

  // A cut that corrects a prediction reaches the accesses still in flight
  assign recovery_predecode_cut_valid = recovery_ftq_cut_valid && recovery_ftq_cut_pred_valid;

  lth_predecode u_predecode (
      .clk                            (clk),
      .rst_n                          (rst_sync_n),
      .recovery_predecode_squash_valid(recovery_all_squash_valid),
      .recovery_predecode_squash      (recovery_all_squash),
      .uc_predecode_cut_skip          (filter_predecode_cut_skip),
      .uc_predecode_take_valid        (uc_icache_take_valid_u1),
      .uc_predecode_take_ptr          (uc_icache_take_ptr_u1),
      .icache_predecode_oldest_valid  (icache_predecode_oldest_valid),
      .icache_predecode_oldest_ptr    (icache_predecode_oldest_ptr),
      .icache_predecode_valid_f2      (filter_predecode_valid_f2),
      .icache_predecode_line_f2       (filter_predecode_line_f2),
      .recovery_predecode_cut_fetched (ftq_predecode_cut_fetched),
      .recovery_predecode_cut_valid   (recovery_predecode_cut_valid),
      .recovery_predecode_cut_pred    (recovery_ftq_cut_pred),
      .recovery_predecode_rewind_valid(recovery_ftq_rewind_valid),
      .recovery_predecode_rewind_pos  (recovery_ftq_rewind_pos),
      .recovery_predecode_rewind_prior(recovery_predecode_rewind_prior),
      .predecode_icache_ready_f2      (predecode_icache_ready_f2),
      .predecode_recovery_fix_valid_f4(predecode_recovery_fix_valid_f4),
      .predecode_recovery_fix_f4      (predecode_recovery_fix_f4),
      .predecode_ftq_info_valid_f4    (predecode_ftq_info_valid_f4),
      .predecode_ftq_info_f4          (predecode_ftq_info_f4),
      .predecode_decode_valid_f4      (predecode_decode_valid_f4),
      .predecode_decode_inst_f4       (predecode_decode_inst_f4),
      .decode_predecode_ready_f4      (decode_predecode_ready_f4)
  );

  lth_decode u_decode (
      .clk                         (clk),
      .rst_n                       (rst_sync_n),
      .recovery_decode_squash_valid(recovery_all_squash_valid),
      .recovery_decode_squash      (recovery_all_squash),
      .predecode_decode_valid_f4   (predecode_decode_valid_f4),
      .predecode_decode_inst_f4    (predecode_decode_inst_f4),
      .decode_predecode_ready_f4   (decode_predecode_ready_f4),
      .decode_uq_valid_d1          (decode_uq_valid_d1),
      .decode_uq_entry_d1          (decode_uq_entry_d1),
      .uq_decode_ready_d1          (uq_decode_ready_d1)
  );

  // A cut that ends its entry at the squash point, so the queue restarts at
  // the next entry
  assign recovery_uq_cut_end = recovery_ftq_cut_valid &&
      !(recovery_ftq_cut_pred_valid && (recovery_ftq_cut_pred.end_offset > recovery_ftq_cut_pos.offset));

  // A micro-op cache refetch starts its block at offset 0, so no instruction
  // comes before it
  assign join_recovery_restart_prior = (uq_recovery_restart_valid &&
      (join_recovery_restart_pos == uq_recovery_restart_pos)) ? uq_recovery_restart_prior : '0;

  // The queue's next PC belongs to the restart only when the queue's own
  // point won
  assign join_recovery_restart_va_valid = uq_recovery_restart_valid &&
      (join_recovery_restart_pos == uq_recovery_restart_pos);

  // Micro-op cache. Every FTQ entry goes to the I-cache and the micro-op
  // cache together.
  assign fetch_req_ready_f0 = icache_ftq_req_ready_f0 && uc_ftq_req_ready_u0;

  // The decoder writes only when the queue takes it and the order stage does
  // not hold a younger decoded block behind a held micro-op cache block
  assign uq_decode_ready_d1 = queue_decode_ready_d1 && !order_decode_hold_d1;

  lth_uop_cache u_uop_cache (
      .clk                      (clk),
      .rst_n                    (rst_sync_n),
      .recovery_uc_ctx          (recovery_all_ctx),
      .recovery_uc_squash_valid (recovery_all_squash_valid),
      .recovery_uc_squash       (recovery_all_squash),
      .recovery_uc_continue     (recovery_uq_continue),
      .recovery_uc_clear_valid  (recovery_icache_fencei_valid || recovery_itlb_sfence_valid),
      .ftq_uc_req_valid_u0      (ftq_icache_req_valid_f0 && icache_ftq_req_ready_f0),
      .ftq_uc_req_u0            (ftq_icache_req_f0),
      .ftq_uc_req_guess_u0      (ftq_uc_req_guess_u0),
      .uc_ftq_req_ready_u0      (uc_ftq_req_ready_u0),
      .uc_icache_decide_valid_u1(uc_icache_decide_valid_u1),
      .uc_icache_decide_ptr_u1  (uc_icache_decide_ptr_u1),
      .uc_icache_decide_begin_u1(uc_icache_decide_begin_u1),
      .uc_icache_decide_end_u1  (uc_icache_decide_end_u1),
      .uc_icache_take_valid_u1  (uc_icache_take_valid_u1),
      .uc_icache_take_ptr_u1    (uc_icache_take_ptr_u1),
      .uc_icache_take_valid_u2  (uc_icache_take_valid_u2),
      .uc_icache_take_ptr_u2    (uc_icache_take_ptr_u2),
      .uc_icache_touch_valid    (uc_icache_touch_valid),
      .uc_icache_touch_set      (uc_icache_touch_set),
      .uc_icache_touch_way      (uc_icache_touch_way),
      .icache_uc_purge_valid    (icache_uc_purge_valid),
      .icache_uc_purge_set      (icache_uc_purge_set),
      .icache_uc_purge_ways     (icache_uc_purge_ways),
      .icache_uc_line_valid_f2  (filter_predecode_valid_f2 && predecode_icache_ready_f2),
      .icache_uc_line_f2        (filter_uc_line_f2),
      .decode_uc_valid_d1       (decode_uq_valid_d1 & {DECODE_WIDTH{uq_decode_ready_d1}}),
      .decode_uc_entry_d1       (decode_uq_entry_d1),
      .uc_uq_valid_u2           (uc_uq_valid_u2),
      .uc_uq_entry_u2           (uc_uq_entry_u2),
      .uq_uc_ready_u2           (uq_uc_ready_u2),
      .uc_ftq_fix_valid         (uc_ftq_fix_valid),
      .uc_ftq_fix               (uc_ftq_fix),
      .uc_ftq_fix_yield         (uc_ftq_fix_yield),
      .uc_ftq_info_valid        (uc_ftq_info_valid),
      .uc_ftq_info              (uc_ftq_info),
      .uc_recovery_fix_valid    (uc_recovery_fix_valid),
      .uc_recovery_fix          (uc_recovery_fix),
      .uc_recovery_refetch_valid(uc_recovery_refetch_valid),
      .uc_recovery_refetch_pos  (uc_recovery_refetch_pos),
      .uc_recovery_fixed_valid  (uc_recovery_fixed_valid),
      .uc_recovery_fixed_ptr    (uc_recovery_fixed_ptr),
      .uc_recovery_fixed_pred   (uc_recovery_fixed_pred),
      .uc_ras_tag_err_valid     (uc_ras_tag_err_valid),
      .uc_ras_tag_err           (uc_ras_tag_err),
      .uc_ras_data_err_valid    (uc_ras_data_err_valid),
      .uc_ras_data_err          (uc_ras_data_err),
      .ras_uc_inject            (ras_all_inject),
      .uc_ras_inject_done       (uc_ras_inject_done)
  );

  lth_uop_cache_filter u_uop_cache_filter (
      .clk                         (clk),
      .rst_n                       (rst_sync_n),
      .recovery_filter_squash_valid(recovery_all_squash_valid),
      .recovery_filter_squash      (recovery_all_squash),
      .uc_filter_decide_valid_u1   (uc_icache_decide_valid_u1),
      .uc_filter_decide_ptr_u1     (uc_icache_decide_ptr_u1),
      .uc_filter_decide_begin_u1   (uc_icache_decide_begin_u1),
      .uc_filter_decide_end_u1     (uc_icache_decide_end_u1),
      .uc_filter_take_valid_u1     (uc_icache_take_valid_u1),
      .icache_filter_valid_f2      (icache_predecode_valid_f2),
      .icache_filter_line_f2       (icache_predecode_line_f2),
      .filter_icache_ready_f2      (filter_icache_ready_f2),
      .filter_predecode_cut_skip   (filter_predecode_cut_skip),
      .filter_predecode_valid_f2   (filter_predecode_valid_f2),
      .filter_predecode_line_f2    (filter_predecode_line_f2),
      .predecode_filter_ready_f2   (predecode_icache_ready_f2),
      .icache_filter_purge_valid   (icache_uc_purge_valid),
      .icache_filter_purge_set     (icache_uc_purge_set),
      .icache_filter_purge_ways    (icache_uc_purge_ways),
      .filter_uc_line_f2           (filter_uc_line_f2)
  );

  always_comb begin
    for (int k = 0; k < DECODE_WIDTH; k++) begin
      decode_order_ptr_d1[k] = decode_uq_entry_d1[k].pos.ptr;
      decode_order_end_d1[k] = decode_uq_entry_d1[k].end_of_block;
    end
  end

  lth_uop_cache_order u_uop_cache_order (
      .clk                        (clk),
      .rst_n                      (rst_sync_n),
      .recovery_order_squash_valid(recovery_all_squash_valid),
      .recovery_order_squash      (recovery_all_squash),
      .uc_order_refetch_valid     (uc_recovery_refetch_valid),
      .uc_order_refetch_ptr       (uc_recovery_refetch_pos.ptr),
      .decode_order_written_d1    (decode_uq_valid_d1 & {DECODE_WIDTH{uq_decode_ready_d1}}),
      .decode_order_ptr_d1        (decode_order_ptr_d1),
      .decode_order_end_d1        (decode_order_end_d1),
      .uc_order_fix_valid         (1'b0),
      .uc_order_valid_u2          (uc_uq_valid_u2),
      .uc_order_written_u2        (uq_uc_ready_u2 && (order_uq_valid_u2 != '0)),
      .decode_order_ptr0_d1       (decode_uq_entry_d1[0].pos.ptr),
      .order_decode_hold_d1       (order_decode_hold_d1),
      .uc_order_ptr_u2            (uc_uq_entry_u2[0].pos.ptr),
      .order_uq_valid_u2          (order_uq_valid_u2)
  );

  // The micro-op cache's correction goes to recovery in its load cycle,
  // with the FTQ write. Its squash then lands while the block is written,
  // before any of the block's micro-ops can sit in the rename lanes.
  lth_uop_cache_join u_uop_cache_join (
      .clk                        (clk),
      .rst_n                      (rst_sync_n),
      .recovery_join_squash_valid (recovery_all_squash_valid),
      .recovery_join_squash       (recovery_all_squash),
      .predecode_join_fix_valid   (predecode_recovery_fix_valid_f4),
      .predecode_join_fix         (predecode_recovery_fix_f4),
      .uc_join_fix_valid          (uc_ftq_fix_valid),
      .uc_join_fix                (uc_ftq_fix),
      .uc_join_fix_yield          (uc_ftq_fix_yield),
      .join_recovery_fix_valid    (join_recovery_fix_valid),
      .join_recovery_fix          (join_recovery_fix),
      .join_recovery_fix_yield    (join_recovery_fix_yield),
      .uq_join_restart_valid      (uq_recovery_restart_valid),
      .uq_join_restart_pos        (uq_recovery_restart_pos),
      .uc_join_refetch_valid      (uc_recovery_refetch_valid),
      .uc_join_refetch_pos        (uc_recovery_refetch_pos),
      .join_recovery_restart_valid(join_recovery_restart_valid),
      .join_recovery_restart_pos  (join_recovery_restart_pos),
      .predecode_join_info_valid  (predecode_ftq_info_valid_f4),
      .predecode_join_info        (predecode_ftq_info_f4),
      .uc_join_info_valid         (uc_ftq_info_valid),
      .uc_join_info               (uc_ftq_info),
      .join_ftq_info_valid        (join_ftq_info_valid),
      .join_ftq_info              (join_ftq_info)
  );

  lth_uop_queue u_uop_queue (
      .clk                      (clk),
      .rst_n                    (rst_sync_n),
      .recovery_uq_ctx          (recovery_all_ctx),
      .recovery_uq_squash_valid (recovery_all_squash_valid),
      .recovery_uq_continue     (recovery_uq_continue),
      .recovery_uq_cut_pred_valid(recovery_ftq_cut_valid && recovery_ftq_cut_pred_valid),
      .recovery_uq_cut_taken    (recovery_ftq_cut_pred.taken),
      .recovery_uq_cut_next_va  (recovery_ftq_cut_pred.next_va),
      .recovery_uq_squash       (recovery_all_squash),
      .decode_uq_valid_d1       (decode_uq_valid_d1 & {DECODE_WIDTH{!order_decode_hold_d1}}),
      .decode_uq_entry_d1       (decode_uq_entry_d1),
      .uq_decode_ready_d1       (queue_decode_ready_d1),
      .uc_uq_valid_u2           (order_uq_valid_u2),
      .uc_uq_entry_u2           (uc_uq_entry_u2),
      .uq_uc_ready_u2           (uq_uc_ready_u2),
      .uq_ftq_addr_idx_q        (uq_ftq_addr_idx_q),
      .ftq_uq_addr_q            (ftq_uq_addr_q),
      .ftq_uq_fault_pc          (ftq_uq_fault_pc),
      .recovery_uq_restart_valid  (recovery_fag_restart_valid),
      .recovery_uq_restart_va     (recovery_fag_restart_va),
      .recovery_uq_cut_end        (recovery_uq_cut_end),
      .uq_recovery_restart_valid  (uq_recovery_restart_valid),
      .uq_recovery_restart_pos    (uq_recovery_restart_pos),
      .uq_recovery_restart_prior  (uq_recovery_restart_prior),
      .uq_recovery_restart_va     (uq_recovery_restart_va),
      .uq_recovery_ftq_error_valid(uq_recovery_ftq_error_valid),
      .uq_recovery_ftq_error_pc   (uq_recovery_ftq_error_pc),
      .uq_rename_valid          (ifu_rename_valid),
      .uq_rename_uop            (ifu_rename_uop),
      .rename_uq_ready          (rename_ifu_ready),
      .ras_uq_inject            (ras_all_inject),
      .uq_ras_err_valid         (uq_ras_err_valid),
      .uq_ras_err               (uq_ras_err),
      .uq_ras_inject_done       (uq_ras_inject_done)
  );

  // Injection into the predictor arrays, one net a unit
  assign ras_fag_inject = ras_all_inject;
  assign ras_btb_inject = ras_all_inject;
  assign ras_tage_inject = ras_all_inject;
  assign ras_ittage_inject = ras_all_inject;
  assign ras_rstack_inject = ras_all_inject;

  // Error reports and injection completions by array class
  always_comb begin
    all_ras_err_valid = '0;
    all_ras_err = '0;
    all_ras_inject_done = '0;
    for (int k = 0; k < ARRAY_CLASSES; k++) begin
      all_ras_err[k].array = lth_array_e'(k);
    end
    all_ras_err_valid[ARRAY_ITLB] = itlb_ras_err_valid;
    all_ras_err[ARRAY_ITLB] = itlb_ras_err;
    all_ras_inject_done[ARRAY_ITLB] = itlb_ras_inject_done;
    all_ras_err_valid[ARRAY_UC_TAG] = uc_ras_tag_err_valid;
    all_ras_err[ARRAY_UC_TAG] = uc_ras_tag_err;
    all_ras_err_valid[ARRAY_UC_DATA] = uc_ras_data_err_valid;
    all_ras_err[ARRAY_UC_DATA] = uc_ras_data_err;
    all_ras_inject_done[ARRAY_UC_TAG] = uc_ras_inject_done &&
        (ras_all_inject.array == ARRAY_UC_TAG);
    all_ras_inject_done[ARRAY_UC_DATA] = uc_ras_inject_done &&
        (ras_all_inject.array == ARRAY_UC_DATA);
    all_ras_err_valid[ARRAY_UBTB] = fag_ras_err_valid;
    all_ras_err[ARRAY_UBTB] = fag_ras_err;
    all_ras_inject_done[ARRAY_UBTB] = fag_ras_inject_done;
    all_ras_err_valid[ARRAY_BTB] = btb_ras_err_valid;
    all_ras_err[ARRAY_BTB] = btb_ras_err;
    all_ras_inject_done[ARRAY_BTB] = btb_ras_inject_done;
    all_ras_err_valid[ARRAY_TAGE] = tage_ras_err_valid;
    all_ras_err[ARRAY_TAGE] = tage_ras_err;
    all_ras_inject_done[ARRAY_TAGE] = tage_ras_inject_done;
    all_ras_err_valid[ARRAY_ITTAGE] = ittage_ras_err_valid;
    all_ras_err[ARRAY_ITTAGE] = ittage_ras_err;
    all_ras_inject_done[ARRAY_ITTAGE] = ittage_ras_inject_done;
    all_ras_err_valid[ARRAY_RSTACK] = rstack_ras_err_valid;
    all_ras_err[ARRAY_RSTACK] = rstack_ras_err;
    all_ras_inject_done[ARRAY_RSTACK] = rstack_ras_inject_done;
    all_ras_err_valid[ARRAY_UQ] = uq_ras_err_valid;
    all_ras_err[ARRAY_UQ] = uq_ras_err;
    all_ras_inject_done[ARRAY_UQ] = uq_ras_inject_done;
    all_ras_err_valid[ARRAY_IC_TAG] = icache_ras_tag_err_valid;
    all_ras_err[ARRAY_IC_TAG] = icache_ras_tag_err;
    all_ras_inject_done[ARRAY_IC_TAG] = icache_ras_tag_inject_done;
    all_ras_err_valid[ARRAY_IC_DATA] = icache_ras_data_err_valid;
    all_ras_err[ARRAY_IC_DATA] = icache_ras_data_err;
    all_ras_inject_done[ARRAY_IC_DATA] = icache_ras_data_inject_done;
    all_ras_err_valid[ARRAY_FTQ] = ftq_ras_err_valid;
    all_ras_err[ARRAY_FTQ] = ftq_ras_err;
    all_ras_inject_done[ARRAY_FTQ] = ftq_ras_inject_done;
  end

  lth_ras_regs u_ras_regs (
      .clk                   (clk),
      .rst_n                 (rst_sync_n),
      .apb_psel              (apb_psel),
      .apb_penable           (apb_penable),
      .apb_pwrite            (apb_pwrite),
      .apb_paddr             (apb_paddr),
      .apb_pwdata            (apb_pwdata),
      .apb_pstrb             (apb_pstrb),
      .apb_prdata            (apb_prdata),
      .apb_pready            (apb_pready),
      .apb_pslverr           (apb_pslverr),
      .ras_irq               (ras_irq),
      .all_ras_err_valid     (all_ras_err_valid),
      .all_ras_err           (all_ras_err),
      .all_ras_inject_done   (all_ras_inject_done),
      .icache_ras_poison_fill(icache_ras_poison_fill),
      .bpu_ras_update_drop   (bpu_ras_update_drop),
      .ras_all_inject        (ras_all_inject)
  );

endmodule
