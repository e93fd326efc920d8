// Directed cases of a block grown by an override and ended early by the block rule
module tb_lth_predecode_grow;
  import lth_pkg::*;
  import lth_predecode_pkg::*;

  localparam logic [HALF_W-1:0] C_NOP = 16'h0001;
  localparam logic [HALF_W-1:0] C_RET = 16'h8082;
  localparam logic [HALF_W-1:0] C_BEQZ = 16'hc801;
  localparam logic [INST_W-1:0] ADDI = 32'h0010_8093;
  localparam logic [INST_W-1:0] JAL_64 = 32'h0400_006f;

  typedef struct {
    int ptr;
    int offset;
    bit end_of_block;
  } lane_t;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic squash_valid;
  lth_squash_t squash;
  logic cut_valid;
  lth_block_pred_t cut_pred;
  logic oldest_valid;
  lth_ftq_ptr_t oldest_ptr;
  logic line_valid;
  lth_fetch_line_t line;
  logic line_ready;
  logic fix_valid;
  lth_fetch_fix_t fix;
  logic info_valid;
  lth_block_info_t info;
  logic [DECODE_WIDTH-1:0] lane_valid;
  lth_fetch_inst_t [DECODE_WIDTH-1:0] lane_inst;

  // Squash request of the stimulus, registered by the recovery model
  logic request_valid;
  lth_fetch_pos_t request_pos;
  logic request_cut;
  lth_block_pred_t request_pred;

  logic [HALF_W-1:0] code[BLOCK_HALFWORDS+2];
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
      .icache_predecode_oldest_valid  (oldest_valid),
      .icache_predecode_oldest_ptr    (oldest_ptr),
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

  function automatic lth_fetch_pos_t fix_point(lth_fetch_fix_t value);
    lth_fetch_pos_t pos;
    pos.ptr = value.ptr;
    pos.offset = value.extend ? value.old_end_offset : value.pred.end_offset;
    return pos;
  endfunction

  // Recovery: a requested squash, or else a correction that the squash in
  // effect does not cover, squashes in the next cycle
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      squash_valid <= 1'b0;
      squash <= '0;
      cut_valid <= 1'b0;
      cut_pred <= '0;
    end else begin
      squash_valid <= 1'b0;
      cut_valid <= 1'b0;
      if (request_valid) begin
        squash_valid <= 1'b1;
        squash.pos <= request_pos;
        squash.delivery_only <= 1'b0;
        cut_valid <= request_cut;
        cut_pred <= request_pred;
      end else if (fix_valid && !(squash_valid && pos_squashed(fix_point(fix), squash.pos))) begin
        squash_valid <= 1'b1;
        squash.pos <= fix_point(fix);
        squash.delivery_only <= 1'b0;
        cut_valid <= 1'b1;
        cut_pred <= fix.pred;
      end
    end
  end

  // Every lane and correction presented counts, also in a squash cycle
  always @(posedge clk) begin
    if (rst_n) begin
      for (int k = 0; k < DECODE_WIDTH; k++) begin
        if (lane_valid[k]) begin
          lanes.push_back('{int'(lane_inst[k].pos.ptr), int'(lane_inst[k].pos.offset),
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

  // Block code, one halfword per block offset, c.nop where nothing is placed
  task automatic clear_code();
    foreach (code[h]) code[h] = C_NOP;
  endtask

  task automatic place_wide(int offset, logic [INST_W-1:0] inst);
    code[offset/2]   = inst[HALF_W-1:0];
    code[offset/2+1] = inst[INST_W-1:HALF_W];
  endtask

  function automatic logic [LINE_BITS-1:0] line_image(logic [VA_W-1:0] start);
    logic [LINE_BITS-1:0] data;
    int base;
    base = int'(start[LINE_OFFSET_W-1:1]);
    for (int h = 0; h < LINE_BITS / HALF_W; h++) data[h*HALF_W+:HALF_W] = C_NOP;
    foreach (code[p]) data[((base+p)%32)*HALF_W+:HALF_W] = code[p];
    return data;
  endfunction

  task automatic idle();
    request_valid = 1'b0;
    request_pos = '0;
    request_cut = 1'b0;
    request_pred = '0;
    line_valid = 1'b0;
    line = '0;
  endtask

  task automatic step();
    @(posedge clk);
    #1;
    idle();
  endtask

  task automatic run(int cycles);
    repeat (cycles) step();
  endtask

  task automatic request(int unsigned ptr, int unsigned offset, bit cut, lth_block_pred_t pred);
    request_valid = 1'b1;
    request_pos.ptr = ptr_of(ptr);
    request_pos.offset = BLOCK_OFFSET_W'(offset);
    request_cut = cut;
    request_pred = pred;
    step();
  endtask

  // One line access, held until predecode takes it
  task automatic present(int unsigned ptr, logic [VA_W-1:0] start, int unsigned first,
                         int unsigned last, lth_block_pred_t pred);
    line.ptr = ptr_of(ptr);
    line.start_va = start;
    line.pred = pred;
    line.line_va = (start + VA_W'(first)) >> LINE_OFFSET_W;
    line.first_offset = BLOCK_OFFSET_W'(first);
    line.last_offset = BLOCK_OFFSET_W'(last);
    line.last_access = 1'b1;
    line.data = line_image(start);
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

  // An override grows the block from old_end to new_end while its access up
  // to old_end is already in the I-cache, and the access for the grown part
  // follows it at once
  task automatic grow(int unsigned ptr, logic [VA_W-1:0] start, int unsigned old_end,
                      int unsigned new_end);
    oldest_valid = 1'b1;
    oldest_ptr   = ptr_of(ptr);
    request(ptr, old_end, 1'b1, fall_through(start, new_end));
    run(2);
    present(ptr, start, 0, old_end, fall_through(start, old_end));
    present(ptr, start, old_end, new_end, fall_through(start, new_end));
    oldest_valid = 1'b0;
    run(10);
  endtask

  task automatic expect_lanes(string name, int unsigned ptr, int want_offset[$], int want_end);
    bit ok;
    int want_ptr;
    want_ptr = int'(ptr_of(ptr));
    ok = (lanes.size() == want_offset.size());
    foreach (lanes[i]) begin
      if (!ok) break;
      if (lanes[i].ptr != want_ptr || lanes[i].offset != want_offset[i] ||
          lanes[i].end_of_block != (want_offset[i] == want_end)) begin
        ok = 0;
      end
    end
    if (ok) begin
      $display("ok: %s, lanes", name);
    end else begin
      $display("ERROR %s: lanes seen", name);
      foreach (lanes[i]) begin
        $display("  block %0d offset %0d end %b", lanes[i].ptr, lanes[i].offset,
                 lanes[i].end_of_block);
      end
      errors++;
    end
    lanes.delete();
  endtask

  task automatic expect_fix(string name, int unsigned ptr, int old_end, lth_block_pred_t pred);
    lth_ftq_ptr_t want_ptr;
    want_ptr = ptr_of(ptr);
    if (fixes.size() == 1 && fixes[0].ptr == want_ptr && !fixes[0].extend &&
        fixes[0].old_end_offset == BLOCK_OFFSET_W'(old_end) && fixes[0].pred == pred) begin
      $display("ok: %s, one correction", name);
    end else begin
      $display("ERROR %s: %0d corrections", name, fixes.size());
      foreach (fixes[i]) begin
        $display("  block %0d old end %0d end %0d extend %b taken %b", fixes[i].ptr,
                 fixes[i].old_end_offset, fixes[i].pred.end_offset, fixes[i].extend,
                 fixes[i].pred.taken);
      end
      errors++;
    end
    fixes.delete();
  endtask

  initial begin
    logic [VA_W-1:0] start;
    lth_block_pred_t want;
    oldest_valid = 1'b0;
    oldest_ptr   = '0;
    idle();
    repeat (2) @(posedge clk);
    #1 rst_n = 1'b1;
    run(3);

    // Block 33: eight c.nop and an addi at 16. The override grows the block
    // from 16 to 18, into the addi. The eighth instruction ends the block at
    // 16, and the access 16..18 must give no extension.
    start = 48'h0000_8000_1000;
    clear_code();
    place_wide(16, ADDI);
    grow(33, start, 16, 18);
    expect_lanes("eighth instruction before a grown wide end", 33, '{0, 2, 4, 6, 8, 10, 12, 14},
                 14);
    expect_fix("eighth instruction before a grown wide end", 33, 18, fall_through(start, 16));

    // Block 38: five addi and three c.nop end at 26, and the override grows
    // the block to 28 over a c.ret. The c.ret must not follow the block end.
    start = 48'h0000_8000_2000;
    clear_code();
    for (int i = 0; i < 5; i++) place_wide(4 * i, ADDI);
    code[13] = C_RET;
    grow(38, start, 26, 28);
    expect_lanes("eighth instruction before a grown compressed end", 38,
                 '{0, 4, 8, 12, 16, 20, 22, 24}, 24);
    expect_fix("eighth instruction before a grown compressed end", 38, 28, fall_through(start, 26));

    // Block 40: a JAL at 8 that the grown prediction missed
    start = 48'h0000_8000_3000;
    clear_code();
    place_wide(8, JAL_64);
    grow(40, start, 16, 18);
    expect_lanes("jump in a grown block", 40, '{0, 2, 4, 6, 8}, 8);
    want.end_offset = BLOCK_OFFSET_W'(12);
    want.taken = 1'b1;
    want.br_type = BR_JAL;
    want.next_va = start + VA_W'(8 + 64);
    expect_fix("jump in a grown block", 40, 18, want);

    // Block 42: the third conditional branch at 4 ends the block at 4
    start = 48'h0000_8000_4000;
    clear_code();
    code[0] = C_BEQZ;
    code[1] = C_BEQZ;
    code[2] = C_BEQZ;
    grow(42, start, 16, 18);
    expect_lanes("third branch in a grown block", 42, '{0, 2}, 2);
    want = fall_through(start, 4);
    want.br_type = BR_COND;
    expect_fix("third branch in a grown block", 42, 18, want);

    // The block 33 case again as block 44, then a refetch at 8 of the ended
    // block. The refetch is a new fetch of the block and gives its lanes.
    start = 48'h0000_8000_5000;
    clear_code();
    place_wide(16, ADDI);
    grow(44, start, 16, 18);
    lanes.delete();
    fixes.delete();
    oldest_valid = 1'b1;
    oldest_ptr   = ptr_of(44);
    request(44, 8, 1'b0, '0);
    run(2);
    present(44, start, 8, 16, fall_through(start, 16));
    oldest_valid = 1'b0;
    run(10);
    expect_lanes("refetch inside an ended block", 44, '{8, 10, 12, 14}, 14);
    if (fixes.size() != 0) begin
      $display("ERROR refetch inside an ended block: %0d corrections", fixes.size());
      errors++;
    end

    // The next block after the pointer of the ended one
    start = 48'h0000_8000_6000;
    clear_code();
    present(45, start, 0, 8, fall_through(start, 8));
    run(10);
    expect_lanes("block after an ended block", 45, '{0, 2, 4, 6}, 6);

    if (errors == 0) $display("PASS");
    else $display("FAIL %0d errors", errors);
    $finish;
  end

endmodule
