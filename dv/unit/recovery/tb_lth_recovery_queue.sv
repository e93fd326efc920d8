// Directed testbench for the micro-op queue's requests to lth_recovery

// Outputs that no case looks at are connected for completeness
/* verilator lint_off UNUSEDSIGNAL */
module tb_lth_recovery_queue;
  import lth_pkg::*;

  localparam int unsigned WATCHDOG_CYCLES = 2000;

  logic clk;
  logic rst_n;

  logic be_valid;
  lth_redirect_t be_redirect;
  logic be_ready;
  logic commit_ready;
  logic restart_valid;
  lth_fetch_pos_t restart_pos;
  lth_block_prior_t restart_prior;
  logic ftq_error_valid;
  logic [XLEN-1:0] ftq_error_pc;
  logic fix_valid;
  lth_fetch_fix_t fix;
  logic fix_yield;
  logic override_valid;
  lth_fetch_fix_t override;
  lth_ctx_t ctx;
  logic squash_valid;
  lth_squash_t squash;
  logic fencei_valid;
  logic sfence_valid;
  lth_sfence_t sfence;
  logic commit_valid;
  logic restore_valid;
  logic [FTQ_IDX_W-1:0] restore_idx;
  logic cut_valid;
  lth_fetch_pos_t cut_pos;
  logic cut_pred_valid;
  lth_block_pred_t cut_pred;
  logic mispredict_valid;
  logic [BLOCK_OFFSET_W-1:0] mispredict_offset;
  logic rewind_valid;
  lth_fetch_pos_t rewind_pos;
  lth_block_prior_t rewind_prior;
  logic fag_restart_valid;
  logic [XLEN-1:0] fag_restart_va;
  logic fag_cut_valid;
  lth_fetch_pos_t fag_cut_pos;

  int errors;
  int cases;

  lth_recovery dut (
      .clk                            (clk),
      .rst_n                          (rst_n),
      .be_ifu_redirect_valid          (be_valid),
      .be_ifu_redirect                (be_redirect),
      .ifu_be_redirect_ready          (be_ready),
      .be_ifu_commit_valid            (1'b0),
      .be_ifu_commit_ftq_idx          ('0),
      .ifu_be_commit_ready            (commit_ready),
      .uq_recovery_restart_valid      (restart_valid),
      .uq_recovery_restart_pos        (restart_pos),
      .uq_recovery_restart_prior      (restart_prior),
      .uq_recovery_ftq_error_valid    (ftq_error_valid),
      .uq_recovery_ftq_error_pc       (ftq_error_pc),
      .uq_recovery_restart_va_valid   (1'b0),
      .uq_recovery_restart_va         ('0),
      .predecode_recovery_fix_valid_f4(fix_valid),
      .ftq_recovery_read_error_valid  (1'b0),
      .ftq_recovery_read_error_pos    ('0),
      .ftq_recovery_read_error_pred   ('0),
      .predecode_recovery_fix_f4      (fix),
      .predecode_recovery_fix_yield_f4(fix_yield),
      .fag_recovery_override_valid    (override_valid),
      .fag_recovery_override          (override),
      .fag_recovery_override_repeat   (override.pred == cut_pred),
      .uc_recovery_fixed_valid        (1'b0),
      .uc_recovery_fixed_ptr          ('0),
      .uc_recovery_fixed_pred         ('0),
      .recovery_all_ctx               (ctx),
      .recovery_all_squash_valid      (squash_valid),
      .recovery_all_squash            (squash),
      .recovery_icache_fencei_valid   (fencei_valid),
      .recovery_itlb_sfence_valid     (sfence_valid),
      .recovery_itlb_sfence           (sfence),
      .ftq_recovery_head              ('0),
      .recovery_ftq_commit_valid      (commit_valid),
      .recovery_ftq_restore_valid     (restore_valid),
      .recovery_ftq_restore_idx       (restore_idx),
      .recovery_ftq_cut_valid         (cut_valid),
      .recovery_ftq_cut_pos           (cut_pos),
      .recovery_ftq_cut_pred_valid    (cut_pred_valid),
      .recovery_ftq_cut_pred          (cut_pred),
      .recovery_ftq_cut_next_valid    (),
      .recovery_ftq_cut_next_pos      (),
      .recovery_ftq_mispredict_valid  (mispredict_valid),
      .recovery_ftq_mispredict_offset (mispredict_offset),
      .recovery_ftq_rewind_valid      (rewind_valid),
      .recovery_ftq_rewind_pos        (rewind_pos),
      .recovery_ftq_queue_start_valid (),
      .recovery_ftq_queue_start       (),
      .recovery_predecode_rewind_prior(rewind_prior),
      .recovery_fag_restart_valid     (fag_restart_valid),
      .recovery_fag_restart_va        (fag_restart_va),
      .recovery_fag_cut_valid         (fag_cut_valid),
      .recovery_fag_cut_pos           (fag_cut_pos)
  );

  initial clk = 1'b0;
  always #5 clk = ~clk;

  function automatic void check(bit ok, string what);
    if (!ok) begin
      errors++;
      $display("ERROR case %0d: %s", cases, what);
    end
  endfunction

  function automatic lth_fetch_pos_t position(int idx, int offset);
    lth_fetch_pos_t p;
    p.ptr.wrap = 1'b0;
    p.ptr.idx  = FTQ_IDX_W'(idx);
    p.offset   = BLOCK_OFFSET_W'(offset);
    return p;
  endfunction

  task automatic quiet();
    be_valid = 1'b0;
    be_redirect = '0;
    restart_valid = 1'b0;
    restart_pos = '0;
    restart_prior = '0;
    ftq_error_valid = 1'b0;
    ftq_error_pc = '0;
    fix_valid = 1'b0;
    fix = '0;
    fix_yield = 1'b0;
    override_valid = 1'b0;
    override = '0;
  endtask

  // Requests are presented after the clock edge, and every case begins in a
  // cycle with no squash in effect, because a squash covers the requests of
  // its own cycle
  task automatic present();
    #1;
  endtask

  task automatic next_cycle();
    @(posedge clk);
    #1;
    quiet();
  endtask

  // Expected broadcast after an FTQ error request at P with this PC
  task automatic expect_ftq_error(lth_fetch_pos_t p, logic [XLEN-1:0] pc);
    check(squash_valid && squash.pos == p && !squash.delivery_only,
          "squash at the queue's point, not delivery-only");
    check(cut_valid && cut_pos == p && !cut_pred_valid, "cut before the point, as a refetch");
    check(fag_restart_valid && fag_restart_va == pc, "prediction restarts at the queue's PC");
    check(!rewind_valid, "no rewind");
    check(!mispredict_valid && !fencei_valid && !sfence_valid, "no other effect");
  endtask

  // Fix of entry 9 ending not taken at 12, against an override of entry 9
  // taken at the given end
  task automatic present_tie(logic yield, int override_end);
    fix_valid = 1'b1;
    fix_yield = yield;
    fix.ptr = position(9, 0).ptr;
    fix.old_end_offset = 6'd32;
    fix.pred.end_offset = 6'd12;
    fix.pred.taken = 1'b0;
    fix.pred.br_type = BR_COND;
    fix.pred.next_va = 48'h0000_8000_900c;
    fix.extend = 1'b0;
    override_valid = 1'b1;
    override.ptr = position(9, 0).ptr;
    override.old_end_offset = 6'd32;
    override.pred.end_offset = BLOCK_OFFSET_W'(override_end);
    override.pred.taken = 1'b1;
    override.pred.br_type = BR_COND;
    override.pred.next_va = 48'h0000_8000_a000;
    override.extend = 1'b0;
    present();
  endtask

  task automatic expect_correction(lth_fetch_pos_t p, logic taken, logic [VA_W-1:0] next_va);
    check(squash_valid && squash.pos == p && !squash.delivery_only, "squash at the winner's point");
    check(cut_valid && cut_pos == p && cut_pred_valid, "cut with a prediction");
    check(cut_pred.taken == taken && cut_pred.next_va == next_va, "the winner's direction and target");
    check(fag_restart_valid && fag_restart_va[VA_W-1:0] == next_va, "prediction restarts at it");
  endtask

  // Fix of entry 9 that ends its block at END with the given next address
  task automatic present_top_fix(logic [BLOCK_OFFSET_W-1:0] old_end,
                                 logic [BLOCK_OFFSET_W-1:0] end_offset, logic extend,
                                 logic taken, logic [VA_W-1:0] next_va);
    fix_valid = 1'b1;
    fix.ptr = position(9, 0).ptr;
    fix.old_end_offset = old_end;
    fix.pred.end_offset = end_offset;
    fix.pred.taken = taken;
    fix.pred.br_type = taken ? BR_JAL : BR_NONE;
    fix.pred.next_va = next_va;
    fix.extend = extend;
    present();
  endtask

  // A back-end exception redirect sets the fetch context
  task automatic set_context(lth_priv_e priv, lth_satp_mode_e mode);
    be_valid = 1'b1;
    be_redirect = '0;
    be_redirect.cause = CAUSE_EXCEPTION;
    be_redirect.ftq_idx = 5'd3;
    be_redirect.target = 64'h0000_0000_8000_0000;
    be_redirect.ctx.priv = priv;
    be_redirect.ctx.mode = mode;
    present();
    next_cycle();
    next_cycle();
  endtask

  initial begin
    lth_fetch_pos_t p;
    errors = 0;
    cases  = 0;
    quiet();
    rst_n = 1'b1;
    #1 rst_n = 1'b0;
    repeat (3) @(posedge clk);
    #1 rst_n = 1'b1;
    repeat (2) @(posedge clk);
    #1;

    // 1: FTQ error request alone: the checkpoint of its entry is read in the
    // request cycle, and the next cycle cuts there and predicts from the PC
    cases++;
    p = position(5, 12);
    ftq_error_valid = 1'b1;
    restart_pos = p;
    ftq_error_pc = 64'h0000_0000_8000_1234;
    present();
    check(restore_valid && restore_idx == 5, "checkpoint of the point's entry read");
    next_cycle();
    expect_ftq_error(p, 64'h0000_0000_8000_1234);
    next_cycle();
    check(!squash_valid, "one squash only");

    next_cycle();

    // 2: with an override in the same cycle the override is dropped
    cases++;
    p = position(6, 0);
    ftq_error_valid = 1'b1;
    restart_pos = p;
    ftq_error_pc = 64'h0000_0000_8000_2000;
    override_valid = 1'b1;
    override.ptr = position(8, 0).ptr;
    override.pred.end_offset = 6'd8;
    override.pred.taken = 1'b1;
    override.pred.next_va = 48'h0000_9000_0000;
    present();
    next_cycle();
    expect_ftq_error(p, 64'h0000_0000_8000_2000);

    next_cycle();

    // 3: a predecode correction in the same cycle loses as well
    cases++;
    p = position(7, 4);
    ftq_error_valid = 1'b1;
    restart_pos = p;
    ftq_error_pc = 64'h0000_0000_8000_3000;
    fix_valid = 1'b1;
    fix.ptr = position(9, 0).ptr;
    fix.pred.end_offset = 6'd4;
    fix.old_end_offset = 6'd32;
    present();
    check(restore_valid && restore_idx == 7, "the request's checkpoint, not the fix's");
    next_cycle();
    expect_ftq_error(p, 64'h0000_0000_8000_3000);

    next_cycle();

    // 4: a back-end redirect in the same cycle is older and wins
    cases++;
    be_valid = 1'b1;
    be_redirect.cause = CAUSE_EXCEPTION;
    be_redirect.ftq_idx = 5'd3;
    be_redirect.offset = 6'd8;
    be_redirect.target = 64'h0000_0000_8000_4000;
    be_redirect.ctx.priv = PRIV_M;
    ftq_error_valid = 1'b1;
    restart_pos = position(4, 0);
    ftq_error_pc = 64'h0000_0000_8000_5000;
    present();
    next_cycle();
    check(squash_valid && squash.pos == position(3, 8), "the back end's point wins");
    check(fag_restart_valid && fag_restart_va == 64'h0000_0000_8000_4000, "the back end's target");

    next_cycle();

    // 5: a request whose point the squash in effect already covers is dropped
    cases++;
    p = position(10, 0);
    ftq_error_valid = 1'b1;
    restart_pos = p;
    ftq_error_pc = 64'h0000_0000_8000_6000;
    present();
    next_cycle();
    expect_ftq_error(p, 64'h0000_0000_8000_6000);
    restart_valid = 1'b1;
    restart_pos   = position(10, 4);
    present();
    next_cycle();
    check(!squash_valid, "a covered restart is dropped");

    next_cycle();

    // 6: a parity restart passes its point and prior count to the rewind
    cases++;
    p = position(12, 10);
    restart_valid = 1'b1;
    restart_pos = p;
    restart_prior.count = 3'd3;
    restart_prior.cond_mask = 16'h0010;
    present();
    check(!restore_valid, "a parity restart reads no checkpoint");
    next_cycle();
    check(squash_valid && squash.pos == p && squash.delivery_only, "delivery-only squash");
    check(rewind_valid && rewind_pos == p, "rewind at the point");
    check(rewind_prior.count == 3'd3 && rewind_prior.cond_mask == 16'h0010,
          "prior count and mask passed on");
    check(!cut_valid && !fag_restart_valid, "no cut and no new prediction");

    next_cycle();

    // 7: a micro-op cache guess correction and an override of the same
    // entry meet at one point, so the override's direction and target win
    cases++;
    present_tie(1'b1, 12);
    check(!restore_valid, "an override reads no checkpoint");
    next_cycle();
    expect_correction(position(9, 12), 1'b1, 48'h0000_8000_a000);

    next_cycle();

    // 8: the same tie with a correction that does not yield keeps the fix
    cases++;
    present_tie(1'b0, 12);
    check(restore_valid && restore_idx == 9, "the fix reads its checkpoint");
    next_cycle();
    expect_correction(position(9, 12), 1'b0, 48'h0000_8000_900c);

    next_cycle();

    // 9: an override older than a yielding fix wins as before
    cases++;
    present_tie(1'b1, 8);
    next_cycle();
    expect_correction(position(9, 8), 1'b1, 48'h0000_8000_a000);

    next_cycle();

    // 10: an override past a yielding fix's point loses to the fix, which
    // comes from the instruction bits
    cases++;
    present_tie(1'b1, 16);
    next_cycle();
    expect_correction(position(9, 12), 1'b0, 48'h0000_8000_900c);

    next_cycle();

    // 11: a yielding fix of an older entry beats an override of a younger one
    cases++;
    present_tie(1'b1, 12);
    override.ptr = position(10, 0).ptr;
    present();
    next_cycle();
    expect_correction(position(9, 12), 1'b0, 48'h0000_8000_900c);

    next_cycle();

    // 12: a p3 override of the entry a correction cut in the cycle before,
    // ending past the corrected end, is dropped
    cases++;
    present_tie(1'b1, 12);
    override_valid = 1'b0;
    present();
    next_cycle();
    override_valid = 1'b1;
    override.ptr = position(9, 0).ptr;
    override.old_end_offset = 6'd32;
    override.pred.end_offset = 6'd20;
    override.pred.taken = 1'b1;
    override.pred.next_va = 48'h0000_8000_b000;
    present();
    next_cycle();
    check(!squash_valid && !fag_restart_valid, "the override past the corrected end is dropped");

    next_cycle();

    // 13: one that ends at the corrected end still corrects the direction
    cases++;
    present_tie(1'b1, 12);
    override_valid = 1'b0;
    present();
    next_cycle();
    override_valid = 1'b1;
    override.ptr = position(9, 0).ptr;
    override.old_end_offset = 6'd32;
    override.pred.end_offset = 6'd12;
    override.pred.taken = 1'b1;
    override.pred.next_va = 48'h0000_8000_a000;
    present();
    next_cycle();
    expect_correction(position(9, 12), 1'b1, 48'h0000_8000_a000);

    next_cycle();

    // 14: one that repeats the correction is dropped as well
    cases++;
    present_tie(1'b0, 12);
    override_valid = 1'b0;
    present();
    next_cycle();
    override_valid = 1'b1;
    override.ptr = position(9, 0).ptr;
    override.old_end_offset = 6'd32;
    override.pred.end_offset = 6'd12;
    override.pred.taken = 1'b0;
    override.pred.br_type = BR_COND;
    override.pred.next_va = 48'h0000_8000_900c;
    present();
    next_cycle();
    check(!squash_valid && !fag_restart_valid, "an override equal to the correction is dropped");

    next_cycle();

    // 15: in Bare mode an extending fix whose block ends past 2^48 restarts
    // at the full fall-through address
    cases++;
    present_top_fix(6'd14, 6'd16, 1'b1, 1'b0, 48'h0000_0000_0000_0002);
    next_cycle();
    check(fag_restart_valid && fag_restart_va == 64'h0001_0000_0000_0002,
          "Bare fall-through past the top is not wrapped");

    next_cycle();

    // 16: a fix that ends a block exactly at the top restarts there
    cases++;
    present_top_fix(6'd20, 6'd14, 1'b0, 1'b0, 48'h0000_0000_0000_0000);
    next_cycle();
    check(fag_restart_valid && fag_restart_va == 64'h0001_0000_0000_0000,
          "Bare fall-through at the top is not wrapped");

    next_cycle();

    // 17: under Sv48 the fall-through at 2^47 stays positive
    cases++;
    set_context(PRIV_S, SATP_SV48);
    present_top_fix(6'd8, 6'd10, 1'b1, 1'b0, 48'h0000_8000_0000_0002);
    next_cycle();
    check(fag_restart_valid && fag_restart_va == 64'h0000_8000_0000_0002,
          "Sv48 fall-through past the top is not sign-extended");

    next_cycle();

    // 18: a taken target there and a fall-through off the top of the upper
    // half are extended as before
    cases++;
    present_top_fix(6'd32, 6'd12, 1'b0, 1'b1, 48'h0000_8000_0000_0000);
    next_cycle();
    check(fag_restart_valid && fag_restart_va == 64'hFFFF_8000_0000_0000,
          "Sv48 taken target sign-extended");
    next_cycle();
    present_top_fix(6'd32, 6'd20, 1'b0, 1'b0, 48'h0000_0000_0000_0004);
    next_cycle();
    check(fag_restart_valid && fag_restart_va == 64'h0000_0000_0000_0004,
          "Sv48 fall-through off the upper half wraps to 0");

    next_cycle();

    // 19: under Sv39 the fall-through at 2^38 is kept
    cases++;
    set_context(PRIV_U, SATP_SV39);
    present_top_fix(6'd32, 6'd6, 1'b0, 1'b0, 48'h0000_0040_0000_0000);
    next_cycle();
    check(fag_restart_valid && fag_restart_va == 64'h0000_0040_0000_0000,
          "Sv39 fall-through at the top is kept");

    repeat (2) @(posedge clk);
    if (errors != 0) $fatal(1, "FAIL: %0d errors", errors);
    $display("PASS tb_lth_recovery_queue: %0d cases", cases);
    $finish;
  end

  initial begin
    repeat (WATCHDOG_CYCLES) @(posedge clk);
    $fatal(1, "FAIL: watchdog");
  end

endmodule
/* verilator lint_on UNUSEDSIGNAL */
