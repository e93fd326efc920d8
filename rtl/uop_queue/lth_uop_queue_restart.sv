// Restart point of the micro-op queue, its requests to recovery and the
// parity error report
module lth_uop_queue_restart
  import lth_pkg::*;
#(
    parameter  int unsigned DEPTH       = UQ_DEPTH,
    localparam int unsigned IDX_W       = $clog2(DEPTH),
    localparam int unsigned OUT_COUNT_W = $clog2(RENAME_WIDTH + 1)
) (
    input logic clk,
    input logic rst_n,

    input logic recovery_uq_squash_valid,
    // Only the squash point is needed here
    /* verilator lint_off UNUSEDSIGNAL */
    input lth_squash_t recovery_uq_squash,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic recovery_uq_continue,
    input logic recovery_uq_restart_valid,
    input logic [XLEN-1:0] recovery_uq_restart_va,
    input logic recovery_uq_cut_end,

    // Output lanes. The restart point reads their position, size, raw bits
    // and end mark, and their predicted next PC.
    /* verilator lint_off UNUSEDSIGNAL */
    input lth_uq_entry_t out_entry[RENAME_WIDTH],
    input lth_uop_t out_uop[RENAME_WIDTH],
    /* verilator lint_on UNUSEDSIGNAL */
    input logic [RENAME_WIDTH-1:0] out_occupied,
    input logic [RENAME_WIDTH-1:0] out_counted,
    input logic [RENAME_WIDTH-1:0] uq_parity_error_q,
    input logic [OUT_COUNT_W-1:0] take_count,
    input logic [OUT_COUNT_W-1:0] visible_count,
    input logic discard,
    input logic discard_ftq,
    input logic [IDX_W-1:0] head_slot,

    output logic restart_raise_q,
    output logic ftq_error_raise_q,
    output logic uq_recovery_restart_valid,
    output lth_fetch_pos_t uq_recovery_restart_pos,
    output lth_block_prior_t uq_recovery_restart_prior,
    output logic [VA_W-1:0] uq_recovery_restart_va,
    output logic uq_recovery_ftq_error_valid,
    output logic [XLEN-1:0] uq_recovery_ftq_error_pc,

    output logic uq_ras_err_valid,
    output lth_err_report_t uq_ras_err
);

  localparam int unsigned HALF_IDX_W = $clog2(BLOCK_HALFWORDS);

  logic [RENAME_WIDTH-1:0] out_cond;
  logic [RENAME_WIDTH-1:0] out_advance;
  lth_fetch_pos_t restart_pos_q;
  lth_block_prior_t restart_prior_q;
  logic [XLEN-1:0] next_pc_q;
  lth_fetch_pos_t restart_candidate;
  lth_block_prior_t prior_candidate;
  logic [XLEN-1:0] next_pc_candidate;
  logic ftq_error_cut;
  logic err_valid_q;
  logic [ERR_LOCATION_W-1:0] err_location_q;

  // Conditional branches, judged on the raw bits as predecode does
  always_comb begin
    for (int k = 0; k < RENAME_WIDTH; k++) begin
      if (out_entry[k].rvc) begin
        out_cond[k] = (out_entry[k].raw[1:0] == 2'b01) && (out_entry[k].raw[15:14] == 2'b11);
      end else begin
        out_cond[k] = (out_entry[k].raw[6:0] == 7'b1100011) &&
            (out_entry[k].raw[14:13] != 2'b01);
      end
    end
  end

  // Lanes that move the restart point: those rename takes, and in a discard
  // cycle also those kept in front of the failing lane, which stay offered
  // until rename takes them. A kept lane is counted once.
  always_comb begin
    for (int k = 0; k < RENAME_WIDTH; k++) begin
      out_advance[k] = !out_counted[k] &&
          ((OUT_COUNT_W'(k) < take_count) || (discard && (OUT_COUNT_W'(k) < visible_count)));
    end
  end

  // Restart point: the first micro-op not yet taken or kept, the
  // instructions of its block before it, and its PC
  always_comb begin
    lth_fetch_pos_t last_pos;
    logic last_end;
    logic last_rvc;
    logic [XLEN-1:0] last_next_pc;
    last_pos = out_entry[0].pos;
    last_end = out_entry[0].end_of_block;
    last_rvc = out_entry[0].rvc;
    last_next_pc = out_uop[0].pred_next_pc;
    for (int k = 1; k < RENAME_WIDTH; k++) begin
      if (out_advance[k]) begin
        last_pos = out_entry[k].pos;
        last_end = out_entry[k].end_of_block;
        last_rvc = out_entry[k].rvc;
        last_next_pc = out_uop[k].pred_next_pc;
      end
    end
    restart_candidate = restart_pos_q;
    prior_candidate   = restart_prior_q;
    next_pc_candidate = next_pc_q;
    if (|out_advance) begin
      next_pc_candidate = last_next_pc;
      if (last_end) begin
        restart_candidate.ptr = last_pos.ptr + 1'b1;
        restart_candidate.offset = '0;
        prior_candidate = '0;
      end else begin
        restart_candidate.ptr = last_pos.ptr;
        restart_candidate.offset = last_pos.offset +
            (last_rvc ? BLOCK_OFFSET_W'(2) : BLOCK_OFFSET_W'(4));
        if (last_pos.ptr != restart_pos_q.ptr) begin
          prior_candidate = '0;
        end
        for (int k = 0; k < RENAME_WIDTH; k++) begin
          if (out_advance[k] && (out_entry[k].pos.ptr == last_pos.ptr)) begin
            prior_candidate.count = prior_candidate.count + 1'b1;
            if (out_cond[k]) begin
              prior_candidate.cond_mask[out_entry[k].pos.offset[HALF_IDX_W:1]] = 1'b1;
            end
          end
        end
      end
    end

    // A squash at or before the restart point. A squash that ends its entry
    // there goes on at the next entry, predicted from the target, and one at
    // offset 0 empties the entry, whose index the next block takes. A squash
    // that continues the entry (a rewind or an extension) keeps the PC.
    //
    // We judge a squash by the continue flag and not by delivery_only. A
    // rewind that meets an override continues, and the target it comes with
    // is the override's, for a younger block.
    if (recovery_uq_squash_valid && pos_squashed(restart_candidate, recovery_uq_squash.pos)) begin
      restart_candidate = recovery_uq_squash.pos;
      if (recovery_uq_squash.pos.offset == '0) begin
        prior_candidate = '0;
      end
      if (!recovery_uq_continue) begin
        if (recovery_uq_cut_end && (recovery_uq_squash.pos.offset != '0)) begin
          restart_candidate.ptr = recovery_uq_squash.pos.ptr + 1'b1;
          restart_candidate.offset = '0;
          prior_candidate = '0;
        end
        if (recovery_uq_restart_valid && (recovery_uq_cut_end ||
                                          (recovery_uq_squash.pos.offset == '0))) begin
          next_pc_candidate = recovery_uq_restart_va;
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      restart_pos_q <= '0;
      restart_prior_q <= '0;
      next_pc_q <= '0;
      restart_raise_q <= 1'b0;
      ftq_error_raise_q <= 1'b0;
    end else begin
      restart_pos_q <= restart_candidate;
      restart_prior_q <= prior_candidate;
      next_pc_q <= next_pc_candidate;
      restart_raise_q <= discard && !ftq_error_cut;
      ftq_error_raise_q <= discard && ftq_error_cut;
    end
  end

  // An FTQ-field error cuts the entry only when none of its micro-ops was
  // offered yet. Otherwise the offered part needs the entry's own end of
  // block, so we only deliver again, and the FTQ repairs the entry when fetch
  // reads it.
  assign ftq_error_cut = discard_ftq && (restart_candidate.offset == '0);

  // The request leaves a cycle after the discard, when the restart point
  // already counts what rename took in the discard cycle
  assign uq_recovery_restart_valid = restart_raise_q;
  assign uq_recovery_restart_pos = restart_pos_q;
  assign uq_recovery_restart_prior = restart_prior_q;
  assign uq_recovery_restart_va = next_pc_q[VA_W-1:0];
  assign uq_recovery_ftq_error_valid = ftq_error_raise_q;
  assign uq_recovery_ftq_error_pc = next_pc_q;

  // Error report: the slot of the oldest lane that failed its parity check
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      err_valid_q <= 1'b0;
    end else begin
      err_valid_q <= |(out_occupied & uq_parity_error_q);
    end
  end

  always_ff @(posedge clk) begin
    if (|(out_occupied & uq_parity_error_q)) begin
      for (int k = RENAME_WIDTH - 1; k >= 0; k--) begin
        if (out_occupied[k] && uq_parity_error_q[k]) begin
          err_location_q <= ERR_LOCATION_W'(IDX_W'(head_slot + IDX_W'(k)));
        end
      end
    end
  end

  assign uq_ras_err_valid = err_valid_q;
  assign uq_ras_err.array = ARRAY_UQ;
  assign uq_ras_err.location = err_location_q;
  assign uq_ras_err.corrected = 1'b1;


endmodule
