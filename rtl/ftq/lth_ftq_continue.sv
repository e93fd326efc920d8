// FTQ continue address and fetch history
//
// The continue address is where fetch goes on at the fetch pointer, as the
// block before it said, and a read parity restart restarts prediction there.
// A move back into a held entry loads that entry's start plus the offset. A
// failing stored start is replaced by the copy kept for the last blocks handed
// to fetch, by the next address of the block before, or by the start that a
// queue rewind derives from its next undelivered PC. Without any of them the
// address is unknown.
module lth_ftq_continue
  import lth_pkg::*;
#(
    parameter  int unsigned DEPTH   = FTQ_DEPTH,
    parameter  int unsigned HISTORY = 8,
    localparam int unsigned IDX_W   = $clog2(DEPTH)
) (
    input logic clk,
    input logic rst_n,

    // Fetch handshake
    input logic fetch_fire,
    input lth_ftq_ptr_t fetch_ptr,
    input logic [VA_W-1:0] fetch_start,
    input lth_exc_e fetch_exc,
    input logic [VA_W-1:0] fetch_next_va,

    // Fetch pointer moves of this cycle
    input logic rewind_valid,
    input logic rewind_to_tail,
    input logic fetch_past_cut,
    input logic cut_extend,
    input logic restart_into_empty,
    input logic [VA_W-1:0] restart_va,
    input logic [IDX_W:0] move_ptr,
    input logic [BLOCK_OFFSET_W-1:0] move_offset,
    input logic [VA_W-1:0] stored_start,
    input lth_exc_e stored_exc,
    input logic stored_start_fail,
    // Start as the block before said, usable for a move from inside the block
    input logic link_valid,
    input logic [VA_W-1:0] link_start,
    // Start given by the queue's next undelivered PC, with a rewind only
    input logic queue_start_valid,
    input logic [VA_W-1:0] queue_start,

    // A cut drops the history entries at or after the new tail
    input logic cut_live,
    input logic [IDX_W:0] release_q,
    input logic [IDX_W:0] tail_cut_age,

    output logic [VA_W-1:0] continue_va_q,
    output logic continue_known_q,
    output logic move_scrub,
    output logic [VA_W-1:0] move_start,
    output lth_exc_e move_exc
);

  typedef logic [IDX_W:0] ptr_t;

  logic [HISTORY-1:0] fired_valid_q;
  ptr_t fired_ptr_q[HISTORY];
  logic [VA_W-1:0] fired_start_q[HISTORY];
  lth_exc_e fired_exc_q[HISTORY];
  logic [HISTORY-1:0] fired_dropped;

  logic move_back;
  logic move_start_known;
  logic move_start_copied;
  logic [VA_W-1:0] continue_va_next;
  logic continue_known_next;

  // Kept copy of a failing start. A block that is left from inside has more
  // than one instruction, so it is no fault block and its fault code is none.
  always_comb begin
    move_start = stored_start;
    move_exc = stored_exc;
    move_start_known = !stored_start_fail;
    move_start_copied = 1'b0;
    if (stored_start_fail && rewind_valid && queue_start_valid) begin
      move_start = queue_start;
      move_exc = EXC_NONE;
      move_start_known = 1'b1;
    end
    if (stored_start_fail && link_valid) begin
      move_start = link_start;
      move_exc = EXC_NONE;
      move_start_known = 1'b1;
      move_start_copied = 1'b1;
    end
    for (int h = 0; h < HISTORY; h++) begin
      if (stored_start_fail && fired_valid_q[h] && (fired_ptr_q[h] == move_ptr)) begin
        move_start = fired_start_q[h];
        move_exc = fired_exc_q[h];
        move_start_known = 1'b1;
        move_start_copied = 1'b1;
      end
    end
  end

  // The queue's start at offset 0 only gives the continue address. It could
  // belong to a fault block, whose code we do not know, so the entry is not
  // rewritten and its read error drops it and predicts again from there.
  assign move_back = rewind_valid ? !rewind_to_tail : (fetch_past_cut && cut_extend);
  assign move_scrub = move_back && stored_start_fail && move_start_known &&
      (move_start_copied || (move_offset != '0));

  always_comb begin
    continue_va_next = continue_va_q;
    continue_known_next = continue_known_q;
    if (rewind_valid) begin
      if (!rewind_to_tail) begin
        continue_va_next = move_start + VA_W'(move_offset);
        continue_known_next = move_start_known;
      end else if (fetch_past_cut) begin
        continue_va_next = restart_va;
        continue_known_next = 1'b1;
      end
    end else if (fetch_past_cut) begin
      if (cut_extend) begin
        continue_va_next = move_start + VA_W'(move_offset);
        continue_known_next = move_start_known;
      end else begin
        continue_va_next = restart_va;
        continue_known_next = 1'b1;
      end
    end else if (restart_into_empty) begin
      continue_va_next = restart_va;
      continue_known_next = 1'b1;
    end
    if (fetch_fire) begin
      continue_va_next = fetch_next_va;
      continue_known_next = 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      continue_known_q <= 1'b0;
    end else begin
      continue_known_q <= continue_known_next;
    end
  end

  always_ff @(posedge clk) begin
    continue_va_q <= continue_va_next;
  end

  // Fetch history, newest first. The pointers of dropped blocks will be used
  // again, so a cut forgets them.
  always_comb begin
    for (int h = 0; h < HISTORY; h++) begin
      fired_dropped[h] = cut_live && (ptr_t'(fired_ptr_q[h] - release_q) >= tail_cut_age);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fired_valid_q <= '0;
    end else if (fetch_fire) begin
      fired_valid_q <= {fired_valid_q[HISTORY-2:0] & ~fired_dropped[HISTORY-2:0], 1'b1};
    end else begin
      fired_valid_q <= fired_valid_q & ~fired_dropped;
    end
  end

  always_ff @(posedge clk) begin
    if (fetch_fire) begin
      fired_ptr_q[0]   <= {fetch_ptr.wrap, fetch_ptr.idx[IDX_W-1:0]};
      fired_start_q[0] <= fetch_start;
      fired_exc_q[0]   <= fetch_exc;
      for (int h = 1; h < HISTORY; h++) begin
        fired_ptr_q[h]   <= fired_ptr_q[h-1];
        fired_start_q[h] <= fired_start_q[h-1];
        fired_exc_q[h]   <= fired_exc_q[h-1];
      end
    end
  end

endmodule
