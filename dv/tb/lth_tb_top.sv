// Top-level testbench of lth_ifu

module lth_tb_top;
  import lth_pkg::*;
  import lth_tb_pkg::*;

  logic clk;
  logic rst_n;

  logic [RENAME_WIDTH-1:0] ifu_rename_valid;
  lth_uop_t [RENAME_WIDTH-1:0] ifu_rename_uop;
  logic rename_ifu_ready;
  logic be_ifu_redirect_valid;
  lth_redirect_t be_ifu_redirect;
  logic ifu_be_redirect_ready;
  logic be_ifu_commit_valid;
  logic [FTQ_IDX_W-1:0] be_ifu_commit_ftq_idx;
  logic ifu_be_commit_ready;
  logic ifu_l2_req_valid;
  lth_l2_req_t ifu_l2_req;
  logic l2_ifu_req_ready;
  logic l2_ifu_resp_valid;
  lth_l2_resp_t l2_ifu_resp;
  logic ifu_l2_resp_ready;
  logic l2_ifu_inv_valid;
  logic [LINE_ADDR_W-1:0] l2_ifu_inv_line;
  logic ifu_l2_inv_ready;
  logic ifu_l2_inv_ack;
  logic ifu_l2tlb_req_valid;
  lth_l2tlb_req_t ifu_l2tlb_req;
  logic l2tlb_ifu_req_ready;
  logic l2tlb_ifu_resp_valid;
  lth_l2tlb_resp_t l2tlb_ifu_resp;
  logic ifu_l2tlb_resp_ready;
  logic apb_psel;
  logic apb_penable;
  logic apb_pwrite;
  logic [APB_ADDR_W-1:0] apb_paddr;
  logic [APB_DATA_W-1:0] apb_pwdata;
  logic [APB_STRB_W-1:0] apb_pstrb;
  logic [APB_DATA_W-1:0] apb_prdata;
  logic apb_pready;
  logic apb_pslverr;
  logic ras_irq;

  logic backend_done;
  longint unsigned last_commit_cycle;
  logic l2_idle;
  logic first_cycle_access;
  logic sfence_taken;

  assign sfence_taken = be_ifu_redirect_valid && ifu_be_redirect_ready
      && be_ifu_redirect.cause == CAUSE_SFENCE_VMA;

  // Settings
  string program_name;
  string case_dir;
  int unsigned seed;
  int unsigned watchdog_cycles;
  longint unsigned max_cycles;
  int unsigned reset_cycles;
  int unsigned reset_at;
  int unsigned resets_left;
  string cover_required;
  string pmp_text;

  // Clock
  initial clk = 1'b0;
  always #5 clk = ~clk;

  // Cycle count, advanced between edges so every model sees one value per edge
  always @(negedge clk) tb_cycle++;

  // Cycles in the measured steady state in which prediction gave up p0 to
  // the predictor update queue, and updates it dropped
  int max_steady_update_holds;
  int unsigned min_uc_latency_samples;
  int unsigned min_guess_samples;
  int unsigned min_level2_samples;
  int unsigned min_final_uc_hits;
  int unsigned max_blocks_per_visit;
  int unsigned min_icache_latency_samples;
  int unsigned min_probe_samples;
  int unsigned min_fill_samples;
  bit delivery_check;
  bit final_drop_count;
  int unsigned steady_update_holds = 0;
  int unsigned steady_update_drops = 0;

`ifndef LTH_TB_PORTS_ONLY
  always @(posedge clk) begin
    if (u_backend.steady_first_seen && !u_backend.steady_last_seen) begin
      if (u_dut.u_bpu.pred_fag_hold_p0) steady_update_holds++;
      if (u_dut.u_bpu.bpu_ras_update_drop) steady_update_drops++;
    end
  end
`endif

  // Overrides in the same window, p3 ones apart. One that meets a back-end
  // redirect or a fetch-side correction loses and costs nothing of its own.
  localparam real OVERRIDE_BUDGET = 0.18;
  localparam int unsigned P2_OVERRIDE_BUBBLES = 2;
  localparam int unsigned P3_OVERRIDE_BUBBLES = 3;
  bit override_check;
  int unsigned steady_p2_overrides = 0;
  int unsigned steady_p3_overrides = 0;
  int unsigned steady_lost_overrides = 0;

`ifndef LTH_TB_PORTS_ONLY
  always @(posedge clk) begin
    if (u_backend.steady_first_seen && !u_backend.steady_last_seen &&
        u_dut.fag_recovery_override_valid) begin
      if ((u_dut.be_ifu_redirect_valid && u_dut.ifu_be_redirect_ready) ||
          u_dut.predecode_recovery_fix_valid_f4)
        steady_lost_overrides++;
      else if (u_dut.fag_pred_override_p3) steady_p3_overrides++;
      else steady_p2_overrides++;
    end
  end
`endif

  // Predecode's squash points: the most held at once, and micro-op cache
  // takes of a block that still holds one, which the take must retire
  int unsigned cut_points_max = 0;

`ifndef LTH_TB_PORTS_ONLY
  always @(posedge clk) begin
    if (rst_n && u_dut.rst_sync_n &&
        $countones(u_dut.u_predecode.u_cut.cut_valid_q) > cut_points_max)
      cut_points_max = $countones(u_dut.u_predecode.u_cut.cut_valid_q);
    if (rst_n && u_dut.rst_sync_n && u_dut.uc_icache_take_valid_u1) begin
      for (int c = 0; c < lth_predecode_pkg::CUT_DEPTH; c++) begin
        if (u_dut.u_predecode.u_cut.cut_valid_q[c] &&
            (u_dut.u_predecode.u_cut.cut_pos_q[c].ptr == u_dut.uc_icache_take_ptr_u1))
          cover_hit("uc_take_of_cut_block");
      end
    end
  end
`endif

  // Every unit is reset, and every reset-quiet check armed, by the falling
  // edge of the synchronized reset before the first clock edge
`ifndef LTH_TB_PORTS_ONLY
  bit sync_reset_fell = 1'b0;
  bit first_edge_seen = 1'b0;

  always @(negedge u_dut.rst_sync_n) sync_reset_fell = 1'b1;

  always @(posedge clk) begin
    if (!first_edge_seen) begin
      first_edge_seen = 1'b1;
      if (!sync_reset_fell) tb_error("synchronized reset did not fall before the first clock edge");
      if (!u_dut.u_predecode.u_lth_predecode_checker.reset_applied_q ||
          !u_dut.u_ras_regs.u_lth_ras_regs_checker.reset_applied_q)
        tb_error("reset-quiet checks not armed at the first clock edge");
    end
  end
`endif

  // Taken transfers of the committed path between two trace steps
  function automatic int unsigned taken_between(int first, int last);
    int unsigned taken;
    taken = 0;
    for (int index = first; index < last; index++) begin
      if (trace_steps[index].kind == STEP_INST && index + 1 < trace_steps.size() &&
          trace_steps[index+1].pc != trace_steps[index].pc + (trace_steps[index].rvc ? 64'd2 : 64'd4))
        taken++;
    end
    return taken;
  endfunction

  // Predictor parity: one-shot injections into a random predictor array,
  // forced onto the register bank's injection output so that no APB
  // sequence is needed. Each is held until the array reports it written.
  // No injection is armed until the design's own synchronized reset ends,
  // because the forced arm would otherwise show on the bank's output while
  // the bank is still in reset.
  int pred_inject_permille;
  lth_inject_t pred_inject = '0;
  logic pred_inject_done;

`ifndef LTH_TB_PORTS_ONLY
  always_comb begin
    case (pred_inject.array)
      ARRAY_UBTB: pred_inject_done = u_dut.fag_ras_inject_done;
      ARRAY_BTB: pred_inject_done = u_dut.btb_ras_inject_done;
      ARRAY_TAGE: pred_inject_done = u_dut.tage_ras_inject_done;
      ARRAY_ITTAGE: pred_inject_done = u_dut.ittage_ras_inject_done;
      default: pred_inject_done = u_dut.rstack_ras_inject_done;
    endcase
  end

  // An array that is not written for a while (the indirect predictor in a
  // program without indirect jumps) gives its injection up
  localparam int unsigned PRED_INJECT_WAIT = 500;
  int unsigned pred_inject_wait = 0;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pred_inject.arm <= 1'b0;
    end else if (pred_inject.arm) begin
      pred_inject_wait <= pred_inject_wait + 1;
      if (pred_inject_done) begin
        pred_inject.arm <= 1'b0;
        cover_hit($sformatf("inject_%s", pred_inject.array.name()));
      end else if (pred_inject_wait >= PRED_INJECT_WAIT) begin
        pred_inject.arm <= 1'b0;
      end
    end else if (rst_n && pred_inject_permille > 0 && ($urandom % 1000) < pred_inject_permille &&
                 u_dut.rst_sync_n) begin
      pred_inject_wait <= 0;
      pred_inject.arm <= 1'b1;
      pred_inject.bit_index <= 10'($urandom % 48);
      case ($urandom % 5)
        0: pred_inject.array <= ARRAY_UBTB;
        1: pred_inject.array <= ARRAY_BTB;
        2: pred_inject.array <= ARRAY_TAGE;
        3: pred_inject.array <= ARRAY_ITTAGE;
        default: pred_inject.array <= ARRAY_RSTACK;
      endcase
    end

    // Count reports only out of reset. The reset edge at time 1 comes before
    // the first clock, when the report valids still hold their random
    // initial values.
    if (rst_n && u_dut.rst_sync_n) begin
      if (u_dut.fag_ras_err_valid) cover_hit("parity_error_ubtb");
      if (u_dut.fag_pred_req_valid_p0 && !$onehot0(u_dut.u_fag.ubtb_match_p0)) begin
        cover_hit("ubtb_two_matches");
      end
      if (u_dut.btb_ras_err_valid) cover_hit("parity_error_btb");
      if (u_dut.tage_ras_err_valid) cover_hit("parity_error_tage");
      if (u_dut.ittage_ras_err_valid) cover_hit("parity_error_ittage");
      if (u_dut.rstack_ras_err_valid) cover_hit("parity_error_rstack");
    end
  end
`endif

  lth_ifu u_dut (
      .clk(clk),
      .rst_n(rst_n),
      .ifu_rename_valid(ifu_rename_valid),
      .ifu_rename_uop(ifu_rename_uop),
      .rename_ifu_ready(rename_ifu_ready),
      .be_ifu_redirect_valid(be_ifu_redirect_valid),
      .be_ifu_redirect(be_ifu_redirect),
      .ifu_be_redirect_ready(ifu_be_redirect_ready),
      .be_ifu_commit_valid(be_ifu_commit_valid),
      .be_ifu_commit_ftq_idx(be_ifu_commit_ftq_idx),
      .ifu_be_commit_ready(ifu_be_commit_ready),
      .ifu_l2_req_valid(ifu_l2_req_valid),
      .ifu_l2_req(ifu_l2_req),
      .l2_ifu_req_ready(l2_ifu_req_ready),
      .l2_ifu_resp_valid(l2_ifu_resp_valid),
      .l2_ifu_resp(l2_ifu_resp),
      .ifu_l2_resp_ready(ifu_l2_resp_ready),
      .l2_ifu_inv_valid(l2_ifu_inv_valid),
      .l2_ifu_inv_line(l2_ifu_inv_line),
      .ifu_l2_inv_ready(ifu_l2_inv_ready),
      .ifu_l2_inv_ack(ifu_l2_inv_ack),
      .ifu_l2tlb_req_valid(ifu_l2tlb_req_valid),
      .ifu_l2tlb_req(ifu_l2tlb_req),
      .l2tlb_ifu_req_ready(l2tlb_ifu_req_ready),
      .l2tlb_ifu_resp_valid(l2tlb_ifu_resp_valid),
      .l2tlb_ifu_resp(l2tlb_ifu_resp),
      .ifu_l2tlb_resp_ready(ifu_l2tlb_resp_ready),
      .apb_psel(apb_psel),
      .apb_penable(apb_penable),
      .apb_pwrite(apb_pwrite),
      .apb_paddr(apb_paddr),
      .apb_pwdata(apb_pwdata),
      .apb_pstrb(apb_pstrb),
      .apb_prdata(apb_prdata),
      .apb_pready(apb_pready),
      .apb_pslverr(apb_pslverr),
      .ras_irq(ras_irq)
  );

  lth_tb_backend u_backend (
      .clk(clk),
      .rst_n(rst_n),
      .ifu_rename_valid(ifu_rename_valid),
      .ifu_rename_uop(ifu_rename_uop),
      .rename_ifu_ready(rename_ifu_ready),
      .be_ifu_redirect_valid(be_ifu_redirect_valid),
      .be_ifu_redirect(be_ifu_redirect),
      .ifu_be_redirect_ready(ifu_be_redirect_ready),
      .be_ifu_commit_valid(be_ifu_commit_valid),
      .be_ifu_commit_ftq_idx(be_ifu_commit_ftq_idx),
      .ifu_be_commit_ready(ifu_be_commit_ready),
      .ifu_l2_req_valid(ifu_l2_req_valid),
      .l2_ifu_resp_valid(l2_ifu_resp_valid),
      .ifu_l2tlb_req_valid(ifu_l2tlb_req_valid),
      .ifu_l2_inv_ready(ifu_l2_inv_ready),
      .done(backend_done),
      .last_commit_cycle(last_commit_cycle)
  );

  lth_tb_l2 u_l2 (
      .clk(clk),
      .rst_n(rst_n),
      .ifu_l2_req_valid(ifu_l2_req_valid),
      .ifu_l2_req(ifu_l2_req),
      .l2_ifu_req_ready(l2_ifu_req_ready),
      .l2_ifu_resp_valid(l2_ifu_resp_valid),
      .l2_ifu_resp(l2_ifu_resp),
      .ifu_l2_resp_ready(ifu_l2_resp_ready),
      .l2_ifu_inv_valid(l2_ifu_inv_valid),
      .l2_ifu_inv_line(l2_ifu_inv_line),
      .ifu_l2_inv_ready(ifu_l2_inv_ready),
      .ifu_l2_inv_ack(ifu_l2_inv_ack),
      .first_cycle_inv(first_cycle_access),
      .l2_idle(l2_idle)
  );

  lth_tb_l2tlb u_l2tlb (
      .clk(clk),
      .rst_n(rst_n),
      .ifu_l2tlb_req_valid(ifu_l2tlb_req_valid),
      .ifu_l2tlb_req(ifu_l2tlb_req),
      .l2tlb_ifu_req_ready(l2tlb_ifu_req_ready),
      .l2tlb_ifu_resp_valid(l2tlb_ifu_resp_valid),
      .l2tlb_ifu_resp(l2tlb_ifu_resp),
      .ifu_l2tlb_resp_ready(ifu_l2tlb_resp_ready),
      .sfence_taken(sfence_taken)
  );

  lth_tb_apb u_apb (
      .clk(clk),
      .rst_n(rst_n),
      .apb_psel(apb_psel),
      .apb_penable(apb_penable),
      .apb_pwrite(apb_pwrite),
      .apb_paddr(apb_paddr),
      .apb_pwdata(apb_pwdata),
      .apb_pstrb(apb_pstrb),
      .apb_prdata(apb_prdata),
      .apb_pready(apb_pready),
      .apb_pslverr(apb_pslverr),
      .ras_irq(ras_irq),
      .first_cycle_access(first_cycle_access)
  );

  lth_tb_uc_sweep u_uc_sweep (
      .clk  (clk),
      .rst_n(rst_n)
  );

  lth_tb_uc_parity u_uc_parity (
      .clk  (clk),
      .rst_n(rst_n)
  );

  // Run summary
  function automatic void report();
    string names;
    longint unsigned delivered;
    longint unsigned cycles;
    $display("STATS cycles %0d committed %0d of %0d instructions, checker %0d", tb_cycle,
             u_backend.committed_insts, trace_inst_count, checker_committed_insts);
`ifndef LTH_TB_PORTS_ONLY
    $display("STATS predecode squash points: at most %0d held", cut_points_max);
`endif
    $display(
        "STATS redirects %0d (mispredict %0d exception %0d refetch %0d fence.i %0d sfence.vma %0d)",
        u_backend.redirects_sent, u_backend.redirects_by_cause[CAUSE_MISPREDICT],
        u_backend.redirects_by_cause[CAUSE_EXCEPTION], u_backend.redirects_by_cause[CAUSE_REFETCH],
        u_backend.redirects_by_cause[CAUSE_FENCE_I],
        u_backend.redirects_by_cause[CAUSE_SFENCE_VMA]);
    $display(
        "STATS wrong-path micro-ops %0d (faulting %0d), L2 requests %0d, invalidations %0d, walks %0d (%0d answered after an SFENCE.VMA)",
        u_backend.wrong_path_uops, u_backend.wrong_path_faults, u_l2.l2_requests,
        u_l2.l2_invalidations, u_l2tlb.walks, u_l2tlb.stale_answers);
    u_uc_sweep.report();
    u_uc_parity.report();
    u_l2.report_inv_ack();
    if (u_backend.storms != 0) begin
      $display("STATS redirect storms %0d, %0d redirects in them", u_backend.storms,
               u_backend.storm_redirects);
    end
    if (resume_checks) begin
      $display(
          "STATS exceptions into the loop %0d (%0d after a probe storm, %0d after a fill storm), trace position moved by %0d instructions",
          u_backend.loop_exceptions, u_backend.probe_sequences, u_backend.fill_sequences,
          checker_skipped_insts);
    end
    names = "";
    foreach (cover_count[name]) names = {names, $sformatf(" %s=%0d", name, cover_count[name])};
    $display("COVER%s", names);
    if (u_backend.latency_samples != 0) begin
      $display("STATS redirect latency on a hit: %0d samples, mean %0.2f, max %0d",
               u_backend.latency_samples,
               real'(u_backend.latency_sum) / real'(u_backend.latency_samples),
               u_backend.latency_max);
    end
    if (u_backend.uc_latency_samples != 0) begin
      $display("STATS redirect latency on a micro-op cache hit: %0d samples, mean %0.2f, max %0d",
               u_backend.uc_latency_samples,
               real'(u_backend.uc_latency_sum) / real'(u_backend.uc_latency_samples),
               u_backend.uc_latency_max);
    end
    if (u_backend.measure_latency) begin
      if (u_backend.uc_latency_samples != 0) begin
        $display("MEASURE redirect_latency_uc_hit max %0d mean %0.2f samples %0d", u_backend.uc_latency_max,
                 real'(u_backend.uc_latency_sum) / real'(u_backend.uc_latency_samples),
                 u_backend.uc_latency_samples);
      end
      if (u_backend.uc_latency_samples < min_uc_latency_samples) begin
        tb_error($sformatf("%0d redirect latency samples on a micro-op cache hit, at least %0d needed",
                           u_backend.uc_latency_samples, min_uc_latency_samples));
      end
    end
    if (u_backend.measure_guess) begin
      for (uc_end_e kind = UC_END_EIGHTH; kind <= UC_END_OTHER; kind = uc_end_e'(kind + 1)) begin
        if (u_backend.guess_samples.exists(kind)) begin
          $display("MEASURE redirect_latency_uc_line_%s max %0d mean %0.2f samples %0d guess_hits %0d",
                   uc_end_name(kind), u_backend.guess_max[kind],
                   real'(u_backend.guess_sum[kind]) / real'(u_backend.guess_samples[kind]),
                   u_backend.guess_samples[kind], u_backend.guess_hits[kind]);
        end
        if (kind != UC_END_OTHER && min_guess_samples != 0 &&
            (!u_backend.guess_samples.exists(kind) || u_backend.guess_samples[kind] < min_guess_samples)) begin
          tb_error($sformatf("%0d redirects to lines that end at the %s, at least %0d needed",
                             u_backend.guess_samples.exists(kind) ? u_backend.guess_samples[kind] : 0,
                             uc_end_name(kind), min_guess_samples));
        end
      end
      $display("STATS redirects to micro-op cache lines: %0d samples dropped", u_backend.guess_dropped);
      if (u_backend.level2_samples != 0) begin
        $display("MEASURE redirect_latency_uc_level2_branch max %0d mean %0.2f samples %0d",
                 u_backend.level2_max,
                 real'(u_backend.level2_sum) / real'(u_backend.level2_samples),
                 u_backend.level2_samples);
      end
      if (u_backend.level2_samples < min_level2_samples) begin
        tb_error($sformatf(
                 "%0d guess hits whose first branch a p3 override took, at least %0d needed",
                 u_backend.level2_samples,
                 min_level2_samples
                 ));
      end
    end
    if (u_backend.measure_latency && u_backend.probe_storms != 0) begin
      if (u_backend.probe_samples != 0) begin
        $display(
            "MEASURE redirect_latency_probe_storm max %0d mean %0.2f samples %0d (%0d on a micro-op cache hit)",
            u_backend.probe_max, real'(u_backend.probe_sum) / real'(u_backend.probe_samples),
            u_backend.probe_samples, u_backend.probe_uc_samples);
      end
      if (u_backend.probe_crossing_max != 0)
        $display(
            "STATS probe storm samples across two lines: max %0d", u_backend.probe_crossing_max
        );
      foreach (u_backend.probe_after_samples[after]) begin
        $display(
            "STATS probe storm exceptions taken %0d cycles after the invalidation: %0d on an I-cache hit, max %0d",
            after, u_backend.probe_after_samples[after], u_backend.probe_after_worst[after]);
      end
      if (u_backend.probe_samples < min_probe_samples) begin
        tb_error($sformatf(
                 "%0d redirect latency samples after probe storms, at least %0d needed",
                 u_backend.probe_samples,
                 min_probe_samples
                 ));
      end
    end
    if (u_backend.measure_latency && u_backend.fill_storms != 0) begin
      $display("STATS fill storms %0d, %0d mispredicts into the cold code",
               u_backend.fill_sequences, u_backend.fill_redirects);
      if (u_backend.fill_samples != 0) begin
        $display(
            "MEASURE redirect_latency_fill_storm max %0d mean %0.2f samples %0d (%0d into the set of a fill due, %0d with a fill beat near the redirect, %0d more on a micro-op cache hit, max %0d across two lines)",
            u_backend.fill_max, real'(u_backend.fill_sum) / real'(u_backend.fill_samples),
            u_backend.fill_samples, u_backend.fill_aimed_samples, u_backend.fill_beat_samples,
            u_backend.fill_uc_samples, u_backend.fill_crossing_max);
      end
      if (u_backend.fill_aimed_samples < min_fill_samples) begin
        tb_error($sformatf(
                 "%0d I-cache hit samples after fill storms into the set of a fill due, at least %0d needed",
                 u_backend.fill_aimed_samples,
                 min_fill_samples
                 ));
      end
    end
    if (u_backend.measure_latency && min_icache_latency_samples != 0) begin
      if (u_backend.latency_samples == 0) begin
        tb_error("no redirect latency sample on a hit");
      end else begin
        $display("MEASURE redirect_latency_icache_hit max %0d mean %0.2f", u_backend.latency_max,
                 real'(u_backend.latency_sum) / real'(u_backend.latency_samples));
        if (u_backend.latency_max > REDIRECT_LIMIT_ICACHE_HIT) begin
          tb_error($sformatf(
                   "redirect latency on an I-cache hit reached %0d cycles, limit %0d",
                   u_backend.latency_max,
                   REDIRECT_LIMIT_ICACHE_HIT
                   ));
        end
      end
    end
    if (u_apb.campaign) begin
      $display(
          "STATS %s injections: %0d armed, %0d seen done, %0d cancelled, %0d backdoor flips, %0d errors detected, %0d recovery samples (%0d dropped)",
          u_apb.label, u_apb.injections_armed, u_apb.injections_done, u_apb.injections_cancelled,
          u_apb.backdoor_flips, u_apb.detections, u_apb.recovery_samples, u_apb.recovery_dropped);
      if (u_apb.ic_class()) begin
        $display("STATS %s errors that need no refetch: %s", u_apb.label, u_apb.unneeded_summary());
      end
      if (u_apb.move_mode != 0) begin
        $display("STATS ftq moves into held entries: %s", u_apb.move_summary());
      end
      if (u_apb.inject_class == ARRAY_UBTB) begin
        $display("STATS ubtb lookups that match two entries: %0d", cover_get("ubtb_two_matches"));
      end
      if (u_apb.inject_count != 0 && u_apb.injections_done < u_apb.inject_count) begin
        tb_error($sformatf(
                 "%0d of %0d %s injections seen done",
                 u_apb.injections_done,
                 u_apb.inject_count,
                 u_apb.label
                 ));
      end
    end
    if (u_apb.checks) begin
      $display("STATS register checks: %0d APB accesses, %0d error reports", u_apb.accesses,
               u_apb.reports_seen);
    end
    if (arg_int("measure_recovery", 0) != 0) begin
      if (u_apb.inject_class == ARRAY_FTQ) begin
        $display(
            "MEASURE recovery_ftq_no_refetch %0d errors in delivered entries, %0d checkpoint or metadata errors",
            u_apb.ftq_no_refetch_errors, u_apb.ftq_meta_errors);
      end
      if (u_apb.recovery_samples == 0) begin
        tb_error($sformatf("no %s recovery sample", u_apb.label));
      end else begin
        $display("MEASURE recovery_%s max %0d mean %0.2f limit %0d", u_apb.label, u_apb.recovery_max,
                 real'(u_apb.recovery_sum) / real'(u_apb.recovery_samples), u_apb.recovery_limit);
      end
    end
    if (arg_int("uc_parity_events", 0) != 0) begin
      if (uc_recovery_samples == 0) begin
        tb_error("no micro-op cache recovery sample");
      end else begin
        $display("MEASURE recovery_uc max %0d mean %0.2f (%0d samples, %0d dropped)", uc_recovery_max,
                 real'(uc_recovery_sum) / real'(uc_recovery_samples), uc_recovery_samples,
                 uc_recovery_dropped);
      end
    end
    if (u_backend.measure_delivery) begin
      if (!u_backend.steady_last_seen || u_backend.steady_last_cycle <= u_backend.steady_first_cycle)
      begin
        tb_error("no steady state of the kernel was delivered");
      end else begin
        delivered = u_backend.steady_last_step - u_backend.steady_first_step;
        cycles = u_backend.steady_last_cycle - u_backend.steady_first_cycle;
        $display("STATS delivery: steps %0d to %0d in %0d cycles, %0d micro-ops taken in all",
                 u_backend.steady_first_step, u_backend.steady_last_step, cycles,
                 u_backend.steady_taken);
        $display("MEASURE delivery_upc %s %0.2f", program_name, real'(delivered) / real'(cycles));
        $display("MEASURE uc_steady_hits %s %0d of %0d lookups, last %0d in a row", program_name,
                 u_uc_sweep.steady_hits, u_uc_sweep.steady_decisions, u_uc_sweep.steady_hit_run);
        $display("MEASURE blocks_per_iteration %s %0.2f (%0d blocks in %0d iterations)", program_name,
                 u_backend.steady_visits != 0 ? real'(u_backend.steady_blocks) / real'(u_backend.steady_visits) : 0.0,
                 u_backend.steady_blocks, u_backend.steady_visits);
        if (max_blocks_per_visit != 0 && u_backend.steady_blocks > max_blocks_per_visit * u_backend.steady_visits) begin
          tb_error($sformatf("%0d fetch blocks in %0d iterations of the loop, at most %0d an iteration",
                             u_backend.steady_blocks, u_backend.steady_visits, max_blocks_per_visit));
        end
        if (u_uc_sweep.steady_hit_run < min_final_uc_hits) begin
          tb_error($sformatf("the loop does not stream from the micro-op cache: its last %0d lookups hit, %0d needed",
                             u_uc_sweep.steady_hit_run, min_final_uc_hits));
        end
        if (delivery_check && real'(delivered) < DELIVERY_TARGET_UPC * real'(cycles)) begin
          tb_error($sformatf(
                   "delivery of %0.2f micro-ops a cycle is below the target of %0.1f",
                   real'(delivered) / real'(cycles),
                   DELIVERY_TARGET_UPC
                   ));
        end
        $display("MEASURE mispredicts_per_kilo_instruction %s %0.2f (steady state %0.2f)",
                 program_name, 1000.0 * real'(u_backend.mispredict_count) /
                 real'(trace_steps.size()),
                 1000.0 * real'(u_backend.steady_mispredict_count) / real'(delivered));
        $display("MEASURE steady_update_holds %s %0d (updates dropped %0d)", program_name,
                 steady_update_holds, steady_update_drops);
        begin
          int unsigned taken;
          real bubbles;
          taken = taken_between(u_backend.steady_first_step, u_backend.steady_last_step);
          bubbles = real'(P2_OVERRIDE_BUBBLES * steady_p2_overrides +
                          P3_OVERRIDE_BUBBLES * steady_p3_overrides);
          $display(
              "MEASURE override_bubbles_per_taken %s %0.3f (%0d p2 and %0d p3 overrides, %0d lost, %0d taken)",
              program_name, taken != 0 ? bubbles / real'(taken) : 0.0, steady_p2_overrides,
              steady_p3_overrides, steady_lost_overrides, taken);
          if (override_check && taken == 0) tb_error("no taken branch in the steady state");
          if (override_check && taken != 0 && bubbles > OVERRIDE_BUDGET * real'(taken)) begin
            tb_error($sformatf("overrides cost %0.3f cycles per taken branch, budget %0.2f",
                               bubbles / real'(taken), OVERRIDE_BUDGET));
          end
        end
        if (max_steady_update_holds >= 0 && steady_update_holds > max_steady_update_holds) begin
          tb_error($sformatf("prediction gave up %0d cycles to updates in the steady state",
                             steady_update_holds));
        end
        if (u_backend.max_steady_mispredicts >= 0 &&
            u_backend.steady_mispredict_count > u_backend.max_steady_mispredicts) begin
          tb_error($sformatf("%0d back-end mispredicts in the steady state, at most %0d allowed",
                             u_backend.steady_mispredict_count, u_backend.max_steady_mispredicts));
        end
      end
    end
    $display("STATS back-end mispredicts: %0d over %0d steps", u_backend.mispredict_count,
             trace_steps.size());
  endfunction

  // DROP_COUNT over APB, after the last dropped update has reached the bank
  task automatic read_drop_count();
    repeat (2 * u_apb.EVENT_SETTLE) @(posedge clk);
    u_apb.read_drop_count();
    for (int i = 0; i < 100 && !u_apb.final_drop_done; i++) @(posedge clk);
    if (!u_apb.final_drop_done) tb_error("APB: the DROP_COUNT read at the end did not complete");
    else if (u_apb.drop_base_known)
      $display(
          "STATS DROP_COUNT reads %0d at the end, %0d dropped updates seen since it was set to %0d",
          u_apb.final_drop_count,
          u_apb.final_drops_seen,
          u_apb.drop_base
      );
    else
      $display(
          "STATS DROP_COUNT reads %0d at the end, after a partial write", u_apb.final_drop_count
      );
  endtask

  function automatic void finish_test(bit passed, string reason);
    report();
    $display("STATS end of run: %s", passed ? "trace done" : reason);
    if (passed && error_count == 0) begin
      $display("PASS %s", test_name);
      $finish;
    end else begin
      $display("FAIL %s: %s", test_name, error_count != 0 ? $sformatf("%0d errors", error_count)
               : reason);
      $fatal(1, "test failed");
    end
  endfunction

  // Every name in +cover=a,b,c must have been hit
  function automatic void check_cover();
    string name;
    name = "";
    for (int i = 0; i <= cover_required.len(); i++) begin
      if (i == cover_required.len() || cover_required[i] == ",") begin
        if (name.len() != 0 && cover_get(name) == 0)
          tb_error($sformatf("cover point %s never hit", name));
        name = "";
      end else begin
        name = {name, cover_required.substr(i, i)};
      end
    end
  endfunction

  function automatic void load_case();
    mem_load({case_dir, "/", program_name, ".mem"});
    arch_reset();
    store_inv_lines.delete();
    committed_stores.delete();
    poisoned_beats.delete();
    poison_next_fill.delete();
    line_written_at.delete();
    line_acked_at.delete();
    parcel_versions.delete();
    walk_page.delete();
    sfence_clear_pending = 1'b0;
    mixed_fill_at.delete();
    uc_taken_start.delete();
    uc_guess_hit_start.delete();
  endfunction

  // Reset, run, and end on completion, error, hang or time limit
  initial begin
    longint unsigned reset_release;
    if (!$value$plusargs("test=%s", test_name)) test_name = "top";
    if (!$value$plusargs("prog=%s", program_name)) program_name = "";
    if (!$value$plusargs("cases=%s", case_dir)) case_dir = "dv/tests/cases/gen";
    if (!$value$plusargs("cover=%s", cover_required)) cover_required = "";
    seed = arg_int("seed", 1);
    max_steady_update_holds = arg_int("max_steady_update_holds", -1);
    min_uc_latency_samples = arg_int("min_uc_latency_samples", 0);
    min_guess_samples = arg_int("min_guess_samples", 0);
    min_level2_samples = arg_int("min_level2_branch_samples", 0);
    min_final_uc_hits = arg_int("min_final_uc_hits", 0);
    max_blocks_per_visit = arg_int("max_blocks_per_visit", 0);
    min_icache_latency_samples = arg_int("min_icache_latency_samples", 1);
    min_probe_samples = arg_int("min_probe_storm_samples", 1);
    min_fill_samples = arg_int("min_fill_storm_samples", 1);
    delivery_check = arg_int("delivery_check", 1) != 0;
    override_check = arg_int("override_check", 0) != 0;
    final_drop_count = arg_int("final_drop_count", 0) != 0;
    pred_inject_permille = arg_int("pred_inject_permille", 0);
`ifndef LTH_TB_PORTS_ONLY
    if (pred_inject_permille > 0) force u_dut.ras_all_inject = pred_inject;
`endif
    void'($urandom(seed));
    error_limit = arg_int("max_errors", 5);
    watchdog_cycles = arg_int("watchdog", 20000);
    max_cycles = arg_int("max_cycles", 2000000);
    reset_cycles = arg_int("reset_cycles", 5);
    reset_at = arg_int("reset_at", 0);
    resets_left = reset_at != 0 ? 1 : 0;
    first_cycle_access = arg_int("first_cycle_access", 0) != 0;
    if ($value$plusargs("pmp_deny=%s", pmp_text)) pmp_parse(pmp_text);

    // A falling edge before the first clock edge applies the asynchronous reset.
    // Random initial state can leave the synchronizer's output low already,
    // and then no unit would see the edge and each would stay unreset until
    // the first clock edge, so the synchronizer starts at all ones.
`ifndef LTH_TB_PORTS_ONLY
    force u_dut.u_reset_sync.sync_q = '1;
    release u_dut.u_reset_sync.sync_q;
`endif
    rst_n = 1'b1;
    #1 rst_n = 1'b0;
    if (program_name == "") begin
      $display("FAIL %s: no +prog given", test_name);
      $fatal(1, "no program");
    end
    trace_load({case_dir, "/", program_name, ".trace"});
    load_case();
    tb_info($sformatf(
            "test %s program %s seed %0d: %0d steps, %0d instructions, %0d stores",
            test_name,
            program_name,
            seed,
            trace_steps.size(),
            trace_inst_count,
            trace_stores.size()
            ));
    if (error_count != 0) finish_test(1'b0, "bad inputs");

    repeat (reset_cycles) @(posedge clk);
    @(negedge clk) rst_n = 1'b1;
    reset_release = tb_cycle;

    forever begin
      @(posedge clk);
      if (error_count >= error_limit) finish_test(1'b0, "errors");
      if (backend_done && l2_idle) begin
        if (int'(checker_committed_insts) + checker_skipped_insts != int'(trace_inst_count)) begin
          tb_error($sformatf(
                   "checker saw %0d committed and %0d skipped instructions, trace has %0d",
                   checker_committed_insts,
                   checker_skipped_insts,
                   trace_inst_count
                   ));
        end
        if (final_drop_count) read_drop_count();
        check_cover();
        finish_test(1'b1, "");
      end
      if (tb_cycle - last_commit_cycle > watchdog_cycles && tb_cycle - reset_release > watchdog_cycles) begin
        tb_error($sformatf("no instruction committed for %0d cycles", watchdog_cycles));
        finish_test(1'b0, "hang");
      end
      if (tb_cycle >= max_cycles) begin
        tb_error($sformatf("cycle limit %0d reached", max_cycles));
        finish_test(1'b0, "cycle limit");
      end

      // Reset in mid-traffic: the program starts again from a fresh image
      if (resets_left != 0 && tb_cycle >= reset_at) begin
        resets_left--;
        @(negedge clk);
        rst_n = 1'b0;
        tb_info("reset asserted in mid-traffic");
        cover_hit("reset_in_traffic");
        load_case();
        repeat (random_range(1, reset_cycles)) @(negedge clk);
        rst_n = 1'b1;
        reset_release = tb_cycle;
      end
    end
  end

endmodule
