// Unit testbench of lth_fag: micro-BTB residency on loops longer than the table,
// and a flipped tag that equals another entry's block start

// Struct fields are wider than the parts the checks use
/* verilator lint_off UNUSEDSIGNAL */
module tb_lth_fag;
  import lth_pkg::*;

  // Each loop has more blocks than the micro-BTB has entries, and every
  // block ends in a taken jump, so every block needs an entry
  localparam int unsigned LOOP_BLOCKS = 100;
  localparam int unsigned BLOCK_STRIDE = 64;
  localparam logic [VA_W-1:0] FIRST_LOOP_BASE = VA_W'(64'h8000_0000);
  localparam logic [VA_W-1:0] SECOND_LOOP_BASE = VA_W'(64'h8004_0000);
  localparam logic [BLOCK_OFFSET_W-1:0] JUMP_END = BLOCK_OFFSET_W'(8);

  // Refused installs in one replacement epoch of the micro-BTB. Every block
  // of the second loop misses until the first loop's entries have aged out,
  // which takes two epochs at most.
  localparam int unsigned EPOCH_REFUSALS = 512;
  localparam int unsigned FIRST_LOOP_PASSES = 20;
  localparam int unsigned SETTLE_PASSES = (2 * EPOCH_REFUSALS + LOOP_BLOCKS - 1) / LOOP_BLOCKS + 2;
  localparam int unsigned SECOND_LOOP_PASSES = SETTLE_PASSES + 10;
  localparam int unsigned TIMEOUT_CYCLES = 200000;
  localparam int unsigned MAX_ERRORS = 10;

  // With +tag_flip=1 the second block installed, at base+64, is written
  // with address bit 6 of its tag flipped, so its entry matches the first
  // block's start beside that block's own entry
  localparam int unsigned TAG_FLIP_BIT = $bits(lth_block_pred_t) + 5;

  logic clk;
  logic rst_n;

  lth_ctx_t ctx;
  logic restart_valid;
  logic [XLEN-1:0] restart_va;
  logic cut_valid;
  lth_fetch_pos_t cut_pos;
  logic override_valid;
  lth_fetch_fix_t override;

  logic alloc_ready;
  lth_ftq_ptr_t alloc_ptr_q;
  lth_ftq_ptr_t alloc_ptr;
  logic alloc_valid_p0;
  lth_ftq_alloc_t alloc_p0;
  logic [XLEN-1:0] fault_pc_p0;
  logic guess_p0;
  logic final_valid;
  lth_ftq_final_t final_block;
  logic final_hit;

  logic req_valid_p0;
  lth_pred_req_t req_p0;
  logic live_p2;
  logic override_p3;
  logic resp_valid_p2;
  lth_pred_resp_t resp_p2;
  logic resp_valid_p3;
  lth_pred_resp_t resp_p3;

  logic err_valid;
  lth_err_report_t err;
  lth_inject_t inject;
  logic inject_done;

  // Predictor model: the answer for a request two cycles earlier
  logic req_valid_p1_q;
  logic req_valid_p2_q;
  logic [VA_W-1:0] req_pc_p1_q;
  logic [VA_W-1:0] req_pc_p2_q;

  // Blocks in flight, by FTQ index
  logic [VA_W-1:0] block_start[FTQ_DEPTH];
  logic block_guess[FTQ_DEPTH];

  logic second_loop;
  int unsigned passes;
  int unsigned pass_hits;
  int unsigned pass_blocks;
  int unsigned errors;
  int unsigned cycle;
  int unsigned seed;
  int unsigned ready_pct;
  logic pass_open;
  int unsigned flip_arg;
  logic tag_flip;
  logic flip_done;
  int unsigned flip_reports;

  // Held predictions, compared with the answers as the predictor top does
  lth_block_pred_t held_p2;
  lth_block_pred_t held_p3;

  lth_fag u_dut (
      .clk                         (clk),
      .rst_n                       (rst_n),
      .recovery_fag_ctx            (ctx),
      .recovery_fag_restart_valid  (restart_valid),
      .recovery_fag_restart_va     (restart_va),
      .recovery_fag_cut_valid      (cut_valid),
      .recovery_fag_cut_pos        (cut_pos),
      .fag_recovery_override_valid (override_valid),
      .fag_recovery_override       (override),
      .fag_recovery_override_repeat(),
      .ftq_fag_alloc_ready         (alloc_ready),
      .ftq_fag_alloc_ptr           (alloc_ptr),
      .fag_ftq_alloc_valid_p0      (alloc_valid_p0),
      .fag_ftq_alloc_p0            (alloc_p0),
      .fag_ftq_fault_pc_p0         (fault_pc_p0),
      .fag_ftq_guess_p0            (guess_p0),
      .fag_ftq_final_valid         (final_valid),
      .fag_ftq_final               (final_block),
      .fag_ftq_final_hit           (final_hit),
      .fag_pred_req_valid_p0       (req_valid_p0),
      .fag_pred_req_p0             (req_p0),
      .pred_fag_hold_p0            (1'b0),
      .fag_pred_live_p2            (live_p2),
      .fag_pred_override_p3        (override_p3),
      .pred_fag_resp_valid_p2      (resp_valid_p2),
      .pred_fag_resp_p2            (resp_p2),
      .pred_fag_resp_valid_p3      (resp_valid_p3),
      .pred_fag_resp_p3            (resp_p3),
      .fag_pred_held_p2            (held_p2),
      .fag_pred_held_p3            (held_p3),
      .pred_fag_differ_p2          (resp_p2.pred != held_p2),
      .pred_fag_differ_p3          (resp_p3.pred != held_p3),
      .pred_fag_repeat_p2          (1'b0),
      .pred_fag_repeat_p3          (1'b0),
      .pred_fag_init_done          (1'b1),
      .fag_ras_err_valid           (err_valid),
      .fag_ras_err                 (err),
      .ras_fag_inject              (inject),
      .fag_ras_inject_done         (inject_done)
  );

  function automatic logic [VA_W-1:0] loop_base(logic second);
    return second ? SECOND_LOOP_BASE : FIRST_LOOP_BASE;
  endfunction

  // Block number of a start address in a loop, or -1 outside it
  function automatic int block_number(logic [VA_W-1:0] pc, logic second);
    logic [VA_W-1:0] distance;
    distance = pc - loop_base(second);
    if ((distance % VA_W'(BLOCK_STRIDE)) != 0 ||
        (distance / VA_W'(BLOCK_STRIDE)) >= VA_W'(LOOP_BLOCKS)) begin
      return -1;
    end
    return int'(distance / VA_W'(BLOCK_STRIDE));
  endfunction

  // The last block of the first loop jumps to the second loop once it runs
  function automatic lth_block_pred_t block_pred(int number, logic second, logic switched);
    lth_block_pred_t pred;
    int unsigned next;
    next = (number + 1) % LOOP_BLOCKS;
    pred.end_offset = JUMP_END;
    pred.taken = 1'b1;
    pred.br_type = BR_JAL;
    pred.next_va = loop_base(second) + VA_W'(next * BLOCK_STRIDE);
    if (!second && switched && (next == 0)) begin
      pred.next_va = SECOND_LOOP_BASE;
    end
    return pred;
  endfunction

  function automatic void fail(string message);
    $display("ERROR cycle %0d: %s", cycle, message);
    errors++;
    if (errors >= MAX_ERRORS) begin
      $display("FAIL fag: too many errors");
      $finish;
    end
  endfunction

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  initial begin
    errors = 0;
    if (!$value$plusargs("seed=%d", seed)) begin
      seed = 1;
    end
    void'($urandom(seed));
    if (!$value$plusargs("tag_flip=%d", flip_arg)) begin
      flip_arg = 0;
    end
    tag_flip = flip_arg != 0;
    ready_pct = 70 + ($urandom % 31);
    rst_n = 1'b0;
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
  end

  assign ctx.priv = PRIV_M;
  assign ctx.mode = SATP_BARE;
  assign ctx.asid = '0;
  // Tag flip: armed at the first override, which installs the first block,
  // so the flip lands on the second install
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      inject <= '0;
      flip_done <= 1'b0;
      flip_reports <= 0;
    end else begin
      if (tag_flip && override_valid && !inject.arm && !flip_done) begin
        inject.arm <= 1'b1;
        inject.array <= ARRAY_UBTB;
        inject.bit_index <= 10'(TAG_FLIP_BIT);
      end
      if (inject_done) begin
        inject.arm <= 1'b0;
        flip_done  <= 1'b1;
      end
      if (err_valid) begin
        flip_reports <= flip_reports + 1;
        if (!tag_flip) begin
          fail("micro-BTB parity error without an injection");
        end
      end
    end
  end
  assign resp_valid_p3 = 1'b0;
  assign resp_p3 = '0;

  // The FTQ rewinds to the entry after a cut in the cut cycle
  always_comb begin
    alloc_ptr = alloc_ptr_q;
    if (cut_valid) begin
      alloc_ptr = cut_pos.ptr + 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      alloc_ptr_q <= '0;
      alloc_ready <= 1'b0;
    end else begin
      alloc_ready <= ($urandom % 100) < ready_pct;
      alloc_ptr_q <= alloc_valid_p0 ? alloc_ptr + 1'b1 : alloc_ptr;
    end
  end

  // Recovery model: a p2 override restarts at its next address in the
  // following cycle and cuts every younger block
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      restart_valid <= 1'b1;
      restart_va <= XLEN'(FIRST_LOOP_BASE);
      cut_valid <= 1'b0;
      cut_pos <= '0;
    end else begin
      restart_valid <= override_valid;
      restart_va <= va_extend(override.pred.next_va, SATP_BARE);
      cut_valid <= override_valid;
      cut_pos.ptr <= override.ptr;
      cut_pos.offset <= override.pred.end_offset;
    end
  end

  // Predictor answers from the program, a miss outside both loops
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      req_valid_p1_q <= 1'b0;
      req_valid_p2_q <= 1'b0;
    end else begin
      req_valid_p1_q <= req_valid_p0;
      req_valid_p2_q <= req_valid_p1_q;
    end
    req_pc_p1_q <= req_p0.pc;
    req_pc_p2_q <= req_pc_p1_q;
  end

  always_comb begin
    resp_valid_p2 = req_valid_p2_q;
    resp_p2 = '0;
    if (block_number(req_pc_p2_q, second_loop) >= 0) begin
      resp_p2.hit  = 1'b1;
      resp_p2.pred = block_pred(block_number(req_pc_p2_q, second_loop), second_loop, second_loop);
    end else if (second_loop && block_number(req_pc_p2_q, 1'b0) >= 0) begin
      resp_p2.hit  = 1'b1;
      resp_p2.pred = block_pred(block_number(req_pc_p2_q, 1'b0), 1'b0, 1'b1);
    end
  end

  // Every allocated block, with the micro-BTB's hit, and the p0 prediction
  // of every hit checked against the program
  always_ff @(posedge clk) begin
    int number;
    if (alloc_valid_p0) begin
      block_start[alloc_ptr.idx] <= alloc_p0.start_va;
      block_guess[alloc_ptr.idx] <= guess_p0;
      number = block_number(alloc_p0.start_va, second_loop);
      if (!guess_p0 && number >= 0 && alloc_p0.pred != block_pred(
              number, second_loop, second_loop
          )) begin
        fail($sformatf("micro-BTB hit at %h gives a wrong prediction", alloc_p0.start_va));
      end
    end
  end

  // Pass counting on the blocks that p2 finalizes. A pass starts at the
  // loop's first block and must hold every block of the loop.
  always_ff @(posedge clk or negedge rst_n) begin
    int number;
    logic [VA_W-1:0] start;
    if (!rst_n) begin
      second_loop <= 1'b0;
      passes <= 0;
      pass_hits <= 0;
      pass_blocks <= 0;
      pass_open <= 1'b0;
      cycle <= 0;
    end else begin
      cycle <= cycle + 1;
      if (cycle > TIMEOUT_CYCLES) begin
        $display("FAIL fag: timeout after %0d passes", passes);
        $finish;
      end

      if (final_valid && !override_p3) begin
        start  = block_start[final_block.ptr.idx];
        number = block_number(start, second_loop);
        if (number == 0) begin
          pass_open <= 1'b1;
          if (pass_open) begin
            check_pass(passes, pass_blocks, pass_hits);
            passes <= passes + 1;
            if (!second_loop && passes + 1 == FIRST_LOOP_PASSES) begin
              second_loop <= 1'b1;
              passes <= 0;
              pass_open <= 1'b0;
            end
          end
          pass_blocks <= 1;
          pass_hits   <= block_guess[final_block.ptr.idx] ? 0 : 1;
        end else if (number > 0) begin
          pass_blocks <= pass_blocks + 1;
          pass_hits   <= pass_hits + (block_guess[final_block.ptr.idx] ? 0 : 1);
        end
      end

      if (second_loop && passes == SECOND_LOOP_PASSES) begin
        if (tag_flip && !flip_done) begin
          fail("the tag flip was never written");
        end
        if (tag_flip && flip_reports != 1) begin
          fail($sformatf("%0d micro-BTB parity reports after one flip", flip_reports));
        end
        if (errors == 0 && tag_flip) begin
          $display("PASS fag seed %0d tag flip", seed);
        end else if (errors == 0) begin
          $display("PASS fag seed %0d", seed);
        end else begin
          $display("FAIL fag: %0d errors", errors);
        end
        $finish;
      end
    end
  end

  // From the second pass on the first loop hits in every entry, and the
  // second loop does the same once the first loop's entries have aged out
  task automatic check_pass(int unsigned pass, int unsigned blocks, int unsigned hits);
    string loop_name;
    int unsigned first_full;
    loop_name  = second_loop ? "second" : "first";
    // The flipped entry is found and cleared in the second pass, and the
    // block it held is installed again there
    first_full = second_loop ? SETTLE_PASSES : (tag_flip ? 2 : 1);
    $display("pass %0d of the %s loop: %0d blocks, %0d micro-BTB hits", pass, loop_name, blocks,
             hits);
    if (blocks != LOOP_BLOCKS) begin
      fail($sformatf("pass %0d of the %s loop has %0d blocks", pass, loop_name, blocks));
    end
    if (pass >= first_full && hits != UBTB_ENTRIES) begin
      fail($sformatf(
           "pass %0d of the %s loop hits %0d blocks, not %0d", pass, loop_name, hits, UBTB_ENTRIES
           ));
    end
  endtask

endmodule
/* verilator lint_on UNUSEDSIGNAL */
