// Directed cases of lth_fag: straight code running into the top of the legal range

// Struct fields are wider than the parts the checks use
/* verilator lint_off UNUSEDSIGNAL */
module tb_lth_fag_top;
  import lth_pkg::*;

  localparam int unsigned CASE_CYCLES = 40;
  localparam int unsigned MAX_BLOCKS = 8;

  typedef struct {
    string name;
    lth_ctx_t ctx;
    logic [XLEN-1:0] start;
    logic [XLEN-1:0] top;
    lth_exc_e fault;
  } top_case_t;

  logic clk;
  logic rst_n;

  lth_ctx_t ctx;
  logic restart_valid;
  logic [XLEN-1:0] restart_va;
  logic override_valid;
  lth_fetch_fix_t override;

  lth_ftq_ptr_t alloc_ptr_q;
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
  logic req_valid_p1_q;
  logic req_valid_p2_q;
  logic req_valid_p3_q;
  logic [VA_W-1:0] req_pc_p1_q;
  logic [VA_W-1:0] req_pc_p2_q;
  logic [VA_W-1:0] req_pc_p3_q;

  logic err_valid;
  lth_err_report_t err;
  logic inject_done;

  // Blocks seen in the running case
  int unsigned seen_count;
  logic [XLEN-1:0] seen_pc[MAX_BLOCKS];
  lth_ftq_alloc_t seen_alloc[MAX_BLOCKS];
  int unsigned override_count;
  int unsigned errors;

  // Held predictions, compared with the answers as the predictor top does
  lth_block_pred_t held_p2;
  lth_block_pred_t held_p3;

  lth_fag u_dut (
      .clk                         (clk),
      .rst_n                       (rst_n),
      .recovery_fag_ctx            (ctx),
      .recovery_fag_restart_valid  (restart_valid),
      .recovery_fag_restart_va     (restart_va),
      .recovery_fag_cut_valid      (1'b0),
      .recovery_fag_cut_pos        ('0),
      .fag_recovery_override_valid (override_valid),
      .fag_recovery_override       (override),
      .fag_recovery_override_repeat(),
      .ftq_fag_alloc_ready         (1'b1),
      .ftq_fag_alloc_ptr           (alloc_ptr_q),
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
      .ras_fag_inject              ('0),
      .fag_ras_inject_done         (inject_done)
  );

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // Predictor model. Every lookup hits with a taken jump at offset 28 of a
  // 32-bit instruction, so a block whose window crosses the top would be
  // carried past it if the answer were used. p3 repeats p2.
  function automatic lth_pred_resp_t answer(logic [VA_W-1:0] pc);
    lth_pred_resp_t resp;
    resp = '0;
    resp.hit = 1'b1;
    resp.pred.end_offset = BLOCK_OFFSET_W'(32);
    resp.pred.taken = 1'b1;
    resp.pred.br_type = BR_JAL;
    resp.pred.next_va = VA_W'(64'h8000_0000);
    return resp;
  endfunction

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      req_valid_p1_q <= 1'b0;
      req_valid_p2_q <= 1'b0;
      req_valid_p3_q <= 1'b0;
    end else begin
      req_valid_p1_q <= req_valid_p0;
      req_valid_p2_q <= req_valid_p1_q;
      req_valid_p3_q <= req_valid_p2_q;
    end
    req_pc_p1_q <= req_p0.pc;
    req_pc_p2_q <= req_pc_p1_q;
    req_pc_p3_q <= req_pc_p2_q;
  end

  assign resp_valid_p2 = req_valid_p2_q;
  assign resp_p2 = answer(req_pc_p2_q);
  assign resp_valid_p3 = req_valid_p3_q;
  assign resp_p3 = answer(req_pc_p3_q);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      alloc_ptr_q <= '0;
    end else if (alloc_valid_p0) begin
      alloc_ptr_q <= alloc_ptr_q + 1'b1;
    end
  end

  // Blocks and overrides of the running case
  always_ff @(posedge clk) begin
    if (alloc_valid_p0 && (seen_count < MAX_BLOCKS)) begin
      seen_pc[seen_count] <= fault_pc_p0;
      seen_alloc[seen_count] <= alloc_p0;
      seen_count <= seen_count + 1;
    end
    if (override_valid) begin
      override_count <= override_count + 1;
    end
  end

  function automatic void fail(string message);
    $display("ERROR: %s", message);
    errors++;
  endfunction

  // Expected blocks from the start: each ends at the 32-byte window or at
  // the top, whichever comes first, and the block at the top is a fault
  // block after which nothing is fetched
  task automatic check_case(top_case_t c);
    logic [XLEN-1:0] pc;
    logic [XLEN-1:0] window_end;
    int unsigned expected;
    pc = c.start;
    expected = 0;
    while (pc < c.top) begin
      window_end = pc + 64'd32;
      if (window_end > c.top) begin
        window_end = c.top;
      end
      if (expected >= seen_count) begin
        fail($sformatf("%s: no block at %h", c.name, pc));
        return;
      end
      if (seen_pc[expected] != pc || seen_alloc[expected].start_va != pc[VA_W-1:0]) begin
        fail($sformatf("%s: block %0d starts at %h, expected %h", c.name, expected,
                       seen_pc[expected], pc));
      end
      if (seen_alloc[expected].addr_exc != EXC_NONE) begin
        fail($sformatf("%s: block at %h faults", c.name, pc));
      end
      if (seen_alloc[expected].pred.taken ||
          (64'(seen_alloc[expected].pred.end_offset) != window_end - pc)) begin
        fail($sformatf("%s: block at %h ends at offset %0d, expected %0d", c.name, pc,
                       seen_alloc[expected].pred.end_offset, window_end - pc));
      end
      pc = window_end;
      expected++;
    end
    if (expected >= seen_count) begin
      fail($sformatf("%s: no fault block at %h", c.name, c.top));
      return;
    end
    if (seen_pc[expected] != c.top || seen_alloc[expected].addr_exc != c.fault) begin
      fail($sformatf("%s: block %0d at %h with exception %0d, expected %h with %0d", c.name,
                     expected, seen_pc[expected], seen_alloc[expected].addr_exc, c.top,
                     c.fault));
    end
    if (seen_count != expected + 1) begin
      fail($sformatf("%s: %0d blocks after the fault block", c.name, seen_count - expected - 1));
    end
    if (override_count != 0) begin
      fail($sformatf("%s: %0d predictor overrides near the top", c.name, override_count));
    end
  endtask

  task automatic run_case(top_case_t c);
    @(negedge clk);
    seen_count = 0;
    override_count = 0;
    ctx = c.ctx;
    restart_valid = 1'b1;
    restart_va = c.start;
    @(negedge clk);
    restart_valid = 1'b0;
    repeat (CASE_CYCLES) @(negedge clk);
    check_case(c);
    $display("case %s: %0d blocks", c.name, seen_count);
  endtask

  initial begin
    top_case_t c;
    errors = 0;
    seen_count = 0;
    override_count = 0;
    ctx = '0;
    ctx.priv = PRIV_M;
    ctx.mode = SATP_BARE;
    restart_valid = 1'b0;
    restart_va = '0;
    rst_n = 1'b0;
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    repeat (2) @(posedge clk);

    // M-mode, Bare: the window of the second block crosses 2^48
    c.name = "bare";
    c.ctx = '{priv: PRIV_M, mode: SATP_SV48, asid: '0};
    c.start = 64'h0000_FFFF_FFFF_FFD2;
    c.top = 64'h0001_0000_0000_0000;
    c.fault = EXC_ACCESS_FAULT;
    run_case(c);

    // S-mode, Sv48: the first block crosses 2^47
    c.name = "sv48";
    c.ctx = '{priv: PRIV_S, mode: SATP_SV48, asid: 16'h1};
    c.start = 64'h0000_7FFF_FFFF_FFF8;
    c.top = 64'h0000_8000_0000_0000;
    c.fault = EXC_PAGE_FAULT;
    run_case(c);

    // S-mode, Sv39: the second block ends exactly at 2^38
    c.name = "sv39";
    c.ctx = '{priv: PRIV_S, mode: SATP_SV39, asid: 16'h2};
    c.start = 64'h0000_003F_FFFF_FFC0;
    c.top = 64'h0000_0040_0000_0000;
    c.fault = EXC_PAGE_FAULT;
    run_case(c);

    // U-mode, Sv39: a start two bytes below the top
    c.name = "sv39_last_half";
    c.ctx = '{priv: PRIV_U, mode: SATP_SV39, asid: 16'h3};
    c.start = 64'h0000_003F_FFFF_FFFE;
    c.top = 64'h0000_0040_0000_0000;
    c.fault = EXC_PAGE_FAULT;
    run_case(c);

    if (errors == 0) begin
      $display("PASS fag top cases");
    end else begin
      $display("FAIL fag top cases: %0d errors", errors);
    end
    $finish;
  end

endmodule
/* verilator lint_on UNUSEDSIGNAL */
