// Port rules of lth_ifu and the delivered-equals-committed scoreboard
module lth_ifu_tb_checker
  import lth_pkg::*;
  import lth_tb_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic [RENAME_WIDTH-1:0] ifu_rename_valid,
    input lth_uop_t [RENAME_WIDTH-1:0] ifu_rename_uop,
    input logic rename_ifu_ready,
    input logic be_ifu_redirect_valid,
    input lth_redirect_t be_ifu_redirect,
    input logic ifu_be_redirect_ready,
    input logic be_ifu_commit_valid,
    input logic [FTQ_IDX_W-1:0] be_ifu_commit_ftq_idx,
    input logic ifu_be_commit_ready,
    input logic ifu_l2_req_valid,
    input lth_l2_req_t ifu_l2_req,
    input logic l2_ifu_req_ready,
    input logic l2_ifu_resp_valid,
    input lth_l2_resp_t l2_ifu_resp,
    input logic ifu_l2_resp_ready,
    input logic l2_ifu_inv_valid,
    input logic [LINE_ADDR_W-1:0] l2_ifu_inv_line,
    input logic ifu_l2_inv_ready,
    input logic ifu_l2_inv_ack,
    input logic ifu_l2tlb_req_valid,
    input lth_l2tlb_req_t ifu_l2tlb_req,
    input logic l2tlb_ifu_req_ready,
    input logic l2tlb_ifu_resp_valid,
    input lth_l2tlb_resp_t l2tlb_ifu_resp,
    input logic ifu_l2tlb_resp_ready,
    input logic apb_psel,
    input logic apb_penable,
    input logic apb_pwrite,
    input logic [APB_ADDR_W-1:0] apb_paddr,
    input logic [APB_DATA_W-1:0] apb_pwdata,
    input logic [APB_STRB_W-1:0] apb_pstrb,
    input logic [APB_DATA_W-1:0] apb_prdata,
    input logic apb_pready,
    input logic apb_pslverr,
    input logic ras_irq
);

  // Edges seen with rst_n high; the top synchronizes rst_n over two edges
  logic [1:0] high_edges;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) high_edges <= '0;
    else if (high_edges != 2'd3) high_edges <= high_edges + 2'd1;
  end

  logic held_in_reset;
  logic settled;
  assign held_in_reset = !rst_n || (high_edges < 2'd2);
  assign settled = rst_n && (high_edges == 2'd3);

  logic redirect_fire;
  logic commit_fire;
  logic rename_fire;
  logic l2_req_fire;
  logic l2_resp_fire;
  logic inv_fire;
  logic l2tlb_req_fire;
  logic l2tlb_resp_fire;
  assign redirect_fire = be_ifu_redirect_valid && ifu_be_redirect_ready;
  assign commit_fire = be_ifu_commit_valid && ifu_be_commit_ready;
  assign rename_fire = rename_ifu_ready && (ifu_rename_valid != '0);
  assign l2_req_fire = ifu_l2_req_valid && l2_ifu_req_ready;
  assign l2_resp_fire = l2_ifu_resp_valid && ifu_l2_resp_ready;
  assign inv_fire = l2_ifu_inv_valid && ifu_l2_inv_ready;
  assign l2tlb_req_fire = ifu_l2tlb_req_valid && l2tlb_ifu_req_ready;
  assign l2tlb_resp_fire = l2tlb_ifu_resp_valid && ifu_l2tlb_resp_ready;

  // Reset: no valid or ready output. The design starts from random flop
  // state, and the units behind the reset synchronizer see no reset edge
  // when its random start value is already low, so the check starts at the
  // second clock edge of reset.
  bit reset_edge_seen = 1'b0;
  always @(posedge clk) begin
    if (!rst_n) reset_edge_seen <= 1'b1;
  end

  a_quiet_in_reset :
  assert property (@(posedge clk) held_in_reset && reset_edge_seen |->
      ifu_rename_valid == '0 && !ifu_be_redirect_ready && !ifu_be_commit_ready && !ifu_l2_req_valid
      && !ifu_l2_resp_ready && !ifu_l2_inv_ready && !ifu_l2_inv_ack && !ifu_l2tlb_req_valid
      && !ifu_l2tlb_resp_ready && !apb_pready)
  else tb_error("checker: a valid or ready output is high in reset");

  // Ports that are always ready out of reset
  a_redirect_ready :
  assert property (@(posedge clk) settled |-> ifu_be_redirect_ready)
  else tb_error("checker: ifu_be_redirect_ready low out of reset");
  a_commit_ready :
  assert property (@(posedge clk) settled |-> ifu_be_commit_ready)
  else tb_error("checker: ifu_be_commit_ready low out of reset");
  a_l2_resp_ready :
  assert property (@(posedge clk) settled |-> ifu_l2_resp_ready)
  else tb_error("checker: ifu_l2_resp_ready low out of reset");
  a_l2tlb_resp_ready :
  assert property (@(posedge clk) settled |-> ifu_l2tlb_resp_ready)
  else tb_error("checker: ifu_l2tlb_resp_ready low out of reset");

  // Held handshakes
  // verilog_format: off
  a_l2_req_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      ifu_l2_req_valid && !l2_ifu_req_ready |=> ifu_l2_req_valid && $stable(ifu_l2_req))
  else tb_error("checker: L2 request dropped or changed before ready");
  a_l2tlb_req_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      ifu_l2tlb_req_valid && !l2tlb_ifu_req_ready |=> ifu_l2tlb_req_valid && $stable(ifu_l2tlb_req))
  else tb_error("checker: L2 TLB request dropped or changed before ready");
  a_inv_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      l2_ifu_inv_valid && !ifu_l2_inv_ready |=> l2_ifu_inv_valid && $stable(l2_ifu_inv_line))
  else tb_error("checker: invalidation dropped or changed before ready");
  a_apb_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      apb_psel && apb_penable && !apb_pready |=>
      apb_psel && apb_penable && $stable(apb_paddr) && $stable(apb_pwrite) && $stable(apb_pwdata))
  else tb_error("checker: APB access changed before PREADY");
  // verilog_format: on

  // Rename lanes packed from lane 0, held unless taken or squashed
  lth_uop_t [RENAME_WIDTH-1:0] shown_uops;
  always_comb begin
    for (int lane = 0; lane < RENAME_WIDTH; lane++) begin
      shown_uops[lane] = ifu_rename_valid[lane] ? ifu_rename_uop[lane] : '0;
    end
  end

  a_rename_packed :
  assert property (@(posedge clk) disable iff (!rst_n)
      (ifu_rename_valid & RENAME_WIDTH'(ifu_rename_valid + 1'b1)) == '0)
  else tb_error($sformatf("checker: rename lanes not packed (%b)", ifu_rename_valid));

  // A held lane keeps its micro-op; lanes may be added behind the valid ones
  logic [RENAME_WIDTH-1:0] previous_valid;
  lth_uop_t [RENAME_WIDTH-1:0] previous_uops;
  lth_uop_t [RENAME_WIDTH-1:0] kept_uops;
  logic rename_kept;
  always_ff @(posedge clk) begin
    previous_valid <= ifu_rename_valid;
    previous_uops  <= shown_uops;
  end
  always_comb begin
    for (int lane = 0; lane < RENAME_WIDTH; lane++) begin
      kept_uops[lane] = previous_valid[lane] ? ifu_rename_uop[lane] : '0;
    end
    rename_kept = ((ifu_rename_valid & previous_valid) == previous_valid) &&
        (kept_uops == previous_uops);
  end

  a_rename_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      (ifu_rename_valid != '0) && !rename_ifu_ready && !redirect_fire |=> rename_kept)
  else tb_error("checker: rename lanes changed without being taken or squashed");

  // Micro-op fields
  for (genvar lane = 0; lane < RENAME_WIDTH; lane++) begin : g_lane
    lth_uop_t uop;
    lth_uop_t next_uop;
    logic next_valid;
    logic fetch_fault;
    assign uop = ifu_rename_uop[lane];
    assign fetch_fault = uop.exc == EXC_PAGE_FAULT || uop.exc == EXC_ACCESS_FAULT;

    a_offset :
    assert property (@(posedge clk) disable iff (!rst_n)
        ifu_rename_valid[lane] |-> !uop.offset[0] && uop.offset <= BLOCK_OFFSET_W'(BLOCK_WINDOW_BYTES - 2))
    else tb_error($sformatf("checker: lane %0d offset %0d", lane, uop.offset));
    a_rvc_raw :
    assert property (@(posedge clk) disable iff (!rst_n)
        ifu_rename_valid[lane] && uop.rvc |-> uop.raw[31:16] == '0)
    else tb_error($sformatf("checker: lane %0d compressed raw %h", lane, uop.raw));
    a_pred_taken_last :
    assert property (@(posedge clk) disable iff (!rst_n)
        ifu_rename_valid[lane] && uop.pred_taken |-> uop.end_of_block)
    else tb_error($sformatf("checker: lane %0d pred_taken inside a block", lane));
    a_fall_through :
    assert property (@(posedge clk) disable iff (!rst_n)
        ifu_rename_valid[lane] && !uop.pred_taken |-> uop.pred_next_pc == uop.pc + (uop.rvc ? 64'd2 : 64'd4))
    else
      tb_error(
          $sformatf(
          "checker: lane %0d pc %h not taken but pred_next_pc %h", lane, uop.pc, uop.pred_next_pc));
    a_fault_no_decode :
    assert property (@(posedge clk) disable iff (!rst_n)
        ifu_rename_valid[lane] && uop.exc != EXC_NONE |-> uop.dec == '0)
    else tb_error($sformatf("checker: lane %0d faulting micro-op carries decoded fields", lane));
    a_fault_raw :
    assert property (@(posedge clk) disable iff (!rst_n)
        ifu_rename_valid[lane] && fetch_fault |-> uop.raw == '0)
    else tb_error($sformatf("checker: lane %0d fetch fault with raw %h", lane, uop.raw));
    a_second_half :
    assert property (@(posedge clk) disable iff (!rst_n)
        ifu_rename_valid[lane] && uop.exc_second_half |-> fetch_fault && !uop.rvc)
    else tb_error($sformatf("checker: lane %0d exc_second_half without a fetch fault", lane));

    // The next lane continues the predicted path
    if (lane + 1 < RENAME_WIDTH) begin : g_next
      assign next_valid = ifu_rename_valid[lane+1];
      assign next_uop   = ifu_rename_uop[lane+1];
      a_path :
      assert property (@(posedge clk) disable iff (!rst_n)
          next_valid && uop.exc == EXC_NONE |-> next_uop.pc == uop.pred_next_pc)
      else
        tb_error($sformatf(
                 "checker: lane %0d pc %h does not follow pred_next_pc %h",
                 lane + 1,
                 next_uop.pc,
                 uop.pred_next_pc
                 ));
      a_after_fault :
      assert property (@(posedge clk) disable iff (!rst_n)
          next_valid && fetch_fault |-> next_uop.ftq_idx != uop.ftq_idx)
      else
        tb_error(
            $sformatf(
            "checker: lane %0d delivered after a fetch fault in block %0d", lane + 1, uop.ftq_idx));
      a_block :
      assert property (@(posedge clk) disable iff (!rst_n)
          next_valid && uop.exc == EXC_NONE |->
          (uop.end_of_block ? (next_uop.ftq_idx == uop.ftq_idx + 1'b1 && next_uop.offset == '0) :
                              (next_uop.ftq_idx == uop.ftq_idx && next_uop.offset > uop.offset)))
      else
        tb_error($sformatf(
                 "checker: lane %0d block %0d offset %0d does not follow block %0d offset %0d",
                 lane + 1,
                 next_uop.ftq_idx,
                 next_uop.offset,
                 uop.ftq_idx,
                 uop.offset
                 ));
    end
  end

  // MSHRs, walks and invalidations outstanding
  logic [MSHR_COUNT-1:0] mshr_busy;
  logic l2tlb_busy;
  int unsigned inv_pending;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mshr_busy   <= '0;
      l2tlb_busy  <= 1'b0;
      inv_pending <= 0;
    end else begin
      logic [MSHR_COUNT-1:0] busy_next;
      busy_next = mshr_busy;
      if (l2_resp_fire && l2_ifu_resp.beat) busy_next[l2_ifu_resp.mshr] = 1'b0;
      if (l2_req_fire) busy_next[ifu_l2_req.mshr] = 1'b1;
      mshr_busy <= busy_next;
      if (l2tlb_req_fire) l2tlb_busy <= 1'b1;
      else if (l2tlb_resp_fire) l2tlb_busy <= 1'b0;
      inv_pending <= inv_pending + (inv_fire ? 1 : 0) - (ifu_l2_inv_ack ? 1 : 0);
    end
  end

  a_mshr_unique :
  assert property (@(posedge clk) disable iff (!rst_n) l2_req_fire |-> !mshr_busy[ifu_l2_req.mshr])
  else tb_error($sformatf("checker: request on MSHR %0d while it is outstanding", ifu_l2_req.mshr));
  a_l2tlb_one :
  assert property (@(posedge clk) disable iff (!rst_n) l2tlb_req_fire |-> !l2tlb_busy || l2tlb_resp_fire)
  else tb_error("checker: second L2 TLB request while one is outstanding");
  a_inv_ack :
  assert property (@(posedge clk) disable iff (!rst_n) ifu_l2_inv_ack |-> inv_pending != 0 || inv_fire)
  else tb_error("checker: invalidation acknowledge with none taken");
  a_inv_one_at_a_time :
  assert property (@(posedge clk) disable iff (!rst_n) inv_pending != 0 && !ifu_l2_inv_ack |-> !ifu_l2_inv_ready)
  else tb_error("checker: ifu_l2_inv_ready high while an invalidation waits for its acknowledge");
  a_ras_irq_reset :
  assert property (@(posedge clk) !rst_n && reset_edge_seen |-> !ras_irq)
  else tb_error("checker: ras_irq high in reset");

  // Scoreboard: delivered micro-ops, cut by redirects, popped by commits,
  // must be the trace's committed instructions in order

  typedef struct packed {
    bit [63:0] pc;
    bit [FTQ_IDX_W-1:0] ftq_idx;
    bit [BLOCK_OFFSET_W-1:0] offset;
    bit rvc;
    bit [31:0] raw;
    lth_exc_e exc;
    bit resumes;
    resume_t resume;
  } delivered_t;

  delivered_t delivered[$];
  int unsigned trace_cursor;
  bit path_known;
  bit [63:0] path_next_pc;

  // Trace step of the first micro-op after the latest redirect
  bit resume_next;
  resume_t resume_at;

  // Only an exception into the loop may move the trace position
  function automatic void resume_delivered(resume_t resume, bit [63:0] pc);
    if (resume.step != trace_cursor && !resume.skip) begin
      tb_error($sformatf(
               "checker: committed pc %h resumes the trace at step %0d, expected step %0d",
               pc,
               resume.step,
               trace_cursor
               ));
      return;
    end
    for (int unsigned index = trace_cursor; index < resume.step; index++) begin
      if (trace_steps[index].kind == STEP_INST) checker_skipped_insts++;
    end
    for (int unsigned index = resume.step; index < trace_cursor; index++) begin
      if (trace_steps[index].kind == STEP_INST) checker_skipped_insts--;
    end
    trace_cursor = resume.step;
  endfunction

  function automatic void squash_delivered(lth_redirect_t redirect);
    bit after;
    bit [BLOCK_OFFSET_W:0] point;
    int first;
    int keep;
    after = redirect.cause inside {CAUSE_MISPREDICT, CAUSE_FENCE_I, CAUSE_SFENCE_VMA};
    point = redirect.offset + (after ? (redirect.rvc ? 2 : 4) : 0);
    first = -1;
    foreach (delivered[i]) begin
      if (first < 0 && delivered[i].ftq_idx == redirect.ftq_idx) first = i;
    end
    if (first < 0) begin
      if (delivered.size() != 0) begin
        tb_error(
            $sformatf(
            "checker: redirect names block %0d, which holds no delivered micro-op", redirect.ftq_idx
            ));
      end
      return;
    end
    keep = first;
    while (keep < delivered.size() && delivered[keep].ftq_idx == redirect.ftq_idx
           && delivered[keep].offset < point) begin
      keep++;
    end
    if (after && (keep == first || delivered[keep-1].offset != redirect.offset)) begin
      tb_error($sformatf(
               "checker: redirect names block %0d offset %0d, which was not delivered",
               redirect.ftq_idx,
               redirect.offset
               ));
    end
    while (delivered.size() > keep) void'(delivered.pop_back());
  endfunction

  function automatic void commit_delivered(bit [FTQ_IDX_W-1:0] idx);
    if (delivered.size() == 0 || delivered[0].ftq_idx != idx) begin
      tb_error($sformatf(
               "checker: commit of block %0d, oldest delivered block is %0s",
               idx,
               delivered.size() == 0 ? "none" : $sformatf(
                   "%0d", delivered[0].ftq_idx
               )
               ));
      return;
    end
    while (delivered.size() != 0 && delivered[0].ftq_idx == idx) begin
      delivered_t head;
      head = delivered.pop_front();
      while (trace_cursor < trace_steps.size() && trace_steps[trace_cursor].kind == STEP_TRAP)
      trace_cursor++;
      if (head.resumes) resume_delivered(head.resume, head.pc);
      if (trace_cursor >= trace_steps.size()) begin
        tb_error($sformatf("checker: committed pc %h past the end of the trace", head.pc));
      end else if (head.pc != trace_steps[trace_cursor].pc || head.exc != EXC_NONE
                   || (head.raw[15:0] != trace_steps[trace_cursor].insn[15:0]
                       && !rewrite_covers_inst(
              head.pc, head.rvc, step_ctx(trace_cursor)
          ))) begin
        tb_error($sformatf(
                 "checker: committed pc %h raw %h exc %0d, trace has pc %h insn %h",
                 head.pc,
                 head.raw,
                 head.exc,
                 trace_steps[trace_cursor].pc,
                 trace_steps[trace_cursor].insn
                 ));
        trace_cursor++;
      end else begin
        trace_cursor++;
        checker_committed_insts++;
      end
    end
  endfunction

  // Port log for debugging, +checker_verbose=1
  bit verbose;
  initial verbose = arg_int("checker_verbose", 0) != 0;

  always @(posedge clk) begin
    if (verbose && rst_n) begin
      for (int lane = 0; lane < RENAME_WIDTH; lane++) begin
        if (ifu_rename_valid[lane]) begin
          $display(
              "PORT  @%0d: rename lane %0d%s pc %h ftq %0d offset %0d raw %h exc %0d eob %0d next %h",
              tb_cycle, lane, rename_ifu_ready ? " taken" : " held", ifu_rename_uop[lane].pc,
              ifu_rename_uop[lane].ftq_idx, ifu_rename_uop[lane].offset, ifu_rename_uop[lane].raw,
              ifu_rename_uop[lane].exc, ifu_rename_uop[lane].end_of_block,
              ifu_rename_uop[lane].pred_next_pc);
        end
      end
      if (redirect_fire) begin
        $display("PORT  @%0d: redirect cause %0d ftq %0d offset %0d target %h", tb_cycle,
                 be_ifu_redirect.cause, be_ifu_redirect.ftq_idx, be_ifu_redirect.offset,
                 be_ifu_redirect.target);
      end
      if (commit_fire) $display("PORT  @%0d: commit ftq %0d", tb_cycle, be_ifu_commit_ftq_idx);
      if (l2_req_fire)
        $display(
            "PORT  @%0d: L2 request line %h mshr %0d",
            tb_cycle,
            ifu_l2_req.line_addr,
            ifu_l2_req.mshr
        );
      if (l2_resp_fire) begin
        $display("PORT  @%0d: L2 beat %0d mshr %0d poison %0d", tb_cycle, l2_ifu_resp.beat,
                 l2_ifu_resp.mshr, l2_ifu_resp.poison);
      end
      if (inv_fire) $display("PORT  @%0d: invalidation line %h", tb_cycle, l2_ifu_inv_line);
      if (ifu_l2_inv_ack) $display("PORT  @%0d: invalidation acknowledge", tb_cycle);
      if (l2tlb_req_fire)
        $display("PORT  @%0d: L2 TLB request vpn %h", tb_cycle, ifu_l2tlb_req.vpn);
      if (l2tlb_resp_fire)
        $display("PORT  @%0d: L2 TLB answer ppn %h", tb_cycle, l2tlb_ifu_resp.ppn);
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      delivered.delete();
      trace_cursor = 0;
      checker_committed_insts = 0;
      checker_skipped_insts = 0;
      path_known = 1'b0;
      resume_next = 1'b0;
      redirect_resumes.delete();
    end else begin
      // Taken micro-ops first, then the redirect of the same cycle, then the commit
      if (rename_fire) begin
        for (int lane = 0; lane < RENAME_WIDTH; lane++) begin
          if (ifu_rename_valid[lane]) begin
            lth_uop_t uop;
            uop = ifu_rename_uop[lane];
            if (path_known && uop.pc != path_next_pc) begin
              tb_error($sformatf(
                       "checker: delivered pc %h, the predicted path continues at %h",
                       uop.pc,
                       path_next_pc
                       ));
            end
            path_known   = uop.exc == EXC_NONE;
            path_next_pc = uop.pred_next_pc;
            delivered.push_back('{pc: uop.pc, ftq_idx: uop.ftq_idx, offset: uop.offset,
                                rvc: uop.rvc, raw: uop.raw, exc: uop.exc, resumes: resume_next,
                                resume: resume_at});
            resume_next = 1'b0;
          end
        end
      end
      if (redirect_fire) begin
        squash_delivered(be_ifu_redirect);
        path_known   = 1'b1;
        path_next_pc = be_ifu_redirect.target;
        if (resume_checks) begin
          if (redirect_resumes.size() == 0) begin
            tb_error("checker: redirect taken with no resume step from the back end");
          end else begin
            resume_next = 1'b1;
            resume_at   = redirect_resumes.pop_front();
          end
        end
      end
      if (commit_fire) commit_delivered(be_ifu_commit_ftq_idx);
    end
  end

endmodule

bind lth_ifu lth_ifu_tb_checker u_tb_checker (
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
