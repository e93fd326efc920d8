// Directed cases of the repair rule: history bits and return-stack operation of a cut block
module tb_lth_bpu_repair;
  import lth_pkg::*;
  import lth_bpu_pkg::*;

  localparam logic [VA_W-1:0] START = VA_W'(48'h0000_8000_1040);

  lth_bpu_repair_note_t note;
  logic [BLOCK_OFFSET_W-1:0] cut_offset;
  logic pred_valid;
  lth_block_pred_t pred;
  lth_hist_push_t push;
  lth_rstack_op_t op;

  int errors = 0;
  int cases = 0;

  lth_bpu_repair dut (
      .repair_note      (note),
      .repair_cut_offset(cut_offset),
      .repair_pred_valid(pred_valid),
      .repair_pred      (pred),
      .repair_push      (push),
      .repair_op        (op)
  );

  function automatic lth_bpu_slot_t slot(logic [BLOCK_OFFSET_W-1:0] offset, logic rvc,
                                         lth_br_type_e br_type);
    lth_bpu_slot_t s;
    s.valid = 1'b1;
    s.offset = offset;
    s.rvc = rvc;
    s.br_type = br_type;
    return s;
  endfunction

  // Block of the examples: beq at 0 in slot 0, bne at 8 in slot 1
  function automatic lth_bpu_repair_note_t two_branches();
    lth_bpu_repair_note_t n;
    n.start   = START[VA_W-1:1];
    n.slot[0] = slot(0, 1'b0, BR_COND);
    n.slot[1] = slot(8, 1'b0, BR_COND);
    return n;
  endfunction

  function automatic lth_bpu_repair_note_t no_slots();
    lth_bpu_repair_note_t n;
    n = '0;
    n.start = START[VA_W-1:1];
    return n;
  endfunction

  // A mispredict or a fetch-side correction carries a prediction, other
  // redirects only the cut offset
  task automatic redirect(lth_bpu_repair_note_t n, logic [BLOCK_OFFSET_W-1:0] offset,
                          logic with_pred, logic taken, lth_br_type_e br_type);
    note = n;
    cut_offset = offset;
    pred_valid = with_pred;
    pred = '0;
    pred.end_offset = offset;
    pred.taken = taken;
    pred.br_type = br_type;
    pred.next_va = VA_W'({$urandom, $urandom});
    #1;
  endtask

  task automatic expect_bits(string name, logic [1:0] count, logic [1:0] taken);
    logic [1:0] mask;
    cases++;
    mask = {count == 2'd2, count != 2'd0};
    if ((push.count !== count) || ((push.taken & mask) !== (taken & mask))) begin
      $display("FAIL %s: bits %0d/%b, expected %0d/%b", name, push.count, push.taken, count, taken);
      errors++;
    end
  endtask

  task automatic expect_op(string name, logic do_push, logic do_pop, logic [VA_W-1:0] addr);
    cases++;
    if ((op.push !== do_push) || (op.pop !== do_pop) || (do_push && (op.push_addr !== addr))) begin
      $display("FAIL %s: return stack push %b pop %b addr %h, expected %b %b %h", name, op.push,
               op.pop, op.push_addr, do_push, do_pop, addr);
      errors++;
    end
  endtask

  initial begin
    #100000;
    $display("FAIL: watchdog");
    $finish;
  end

  initial begin
    lth_bpu_repair_note_t n;

    // History bits, from the examples of the repair rule
    redirect(two_branches(), 12, 1'b1, 1'b1, BR_COND);
    expect_bits("bne resolved taken", 2, 2'b10);
    redirect(two_branches(), 12, 1'b1, 1'b0, BR_COND);
    expect_bits("bne resolved not taken", 2, 2'b00);
    redirect(two_branches(), 4, 1'b1, 1'b1, BR_COND);
    expect_bits("beq resolved taken", 1, 2'b01);
    redirect(two_branches(), 4, 1'b1, 1'b0, BR_COND);
    expect_bits("beq resolved not taken", 1, 2'b00);
    redirect(two_branches(), 4, 1'b0, 1'b0, BR_NONE);
    expect_bits("exception after the beq", 1, 2'b00);
    redirect(two_branches(), 0, 1'b0, 1'b0, BR_NONE);
    expect_bits("exception at the beq", 0, 2'b00);
    redirect(two_branches(), 8, 1'b0, 1'b0, BR_NONE);
    expect_bits("exception at the bne", 1, 2'b00);
    redirect(two_branches(), 16, 1'b1, 1'b1, BR_JAL);
    expect_bits("missed JAL after both branches", 2, 2'b00);
    redirect(no_slots(), 12, 1'b1, 1'b1, BR_COND);
    expect_bits("bne after a BTB miss", 1, 2'b01);
    redirect(no_slots(), 12, 1'b0, 1'b0, BR_NONE);
    expect_bits("exception after a BTB miss", 0, 2'b00);

    // A branch the BTB did not know comes after the slot bits
    n = two_branches();
    n.slot[1] = '0;
    redirect(n, 12, 1'b1, 1'b1, BR_COND);
    expect_bits("unknown bne after slot 0", 2, 2'b10);

    // Slot 1 holds a transfer, which gives no bit
    n = two_branches();
    n.slot[1] = slot(8, 1'b0, BR_JALR);
    redirect(n, 12, 1'b1, 1'b1, BR_JALR);
    expect_bits("indirect jump in slot 1", 1, 2'b00);

    // Compressed branches end 2 bytes after their offset
    n = no_slots();
    n.slot[0] = slot(2, 1'b1, BR_COND);
    n.slot[1] = slot(6, 1'b1, BR_COND);
    redirect(n, 8, 1'b1, 1'b1, BR_COND);
    expect_bits("compressed bne resolved taken", 2, 2'b10);
    redirect(n, 6, 1'b0, 1'b0, BR_NONE);
    expect_bits("exception at the compressed bne", 1, 2'b00);

    // Three conditional branches: the third bit is dropped
    redirect(two_branches(), 20, 1'b1, 1'b1, BR_COND);
    expect_bits("third branch", 2, 2'b00);

    // Return stack
    n = two_branches();
    n.slot[1] = slot(8, 1'b0, BR_CALL);
    redirect(n, 12, 1'b1, 1'b1, BR_CALL);
    expect_op("taken call", 1'b1, 1'b0, START + VA_W'(12));
    n.slot[1] = slot(8, 1'b1, BR_RET);
    redirect(n, 10, 1'b1, 1'b1, BR_RET);
    expect_op("taken return", 1'b0, 1'b1, '0);
    redirect(two_branches(), 12, 1'b1, 1'b1, BR_COND);
    expect_op("conditional branch", 1'b0, 1'b0, '0);
    redirect(no_slots(), 12, 1'b0, 1'b0, BR_NONE);
    expect_op("exception", 1'b0, 1'b0, '0);

    if (errors == 0) begin
      $display("PASS: %0d checks", cases);
    end else begin
      $display("FAIL: %0d of %0d checks", errors, cases);
    end
    $finish;
  end

endmodule
