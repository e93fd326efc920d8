// Directed cases of predecode's squash points against the rules of lth_predecode_cut
module tb_lth_predecode_cut;
  import lth_pkg::*;
  import lth_predecode_pkg::*;

  localparam logic [BLOCK_OFFSET_W:0] KEEP_ALL = '1;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic squash_valid;
  lth_fetch_pos_t squash_pos;
  logic skip;
  logic fetched;
  logic take_valid;
  lth_ftq_ptr_t take_ptr;
  logic oldest_valid;
  lth_ftq_ptr_t oldest_ptr;
  logic access_take;
  lth_fetch_pos_t access_first;
  logic [BLOCK_OFFSET_W:0] keep_offset;
  logic pred_valid;
  lth_block_pred_t pred;
  logic overflow;
  int errors = 0;
  int room_errors;

  lth_predecode_cut dut (
      .clk                      (clk),
      .rst_n                    (rst_n),
      .recovery_cut_squash_valid(squash_valid),
      .recovery_cut_squash_pos  (squash_pos),
      .recovery_cut_skip        (skip),
      .recovery_cut_fetched     (fetched),
      .recovery_cut_pred_valid  (1'b0),
      .recovery_cut_pred        ('0),
      .uc_cut_take_valid        (take_valid),
      .uc_cut_take_ptr          (take_ptr),
      .icache_cut_oldest_valid  (oldest_valid),
      .icache_cut_oldest_ptr    (oldest_ptr),
      .bound_cut_take_f3        (access_take),
      .bound_cut_first_f3       (access_first),
      .cut_bound_keep_offset_f3 (keep_offset),
      .cut_bound_pred_valid_f3  (pred_valid),
      .cut_bound_pred_f3        (pred),
      .cut_overflow             (overflow)
  );

  always #5 clk = !clk;

  function automatic lth_ftq_ptr_t ptr_of(int unsigned value);
    return lth_ftq_ptr_t'(value % (2 * FTQ_DEPTH));
  endfunction

  function automatic lth_fetch_pos_t pos_of(int unsigned ptr, int unsigned offset);
    return '{ptr: ptr_of(ptr), offset: BLOCK_OFFSET_W'(offset)};
  endfunction

  function automatic logic [BLOCK_OFFSET_W:0] keep(int unsigned offset);
    return (BLOCK_OFFSET_W + 1)'(offset);
  endfunction

  // Oldest access the I-cache holds, which stays until a case changes it
  task automatic icache_holds(int unsigned ptr);
    oldest_valid = 1'b1;
    oldest_ptr   = ptr_of(ptr);
  endtask

  task automatic icache_empty();
    oldest_valid = 1'b0;
    oldest_ptr   = '0;
  endtask

  task automatic idle();
    squash_valid = 1'b0;
    squash_pos = '0;
    skip = 1'b0;
    fetched = 1'b1;
    take_valid = 1'b0;
    take_ptr = '0;
    access_take = 1'b0;
    access_first = '0;
  endtask

  task automatic step();
    @(posedge clk);
    #1;
    idle();
  endtask

  task automatic squash_at(int unsigned ptr, int unsigned offset);
    squash_valid = 1'b1;
    squash_pos   = pos_of(ptr, offset);
    step();
  endtask

  task automatic uc_take(int unsigned ptr);
    take_valid = 1'b1;
    take_ptr   = ptr_of(ptr);
    step();
  endtask

  // Presents an access and checks the offset it keeps to; the access is taken
  task automatic access_expect(string name, int unsigned ptr, int unsigned offset,
                               logic [BLOCK_OFFSET_W:0] expected);
    access_take  = 1'b1;
    access_first = pos_of(ptr, offset);
    #1;
    if (keep_offset !== expected) begin
      $display("ERROR %s: access of block %0d at %0d keeps to %0d, %0d expected", name, ptr,
               offset, keep_offset, expected);
      errors++;
    end else begin
      $display("ok: %s", name);
    end
    step();
  endtask

  // The micro-op cache takes every block after the given one for two
  // pointer laps, each held in the I-cache until its take drops it
  task automatic lap_of_takes(int unsigned ptr);
    for (int unsigned e = ptr + 1; e < ptr + 2 * FTQ_DEPTH; e++) begin
      icache_holds(e);
      step();
      uc_take(e);
    end
    icache_holds(ptr + 2 * FTQ_DEPTH);
    step();
  endtask

  // A squash at offset 0 retires every point, so each case starts clean
  task automatic clear_points();
    squash_at(0, 0);
  endtask

  initial begin
    idle();
    icache_empty();
    repeat (2) @(posedge clk);
    #1 rst_n = 1'b1;
    step();

    // An access from before the squash is cut at the point, and a younger
    // block retires the point
    clear_points();
    icache_holds(5);
    squash_at(5, 20);
    step();
    access_expect("access before the squash is cut", 5, 0, keep(20));
    access_expect("younger block not cut", 6, 0, KEEP_ALL);
    access_expect("point retired by the younger block", 5 + 2 * FTQ_DEPTH, 0, KEEP_ALL);

    // The micro-op cache takes the block after the squash, so no access of it
    // arrives; the block at the same pointer one pointer range later must not
    // be cut
    clear_points();
    icache_holds(9);
    squash_at(9, 12);
    step();
    uc_take(9);
    access_expect("block after a pointer lap not cut", 9 + 2 * FTQ_DEPTH, 0, KEEP_ALL);

    // A take of another entry, or of the same index in the other lap, leaves
    // the point in place
    clear_points();
    icache_holds(9);
    squash_at(9, 12);
    uc_take(10);
    uc_take(9 + FTQ_DEPTH);
    access_expect("take of another entry keeps the point", 9, 0, keep(12));

    // A take in the cycle of the squash with the skip raised records nothing
    clear_points();
    icache_holds(11);
    skip = 1'b1;
    squash_at(11, 14);
    access_expect("skipped squash leaves no point", 11, 0, KEEP_ALL);

    // Points of blocks the micro-op cache took leave room for new ones
    clear_points();
    icache_holds(1);
    room_errors = errors;
    for (int unsigned e = 1; e <= CUT_DEPTH + 2; e++) begin
      squash_valid = 1'b1;
      squash_pos   = pos_of(e, 2);
      #1;
      if (overflow) begin
        $display("ERROR point %0d finds no room after %0d blocks were taken", e, e - 1);
        errors++;
      end
      step();
      uc_take(e);
    end
    if (errors == room_errors) $display("ok: points of taken blocks leave room");

    // The squashed block's accesses have all left the I-cache, and the
    // following blocks come from the micro-op cache for two pointer laps. The
    // block that reuses the pointer misses and must keep all it fetches.
    clear_points();
    icache_empty();
    squash_at(20, 12);
    lap_of_takes(20);
    access_expect("reused pointer after a fetched block, first access", 20 + 2 * FTQ_DEPTH, 0,
                  KEEP_ALL);
    access_expect("reused pointer after a fetched block, second access", 20 + 2 * FTQ_DEPTH, 6,
                  KEEP_ALL);

    // The same with an access still on its way at the squash. It is cut, and
    // the point goes once the I-cache holds nothing of the block.
    clear_points();
    icache_holds(20);
    squash_at(20, 12);
    access_expect("access on its way at the squash is cut", 20, 0, keep(12));
    lap_of_takes(20);
    access_expect("reused pointer after a point, first access", 20 + 2 * FTQ_DEPTH, 0, KEEP_ALL);
    access_expect("reused pointer after a point, second access", 20 + 2 * FTQ_DEPTH, 6, KEEP_ALL);

    // A point stays while an older access holds up the I-cache
    clear_points();
    icache_holds(3);
    squash_at(4, 10);
    repeat (20) step();
    access_expect("access behind an older miss is cut", 4, 0, keep(10));

    if (errors == 0) $display("PASS");
    else $display("FAIL %0d errors", errors);
    $finish;
  end

endmodule
