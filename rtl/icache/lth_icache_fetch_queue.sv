// Accepted fetch blocks and the issue pointer of the lookup pipeline
//
// Each block taken from the FTQ stays here until all of its line accesses
// have left f2, so an access that must be read again (ITLB miss, a fill into
// its set, a younger access behind a miss) is reissued from here. A block
// whose bytes cross a line gives two accesses. With nothing waiting, the FTQ
// request is issued at f0 in the cycle it is taken. A squash never applies to
// the FTQ request, because in a squash cycle it is already the first block
// after the squash point. A block that the micro-op cache took is dropped a
// cycle after its decision, with its accesses in f1 and f2. The first block
// taken in or after a squash cycle is the one the redirect fetches, and its
// accesses are flagged at f0 for the RAM port arbitration.
module lth_icache_fetch_queue
  import lth_pkg::*;
  import lth_icache_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic recovery_icache_squash_valid,
    // A delivery-only squash drops the same accesses as any other
    /* verilator lint_off UNUSEDSIGNAL */
    input lth_squash_t recovery_icache_squash,
    /* verilator lint_on UNUSEDSIGNAL */

    input logic ftq_icache_req_valid_f0,
    input lth_fetch_req_t ftq_icache_req_f0,
    output logic icache_ftq_req_ready_f0,
    output logic icache_ftq_oldest_valid,
    output lth_ftq_ptr_t icache_ftq_oldest_ptr,

    output logic queue_lookup_valid_f0,
    output lth_icache_access_t queue_lookup_access_f0,
    output logic queue_lookup_first_f0,
    input logic lookup_queue_issue_f0,
    output logic [IC_BQ_DEPTH-1:0] queue_lookup_drop,

    input logic lookup_queue_rewind_valid,
    input lth_icache_bq_ptr_t lookup_queue_rewind_slot,
    input logic lookup_queue_rewind_second,

    input logic lookup_queue_done_valid,
    // The entry index is enough, only the oldest block can finish
    /* verilator lint_off UNUSEDSIGNAL */
    input lth_icache_bq_ptr_t lookup_queue_done_slot,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic lookup_queue_done_second,

    // Blocks the micro-op cache took in the cycle before
    input logic uc_queue_take_valid_u2,
    input lth_ftq_ptr_t uc_queue_take_ptr_u2
);

  typedef struct packed {
    logic crosses;
    logic carry;
    logic [BLOCK_OFFSET_W-1:0] boundary;
    logic [IC_HALVES-1:0] half_read_first;
    logic [IC_HALVES-1:0] half_read_second;
  } lth_icache_geometry_t;

  // Line geometry of a block's byte range, which does not depend on its entry
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic lth_icache_geometry_t block_geometry(lth_fetch_req_t req);
    lth_icache_geometry_t geometry;
    logic [LINE_OFFSET_W:0] first_byte;
    logic [LINE_OFFSET_W:0] last_byte;
    logic [LINE_OFFSET_W:0] line_end;
    logic range_valid;
    logic [LINE_OFFSET_W-1:0] first_low;
    logic [LINE_OFFSET_W-1:0] last_low;

    range_valid = req.pred.end_offset > req.begin_offset;
    first_byte = {1'b0, req.start_va[LINE_OFFSET_W-1:0]} + {1'b0, req.begin_offset};
    last_byte = {1'b0, req.start_va[LINE_OFFSET_W-1:0]} + {1'b0, req.pred.end_offset} - 1'b1;
    line_end = first_byte[LINE_OFFSET_W] ? (LINE_OFFSET_W + 1)'(2 * LINE_BYTES)
                                         : (LINE_OFFSET_W + 1)'(LINE_BYTES);
    geometry.crosses = range_valid && (req.addr_exc == EXC_NONE) &&
        (first_byte[LINE_OFFSET_W] != last_byte[LINE_OFFSET_W]);
    geometry.carry = first_byte[LINE_OFFSET_W];
    geometry.boundary = BLOCK_OFFSET_W'(line_end - {1'b0, req.start_va[LINE_OFFSET_W-1:0]});

    // Data halves holding the bytes of each access
    first_low = first_byte[LINE_OFFSET_W-1:0];
    last_low = range_valid ? last_byte[LINE_OFFSET_W-1:0] : first_low;
    geometry.half_read_first[0] = !first_low[LINE_OFFSET_W-1];
    geometry.half_read_first[1] = geometry.crosses || last_low[LINE_OFFSET_W-1];
    geometry.half_read_second[0] = 1'b1;
    geometry.half_read_second[1] = last_low[LINE_OFFSET_W-1];
    if (req.addr_exc != EXC_NONE) begin
      geometry.half_read_first  = '0;
      geometry.half_read_second = '0;
    end
    return geometry;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // Block entries
  lth_fetch_req_t block_req_q[IC_BQ_DEPTH];
  logic [BLOCK_OFFSET_W-1:0] block_boundary_q[IC_BQ_DEPTH];
  logic [IC_BQ_DEPTH-1:0] block_second_q;
  logic [IC_BQ_DEPTH-1:0][IC_HALVES-1:0] block_done_q;
  logic [IC_BQ_DEPTH-1:0] block_first_q;

  // Redirect block still to be taken
  logic first_pending_q;
  logic first_arm;

  // Pointers
  lth_icache_bq_ptr_t head_q;
  lth_icache_bq_ptr_t tail_q;
  lth_icache_bq_ptr_t issue_q;
  logic issue_second_q;
  lth_icache_bq_ptr_t count;
  logic [IC_BQ_IDX_W-1:0] head_index;

  // Incoming block, of whose geometry only the crossing is kept
  /* verilator lint_off UNUSEDSIGNAL */
  lth_icache_geometry_t incoming_geometry;
  /* verilator lint_on UNUSEDSIGNAL */
  logic incoming_ready;
  logic incoming_accept;
  logic [IC_BQ_IDX_W-1:0] incoming_index;

  // Issue
  logic issue_pending;
  lth_icache_bq_ptr_t issue_at;
  logic [IC_BQ_IDX_W-1:0] issue_at_index;
  lth_fetch_req_t issue_req;
  lth_icache_geometry_t issue_geometry;
  logic issue_second;
  logic issue_second_needed;
  lth_icache_bq_ptr_t issue_slot;
  logic incoming_issue;

  // Squash
  logic [IC_BQ_DEPTH-1:0] entry_kill;
  logic [IC_BQ_DEPTH-1:0] entry_kill_second;
  lth_icache_bq_ptr_t survivors;
  lth_icache_bq_ptr_t tail_survivors;

  // Blocks the micro-op cache took
  logic [IC_BQ_DEPTH-1:0] entry_taken;
  logic [IC_BQ_DEPTH-1:0] block_taken_q;
  logic [IC_BQ_DEPTH-1:0] entry_dropped;

  // Next pointers
  lth_icache_bq_ptr_t issue_target;
  logic issue_target_second;
  lth_icache_bq_ptr_t issue_relative;
  logic [IC_BQ_IDX_W-1:0] issue_target_index;
  logic issue_target_kill_second;
  lth_icache_bq_ptr_t issue_d;
  logic issue_second_d;
  logic head_complete;
  logic retire;

  assign head_index = head_q[IC_BQ_IDX_W-1:0];
  assign count = tail_q - head_q;

  // Intake
  assign incoming_geometry = block_geometry(ftq_icache_req_f0);
  // In a squash cycle the FTQ request takes the slot after the surviving
  // blocks. Ready counts only those, so that wrong-path blocks filling the
  // queue do not hold up the first block after a redirect.
  assign incoming_ready = rst_n && (survivors != IC_BQ_PTR_W'(IC_BQ_DEPTH));
  assign incoming_accept = ftq_icache_req_valid_f0 && incoming_ready;
  assign incoming_index = tail_survivors[IC_BQ_IDX_W-1:0];
  assign icache_ftq_req_ready_f0 = incoming_ready;

  // Oldest block held, for the FTQ's allocation limit
  assign icache_ftq_oldest_valid = count != '0;
  assign icache_ftq_oldest_ptr = block_req_q[head_index].ptr;

  // The first waiting access from the issue pointer on that the squash leaves
  // and that no taken block holds, or the FTQ request when none is waiting. An
  // access that the squash removes in this cycle is not issued, so the FTQ
  // request can go to f0 in the squash cycle.
  always_comb begin
    issue_pending = 1'b0;
    issue_at = issue_q;
    issue_second = 1'b0;
    for (int k = 0; k < IC_BQ_DEPTH; k++) begin
      lth_icache_bq_ptr_t slot;
      logic [IC_BQ_IDX_W-1:0] index;
      logic skip;
      slot  = issue_q + IC_BQ_PTR_W'(k);
      index = slot[IC_BQ_IDX_W-1:0];
      skip  = entry_dropped[index] || ((k == 0) && issue_second_q && entry_kill_second[index]);
      if (!issue_pending && (IC_BQ_PTR_W'(slot - head_q) < survivors) && !skip) begin
        issue_pending = 1'b1;
        issue_at = slot;
        issue_second = (k == 0) && issue_second_q;
      end
    end
  end

  assign issue_at_index = issue_at[IC_BQ_IDX_W-1:0];
  assign issue_req = issue_pending ? block_req_q[issue_at_index] : ftq_icache_req_f0;
  assign issue_geometry = block_geometry(issue_req);
  assign issue_second_needed = issue_pending ? block_second_q[issue_at_index] :
      incoming_geometry.crosses;
  assign issue_slot = issue_pending ? issue_at : tail_survivors;
  assign incoming_issue = !issue_pending && lookup_queue_issue_f0;

  always_comb begin
    queue_lookup_access_f0.ptr = issue_req.ptr;
    queue_lookup_access_f0.start_va = issue_req.start_va;
    queue_lookup_access_f0.pred = issue_req.pred;
    queue_lookup_access_f0.line_va = issue_req.start_va[VA_W-1:LINE_OFFSET_W] +
        lth_icache_line_va_t'({issue_geometry.carry && issue_second, issue_geometry.carry ^
                               issue_second});
    queue_lookup_access_f0.first_offset = issue_second ? issue_geometry.boundary
                                                       : issue_req.begin_offset;
    queue_lookup_access_f0.last_offset = (issue_geometry.crosses && !issue_second) ?
        issue_geometry.boundary : issue_req.pred.end_offset;
    queue_lookup_access_f0.last_access = !issue_geometry.crosses || issue_second;
    queue_lookup_access_f0.addr_exc = issue_req.addr_exc;
    queue_lookup_access_f0.half_read = issue_second ? issue_geometry.half_read_second
                                                    : issue_geometry.half_read_first;
    queue_lookup_access_f0.slot = issue_slot;
    queue_lookup_access_f0.second = issue_second;
  end

  assign queue_lookup_valid_f0 = issue_pending || (ftq_icache_req_valid_f0 && incoming_ready);

  // Redirect block. A surviving block keeps its flag through a younger
  // squash, because its accesses still come before the new block's.
  assign first_arm = recovery_icache_squash_valid || first_pending_q;
  assign queue_lookup_first_f0 = issue_pending ? block_first_q[issue_at_index] : first_arm;

  // Squash: the killed blocks are always the youngest ones
  always_comb begin
    for (int i = 0; i < IC_BQ_DEPTH; i++) begin
      entry_kill[i] = recovery_icache_squash_valid && pos_squashed(
          {block_req_q[i].ptr, block_req_q[i].begin_offset}, recovery_icache_squash.pos);
      entry_kill_second[i] = recovery_icache_squash_valid && block_second_q[i] &&
          pos_squashed({block_req_q[i].ptr, block_boundary_q[i]}, recovery_icache_squash.pos);
    end
  end

  always_comb begin
    logic found;
    logic [IC_BQ_IDX_W-1:0] index;
    found = 1'b0;
    survivors = count;
    for (int k = 0; k < IC_BQ_DEPTH; k++) begin
      index = head_index + IC_BQ_IDX_W'(k);
      if (!found && (IC_BQ_PTR_W'(k) < count) && entry_kill[index]) begin
        found = 1'b1;
        survivors = IC_BQ_PTR_W'(k);
      end
    end
  end

  assign tail_survivors = head_q + survivors;

  // The take comes from a flop of the micro-op cache, a cycle after its
  // decision. By then the block's first access, and the second one of a block
  // that crosses a line, may have issued, so the lookup drops those in f1 and
  // f2, and the block leaves the queue in the next cycle without waiting for
  // them. The squash is left out of the match to keep it off the take path.
  always_comb begin
    for (int i = 0; i < IC_BQ_DEPTH; i++) begin
      lth_icache_bq_ptr_t relative;
      relative = IC_BQ_PTR_W'(IC_BQ_IDX_W'(IC_BQ_IDX_W'(i) - head_index));
      entry_taken[i] = uc_queue_take_valid_u2 && (block_req_q[i].ptr == uc_queue_take_ptr_u2) &&
          (block_req_q[i].begin_offset == '0) && (relative < count);
    end
  end

  assign entry_dropped = entry_taken | block_taken_q;
  assign queue_lookup_drop = entry_taken;

  // Issue pointer: rewind, advance, then clamp to what the squash left
  always_comb begin
    if (lookup_queue_rewind_valid) begin
      issue_target = lookup_queue_rewind_slot;
      issue_target_second = lookup_queue_rewind_second;
    end else if (lookup_queue_issue_f0 && issue_second_needed && !issue_second) begin
      issue_target = issue_slot;
      issue_target_second = 1'b1;
    end else if (lookup_queue_issue_f0) begin
      issue_target = issue_slot + 1'b1;
      issue_target_second = 1'b0;
    end else if (issue_pending) begin
      issue_target = issue_at;
      issue_target_second = issue_second;
    end else begin
      issue_target = tail_survivors;
      issue_target_second = 1'b0;
    end
  end

  assign issue_relative = issue_target - head_q;
  assign issue_target_index = issue_target[IC_BQ_IDX_W-1:0];
  assign issue_target_kill_second = entry_kill_second[issue_target_index];

  // After a squash the pointer moves to the first access the squash left. An
  // FTQ request issued straight to f0 in this cycle has already moved it past
  // the survivors, so it is left alone.
  always_comb begin
    issue_d = issue_target;
    issue_second_d = issue_target_second;
    if (recovery_icache_squash_valid && !incoming_issue) begin
      if (issue_relative >= survivors) begin
        issue_d = tail_survivors;
        issue_second_d = 1'b0;
      end else if (issue_target_second && issue_target_kill_second) begin
        issue_d = issue_target + 1'b1;
        issue_second_d = 1'b0;
      end
    end
  end

  // Retire the oldest block once every access it still needs has left f2, or
  // once the micro-op cache took it
  assign head_complete = block_taken_q[head_index] || (block_done_q[head_index][0] &&
      (!block_second_q[head_index] || block_done_q[head_index][1]));
  assign retire = (count != '0) && head_complete && !entry_kill[head_index];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      head_q <= '0;
      tail_q <= '0;
      issue_q <= '0;
      issue_second_q <= 1'b0;
      block_second_q <= '0;
      block_done_q <= '0;
      block_taken_q <= '0;
      block_first_q <= '0;
      first_pending_q <= 1'b0;
    end else begin
      head_q <= head_q + IC_BQ_PTR_W'(retire);
      tail_q <= tail_survivors + IC_BQ_PTR_W'(incoming_accept);
      issue_q <= issue_d;
      issue_second_q <= issue_second_d;
      block_taken_q <= block_taken_q | entry_taken;
      if (incoming_accept) begin
        first_pending_q <= 1'b0;
      end else if (recovery_icache_squash_valid) begin
        first_pending_q <= 1'b1;
      end
      for (int i = 0; i < IC_BQ_DEPTH; i++) begin
        if (entry_kill_second[i]) begin
          block_second_q[i] <= 1'b0;
        end
        if (lookup_queue_done_valid && (lookup_queue_done_slot[IC_BQ_IDX_W-1:0] ==
                                        IC_BQ_IDX_W'(i))) begin
          block_done_q[i][lookup_queue_done_second] <= 1'b1;
        end
      end
      if (incoming_accept) begin
        block_second_q[incoming_index] <= incoming_geometry.crosses;
        block_done_q[incoming_index]   <= '0;
        block_taken_q[incoming_index]  <= 1'b0;
        block_first_q[incoming_index]  <= first_arm;
      end
    end
  end

  // Block payload
  always_ff @(posedge clk) begin
    if (incoming_accept) begin
      block_req_q[incoming_index] <= ftq_icache_req_f0;
      block_boundary_q[incoming_index] <= incoming_geometry.boundary;
    end
  end

endmodule
