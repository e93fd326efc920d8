// Fetch address generation
//
// p0 picks the start of the next fetch block (a restart from recovery or the
// running sequential address), writes the block into the FTQ and asks the
// main predictors about it. p1 to p3 carry the block so that the predictors'
// answers at p2 and p3 can be written into the FTQ as its final prediction;
// an answer that differs from the block's current prediction goes to recovery
// as an override. A start address that is not a legal fetch address makes a
// one-instruction fault block, and prediction then waits for a restart.
module lth_fag
  import lth_pkg::*;
(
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

    // FTQ
    input logic ftq_fag_alloc_ready,
    input lth_ftq_ptr_t ftq_fag_alloc_ptr,
    output logic fag_ftq_alloc_valid_p0,
    output lth_ftq_alloc_t fag_ftq_alloc_p0,
    output logic [XLEN-1:0] fag_ftq_fault_pc_p0,
    output logic fag_ftq_final_valid,
    output lth_ftq_final_t fag_ftq_final,
    // The history restore port of the main predictors is not defined yet
    /* verilator lint_off UNUSEDSIGNAL */
    input logic ftq_fag_restore_valid,
    input lth_ckpt_t ftq_fag_restore_ckpt,
    /* verilator lint_on UNUSEDSIGNAL */

    // Main predictors
    output logic fag_pred_req_valid_p0,
    output lth_pred_req_t fag_pred_req_p0,
    input logic pred_fag_resp_valid_p2,
    input lth_pred_resp_t pred_fag_resp_p2,
    input logic pred_fag_resp_valid_p3,
    input lth_pred_resp_t pred_fag_resp_p3,
    input logic pred_fag_init_done
);

  localparam logic [BLOCK_OFFSET_W-1:0] FALLTHROUGH_END = BLOCK_OFFSET_W'(BLOCK_WINDOW_BYTES);
  localparam logic [BLOCK_OFFSET_W-1:0] FAULT_BLOCK_END = BLOCK_OFFSET_W'(2);
  // Highest address bit translated by Sv39 and Sv48; every bit above it
  // must equal it
  localparam int unsigned SV39_TOP_BIT = 38;
  localparam int unsigned SV48_TOP_BIT = 47;

  // Block carried through p1 and p2
  typedef struct packed {
    lth_ftq_ptr_t ptr;
    lth_block_pred_t pred;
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

  logic valid_p1_q;
  logic valid_p2_q;
  logic valid_p3_q;
  stage_block_t block_p1_q;
  stage_block_t block_p2_q;
  lth_ftq_ptr_t ptr_p3_q;
  lth_block_pred_t pred_p3_q;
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

  assign active_p0 = recovery_fag_restart_valid || running_q;
  assign fire_p0   = active_p0 && pred_fag_init_done && ftq_fag_alloc_ready;

  // p0 block: fall through the whole window, or a fault block
  always_comb begin
    fag_ftq_alloc_p0.start_va = start_pc_p0[VA_W-1:0];
    fag_ftq_alloc_p0.pred.end_offset = FALLTHROUGH_END;
    fag_ftq_alloc_p0.pred.taken = 1'b0;
    fag_ftq_alloc_p0.pred.br_type = BR_NONE;
    fag_ftq_alloc_p0.pred.next_va = seq_pc_p0[VA_W-1:0];
    fag_ftq_alloc_p0.addr_exc = EXC_NONE;
    if (!legal_p0) begin
      fag_ftq_alloc_p0.pred.end_offset = FAULT_BLOCK_END;
      fag_ftq_alloc_p0.pred.next_va = '0;
      fag_ftq_alloc_p0.addr_exc = translated ? EXC_PAGE_FAULT : EXC_ACCESS_FAULT;
    end
  end

  assign fag_ftq_alloc_valid_p0 = fire_p0;
  assign fag_ftq_fault_pc_p0 = start_pc_p0;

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
      next_pc_q <= seq_pc_p0;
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

  // p2 answer
  assign hit_p2 = pred_fag_resp_valid_p2 && pred_fag_resp_p2.hit;
  assign final_pred_p2 = hit_p2 ? pred_fag_resp_p2.pred : block_p2_q.pred;
  assign override_p2 = live_p2 && hit_p2 && (pred_fag_resp_p2.pred != block_p2_q.pred);

  // p3 answer, compared with what p2 left in the entry
  assign hit_p3 = pred_fag_resp_valid_p3 && pred_fag_resp_p3.hit;
  assign override_p3 = live_p3 && hit_p3 && (pred_fag_resp_p3.pred != pred_p3_q);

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
      block_p1_q.ptr  <= ftq_fag_alloc_ptr;
      block_p1_q.pred <= fag_ftq_alloc_p0.pred;
    end
    if (live_p1) begin
      block_p2_q <= block_p1_q;
    end
    if (live_p2) begin
      ptr_p3_q  <= block_p2_q.ptr;
      pred_p3_q <= final_pred_p2;
    end
  end

  // Final prediction into the FTQ. A p3 override wins the write port because
  // it cuts the block in p2, which is younger.
  always_comb begin
    fag_ftq_final_valid = 1'b0;
    fag_ftq_final.ptr   = block_p2_q.ptr;
    fag_ftq_final.pred  = final_pred_p2;
    fag_ftq_final.ckpt  = pred_fag_resp_valid_p2 ? pred_fag_resp_p2.ckpt : '0;
    fag_ftq_final.meta  = pred_fag_resp_valid_p2 ? pred_fag_resp_p2.meta : '0;
    if (override_p3) begin
      fag_ftq_final_valid = 1'b1;
      fag_ftq_final.ptr   = ptr_p3_q;
      fag_ftq_final.pred  = pred_fag_resp_p3.pred;
      fag_ftq_final.ckpt  = pred_fag_resp_p3.ckpt;
      fag_ftq_final.meta  = pred_fag_resp_p3.meta;
    end else if (live_p2) begin
      fag_ftq_final_valid = 1'b1;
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

endmodule
