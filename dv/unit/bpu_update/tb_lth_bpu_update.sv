// Commit-time update queue of the predictor top against a model of its queue rules
module tb_lth_bpu_update;
  import lth_pkg::*;
  import lth_bpu_pkg::*;

  localparam int unsigned DEPTH = 8;
  localparam int unsigned HALF = DEPTH / 2;
  localparam int unsigned FILL_COMMITS = 48;
  localparam int unsigned WINDOWS = 80;
  localparam int unsigned WINDOW_CYCLES = 500;
  localparam logic [VA_W-1:0] BASE = VA_W'(48'h0000_8000_0000);
  localparam logic [BLOCK_OFFSET_W-1:0] BRANCH_OFFSET = BLOCK_OFFSET_W'(4);
  localparam logic [BLOCK_OFFSET_W-1:0] BLOCK_END = BLOCK_OFFSET_W'(8);
  localparam int unsigned BTB_LEVEL_LSB = BTB_META_LSB;
  localparam int unsigned BTB_PROMOTE_BIT = BTB_META_LSB + 5;

  typedef enum int {
    KIND_MISPREDICT,
    KIND_PROMOTE,
    KIND_PLAIN
  } kind_e;

  typedef struct packed {
    logic [VA_W-1:0] start_va;
    logic keep;
  } expected_t;

  logic clk;
  logic rst_n;

  logic note_wr_en;
  logic [FTQ_IDX_W-1:0] note_wr_idx;
  lth_bpu_note_t note_wr;
  logic ftq_pred_update_valid;
  lth_pred_update_t ftq_pred_update;
  logic p0_want;
  logic fag_pred_req_valid_p0;
  logic [VA_W-1:0] fag_pred_req_pc_p0;
  logic update_hold_p0;
  logic update_drop;
  logic pred_btb_update_valid;
  logic btb_pred_update_ready;
  logic pred_tage_update_valid;
  logic pred_ittage_update_valid;
  // Only the start and the keep bit tell the records apart
  /* verilator lint_off UNUSEDSIGNAL */
  lth_btb_update_t pred_btb_update;
  lth_tage_update_t pred_tage_update;
  lth_ittage_update_t pred_ittage_update;
  /* verilator lint_on UNUSEDSIGNAL */

  // Model state
  expected_t queue[$];
  logic arrive_valid_q;
  expected_t arrive_q;
  logic [FTQ_IDX_W-1:0] next_idx;
  int unsigned serial;

  // Stimulus knobs
  bit p0_enable;
  int unsigned commit_pct;
  int unsigned keep_pct;
  int unsigned ready_pct;
  bit ready_alternate;

  // Results
  int errors = 0;
  int drops = 0;
  int keep_drops = 0;
  int keep_taken = 0;
  int plain_drops = 0;
  int keep_kept = 0;
  int full_cycles = 0;
  int arrivals = 0;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // The fag never fires p0 under the hold
  assign fag_pred_req_valid_p0 = p0_want && !update_hold_p0;

  lth_bpu_update #(
      .DEPTH(DEPTH)
  ) dut (
      .clk                     (clk),
      .rst_n                   (rst_n),
      .note_wr_en              (note_wr_en),
      .note_wr_idx             (note_wr_idx),
      .note_wr                 (note_wr),
      .cut_plain_valid         (1'b0),
      .cut_plain_idx           ('0),
      .ftq_pred_update_valid   (ftq_pred_update_valid),
      .ftq_pred_update         (ftq_pred_update),
      .fag_pred_req_valid_p0   (fag_pred_req_valid_p0),
      .fag_pred_req_pc_p0      (fag_pred_req_pc_p0),
      .update_hold_p0          (update_hold_p0),
      .update_drop             (update_drop),
      .pred_btb_update_valid   (pred_btb_update_valid),
      .pred_btb_update         (pred_btb_update),
      .btb_pred_update_ready   (btb_pred_update_ready),
      .pred_tage_update_valid  (pred_tage_update_valid),
      .pred_tage_update        (pred_tage_update),
      .tage_pred_update_ready  (1'b1),
      .pred_ittage_update_valid(pred_ittage_update_valid),
      .pred_ittage_update      (pred_ittage_update),
      .ittage_pred_update_ready(1'b1)
  );

  // Every record needs a BTB write and nothing else. The note holds no
  // slots and a window end, so a hit without a mispredict still differs
  // from it.
  function automatic lth_pred_update_t make_update(kind_e kind, logic [FTQ_IDX_W-1:0] idx,
                                                   logic [VA_W-1:0] start_va);
    lth_pred_update_t u;
    u = '0;
    u.start_va = start_va;
    u.pred.end_offset = BLOCK_END;
    u.pred.taken = 1'b1;
    u.pred.br_type = BR_JAL;
    u.pred.next_va = start_va + VA_W'(64);
    u.info.ptr.idx = idx;
    u.info.end_offset = BLOCK_END;
    u.info.last_br_type = BR_JAL;
    u.info.last_br_offset = BRANCH_OFFSET;
    u.info.last_br_target = u.pred.next_va;
    unique case (kind)
      KIND_MISPREDICT: u.meta[BTB_LEVEL_LSB+:2] = 2'd0;
      KIND_PROMOTE: u.meta[BTB_LEVEL_LSB+:2] = 2'd2;
      default: u.meta[BTB_LEVEL_LSB+:2] = 2'd1;
    endcase
    u.meta[BTB_PROMOTE_BIT] = (kind == KIND_PROMOTE);
    u.mispredict = (kind == KIND_MISPREDICT);
    u.mispredict_offset = BRANCH_OFFSET;
    return u;
  endfunction

  function automatic kind_e pick_kind();
    if ($urandom_range(99) >= keep_pct) begin
      return KIND_PLAIN;
    end
    return ($urandom_range(3) == 0) ? KIND_PROMOTE : KIND_MISPREDICT;
  endfunction

  // Starts 0x4040 apart, so that blocks share BTB sets, in a random bank
  function automatic logic [VA_W-1:0] pick_start();
    return BASE + VA_W'(serial) * VA_W'(32'h4040) + (VA_W'($urandom_range(1)) << PRED_BANK_BIT);
  endfunction

  // Drive inputs for the next cycle
  task automatic drive_cycle();
    kind_e kind;
    logic [VA_W-1:0] start_va;

    ftq_pred_update_valid <= 1'b0;
    if ($urandom_range(99) < commit_pct) begin
      kind = pick_kind();
      start_va = pick_start();
      serial++;
      ftq_pred_update_valid <= 1'b1;
      ftq_pred_update <= make_update(kind, next_idx, start_va);
      next_idx <= next_idx + 1'b1;
    end

    p0_want <= p0_enable && ($urandom_range(99) < 70);
    fag_pred_req_pc_p0 <= BASE + (VA_W'($urandom_range(1)) << PRED_BANK_BIT);

    if (ready_alternate) begin
      btb_pred_update_ready <= !btb_pred_update_ready;
    end else begin
      btb_pred_update_ready <= ($urandom_range(99) < ready_pct);
    end
  endtask

  // Queue model. A record reaches the queue the cycle after its commit. The
  // count that decides is the one at the start of the cycle, before the
  // head leaves.
  initial
    forever begin
      logic arrive_valid;
      expected_t arrive;
      logic collide;
      logic head_collide;
      logic expect_drop;
      logic expect_valid;
      int count;

      @(posedge clk);
      arrive_valid = ftq_pred_update_valid;
      arrive.start_va = ftq_pred_update.start_va;
      arrive.keep = ftq_pred_update.mispredict || ftq_pred_update.meta[BTB_PROMOTE_BIT];

      if (!rst_n) begin
        queue = {};
        arrive_valid_q <= 1'b0;
      end else begin
        count = queue.size();
        full_cycles += (count == DEPTH);

        if (update_hold_p0 !== (count > HALF)) begin
          $display("FAIL cycle %0t: hold %b with %0d waiting", $time, update_hold_p0, count);
          errors++;
        end

        // Head presentation and take
        head_collide = (count != 0) && fag_pred_req_valid_p0 &&
          (fag_pred_req_pc_p0[PRED_BANK_BIT] == queue[0].start_va[PRED_BANK_BIT]);
        expect_valid = (count != 0) && !head_collide;
        if (pred_btb_update_valid !== expect_valid) begin
          $display("FAIL cycle %0t: BTB update valid %b, expected %b with %0d waiting", $time,
                   pred_btb_update_valid, expect_valid, count);
          errors++;
        end else if (expect_valid && ((pred_btb_update.start_va !== queue[0].start_va) ||
                                    (pred_btb_update.keep !== queue[0].keep))) begin
          $display("FAIL cycle %0t: BTB update %h keep %b, expected %h keep %b", $time,
                   pred_btb_update.start_va, pred_btb_update.keep, queue[0].start_va,
                   queue[0].keep);
          errors++;
        end
        if (pred_tage_update_valid || pred_ittage_update_valid) begin
          $display("FAIL cycle %0t: TAGE or indirect update for a BTB-only record", $time);
          errors++;
        end

        // Arrival and drop
        expect_drop = 1'b0;
        if (arrive_valid_q) begin
          arrivals++;
          collide = fag_pred_req_valid_p0 &&
            (fag_pred_req_pc_p0[PRED_BANK_BIT] == arrive_q.start_va[PRED_BANK_BIT]);
          expect_drop = (count == DEPTH) || ((count >= HALF) && collide && !arrive_q.keep);
          keep_kept += (count >= HALF) && (count < DEPTH) && collide && arrive_q.keep;
        end
        if (update_drop && arrive_q.keep && (count != DEPTH)) begin
          $display("FAIL cycle %0t: keep record dropped with %0d waiting", $time, count);
          errors++;
        end else if (update_drop !== expect_drop) begin
          $display("FAIL cycle %0t: drop %b, expected %b with %0d waiting (keep %b)", $time,
                   update_drop, expect_drop, count, arrive_q.keep);
          errors++;
        end
        if (expect_drop) begin
          drops++;
          keep_drops += arrive_q.keep;
          plain_drops += !arrive_q.keep;
        end

        if (expect_valid && btb_pred_update_ready) begin
          keep_taken += queue[0].keep;
          void'(queue.pop_front());
        end
        if (arrive_valid_q && !expect_drop) begin
          queue.push_back(arrive_q);
        end

        arrive_valid_q <= arrive_valid;
        arrive_q <= arrive;
      end
    end

  task automatic write_notes();
    lth_bpu_note_t note;
    note = '0;
    note.end_offset = BLOCK_OFFSET_W'(BLOCK_WINDOW_BYTES);
    for (int e = 0; e < FTQ_DEPTH; e++) begin
      @(posedge clk);
      note_wr_en  <= 1'b1;
      note_wr_idx <= FTQ_IDX_W'(e);
      note_wr     <= note;
    end
    @(posedge clk);
    note_wr_en <= 1'b0;
  endtask

  task automatic idle(int unsigned cycles);
    repeat (cycles) begin
      @(posedge clk);
      ftq_pred_update_valid <= 1'b0;
      p0_want <= 1'b0;
      btb_pred_update_ready <= 1'b1;
    end
  endtask

  initial begin
    #10_000_000;
    $display("FAIL: watchdog");
    $finish;
  end

  initial begin
    int fill_keep_drops;
    int fill_full_cycles;

    rst_n = 1'b0;
    note_wr_en = 1'b0;
    note_wr_idx = '0;
    note_wr = '0;
    ftq_pred_update_valid = 1'b0;
    ftq_pred_update = '0;
    p0_want = 1'b0;
    fag_pred_req_pc_p0 = '0;
    btb_pred_update_ready = 1'b0;
    next_idx = '0;
    serial = 0;
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
    write_notes();
    idle(4);

    // Keep records one a cycle while the BTB takes one every other cycle.
    // The hold keeps p0 off, as it would once more than half wait.
    p0_enable = 1'b0;
    commit_pct = 100;
    keep_pct = 100;
    ready_alternate = 1'b1;
    repeat (FILL_COMMITS) begin
      @(posedge clk);
      drive_cycle();
    end
    idle(2 * DEPTH + 4);
    fill_keep_drops  = keep_drops;
    fill_full_cycles = full_cycles;
    if (fill_keep_drops == 0) begin
      $display("FAIL: the keep records never filled the queue");
      errors++;
    end
    $display("fill: %0d arrived, %0d keep records dropped, %0d taken, %0d cycles full", arrivals,
             fill_keep_drops, keep_taken, fill_full_cycles);

    // Mixed records and p0 reads of both banks, at a commit rate and a
    // ready rate that change every window
    p0_enable = 1'b1;
    keep_pct  = 40;
    repeat (WINDOWS) begin
      commit_pct = 20 * $urandom_range(1, 5);
      ready_pct = 20 * $urandom_range(2, 5);
      ready_alternate = ($urandom_range(3) == 0);
      repeat (WINDOW_CYCLES) begin
        @(posedge clk);
        drive_cycle();
      end
    end
    idle(2 * DEPTH + 4);
    if (queue.size() != 0) begin
      $display("FAIL: %0d records never left the queue", queue.size());
      errors++;
    end
    if (plain_drops == 0) begin
      $display("FAIL: no droppable record met a p0 read past half full");
      errors++;
    end
    if (keep_kept == 0) begin
      $display("FAIL: no keep record met a p0 read past half full");
      errors++;
    end
    if (keep_drops == fill_keep_drops) begin
      $display("FAIL: the mixed traffic never dropped a keep record at a full queue");
      errors++;
    end
    $display("total: %0d drops (%0d keep, %0d droppable), %0d keep records taken", drops,
             keep_drops, plain_drops, keep_taken);
    $display("keep records queued past half full against a p0 read: %0d", keep_kept);

    if (errors == 0) begin
      $display("PASS: bpu_update");
    end else begin
      $display("FAIL: bpu_update, %0d errors", errors);
    end
    $finish;
  end

endmodule
