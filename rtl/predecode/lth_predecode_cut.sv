// Squash points kept for line accesses already on their way. The I-cache
// keeps an access whose first byte lies before a squash point, so its
// instructions at and after that point must still be dropped when it
// arrives, possibly many cycles later. A point is recorded only while the
// I-cache still holds an access of its block, and it is retired once the
// I-cache's oldest access is younger than its block, by an access of the
// block from at or after the point or of a younger block, by a micro-op
// cache take of the block, or by a squash at or before it. A block can hold
// two points when it was fetched again from the first one and squashed again.
module lth_predecode_cut
  import lth_pkg::*;
  import lth_predecode_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic recovery_cut_squash_valid,
    input lth_fetch_pos_t recovery_cut_squash_pos,
    input logic recovery_cut_skip,
    input logic recovery_cut_fetched,
    input logic recovery_cut_pred_valid,
    input lth_block_pred_t recovery_cut_pred,
    input logic uc_cut_take_valid,
    input lth_ftq_ptr_t uc_cut_take_ptr,
    input logic icache_cut_oldest_valid,
    input lth_ftq_ptr_t icache_cut_oldest_ptr,
    input logic bound_cut_take_f3,
    input lth_fetch_pos_t bound_cut_first_f3,
    output logic [BLOCK_OFFSET_W:0] cut_bound_keep_offset_f3,
    output logic cut_bound_pred_valid_f3,
    output lth_block_pred_t cut_bound_pred_f3,
    output logic cut_overflow
);

  logic [CUT_DEPTH-1:0] cut_valid_q;
  lth_fetch_pos_t [CUT_DEPTH-1:0] cut_pos_q;
  logic [CUT_DEPTH-1:0] cut_pred_valid_q;
  lth_block_pred_t [CUT_DEPTH-1:0] cut_pred_q;
  logic [CUT_DEPTH-1:0] cut_valid_next;
  logic [CUT_DEPTH-1:0] cut_load;
  logic [CUT_DEPTH-1:0] cut_free;
  logic cut_record;
  logic squash_in_flight;
  logic [CUT_DEPTH-1:0] cut_passed;
  logic [CUT_DEPTH-1:0] cut_applies;
  logic [CUT_DEPTH-1:0] cut_earliest;

  // Only an access handed to the I-cache before the squash needs the point,
  // because every later one carries the cut entry, and a squash at offset 0
  // removes them all. A block the micro-op cache took, or one never handed to
  // the I-cache, leaves no access behind, and neither does one whose accesses
  // have all left the I-cache's output queue.
  assign squash_in_flight = icache_cut_oldest_valid && !ftq_younger(
      icache_cut_oldest_ptr, recovery_cut_squash_pos.ptr
  );
  assign cut_record = recovery_cut_squash_valid && (recovery_cut_squash_pos.offset != '0) &&
      !recovery_cut_skip && recovery_cut_fetched && squash_in_flight;

  // The I-cache answers in order, so once its oldest access is younger than
  // a point's block, or it holds none, no access of that block is left. This
  // also keeps the pointer compares inside one FTQ lap.
  always_comb begin
    for (int c = 0; c < CUT_DEPTH; c++) begin
      cut_passed[c] = !icache_cut_oldest_valid ||
          ftq_younger(icache_cut_oldest_ptr, cut_pos_q[c].ptr);
    end
  end

  // Points that apply to the access. The earliest point is the latest cut,
  // and its prediction is the one the FTQ entry holds now. We compare every
  // pair of points at once and select the earliest one-hot, because a running
  // minimum over the eight points sat on the f3 critical path. Of two points
  // at the same offset the lower slot wins.
  always_comb begin
    for (int c = 0; c < CUT_DEPTH; c++) begin
      cut_applies[c] = cut_valid_q[c] && (cut_pos_q[c].ptr == bound_cut_first_f3.ptr) &&
          (bound_cut_first_f3.offset < cut_pos_q[c].offset);
    end
  end

  always_comb begin
    for (int c = 0; c < CUT_DEPTH; c++) begin
      cut_earliest[c] = cut_applies[c];
      for (int d = 0; d < CUT_DEPTH; d++) begin
        if ((d != c) && cut_applies[d]) begin
          if ((d < c) ? (cut_pos_q[d].offset <= cut_pos_q[c].offset) :
                        (cut_pos_q[d].offset < cut_pos_q[c].offset)) begin
            cut_earliest[c] = 1'b0;
          end
        end
      end
    end
  end

  always_comb begin
    cut_bound_keep_offset_f3 = '1;
    cut_bound_pred_valid_f3 = 1'b0;
    cut_bound_pred_f3 = '0;
    if (|cut_applies) begin
      cut_bound_keep_offset_f3 = '0;
    end
    for (int c = 0; c < CUT_DEPTH; c++) begin
      if (cut_earliest[c]) begin
        cut_bound_keep_offset_f3 = cut_bound_keep_offset_f3 | {1'b0, cut_pos_q[c].offset};
        cut_bound_pred_valid_f3 = cut_bound_pred_valid_f3 | cut_pred_valid_q[c];
        cut_bound_pred_f3 = cut_bound_pred_f3 | cut_pred_q[c];
      end
    end
  end

  // Retire, then record the new squash point
  always_comb begin
    cut_valid_next = cut_valid_q;
    for (int c = 0; c < CUT_DEPTH; c++) begin
      if (cut_passed[c]) begin
        cut_valid_next[c] = 1'b0;
      end
      if (bound_cut_take_f3 && (ftq_younger(
              bound_cut_first_f3.ptr, cut_pos_q[c].ptr
          ) || ((bound_cut_first_f3.ptr == cut_pos_q[c].ptr) &&
                (bound_cut_first_f3.offset >= cut_pos_q[c].offset)))) begin
        cut_valid_next[c] = 1'b0;
      end
      if (recovery_cut_squash_valid && pos_squashed(cut_pos_q[c], recovery_cut_squash_pos)) begin
        cut_valid_next[c] = 1'b0;
      end

      // A lookup that waited in u1 through the squash can take the block
      // later, and the filter then drops its accesses
      if (uc_cut_take_valid && (uc_cut_take_ptr == cut_pos_q[c].ptr)) begin
        cut_valid_next[c] = 1'b0;
      end
    end

    cut_free = ~cut_valid_next;
    cut_load = '0;
    if (cut_record) begin
      if (cut_free == '0) begin
        cut_load[0] = 1'b1;
      end else begin
        cut_load = cut_free & (~cut_free + 1'b1);
      end
    end
    cut_valid_next = cut_valid_next | cut_load;
  end

  assign cut_overflow = cut_record && (cut_free == '0);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cut_valid_q <= '0;
    end else begin
      cut_valid_q <= cut_valid_next;
    end
  end

  always_ff @(posedge clk) begin
    for (int c = 0; c < CUT_DEPTH; c++) begin
      if (cut_load[c]) begin
        cut_pos_q[c] <= recovery_cut_squash_pos;
        cut_pred_valid_q[c] <= recovery_cut_pred_valid;
        cut_pred_q[c] <= recovery_cut_pred;
      end
    end
  end

endmodule
