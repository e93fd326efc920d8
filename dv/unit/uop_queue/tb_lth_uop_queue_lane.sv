// Directed cases of lth_uop_queue_lane: PCs of blocks that reach the top of the 48-bit range,
// and the end mark of micro-ops that carry an exception

// Struct fields are wider than the parts the checks use
/* verilator lint_off UNUSEDSIGNAL */
module tb_lth_uop_queue_lane;
  import lth_pkg::*;

  lth_uq_entry_t entry;
  lth_ftq_addr_t addr;
  lth_satp_mode_e mode;
  lth_uop_t uop;
  logic error;
  int unsigned errors;
  int unsigned checks;

  lth_uop_queue_lane u_dut (
      .entry   (entry),
      .addr    (addr),
      .fault_pc(64'h0),
      .mode    (mode),
      .uop     (uop),
      .error   (error)
  );

  // The block start as a 64-bit address, and the instruction at start plus
  // offset, with the next one at pc plus size, all in 64 bits
  function automatic logic [XLEN-1:0] start_of(logic [VA_W-1:0] start, lth_satp_mode_e m);
    logic [XLEN-1:0] wide;
    wide = {16'h0000, start};
    if ((m != SATP_BARE) && start[VA_W-1]) begin
      wide[XLEN-1:VA_W] = 16'hFFFF;
    end
    return wide;
  endfunction

  task automatic check(string name, lth_satp_mode_e m, logic [VA_W-1:0] start, int offset,
                       logic rvc);
    logic [XLEN-1:0] pc;
    logic [XLEN-1:0] next_pc;
    mode = m;
    entry = '0;
    entry.pos.offset = BLOCK_OFFSET_W'(offset);
    entry.rvc = rvc;
    addr = '0;
    addr.start_va = start;
    addr.end_offset = BLOCK_OFFSET_W'(34);
    pc = start_of(start, m) + 64'(offset);
    next_pc = pc + (rvc ? 64'd2 : 64'd4);
    #1;
    checks++;
    if (uop.pc !== pc || uop.pred_next_pc !== next_pc) begin
      $display("ERROR: %s offset %0d: pc %h next %h, expected %h and %h", name, offset, uop.pc,
               uop.pred_next_pc, pc, next_pc);
      errors++;
    end
  endtask

  // An illegal instruction does not end its block, so its mark follows the
  // block's end in the FTQ like any other micro-op. A fetch fault ends the
  // block where the delivery path marked it.
  task automatic check_mark(string name, lth_exc_e exc, logic delivered_end, int offset,
                            int end_offset, logic expected);
    mode = SATP_BARE;
    entry = '0;
    entry.pos.offset = BLOCK_OFFSET_W'(offset);
    entry.exc = exc;
    entry.end_of_block = delivered_end;
    addr = '0;
    addr.start_va = 48'h0000_C040_801A;
    addr.end_offset = BLOCK_OFFSET_W'(end_offset);
    #1;
    checks++;
    if (uop.end_of_block !== expected) begin
      $display("ERROR: %s: end_of_block %b, expected %b", name, uop.end_of_block, expected);
      errors++;
    end
  endtask

  initial begin
    errors = 0;
    checks = 0;

    // Bare: the block reaches 2^48, which must not wrap to 0
    for (int offset = 0; offset <= 14; offset += 2) begin
      check("bare", SATP_BARE, 48'hFFFF_FFFF_FFF2, offset, 1'b1);
    end
    check("bare_wide", SATP_BARE, 48'hFFFF_FFFF_FFF2, 12, 1'b0);

    // Sv48: the block reaches 2^47, which stays positive
    for (int offset = 0; offset <= 8; offset += 2) begin
      check("sv48", SATP_SV48, 48'h7FFF_FFFF_FFF8, offset, 1'b1);
    end
    check("sv48_wide", SATP_SV48, 48'h7FFF_FFFF_FFF8, 4, 1'b0);

    // Sv39: the block reaches 2^38
    for (int offset = 0; offset <= 8; offset += 2) begin
      check("sv39", SATP_SV39, 48'h003F_FFFF_FFF8, offset, 1'b1);
    end

    // The top of the upper half wraps to 0 in 64 bits
    for (int offset = 0; offset <= 16; offset += 4) begin
      check("sv48_upper", SATP_SV48, 48'hFFFF_FFFF_FFF0, offset, 1'b0);
      check("sv39_upper", SATP_SV39, 48'hFFFF_FFFF_FFF0, offset, 1'b0);
    end

    // Ordinary blocks
    check("bare_low", SATP_BARE, 48'h0000_8000_0000, 6, 1'b0);
    check("sv48_low", SATP_SV48, 48'h0000_1234_5670, 30, 1'b0);
    check("sv39_upper_low", SATP_SV39, 48'hFFFF_C000_0000, 2, 1'b1);

    // End marks of micro-ops with an exception
    check_mark("illegal_grown", EXC_ILLEGAL, 1'b1, 4, 24, 1'b0);
    check_mark("illegal_last", EXC_ILLEGAL, 1'b0, 4, 8, 1'b1);
    check_mark("illegal_inside", EXC_ILLEGAL, 1'b0, 0, 8, 1'b0);
    check_mark("page_fault_end", EXC_PAGE_FAULT, 1'b1, 4, 24, 1'b1);
    check_mark("access_fault_end", EXC_ACCESS_FAULT, 1'b1, 0, 24, 1'b1);

    if (errors == 0) begin
      $display("PASS uop_queue lane cases (%0d checks)", checks);
    end else begin
      $display("FAIL uop_queue lane cases: %0d of %0d checks", errors, checks);
    end
    $finish;
  end

endmodule
/* verilator lint_on UNUSEDSIGNAL */
