// Fetch-path filter between the I-cache and predecode
//
// Every FTQ entry is handed to the I-cache and the micro-op cache in the same
// cycle, so the I-cache path also carries the blocks that the micro-op cache
// delivers. A line access waits here until the micro-op cache has decided its
// entry, and is dropped when the micro-op cache took the bytes it holds.
module lth_uop_cache_filter
  import lth_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic recovery_filter_squash_valid,
    // A delivery-only squash rolls back like any other
    /* verilator lint_off UNUSEDSIGNAL */
    input lth_squash_t recovery_filter_squash,
    /* verilator lint_on UNUSEDSIGNAL */

    input logic uc_filter_decide_valid_u1,
    input lth_ftq_ptr_t uc_filter_decide_ptr_u1,
    input logic [BLOCK_OFFSET_W-1:0] uc_filter_decide_begin_u1,
    input logic [BLOCK_OFFSET_W-1:0] uc_filter_decide_end_u1,
    input logic uc_filter_take_valid_u1,

    input  logic            icache_filter_valid_f2,
    input  lth_fetch_line_t icache_filter_line_f2,
    output logic            filter_icache_ready_f2,

    output logic            filter_predecode_cut_skip,
    output logic            filter_predecode_valid_f2,
    output lth_fetch_line_t filter_predecode_line_f2,
    input  logic            predecode_filter_ready_f2,

    // I-cache lines lost while an access is between the array read and the
    // micro-op cache, and the access as the micro-op cache records it
    input logic [1:0] icache_filter_purge_valid,
    input logic [1:0][IC_SET_W-1:0] icache_filter_purge_set,
    input logic [1:0][IC_WAYS-1:0] icache_filter_purge_ways,
    output lth_fetch_line_t filter_uc_line_f2
);

  logic decided_valid_q;
  lth_ftq_ptr_t decided_q;
  logic [FTQ_DEPTH-1:0] take_q;
  logic [BLOCK_OFFSET_W-1:0] take_end_q[FTQ_DEPTH];

  logic [FTQ_IDX_W-1:0] line_idx;
  logic decided;
  logic owned;
  logic take_now;
  logic rollback;
  lth_ftq_ptr_t rollback_ptr;

  logic purged_q;
  logic purge_now;
  logic line_leaves;

  // Line access against the decisions
  assign line_idx = icache_filter_line_f2.ptr.idx;
  assign decided = decided_valid_q && !ftq_younger(icache_filter_line_f2.ptr, decided_q);
  assign owned = take_q[line_idx] && (icache_filter_line_f2.first_offset < take_end_q[line_idx]);

  assign filter_predecode_valid_f2 = icache_filter_valid_f2 && decided && !owned;
  assign filter_predecode_line_f2 = icache_filter_line_f2;
  assign filter_icache_ready_f2 = decided && (owned || predecode_filter_ready_f2);

  // Purges of the presented access. The I-cache clears the installed flag
  // of an access that a purge meets before it is presented.
  always_comb begin
    purge_now = 1'b0;
    for (int p = 0; p < 2; p++) begin
      if (icache_filter_purge_valid[p] && (icache_filter_purge_set[p] == icache_filter_line_f2.set) &&
          icache_filter_purge_ways[p][icache_filter_line_f2.way]) begin
        purge_now = 1'b1;
      end
    end
  end

  assign line_leaves = icache_filter_valid_f2 && filter_icache_ready_f2;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      purged_q <= 1'b0;
    end else begin
      if (line_leaves) begin
        purged_q <= 1'b0;
      end else if (icache_filter_valid_f2 && purge_now) begin
        purged_q <= 1'b1;
      end
    end
  end

  // The build must not record a line that was lost while it was held
  always_comb begin
    filter_uc_line_f2 = icache_filter_line_f2;
    filter_uc_line_f2.installed = icache_filter_line_f2.installed && !purged_q && !purge_now;
  end

  // Predecode keeps no cut point for a squash inside an entry that the micro-op
  // cache took, because none of that entry's accesses before the point reach it.
  // A take in the squash cycle counts too. Its point would otherwise stay until
  // the pointer came round again and then cut an unrelated block.
  assign take_now = uc_filter_decide_valid_u1 && uc_filter_take_valid_u1 &&
      (uc_filter_decide_begin_u1 == '0) &&
      (uc_filter_decide_ptr_u1 == recovery_filter_squash.pos.ptr);
  assign filter_predecode_cut_skip = recovery_filter_squash_valid && ((decided_valid_q &&
      !ftq_younger(
      recovery_filter_squash.pos.ptr, decided_q
  ) && take_q[recovery_filter_squash.pos.ptr.idx]) || take_now);

  // A squash at or before the last decided entry rolls the decisions back to
  // the last entry that survives it
  assign rollback = recovery_filter_squash_valid && decided_valid_q && !ftq_younger(
      recovery_filter_squash.pos.ptr, decided_q
  );
  assign rollback_ptr = (recovery_filter_squash.pos.offset == '0) ?
      recovery_filter_squash.pos.ptr - 1'b1 : recovery_filter_squash.pos.ptr;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      decided_valid_q <= 1'b0;
      decided_q <= '0;
      take_q <= '0;
    end else begin
      if (uc_filter_decide_valid_u1) begin
        decided_valid_q <= 1'b1;
        decided_q <= uc_filter_decide_ptr_u1;
      end else if (rollback) begin
        decided_q <= rollback_ptr;
      end
      if (uc_filter_decide_valid_u1 && (uc_filter_decide_begin_u1 == '0)) begin
        take_q[uc_filter_decide_ptr_u1.idx] <= uc_filter_take_valid_u1;
      end
    end
  end

  // A squash inside an entry ends its ownership there, also in the cycle the
  // entry is decided and before it, while the lookup waited in u1
  always_ff @(posedge clk) begin
    for (int e = 0; e < FTQ_DEPTH; e++) begin
      logic [BLOCK_OFFSET_W-1:0] take_end;
      take_end = take_end_q[e];
      if (uc_filter_decide_valid_u1 && (uc_filter_decide_begin_u1 == '0) &&
          (uc_filter_decide_ptr_u1.idx == FTQ_IDX_W'(e))) begin
        take_end = uc_filter_decide_end_u1;
      end
      if (recovery_filter_squash_valid && (recovery_filter_squash.pos.offset != '0) &&
          (recovery_filter_squash.pos.ptr.idx == FTQ_IDX_W'(e)) &&
          (recovery_filter_squash.pos.offset < take_end)) begin
        take_end = recovery_filter_squash.pos.offset;
      end
      take_end_q[e] <= take_end;
    end
  end

endmodule
