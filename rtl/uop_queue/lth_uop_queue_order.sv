// Write order of the micro-op queue: the oldest block not yet completely written
//
// A block is complete once its end-of-block micro-op is written. A squash
// inside a block can also end it early (the FTQ truncates the entry and goes
// on with the next one), so we keep one "cut" bit per FTQ entry: the next
// block may then start without an end-of-block micro-op from the cut one. A
// squash after which the entry continues (a restart, or a correction that
// moves the end past the point) sets no cut bit, and the refetch from the
// squash offset must come before the next block.
module lth_uop_queue_order
  import lth_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic squash_valid,
    input lth_ftq_ptr_t squash_ptr,
    input logic squash_continue,
    input logic [BLOCK_OFFSET_W-1:0] squash_offset,
    input logic write_valid,
    input lth_ftq_ptr_t first_ptr,
    input lth_ftq_ptr_t last_ptr,
    input logic last_end,
    input logic [BLOCK_OFFSET_W:0] last_next_offset,
    output logic in_order,
    input lth_ftq_ptr_t probe_ptr,
    output logic probe_in_order
);

  lth_ftq_ptr_t expect_ptr_q;
  logic [FTQ_DEPTH-1:0] cut_q;
  logic [BLOCK_OFFSET_W:0] expect_offset_q;
  logic squash_done;
  logic [BLOCK_OFFSET_W:0] squash_offset_next;
  lth_ftq_ptr_t expect_base;
  logic [FTQ_DEPTH-1:0] cut_base;
  lth_ftq_ptr_t first_distance;
  lth_ftq_ptr_t probe_distance;
  lth_ftq_ptr_t expect_next;
  logic [FTQ_IDX_W-1:0] passed_distance;
  logic [FTQ_IDX_W-1:0] squash_distance;
  logic [FTQ_DEPTH-1:0] cut_passed;
  logic [FTQ_DEPTH-1:0] cut_younger;
  logic squash_lapped;

  // State after this cycle's squash, which the same cycle's write follows
  assign squash_distance = squash_ptr.idx - expect_ptr_q.idx;

  // Every entry is written once below, the default only keeps Yosys from
  // seeing a loop through the indexed writes
  always_comb begin
    cut_younger = '0;
    for (int step = 0; step < FTQ_DEPTH; step++) begin
      logic [FTQ_IDX_W-1:0] idx;
      idx = expect_ptr_q.idx + FTQ_IDX_W'(step);
      cut_younger[idx] = (FTQ_IDX_W'(step) > squash_distance);
    end
  end

  // A squash a whole queue length away from the expected block is younger
  // when the expected block was cut, so its entry may already be free and
  // the FTQ full of younger blocks. Otherwise it names the oldest block of a
  // full FTQ whose every block has been written.
  assign squash_lapped = (squash_ptr.idx == expect_ptr_q.idx) &&
      (squash_ptr.wrap != expect_ptr_q.wrap) && cut_q[expect_ptr_q.idx];

  always_comb begin
    expect_base = expect_ptr_q;
    cut_base = cut_q;
    if (squash_valid) begin
      if (squash_lapped) begin
        // The cut expected block is finished and its index now names the
        // squashed block, so we step past it before the bit is reused
        expect_base = expect_ptr_q + 1'b1;
        cut_base = (cut_q & ~(FTQ_DEPTH'(1) << squash_ptr.idx)) |
            (squash_done ? (FTQ_DEPTH'(1) << squash_ptr.idx) : '0);
      end else if (!ftq_younger(squash_ptr, expect_ptr_q)) begin
        expect_base = squash_ptr;
        cut_base = squash_done ? (FTQ_DEPTH'(1) << squash_ptr.idx) : '0;
      end else begin
        cut_base = (cut_q & ~cut_younger & ~(FTQ_DEPTH'(1) << squash_ptr.idx)) |
            (squash_done ? (FTQ_DEPTH'(1) << squash_ptr.idx) : '0);
      end
    end
  end

  // A cut entry may be skipped only once every lane below the cut point has
  // been written. Lanes still on their way carry the new end instead.
  always_comb begin
    // A point at offset 0 empties the entry, and the FTQ gives its index to
    // the next block, so that entry is never skipped
    squash_done = !squash_continue && (squash_offset != '0);
    if (ftq_younger(squash_ptr, expect_ptr_q) || squash_lapped) begin
      squash_done = 1'b0;
    end else if (squash_ptr == expect_ptr_q) begin
      squash_done = squash_done && (expect_offset_q >= {1'b0, squash_offset});
    end
  end

  // Written part of the expected block after a squash. An older block was
  // written whole, so a cut there leaves it complete, and a later cut of the
  // same block further on (the correction that ends it after an instruction
  // the first cut ran into) finds it complete as well. A squash that lets a
  // block go on needs it written again from the point.
  always_comb begin
    squash_offset_next = expect_offset_q;
    if (squash_valid && squash_lapped) begin
      squash_offset_next = '0;
    end else if (squash_valid && (expect_base == squash_ptr) && (expect_base != expect_ptr_q)) begin
      squash_offset_next = squash_done ? '1 : {1'b0, squash_offset};
    end else if (squash_valid && (squash_ptr == expect_ptr_q) && !squash_done &&
                 ({1'b0, squash_offset} < expect_offset_q)) begin
      squash_offset_next = {1'b0, squash_offset};
    end
  end

  assign first_distance = first_ptr - expect_base;
  assign expect_next = last_end ? (last_ptr + 1'b1) : last_ptr;
  assign passed_distance = expect_next.idx - expect_base.idx;

  // Every block between the expected one and the group's first must be cut
  always_comb begin
    in_order = (first_distance.wrap == 1'b0);
    for (int step = 0; step < FTQ_DEPTH; step++) begin
      logic [FTQ_IDX_W-1:0] idx;
      idx = expect_base.idx + FTQ_IDX_W'(step);
      if ((FTQ_IDX_W'(step) < first_distance.idx) && !cut_base[idx]) begin
        in_order = 1'b0;
      end
    end
  end

  // The same check for a group that could be written instead. It reads the
  // state before this cycle's squash, so the squash never reaches the
  // queue's readies. A squash that would change the answer also squashes the
  // probed group, whose lanes the queue then drops.
  assign probe_distance = probe_ptr - expect_ptr_q;

  always_comb begin
    probe_in_order = (probe_distance.wrap == 1'b0);
    for (int step = 0; step < FTQ_DEPTH; step++) begin
      logic [FTQ_IDX_W-1:0] idx;
      idx = expect_ptr_q.idx + FTQ_IDX_W'(step);
      if ((FTQ_IDX_W'(step) < probe_distance.idx) && !cut_q[idx]) begin
        probe_in_order = 1'b0;
      end
    end
  end

  // Entries left behind by a write
  always_comb begin
    cut_passed = '0;
    for (int step = 0; step < FTQ_DEPTH; step++) begin
      logic [FTQ_IDX_W-1:0] idx;
      idx = expect_base.idx + FTQ_IDX_W'(step);
      cut_passed[idx] = (FTQ_IDX_W'(step) < passed_distance);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      expect_ptr_q <= '0;
      expect_offset_q <= '0;
      cut_q <= '0;
    end else if (write_valid) begin
      expect_ptr_q <= expect_next;
      expect_offset_q <= last_end ? '0 : last_next_offset;
      cut_q <= cut_base & ~cut_passed;
    end else if (squash_valid) begin
      expect_ptr_q <= expect_base;
      expect_offset_q <= squash_offset_next;
      cut_q <= cut_base;
    end
  end

endmodule
