// PC forming for one rename lane of the micro-op queue
//
// The fall-through PC is computed from the block start in parallel with the
// PC itself rather than by adding the size to the PC, so the two 48-bit adds
// sit side by side. The upper 16 bits of each are the start's extension
// moved by the carry out of bit 47, so a PC never wraps at the top of the
// 48-bit range or changes sign there.
module lth_uop_queue_lane
  import lth_pkg::*;
(
    input lth_uq_entry_t entry,
    input lth_ftq_addr_t addr,
    input logic [XLEN-1:0] fault_pc,
    input lth_satp_mode_e mode,
    output lth_uop_t uop,
    output logic error
);

  localparam int unsigned UPPER_W = XLEN - VA_W;

  // Extension of the start plus the carry out of bit 47
  function automatic logic [UPPER_W-1:0] upper_bits(logic negative, logic carry);
    return carry ? UPPER_W'(!negative) : {UPPER_W{negative}};
  endfunction

  logic [BLOCK_OFFSET_W:0] size;
  logic [BLOCK_OFFSET_W:0] next_offset;
  logic [VA_W:0] pc_sum;
  logic [VA_W:0] next_sum;
  logic start_negative;
  logic [XLEN-1:0] pc_block;
  logic [XLEN-1:0] next_block;
  logic taken;
  logic fetch_fault;
  logic block_end;
  logic across;

  assign size = entry.rvc ? (BLOCK_OFFSET_W + 1)'(2) : (BLOCK_OFFSET_W + 1)'(4);
  assign next_offset = {1'b0, entry.pos.offset} + size;

  // PC and fall-through from the block start
  assign pc_sum = {1'b0, addr.start_va} + (VA_W + 1)'(entry.pos.offset);
  assign next_sum = {1'b0, addr.start_va} + (VA_W + 1)'(next_offset);

  // Start plus offset in 64 bits
  assign start_negative = (mode != SATP_BARE) && addr.start_va[VA_W-1];
  assign pc_block = {upper_bits(start_negative, pc_sum[VA_W]), pc_sum[VA_W-1:0]};
  assign next_block = {upper_bits(start_negative, next_sum[VA_W]), next_sum[VA_W-1:0]};

  // The block end is taken from the FTQ, because an override can move it
  // after the micro-op cache has marked its own last lane. A fetch fault
  // keeps the mark from the delivery path. An illegal instruction does not
  // end its block, so it is marked like any other micro-op.
  assign fetch_fault = (entry.exc == EXC_PAGE_FAULT) || (entry.exc == EXC_ACCESS_FAULT);
  assign block_end = (addr.addr_fault || fetch_fault) ? entry.end_of_block :
      (next_offset >= {1'b0, addr.end_offset});

  // A micro-op that runs across the predicted end (an aliased end) ends the
  // block and is shown not taken, because the predicted direction belongs to
  // no instruction of the block
  assign across = !addr.addr_fault && !fetch_fault &&
      (next_offset > {1'b0, addr.end_offset});
  assign taken = block_end && addr.taken && !across;

  // FTQ fields failed their check
  assign error = addr.error;

  always_comb begin
    uop.pc = addr.addr_fault ? fault_pc : pc_block;
    uop.ftq_idx = entry.pos.ptr.idx;
    uop.offset = entry.pos.offset;
    uop.rvc = entry.rvc;
    uop.raw = entry.raw;
    uop.end_of_block = block_end;
    uop.pred_taken = taken;
    if (taken) begin
      uop.pred_next_pc = va_extend(addr.next_va, mode);
    end else if (addr.addr_fault) begin
      uop.pred_next_pc = fault_pc + XLEN'(size);
    end else begin
      uop.pred_next_pc = next_block;
    end
    uop.dec = entry.dec;
    uop.exc = entry.exc;
    uop.exc_second_half = entry.exc_second_half;
  end

endmodule
