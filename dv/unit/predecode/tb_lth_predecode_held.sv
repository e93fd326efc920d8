// Directed cases of a predicted end inside a 32-bit instruction, for lth_predecode
module tb_lth_predecode_held;
  import lth_pkg::*;
  import lth_predecode_pkg::*;

  localparam logic [HALF_W-1:0] C_NOP = 16'h0001;
  localparam logic [INST_W-1:0] ADDI = 32'h0010_8093;

  typedef struct {
    int offset;
    bit rvc;
    logic [INST_W-1:0] raw;
    bit end_of_block;
  } lane_t;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic squash_valid;
  lth_squash_t squash;
  logic cut_valid;
  lth_block_pred_t cut_pred;
  logic line_valid;
  lth_fetch_line_t line;
  logic line_ready;
  logic fix_valid;
  lth_fetch_fix_t fix;
  logic info_valid;
  lth_block_info_t info;
  logic [DECODE_WIDTH-1:0] lane_valid;
  lth_fetch_inst_t [DECODE_WIDTH-1:0] lane_inst;

  lane_t lanes[$];
  lth_fetch_fix_t fixes[$];
  int errors = 0;

  lth_predecode dut (
      .clk                            (clk),
      .rst_n                          (rst_n),
      .recovery_predecode_squash_valid(squash_valid),
      .recovery_predecode_squash      (squash),
      .uc_predecode_cut_skip          (1'b0),
      .uc_predecode_take_valid        (1'b0),
      .uc_predecode_take_ptr          ('0),
      .recovery_predecode_cut_fetched (1'b1),
      .recovery_predecode_cut_valid   (cut_valid),
      .recovery_predecode_cut_pred    (cut_pred),
      .recovery_predecode_rewind_valid(1'b0),
      .recovery_predecode_rewind_pos  ('0),
      .recovery_predecode_rewind_prior('0),
      .icache_predecode_valid_f2      (line_valid),
      .icache_predecode_line_f2       (line),
      .predecode_icache_ready_f2      (line_ready),
      .predecode_recovery_fix_valid_f4(fix_valid),
      .predecode_recovery_fix_f4      (fix),
      .predecode_ftq_info_valid_f4    (info_valid),
      .predecode_ftq_info_f4          (info),
      .predecode_decode_valid_f4      (lane_valid),
      .predecode_decode_inst_f4       (lane_inst),
      .decode_predecode_ready_f4      (1'b1)
  );

  always #5 clk = !clk;

  // Lanes and corrections, taken at the clock edge
  always @(posedge clk) begin
    if (rst_n) begin
      for (int k = 0; k < DECODE_WIDTH; k++) begin
        if (lane_valid[k]) begin
          lanes.push_back('{int'(lane_inst[k].pos.offset), lane_inst[k].rvc, lane_inst[k].raw,
                          lane_inst[k].end_of_block});
        end
      end
      if (fix_valid) fixes.push_back(fix);
    end
  end

  function automatic lth_ftq_ptr_t ptr_of(int unsigned value);
    return lth_ftq_ptr_t'(value % (2 * FTQ_DEPTH));
  endfunction

  function automatic lth_block_pred_t fall_through(logic [VA_W-1:0] start, int unsigned end_at);
    lth_block_pred_t p;
    p.end_offset = BLOCK_OFFSET_W'(end_at);
    p.taken = 1'b0;
    p.br_type = BR_NONE;
    p.next_va = start + VA_W'(end_at);
    return p;
  endfunction

  // Block code: c.nop at 0 and 2, addi at 4, c.nop at 8, addi at 10 (across
  // offset 12), c.nop from 14 on. Block offset p sits at line halfword
  // (start / 2 + p) mod 32, so one image serves both lines of a block that
  // crosses a line.
  function automatic logic [LINE_BITS-1:0] block_code(logic [VA_W-1:0] start);
    logic [LINE_BITS-1:0] data;
    int base;
    base = int'(start[LINE_OFFSET_W-1:1]);
    for (int h = 0; h < LINE_BITS / HALF_W; h++) data[h*HALF_W+:HALF_W] = C_NOP;
    data[((base+2)%32)*HALF_W+:HALF_W] = ADDI[HALF_W-1:0];
    data[((base+3)%32)*HALF_W+:HALF_W] = ADDI[INST_W-1:HALF_W];
    data[((base+5)%32)*HALF_W+:HALF_W] = ADDI[HALF_W-1:0];
    data[((base+6)%32)*HALF_W+:HALF_W] = ADDI[INST_W-1:HALF_W];
    return data;
  endfunction

  task automatic idle();
    squash_valid = 1'b0;
    squash = '0;
    cut_valid = 1'b0;
    cut_pred = '0;
    line_valid = 1'b0;
    line = '0;
  endtask

  task automatic step();
    @(posedge clk);
    #1;
    idle();
  endtask

  task automatic squash_at(int unsigned ptr, int unsigned offset, lth_block_pred_t pred);
    squash_valid = 1'b1;
    squash.pos.ptr = ptr_of(ptr);
    squash.pos.offset = BLOCK_OFFSET_W'(offset);
    squash.delivery_only = 1'b0;
    cut_valid = 1'b1;
    cut_pred = pred;
    step();
  endtask

  // One line access, held until predecode takes it
  task automatic present(int unsigned ptr, logic [VA_W-1:0] start, int unsigned first,
                         int unsigned last, lth_block_pred_t pred, bit last_access = 1'b1);
    line.ptr = ptr_of(ptr);
    line.start_va = start;
    line.pred = pred;
    line.line_va = (start + VA_W'(first)) >> LINE_OFFSET_W;
    line.first_offset = BLOCK_OFFSET_W'(first);
    line.last_offset = BLOCK_OFFSET_W'(last);
    line.last_access = last_access;
    line.data = block_code(start);
    line.exc = EXC_NONE;
    line.poison = '0;
    line.installed = 1'b1;
    line_valid = 1'b1;
    #1;
    while (!line_ready) begin
      @(posedge clk);
      #1;
    end
    step();
  endtask

  task automatic run(int cycles);
    repeat (cycles) step();
  endtask

  // The first lanes must be c.nop, c.nop, addi, c.nop and the whole addi at 10
  task automatic expect_lanes(string name, bit last_ends);
    int want_offset[5] = '{0, 2, 4, 8, 10};
    bit ok;
    ok = (lanes.size() >= 5);
    for (int i = 0; ok && i < 5; i++) begin
      bit wide;
      wide = (want_offset[i] == 4 || want_offset[i] == 10);
      if (lanes[i].offset != want_offset[i] || lanes[i].rvc == wide ||
          (wide && lanes[i].raw != ADDI)) begin
        ok = 0;
      end
    end
    if (ok && lanes[4].end_of_block != last_ends) ok = 0;
    if (ok && lanes.size() == 5 && !last_ends) ok = 0;
    foreach (lanes[i]) if (lanes[i].offset == 12) ok = 0;
    if (ok) begin
      $display("ok: %s", name);
    end else begin
      $display("ERROR %s: lanes seen", name);
      foreach (lanes[i]) begin
        $display("  offset %0d rvc %b raw %h end %b", lanes[i].offset, lanes[i].rvc, lanes[i].raw,
                 lanes[i].end_of_block);
      end
      errors++;
    end
  endtask

  initial begin
    logic [VA_W-1:0] start;
    idle();
    repeat (2) @(posedge clk);
    #1 rst_n = 1'b1;
    run(3);

    // An override cuts block 5 at 12, inside the addi at 10, after the
    // I-cache took the block, and the access ends at the point. Predecode
    // extends the block to 14, and the access from 12 completes the addi.
    start = 48'h0000_8000_1000;
    squash_at(5, 12, fall_through(start, 12));
    run(2);
    present(5, start, 0, 12, fall_through(start, 12));
    run(6);
    if (fixes.size() != 1 || !fixes[0].extend || fixes[0].old_end_offset != 12 ||
        fixes[0].pred.end_offset != 14) begin
      $display("ERROR extension at a kept point: %0d corrections", fixes.size());
      errors++;
    end
    squash_at(5, 12, fall_through(start, 14));
    run(2);
    present(5, start, 12, 14, fall_through(start, 14));
    run(8);
    expect_lanes("extension at a kept point joins the held half", 1);
    lanes.delete();
    fixes.delete();

    // p2 moves the end of block 7 from 12, inside the addi at 10, to 32 after
    // the I-cache took the block. The access from before the override ends
    // at 12, and the refetch from 12 continues the addi.
    start = 48'h0000_8000_2000;
    squash_at(7, 12, fall_through(start, 32));
    run(2);
    present(7, start, 0, 12, fall_through(start, 12));
    run(4);
    present(7, start, 12, 32, fall_through(start, 32));
    run(8);
    expect_lanes("block grown from inside an instruction joins the held half", 0);
    lanes.delete();
    fixes.delete();

    // Block 9 crosses a line at offset 12, inside the addi at 10, and an
    // override cuts it there after its first access has arrived. That access
    // is now the block's last, so predecode extends the block, and an access
    // of a younger block in between is dropped until the addi is complete.
    start = 48'h0000_8000_3034;
    present(9, start, 0, 12, fall_through(start, 32), 1'b0);
    squash_at(9, 12, fall_through(start, 12));
    present(10, start + 48'h100, 0, 32, fall_through(start + 48'h100, 32));
    run(6);
    if (fixes.size() != 1 || !fixes[0].extend || fixes[0].old_end_offset != 12 ||
        fixes[0].pred.end_offset != 14) begin
      $display("ERROR extension after a cut at a line end: %0d corrections", fixes.size());
      errors++;
    end
    squash_at(9, 12, fall_through(start, 14));
    run(2);
    present(9, start, 12, 14, fall_through(start, 14));
    run(8);
    expect_lanes("cut at a line end inside an instruction extends the block", 1);

    if (errors == 0) $display("PASS");
    else $display("FAIL %0d errors", errors);
    $finish;
  end

endmodule
