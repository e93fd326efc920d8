// FTQ continue address and second start copy
//
// The continue address is where fetch goes on at the fetch pointer, as the
// block before it said, and a read parity restart restarts prediction there.
// A move back into a held entry loads that entry's start plus the offset.
// Every entry keeps a second copy of its start with its own parity, written at
// allocation, which replaces a failing stored start. The start that a queue
// rewind derives from its next undelivered PC is used only when both fail.
module lth_ftq_continue
  import lth_pkg::*;
#(
    parameter  int unsigned DEPTH = FTQ_DEPTH,
    localparam int unsigned IDX_W = $clog2(DEPTH)
) (
    input logic clk,
    input logic rst_n,

    // Allocation writes the copy
    input logic alloc,
    input logic [IDX_W-1:0] alloc_idx,
    input logic [VA_W-1:0] alloc_start,
    input lth_exc_e alloc_exc,

    // Fetch handshake
    input logic fetch_fire,
    input logic [VA_W-1:0] fetch_next_va,

    // Fetch pointer moves of this cycle
    input logic rewind_valid,
    input logic rewind_to_tail,
    input logic fetch_past_cut,
    input logic cut_extend,
    input logic restart_into_empty,
    input logic [VA_W-1:0] restart_va,
    input logic [IDX_W-1:0] move_idx,
    input logic [BLOCK_OFFSET_W-1:0] move_offset,
    input logic [VA_W-1:0] stored_start,
    input lth_exc_e stored_exc,
    input logic stored_start_fail,
    // Start given by the queue's next undelivered PC, with a rewind only
    input logic queue_start_valid,
    input logic [VA_W-1:0] queue_start,

    output logic [VA_W-1:0] continue_va_q,
    output logic continue_known_q,
    output logic move_scrub,
    output logic [VA_W-1:0] move_start,
    output lth_exc_e move_exc
);

  logic [VA_W-1:0] copy_start_q[DEPTH];
  lth_exc_e copy_exc_q[DEPTH];
  logic [DEPTH-1:0] copy_parity_q;

  logic copy_fail;
  logic move_back;
  logic move_start_known;
  logic move_start_copied;
  logic [VA_W-1:0] continue_va_next;
  logic continue_known_next;

  // Second copy of the start
  always_ff @(posedge clk) begin
    if (alloc) begin
      copy_start_q[alloc_idx]  <= alloc_start;
      copy_exc_q[alloc_idx]    <= alloc_exc;
      copy_parity_q[alloc_idx] <= ^{alloc_exc, alloc_start};
    end
  end

  assign copy_fail = copy_parity_q[move_idx] != ^{copy_exc_q[move_idx], copy_start_q[move_idx]};

  // Replacement of a failing start. A block that is left from inside has more
  // than one instruction, so it is no fault block and the queue's start
  // carries no fault code.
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
    if (stored_start_fail && !copy_fail) begin
      move_start = copy_start_q[move_idx];
      move_exc = copy_exc_q[move_idx];
      move_start_known = 1'b1;
      move_start_copied = 1'b1;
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

`ifndef SYNTHESIS
  // Testbench backdoor that flips one bit of an entry's copy, the start
  // address from bit 0, then the fault code and the parity
  function automatic void backdoor_flip(input int unsigned row, input int unsigned bit_index);
    logic [VA_W+$bits(lth_exc_e):0] word;
    if ((row >= DEPTH) || (bit_index > VA_W + $bits(lth_exc_e))) begin
      return;
    end
    word = {copy_parity_q[row], copy_exc_q[row], copy_start_q[row]};
    word[bit_index] = ~word[bit_index];
    {copy_parity_q[row], copy_exc_q[row], copy_start_q[row]} = word;
  endfunction
`endif

endmodule
