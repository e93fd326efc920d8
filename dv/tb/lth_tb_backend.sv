// Back-end model: replays the commit trace against the delivered micro-ops
module lth_tb_backend
  import lth_pkg::*;
  import lth_tb_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Rename
    input logic [RENAME_WIDTH-1:0] ifu_rename_valid,
    input lth_uop_t [RENAME_WIDTH-1:0] ifu_rename_uop,
    output logic rename_ifu_ready,

    // Redirect and commit
    output logic be_ifu_redirect_valid,
    output lth_redirect_t be_ifu_redirect,
    input logic ifu_be_redirect_ready,
    output logic be_ifu_commit_valid,
    output logic [FTQ_IDX_W-1:0] be_ifu_commit_ftq_idx,
    input logic ifu_be_commit_ready,

    // Activity that disqualifies a redirect latency sample
    input logic ifu_l2_req_valid,
    input logic l2_ifu_resp_valid,
    input logic ifu_l2tlb_req_valid,
    input logic ifu_l2_inv_ready,

    output logic done,
    output longint unsigned last_commit_cycle
);

  typedef enum bit [1:0] {
    HOLD_NONE,
    HOLD_PENDING,
    HOLD_AT,
    HOLD_SERIAL
  } hold_e;

  // Correct-path micro-op not yet committed
  typedef struct packed {
    int unsigned seq;
    bit [63:0] pc;
    bit [FTQ_IDX_W-1:0] ftq_idx;
    bit [BLOCK_OFFSET_W-1:0] offset;
    bit rvc;
    int unsigned step;
    hold_e hold;
  } rob_entry_t;

  // FTQ entry seen on the correct path
  typedef struct packed {
    bit [FTQ_IDX_W-1:0] idx;
    bit closed;
    int unsigned live;
    int unsigned committed;
  } block_t;

  // What the correction of a lure waits for
  typedef enum bit [2:0] {
    WAIT_NONE,
    WAIT_LURE_WALK,
    WAIT_LURE_AGAIN,
    WAIT_POISON,
    WAIT_XMOD_ACK,
    WAIT_XMOD_PROBE,
    WAIT_XMOD_RESTORED
  } wait_e;

  typedef enum bit [2:0] {
    LURE_NONE,
    LURE_SFENCE,
    LURE_AGAIN,
    LURE_POISON,
    LURE_XMOD
  } lure_e;

  // Bounds of the lures, in cycles
  localparam int unsigned LURE_WALK_WAIT = 64;
  localparam int unsigned LURE_HOLD_MAX = 600;
  localparam int unsigned STALE_HOLD_MAX = 60;
  localparam int unsigned STALE_HOLD_AFTER_LURE = 10;
  localparam int unsigned LURE_AGAIN_WAIT = 300;
  localparam int unsigned POISON_WAIT = 300;
  localparam int unsigned LURE_WINDOW = 32;
  localparam int unsigned POISON_LURE_SPACING = 300;
  localparam int unsigned XMOD_PROBE_WAIT = 300;
  localparam int unsigned XMOD_STREAM_SPACING = 400;
  localparam int unsigned XMOD_STREAMING_WINDOW = 40;
  localparam int unsigned PAIR_ERROR_WINDOW = 40;

  // Probe storm shape
  localparam int unsigned PROBE_FILL_MIN = 22;
  localparam int unsigned PROBE_FILL_MAX = 26;
  localparam int unsigned PROBE_REFETCH_MIN = 8;
  localparam int unsigned PROBE_REFETCH_MAX = 15;
  localparam int unsigned PROBE_GAP_MIN = 40;
  localparam int unsigned PROBE_GAP_MAX = 160;
  localparam int unsigned PROBE_OUTSIDE_LINES = 16;
  localparam int unsigned LOOP_WARM_PASS = 2;

  // Fill storm shape
  localparam int unsigned FILL_HELD_MIN = 3;
  localparam int unsigned FILL_HELD_MAX = 8;
  localparam int unsigned FILL_STORM_MIN = 16;
  localparam int unsigned FILL_STORM_MAX = 40;
  localparam int unsigned FILL_GAP_MIN = 1;
  localparam int unsigned FILL_GAP_MAX = 12;
  localparam int unsigned FILL_BEAT_BEFORE = 4;

  localparam int unsigned FILL_DUE_WITHIN = 6;

  // The I-cache has 256 sets of 64-byte lines
  localparam int unsigned ICACHE_SET_W = 8;

  typedef struct packed {
    lth_redirect_t redirect;
    wait_e wait_for;
    int unsigned seq;
    bit at;
    bit need_head;
    bit commit_with;
    bit spurious;
    bit [63:0] true_target;
    bit [63:0] fall_through;
    bit final_one;
    bit initial_one;
    bit pair;
    bit storm;
    bit resync;
    bit probe_final;
    bit fill_storm;
    bit fill_final;
    bit fill_aimed;
    longint unsigned not_before;
    int unsigned resume_step;
  } pending_t;

  // Probe storm: commits held until the queue of delivered instructions
  // fills, an invalidation, refetches of older and older instructions, and
  // an exception into the loop
  typedef enum bit [2:0] {
    PROBE_IDLE,
    PROBE_FILL,
    PROBE_INV,
    PROBE_REFETCH,
    PROBE_EXCEPTION
  } probe_e;

  // Settings
  int unsigned start_delay_max;
  bit first_cycle_redirect;
  int unsigned rename_ready_pct;
  int unsigned commit_max;
  int unsigned commit_stall_pct;
  int unsigned ftq_commit_stall_pct;
  int unsigned mispredict_delay_max;
  int unsigned trap_delay_max;
  int unsigned interrupt_permille;
  bit interrupt_at_pc;
  bit [63:0] interrupt_pc;
  int unsigned refetch_permille;
  bit refetch_block_start;
  int unsigned spurious_pct;
  int unsigned idle_permille;
  int unsigned idle_cycles;
  int unsigned sfence_wait_tlb;
  int unsigned sfence_hold_after;
  bit measure_latency;
  bit measure_guess;
  bit latency_traffic;
  bit measure_delivery;
  bit xmod_lure;
  bit sfence_lure;
  int unsigned poison_lures_left;
  int unsigned poison_refill;
  int unsigned xmod_stream_left;
  bit xmod_stream_any;
  bit [FTQ_IDX_W-1:0] initial_ftq_idx;
  int unsigned redirect_pair_pct;
  int unsigned redirect_storm_permille;
  int unsigned redirect_storm_cycles;
  int unsigned eob_redirect_pct;
  int unsigned loop_exception_count;
  int unsigned loop_exception_gap;
  int unsigned probe_storms;
  int unsigned probe_after_min;
  int unsigned probe_after_max;
  int unsigned fill_storms;
  region_t cold_regions[$];
  bit verbose;

  initial begin
    string text;
    verbose = arg_int("backend_verbose", 0) != 0;
    start_delay_max = arg_int("start_delay_max", 8);
    first_cycle_redirect = arg_int("first_cycle_access", 0) != 0;
    rename_ready_pct = arg_int("rename_ready_pct", 75);
    commit_max = arg_int("commit_max", 6);
    commit_stall_pct = arg_int("commit_stall_pct", 15);
    ftq_commit_stall_pct = arg_int("ftq_commit_stall_pct", 10);
    mispredict_delay_max = arg_int("mispredict_delay_max", 6);
    max_steady_mispredicts = arg_int("max_steady_mispredicts", -1);
    overflow_known = 1'b0;
    overflow_step = -1;
    trap_delay_max = arg_int("trap_delay_max", 3);
    interrupt_permille = arg_int("interrupt_permille", 0);
    interrupt_at_pc = $test$plusargs("interrupt_pc=");
    interrupt_pc = arg_hex("interrupt_pc", '0);
    refetch_permille = arg_int("refetch_permille", 0);
    refetch_block_start = arg_int("refetch_block_start", 0) != 0;
    spurious_pct = arg_int("spurious_pct", 0);
    idle_permille = arg_int("idle_permille", 0);
    idle_cycles = arg_int("idle_cycles", 200);
    sfence_wait_tlb = arg_int("sfence_wait_tlb", 0);
    sfence_hold_after = arg_int("sfence_hold_after", 30);
    measure_latency = arg_int("measure_latency", 0) != 0;
    measure_guess = arg_int("measure_guess", 0) != 0;
    steady_from_visit = arg_int("steady_from_visit", 3);
    latency_traffic = arg_int("latency_traffic", 0) != 0;
    measure_delivery = arg_int("measure_delivery", 0) != 0;
    xmod_lure = arg_int("xmod_lure", 0) != 0;
    sfence_lure = arg_int("sfence_lure", 0) != 0;
    poison_lures_left = arg_int("poison_lure", 0);
    poison_refill = arg_int("poison_refill", 0);
    xmod_stream_left = arg_int("xmod_stream", 0);
    xmod_stream_any = arg_int("xmod_stream_any", 0) != 0;
    // Any index may name the first redirect's entry
    initial_ftq_idx = FTQ_IDX_W'(arg_int("initial_ftq_idx", 0));
    redirect_pair_pct = arg_int("redirect_pair_pct", 0);
    redirect_storm_permille = arg_int("redirect_storm_permille", 0);
    redirect_storm_cycles = arg_int("redirect_storm_cycles", 200);
    eob_redirect_pct = arg_int("eob_redirect_pct", 0);
    loop_exception_count = arg_int("loop_exceptions", 0);
    loop_exception_gap = arg_int("loop_exception_gap", 120);
    probe_storms = arg_int("probe_storms", 0);
    probe_after_min = arg_int("probe_exception_after_min", 0);
    probe_after_max = arg_int("probe_exception_after_max", probe_after_min);
    fill_storms = arg_int("fill_storms", 0);
    if ($value$plusargs("cold_code=%s", text)) regions_parse(text, "cold_code", cold_regions);
    if (fill_storms != 0 && cold_regions.size() == 0)
      tb_error("back end: +fill_storms needs +cold_code");
    resume_checks = loop_exception_count != 0 || probe_storms != 0 || fill_storms != 0;
  end

  // State
  rob_entry_t rob[$];
  block_t blocks[$];
  int unsigned next_seq;
  int unsigned cursor;
  bit started;
  bit ending;
  bit pend_valid;
  pending_t pend;
  bit driving;
  pending_t driven;
  bit commit_driving;
  longint unsigned start_at;
  bit reset_released;
  longint unsigned redirect_presented_at;
  bit next_idx_known;
  bit [FTQ_IDX_W-1:0] next_idx;
  bit [63:0] block_base;
  bit [BLOCK_OFFSET_W-1:0] last_offset;
  longint unsigned sfence_wait_start;
  bit sfence_waiting;
  longint unsigned hold_until;
  longint unsigned last_redirect_cycle;
  lth_redirect_t last_redirect;
  // A fault at an illegal fetch address was taken, so nothing may follow
  // until the next redirect
  bit illegal_fault_taken;
  bit [63:0] illegal_fault_pc;
  longint unsigned pair_taken_cycle;
  bit [FTQ_IDX_W-1:0] pair_idx;

  // Redirect storm: the youngest delivered instruction is sent the wrong way
  // and back, one redirect every other cycle, and held back from commit
  // meanwhile so that every redirect still names a live instruction
  longint unsigned storm_until;
  bit storm_holding;
  int unsigned storm_seq;
  int unsigned storms;
  int unsigned storm_redirects;

  // Squashes beside end-of-block micro-ops: the cycle the latest one was
  // taken, and a refetch waiting for the first micro-op after it
  longint unsigned eob_taken_cycle;
  bit eob_next_armed;
  // Sequence number of the micro-op held for start_refetch_request
  int unsigned start_held_seq;
  // Rename holds its ready low until this cycle, so the queue fills and
  // the front end stands still
  longint unsigned idle_until;

  // SFENCE.VMA lure: a wrong-path walk of an unused page, held until the
  // SFENCE.VMA is taken, then a second wrong path into the same page
  bit lure_active;
  longint unsigned lure_until;
  int unsigned lure_step;
  bit [63:0] lure_pc;
  bit [VPN_W-1:0] lure_vpn;
  longint unsigned lure_redirect_at;
  bit lure_walked;
  bit lure_again;
  bit lure_checking;
  bit lure_seen;
  longint unsigned lure_again_at;
  lth_ctx_t lure_again_ctx;
  longint unsigned sfence_at;
  longint unsigned stale_hold_until;

  // Poison lure: a wrong path into a line whose next fill is poisoned
  int unsigned poison_lure_next;
  int unsigned poison_refill_next;
  bit poison_checking;
  bit poison_seen;
  bit [63:0] poison_pc;
  bit [LINE_ADDR_W-1:0] poison_line;
  longint unsigned poison_at;

  // Cross-modification of a loop that streams from the micro-op cache: its
  // backward branch is redirected to its own target while another agent
  // rewrites the target's line, the new bytes must show after the
  // acknowledge, and the old ones again once the line is restored
  bit [LINE_ADDR_W-1:0] xmod_stream_paddr_line;
  bit [63:0] xmod_stream_target;
  lth_ctx_t xmod_stream_ctx;
  bit xmod_probe_checking;
  int unsigned xmod_probe_seen;
  longint unsigned xmod_probe_at;
  int unsigned xmod_stream_next;

  // Exceptions into a straight loop. The path from any instruction start of
  // the loop runs straight to its jal and on from the head, the same in
  // every pass but the last, so the trace resumes at the target's step in
  // a nearby pass.
  bit loop_known;
  bit [63:0] loop_starts[$];
  int unsigned loop_offset[bit [63:0]];
  int unsigned loop_head_steps[$];
  int unsigned loop_warm_step;
  bit [LINE_ADDR_W-1:0] loop_first_line;
  bit [LINE_ADDR_W-1:0] loop_last_line;
  longint unsigned loop_exception_at;
  int unsigned loop_exceptions;

  probe_e probe_state;
  longint unsigned probe_next_at;
  int unsigned probe_fill;
  bit [LINE_ADDR_W-1:0] probe_line;
  longint unsigned probe_refetch_from;
  int unsigned probe_refetches_left;
  int unsigned probe_position;
  int unsigned probe_exception_gap;
  int unsigned probe_sequences;
  int unsigned probe_samples;
  int unsigned probe_uc_samples;
  int unsigned probe_max;
  int unsigned probe_sum;
  int unsigned probe_crossing_max;
  longint unsigned probe_inv_cycle;
  longint unsigned probe_exception_at;
  int unsigned probe_after_samples[int unsigned];
  int unsigned probe_after_worst[int unsigned];

  // Fill storm: commits held until a few loop instructions are delivered,
  // mispredicts of the oldest one into the cold code, and an exception into
  // the loop
  typedef enum bit [1:0] {
    FILL_IDLE,
    FILL_HOLD,
    FILL_STORM
  } fill_e;

  fill_e fill_state;
  longint unsigned fill_next_at;
  longint unsigned fill_until;
  int unsigned fill_held;
  bit fill_wrong_path;
  int unsigned fill_sequences;
  int unsigned fill_redirects;
  int unsigned fill_samples;
  int unsigned fill_beat_samples;
  int unsigned fill_aimed_samples;
  int unsigned fill_uc_samples;
  int unsigned fill_max;
  int unsigned fill_crossing_max;
  int unsigned fill_sum;
  longint unsigned last_beat_cycle;

  // Latency measurement
  bit measure_armed;
  bit measure_probe_final;
  bit measure_fill_final;
  bit measure_fill_aimed;
  int unsigned measure_probe_after;
  bit measure_quiet;
  bit measure_busy;
  bit measure_probe;
  bit measure_ready;
  longint unsigned measure_from;
  bit [63:0] measure_target;
  lth_ctx_t measure_ctx;
  int unsigned latency_samples;
  int unsigned latency_max;
  int unsigned latency_sum;
  int unsigned uc_latency_samples;
  int unsigned uc_latency_max;
  int unsigned uc_latency_sum;

  // Redirects to a block the micro-op cache holds, by how its line ended
  uc_end_e guess_end;
  int unsigned guess_way;
  int unsigned guess_samples[uc_end_e];
  int unsigned guess_hits[uc_end_e];
  int unsigned guess_max[uc_end_e];
  int unsigned guess_sum[uc_end_e];
  int unsigned guess_dropped;

  // Guess hits whose block a p3 override ends at a taken conditional
  // branch, which only the level-2 BTB predicted
  longint unsigned p3_branch_cycle[FTQ_DEPTH];
  int unsigned level2_samples;
  int unsigned level2_max;
  int unsigned level2_sum;

  // Delivery measurement over the kernel's steady state
  bit steady_known;
  int unsigned steady_from_visit;
  int steady_first_step;
  int unsigned steady_visits;
  int unsigned steady_blocks;
  int steady_last_step;

  // Back-end mispredicts of the committed path, in all and in the steady state
  int unsigned mispredict_count;
  int unsigned steady_mispredict_count;
  int max_steady_mispredicts;

  // First step at which the committed path is nested deeper in calls than
  // the return stack holds, or -1
  int overflow_step;
  bit overflow_known;
  bit steady_first_seen;
  bit steady_last_seen;
  longint unsigned steady_first_cycle;
  longint unsigned steady_last_cycle;
  int unsigned steady_taken;

  lth_ref_model_pkg::ref_block_checker block_checker = new();

  // Statistics
  int unsigned committed_insts;
  int unsigned wrong_path_uops;
  int unsigned wrong_path_faults;
  int unsigned redirects_sent;
  int unsigned redirects_by_cause[8];
  int unsigned blocks_committed;

  function automatic string ctx_text(lth_ctx_t ctx);
    return $sformatf("priv %0d mode %0d asid %h", ctx.priv, ctx.mode, ctx.asid);
  endfunction

  function automatic int rob_find(int unsigned seq);
    foreach (rob[i]) if (rob[i].seq == seq) return i;
    return -1;
  endfunction

  // Youngest live block with this index
  function automatic int block_find(bit [FTQ_IDX_W-1:0] idx);
    for (int i = blocks.size() - 1; i >= 0; i--) if (blocks[i].idx == idx) return i;
    return -1;
  endfunction

  function automatic int block_find_oldest(bit [FTQ_IDX_W-1:0] idx);
    foreach (blocks[i]) if (blocks[i].idx == idx) return i;
    return -1;
  endfunction

  // Commit the oldest micro-op
  function automatic void commit_head();
    rob_entry_t head;
    step_t step;
    int block;
    head = rob.pop_front();
    step = trace_steps[head.step];
    if (step.kind != STEP_INST) tb_error($sformatf("back end: commit of trap step %0d", head.step));
    for (int unsigned s = 0; s < step.store_count; s++)
    commit_store(trace_stores[step.store_first+s]);
    if (step.has_satp) arch_write_satp(step.new_satp);
    block = block_find_oldest(head.ftq_idx);
    if (block < 0) begin
      tb_error($sformatf("back end: no block %0d for committed pc %h", head.ftq_idx, head.pc));
    end else begin
      blocks[block].live--;
      blocks[block].committed++;
    end
    committed_insts++;
    last_commit_cycle = tb_cycle;
  endfunction

  // Drop every micro-op from the squash point on, and cut the blocks
  function automatic void squash(pending_t request);
    int block;
    block = block_find_oldest(request.redirect.ftq_idx);
    while (rob.size() != 0 && (rob[$].seq > request.seq || (request.at && rob[$].seq == request.seq))) begin
      int owner;
      owner = block_find(rob[$].ftq_idx);
      if (owner >= 0) blocks[owner].live--;
      void'(rob.pop_back());
    end
    if (block < 0) begin
      tb_error($sformatf(
               "back end: redirect names block %0d which is not live", request.redirect.ftq_idx));
      return;
    end
    while (blocks.size() > block + 1) begin
      if (blocks[$].live != 0 || blocks[$].committed != 0) begin
        tb_error("back end: younger block kept committed micro-ops");
      end
      void'(blocks.pop_back());
    end
    if (blocks[block].live == 0 && blocks[block].committed == 0) begin
      if (!(request.at && request.redirect.offset == 0)) begin
        tb_error("back end: a cut block lost all its micro-ops");
      end
      void'(blocks.pop_back());
      next_idx = request.redirect.ftq_idx;
    end else begin
      blocks[block].closed = 1'b1;
      next_idx = request.redirect.ftq_idx + 1'b1;
    end
    next_idx_known = 1'b1;
  endfunction

  function automatic void present_redirect(pending_t request);
    int position;
    if (request.commit_with) begin
      if (rob.size() == 0 || rob[0].seq != request.seq)
        tb_error("back end: serializing commit not at head");
      else commit_head();
    end
    if (!request.initial_one) squash(request);
    position = rob_find(request.seq);
    if (position >= 0 && !request.at)
      rob[position].hold = request.spurious ? HOLD_PENDING : HOLD_NONE;
    if (verbose) begin
      tb_info($sformatf(
              "back end: redirect cause %0d ftq %0d offset %0d target %h %s",
              request.redirect.cause,
              request.redirect.ftq_idx,
              request.redirect.offset,
              request.redirect.target,
              ctx_text(
                  request.redirect.ctx
              )
              ));
    end
    if (resume_checks)
      redirect_resumes.push_back('{step: request.resume_step, skip: request.resync});
    be_ifu_redirect_valid <= 1'b1;
    be_ifu_redirect <= request.redirect;
    driving = 1'b1;
    driven = request;
    redirect_presented_at = tb_cycle;
  endfunction

  function automatic void redirect_taken();
    redirects_sent++;
    redirects_by_cause[driven.redirect.cause]++;
    if (!driven.initial_one) begin
      case (driven.redirect.cause)
        CAUSE_MISPREDICT: cover_hit("redirect_mispredict");
        CAUSE_EXCEPTION: cover_hit("redirect_exception");
        CAUSE_REFETCH: cover_hit("redirect_refetch");
        CAUSE_FENCE_I: cover_hit("redirect_fence_i");
        CAUSE_SFENCE_VMA: cover_hit("redirect_sfence_vma");
        default: tb_error("back end: redirect with an unknown cause");
      endcase
    end
    if (tb_cycle == last_redirect_cycle + 1) cover_hit("redirect_back_to_back");
    if (!driven.initial_one && tb_cycle == last_redirect_cycle + 1 &&
        driven.redirect.ftq_idx == last_redirect.ftq_idx && driven.redirect.offset == last_redirect.offset &&
        driven.redirect.target != last_redirect.target) begin
      cover_hit("redirect_pair_same_point");
      pair_taken_cycle = tb_cycle;
      pair_idx = driven.redirect.ftq_idx;
    end
    if (!driven.initial_one && eob_taken_cycle != 0 && tb_cycle == eob_taken_cycle + 1)
      cover_hit("redirect_after_eob_taken");
    if (!driven.initial_one && eob_offered(driven.redirect.ftq_idx))
      cover_hit("eob_offered_in_redirect_cycle");
    if (driven.storm) storm_redirects++;
    if (driven.fill_storm) fill_redirects++;
    fill_wrong_path = driven.fill_storm;
    if (driven.resync) begin
      loop_exceptions++;
      loop_exception_at = tb_cycle + random_range(0, loop_exception_gap);
      cover_hit("loop_exception");
    end
    last_redirect_cycle = tb_cycle;
    last_redirect = driven.redirect;
    illegal_fault_taken = 1'b0;
    cursor = driven.resume_step;
    if (!driven.initial_one) begin
      block_checker.squash(driven.redirect.ftq_idx,
                           driven.redirect.offset + ((driven.at || driven.redirect.cause == CAUSE_REFETCH) ? 0 :
                                                     (driven.redirect.rvc ? 2 : 4)));
    end
    if (driven.initial_one) begin
      if (measure_delivery && !steady_known) find_steady_state();
      if (!overflow_known) find_overflow();
      if (resume_checks && !loop_known) find_loop();
      started = 1'b1;
      next_idx_known = 1'b0;
      if (first_cycle_redirect && tb_cycle - redirect_presented_at > 3) begin
        tb_error("back end: redirect presented after reset not taken within 3 cycles");
      end
      if (first_cycle_redirect) cover_hit("first_cycle_redirect_taken");
    end
    if (driven.final_one) ending = 1'b1;

    // The lure walk is still held: its page is lured into once more, and
    // its answer is held until fetch waits for that page again
    if (driven.redirect.cause == CAUSE_SFENCE_VMA) begin
      if (lure_active && lure_walked) begin
        lure_again = 1'b1;
        sfence_at = tb_cycle;
        stale_hold_until = tb_cycle + STALE_HOLD_MAX;
      end
      hold_until = tb_cycle + sfence_hold_after;
      sfence_waiting = 1'b0;
      lure_active = 1'b0;
    end
    if (driven.redirect.cause == CAUSE_FENCE_I) begin
      fence_i_at = tb_cycle;
      if (uc_last_take_cycle != 0 && tb_cycle - uc_last_take_cycle < XMOD_STREAMING_WINDOW)
        cover_hit("fence_i_while_uc_streams");
      if (l2_fills_outstanding != 0) cover_hit("fence_i_during_fill");
    end

    // Lure redirects start their wait, and their corrections end the checks
    if (driven.spurious) begin
      case (driven.wait_for)
        WAIT_LURE_WALK: lure_redirect_at = tb_cycle;
        WAIT_LURE_AGAIN: begin
          lure_checking = 1'b1;
          lure_seen = 1'b0;
          lure_again_at = tb_cycle;
          if (stale_hold_until > tb_cycle + STALE_HOLD_AFTER_LURE)
            stale_hold_until = tb_cycle + STALE_HOLD_AFTER_LURE;
        end
        WAIT_POISON: begin
          poison_checking = 1'b1;
          poison_seen = 1'b0;
          poison_at = tb_cycle;
        end
        WAIT_XMOD_ACK: begin
          xmod_stream_request = XMOD_STREAM_REWRITE;
          xmod_stream_line = xmod_stream_paddr_line;
          xmod_stream_start = xmod_stream_target[VA_W-1:0];
        end
        WAIT_XMOD_PROBE: begin
          xmod_probe_checking = 1'b1;
          xmod_probe_seen = 0;
          xmod_probe_at = tb_cycle;
        end
        default: ;
      endcase
    end else begin
      xmod_probe_checking = 1'b0;
      lure_checking = 1'b0;
      if (poison_checking && poison_seen) poisoned_beats.delete(poison_line);
      poison_checking = 1'b0;
    end

    measure_armed = 1'b1;
    measure_probe_final = driven.probe_final;
    measure_fill_final = driven.fill_final;
    measure_fill_aimed = driven.fill_aimed;
    measure_probe_after = int'(tb_cycle - probe_inv_cycle);
    measure_quiet = 1'b1;
    measure_busy = 1'b0;
    measure_probe = 1'b0;
    measure_ready = rename_ifu_ready;
    measure_from = tb_cycle;
    measure_target = driven.redirect.target;
    measure_ctx = driven.redirect.ctx;
    guess_end = UC_END_NONE;
    if (measure_guess) guess_end = lth_tb_top.u_uc_sweep.find_line_end(measure_target[VA_W-1:0], measure_ctx, guess_way);
    if (driven.spurious) begin
      pend = driven;
      pend.spurious = 1'b0;
      pend.redirect.target = driven.true_target;
      pend.redirect.br_taken = driven.true_target != driven.fall_through;
      pend.not_before = tb_cycle + random_range(0, mispredict_delay_max);
      // A pair's correction is presented at once, so it is taken in the next
      // cycle, and a storm's one cycle later
      if (driven.pair) pend.not_before = tb_cycle;
      if (driven.storm) pend.not_before = tb_cycle + 1;
      pend.pair = 1'b0;
      pend_valid = 1'b1;
    end
  endfunction

  // A wrong target that the instruction could have gone to
  function automatic bit [63:0] wrong_target(lth_uop_t uop, bit [63:0] true_next);
    bit [63:0] fall_through;
    bit [63:0] wrong;
    fall_through = uop.pc + size_of(uop.rvc);
    if (br_type_of(uop.raw, uop.rvc) == BR_NONE) wrong = fall_through + 64'd64;
    else if (true_next != fall_through) wrong = fall_through;
    else wrong = direct_target(uop.pc, uop.raw, uop.rvc);
    if (wrong == true_next) wrong = fall_through + 64'd64;
    return wrong;
  endfunction

  // Redirect pair: the mispredict goes to a wrong target first, and its
  // correction follows in the next cycle at the same point
  function automatic pending_t paired(pending_t request, lth_uop_t uop, bit [63:0] true_next);
    request.spurious = 1'b1;
    request.pair = 1'b1;
    request.true_target = true_next;
    request.fall_through = uop.pc + size_of(uop.rvc);
    request.redirect.target = wrong_target(uop, true_next);
    request.redirect.br_taken = request.redirect.target != request.fall_through;
    request.redirect.br_type = br_type_of(uop.raw, uop.rvc);
    return request;
  endfunction

  // An end-of-block micro-op of this entry is offered at rename
  function automatic bit eob_offered(bit [FTQ_IDX_W-1:0] idx);
    for (int lane = 0; lane < RENAME_WIDTH; lane++) begin
      if (ifu_rename_valid[lane] && ifu_rename_uop[lane].end_of_block && ifu_rename_uop[lane].ftq_idx == idx)
        return 1'b1;
    end
    return 1'b0;
  endfunction

  function automatic pending_t make_pending(lth_cause_e cause, rob_entry_t entry, bit [63:0] target,
                                            int unsigned resume, bit at);
    pending_t request;
    request = '0;
    request.redirect.cause = cause;
    request.redirect.ftq_idx = entry.ftq_idx;
    request.redirect.offset = entry.offset;
    request.redirect.rvc = entry.rvc;
    request.redirect.target = target;
    request.redirect.ctx = step_ctx(resume);
    request.seq = entry.seq;
    request.at = at;
    request.resume_step = resume;
    request.not_before = tb_cycle;
    return request;
  endfunction

  function automatic bit [63:0] size_of(bit rvc);
    return rvc ? 64'd2 : 64'd4;
  endfunction

  // The kernel's loop head is the first step whose pc comes back at least
  // four times. Its steady state runs from the third visit to the last one.
  function automatic void find_overflow();
    int depth;
    lth_br_type_e kind;
    depth = 0;
    overflow_step = -1;
    foreach (trace_steps[index]) begin
      if (trace_steps[index].kind == STEP_INST) begin
        kind = br_type_of(trace_steps[index].insn, trace_steps[index].rvc);
        if (kind == BR_CALL || kind == BR_CALL_IND) depth++;
        if (kind == BR_RET && depth > 0) depth--;
        if (depth > RSTACK_DEPTH && overflow_step < 0) overflow_step = index;
      end
    end
    overflow_known = 1'b1;
  endfunction

  function automatic void find_steady_state();
    int unsigned visits[bit [63:0]];
    int unsigned seen;
    bit found;
    bit [63:0] head;
    steady_known = 1'b0;
    foreach (trace_steps[index]) begin
      if (trace_steps[index].kind == STEP_INST) begin
        if (visits.exists(trace_steps[index].pc)) visits[trace_steps[index].pc]++;
        else visits[trace_steps[index].pc] = 1;
      end
    end
    found = 1'b0;
    head  = '0;
    foreach (trace_steps[index]) begin
      if (!found && trace_steps[index].kind == STEP_INST && visits[trace_steps[index].pc] >= 4) begin
        found = 1'b1;
        head  = trace_steps[index].pc;
      end
    end
    if (!found) return;
    seen = 0;
    foreach (trace_steps[index]) begin
      if (trace_steps[index].kind == STEP_INST && trace_steps[index].pc == head) begin
        seen++;
        if (seen == steady_from_visit) steady_first_step = index;
        steady_last_step = index;
        steady_visits = seen >= steady_from_visit ? seen - steady_from_visit : 0;
      end
    end
    if (seen <= steady_from_visit) return;
    steady_known = 1'b1;
  endfunction

  // The loop head is the first pc that comes back at least four times, and
  // a pass runs from one visit of the head to the next. The caches count as
  // warm from the third pass on.
  function automatic void find_loop();
    int unsigned visits[bit [63:0]];
    bit [63:0] head;
    bit found;
    bit [PA_W-1:0] paddr;
    bit ok;
    loop_known = 1'b0;
    loop_starts.delete();
    loop_offset.delete();
    loop_head_steps.delete();
    foreach (trace_steps[index]) begin
      if (trace_steps[index].kind == STEP_INST) begin
        if (visits.exists(trace_steps[index].pc)) visits[trace_steps[index].pc]++;
        else visits[trace_steps[index].pc] = 1;
      end
    end
    found = 1'b0;
    head  = '0;
    foreach (trace_steps[index]) begin
      if (!found && trace_steps[index].kind == STEP_INST && visits[trace_steps[index].pc] >= 4) begin
        found = 1'b1;
        head  = trace_steps[index].pc;
      end
    end
    foreach (trace_steps[index]) begin
      if (found && trace_steps[index].kind == STEP_INST && trace_steps[index].pc == head)
        loop_head_steps.push_back(index);
    end
    if (loop_head_steps.size() < 5) begin
      tb_error("back end: no loop of four passes in the trace for exceptions into it");
      return;
    end

    // Every full pass is the same straight line
    for (int unsigned index = loop_head_steps[0]; index < loop_head_steps[1]; index++) begin
      if (trace_steps[index].kind != STEP_INST) begin
        tb_error($sformatf("back end: trap in the loop at step %0d", index));
        return;
      end
      loop_offset[trace_steps[index].pc] = index - loop_head_steps[0];
      loop_starts.push_back(trace_steps[index].pc);
    end
    for (int unsigned pass = 0; pass + 1 < loop_head_steps.size(); pass++) begin
      if (loop_head_steps[pass+1] - loop_head_steps[pass] != loop_starts.size()) begin
        tb_error($sformatf(
                 "back end: loop pass %0d has %0d steps, the first %0d",
                 pass,
                 loop_head_steps[pass+1] - loop_head_steps[pass],
                 loop_starts.size()
                 ));
        return;
      end
    end
    loop_warm_step = loop_head_steps[LOOP_WARM_PASS];
    loop_last_line = '0;
    paddr = fetch_paddr(loop_starts[0], step_ctx(0), ok);
    loop_first_line = paddr[PA_W-1:LINE_OFFSET_W];
    foreach (loop_starts[index]) begin
      paddr = fetch_paddr(loop_starts[index] + 64'd3, step_ctx(0), ok);
      if (ok && paddr[PA_W-1:LINE_OFFSET_W] > loop_last_line)
        loop_last_line = paddr[PA_W-1:LINE_OFFSET_W];
    end
    loop_known = 1'b1;
  endfunction

  // Step of pc in the pass before the one that holds step from, or in that
  // pass when it is the first warm one, so the trace position stays put
  // however many exceptions are sent. The last pass, whose head leaves the
  // loop, is never resumed in.
  function automatic int resync_step(int unsigned from, bit [63:0] pc);
    int unsigned pass;
    pass = 0;
    while (pass + 1 < loop_head_steps.size() && loop_head_steps[pass+1] <= from) pass++;
    if (pass < LOOP_WARM_PASS || pass + 1 >= loop_head_steps.size()) return -1;
    if (pass > LOOP_WARM_PASS) pass--;
    return int'(loop_head_steps[pass] + loop_offset[pc]);
  endfunction

  // The instruction's lines were filled clean and are still in the I-cache
  function automatic bit loop_start_resident(int unsigned step);
    bit [PA_W-1:0] paddr;
    bit ok;
    paddr = fetch_paddr(trace_steps[step].pc, step_ctx(step), ok);
    if (!ok || !line_resident(paddr[PA_W-1:LINE_OFFSET_W], tb_cycle)) return 1'b0;
    if (trace_steps[step].rvc || trace_steps[step].pc[LINE_OFFSET_W-1:0] != 6'd62) return 1'b1;
    paddr = fetch_paddr(trace_steps[step].pc + 64'd2, step_ctx(step), ok);
    return ok && line_resident(paddr[PA_W-1:LINE_OFFSET_W], tb_cycle);
  endfunction

  // Exception at the oldest delivered instruction into a random instruction
  // start of the loop, or none when the trace has no pass left for it. With
  // resident set the target's lines must be in the I-cache.
  function automatic bit loop_exception(bit resident, output pending_t request);
    int unsigned first;
    int step;
    first = $urandom % loop_starts.size();
    for (int unsigned tried = 0; tried < loop_starts.size(); tried++) begin
      step = resync_step(rob[0].step, loop_starts[(first+tried)%loop_starts.size()]);
      if (step >= 0 && (!resident || loop_start_resident(step))) begin
        request = make_pending(CAUSE_EXCEPTION, rob[0], trace_steps[step].pc, step, 1'b1);
        request.resync = 1'b1;
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  function automatic int unsigned icache_set(bit [63:0] address);
    return int'(address[LINE_OFFSET_W+ICACHE_SET_W-1:LINE_OFFSET_W]);
  endfunction

  // A random instruction of the cold code, half the time in an I-cache set
  // of the loop, so that wrong-path fills meet the sets the exception goes to
  function automatic bit [63:0] cold_target();
    region_t region;
    bit [63:0] target;
    int unsigned first_set;
    int unsigned loop_sets;
    int unsigned distance;
    bit loop_set;
    first_set = int'(loop_first_line) % (1 << ICACHE_SET_W);
    loop_sets = int'(loop_last_line - loop_first_line) + 1;
    loop_set = chance(50);
    region = cold_regions[$urandom%cold_regions.size()];
    for (int attempt = 0; attempt < 64; attempt++) begin
      target = 64'(region.low) + 64'(4 * ($urandom % int'((region.high - region.low) / 4)));
      distance = (icache_set(target) + (1 << ICACHE_SET_W) - first_set) % (1 << ICACHE_SET_W);
      if (!loop_set || distance < loop_sets) return target;
    end
    return target;
  endfunction

  // The line is valid in the I-cache arrays, read through the backdoor. A
  // fill can evict a loop line that the ports still show as resident.
  function automatic bit icache_holds(bit [63:0] pc, lth_ctx_t ctx);
`ifndef LTH_TB_PORTS_ONLY
    bit [PA_W-1:0] paddr;
    bit ok;
    int unsigned set;
    logic [64:0] word;
    paddr = fetch_paddr(pc, ctx, ok);
    if (!ok) return 1'b0;
    set = icache_set(pc);
    for (int way = 0; way < 4; way++) begin
      case (way)
        0: word = lth_tb_top.u_dut.u_icache.u_arrays.g_way[0].u_tag_ram.backdoor_read(set);
        1: word = lth_tb_top.u_dut.u_icache.u_arrays.g_way[1].u_tag_ram.backdoor_read(set);
        2: word = lth_tb_top.u_dut.u_icache.u_arrays.g_way[2].u_tag_ram.backdoor_read(set);
        default: word = lth_tb_top.u_dut.u_icache.u_arrays.g_way[3].u_tag_ram.backdoor_read(set);
      endcase
      if (lth_tb_top.u_dut.u_icache.u_arrays.valid_q[set][way] && word[63:28] == paddr[47:12])
        return 1'b1;
    end
    return 1'b0;
`else
    return 1'b1;
`endif
  endfunction

  // Exception at the oldest delivered instruction into a loop instruction in
  // the I-cache, with aim set one whose set an outstanding fill is due to be
  // written to within a few cycles, or none
  function automatic bit fill_storm_exception(bit aim, output pending_t request);
    bit due_sets[int unsigned];
    int unsigned first;
    int step;
    bit [63:0] pc;
    for (int m = 0; m < MSHR_COUNT; m++) begin
      if (lth_tb_top.u_l2.fills[m].busy && lth_tb_top.u_l2.fills[m].due <= tb_cycle + FILL_DUE_WITHIN)
        due_sets[int'(lth_tb_top.u_l2.fills[m].line)%(1<<ICACHE_SET_W)] = 1'b1;
    end
    if (aim && due_sets.size() == 0) return 1'b0;
    first = $urandom % loop_starts.size();
    for (int unsigned tried = 0; tried < loop_starts.size(); tried++) begin
      pc = loop_starts[(first+tried)%loop_starts.size()];
      if (aim && !due_sets.exists(icache_set(pc))) continue;
      step = resync_step(rob[0].step, pc);
      if (step < 0 || !loop_start_resident(step) || !icache_holds(pc, step_ctx(step))) continue;
      if (!trace_steps[step].rvc && pc[LINE_OFFSET_W-1:0] == 6'd62 &&
          !icache_holds(pc + 64'd2, step_ctx(step)))
        continue;
      request = make_pending(CAUSE_EXCEPTION, rob[0], pc, step, 1'b1);
      request.resync = 1'b1;
      return 1'b1;
    end
    return 1'b0;
  endfunction

  function automatic bit serializing(int unsigned index);
    step_t step;
    step = trace_steps[index];
    if (step.has_xret || step.has_satp) return 1'b1;
    if (is_fence_i(step.insn, step.rvc)) return 1'b1;
    return is_sfence_vma(step.insn, step.rvc);
  endfunction

  // Two steps fetched from one page under one translation
  function automatic bit same_fetch_page(int unsigned first, int unsigned second);
    lth_ctx_t first_ctx;
    lth_ctx_t second_ctx;
    first_ctx  = step_ctx(first);
    second_ctx = step_ctx(second);
    if (trace_steps[first].pc[63:PAGE_OFFSET_W] != trace_steps[second].pc[63:PAGE_OFFSET_W])
      return 1'b0;
    if (first_ctx.priv != second_ctx.priv || ctx_mode(first_ctx) != ctx_mode(second_ctx))
      return 1'b0;
    return ctx_mode(first_ctx) == SATP_BARE || first_ctx.asid == second_ctx.asid;
  endfunction

  // The SFENCE.VMA whose lure this step carries, or 0. The lure goes on the
  // last step before the SFENCE.VMA that can take a mispredict, and only if
  // every step from there on lies in the SFENCE.VMA's page, because fetch
  // cannot walk again while the lure walk is held.
  function automatic int unsigned sfence_lure_point(int unsigned from);
    int unsigned target;
    target = 0;
    for (
        int unsigned index = from + 1;
        index < from + LURE_WINDOW && index < trace_steps.size() && target == 0;
        index++
    ) begin
      if (trace_steps[index].kind == STEP_INST && is_sfence_vma(
              trace_steps[index].insn, trace_steps[index].rvc
          )) begin
        target = index;
      end
    end
    if (target == 0 || target <= lure_step) return 0;
    for (int unsigned index = from; index < target; index++) begin
      if (trace_steps[index].kind != STEP_INST || !same_fetch_page(index, target)) return 0;
      if (index > from && !serializing(index)) return 0;
    end
    return target;
  endfunction

  // A later step of this context in a line the L2 has never sent, or -1
  function automatic int poison_lure_target(int unsigned from, lth_ctx_t ctx);
    int unsigned index;
    bit [PA_W-1:0] paddr;
    bit ok;
    for (int attempt = 0; attempt < 8; attempt++) begin
      index = random_range(from + 100, from + 2000);
      if (index >= trace_steps.size() || trace_steps[index].kind != STEP_INST) continue;
      if (step_ctx(index) != ctx) continue;
      paddr = fetch_paddr(trace_steps[index].pc, ctx, ok);
      if (ok && !l2_filled_once.exists(paddr[PA_W-1:LINE_OFFSET_W])) return int'(index);
    end
    return -1;
  endfunction

  // A step some way ahead whose line the recent correct path used, or -1
  function automatic int poison_refill_target(int unsigned from);
    int unsigned index;
    bit ok;
    for (int attempt = 0; attempt < 8; attempt++) begin
      index = random_range(from + 50, from + 400);
      if (index >= trace_steps.size() || trace_steps[index].kind != STEP_INST) continue;
      if (trace_previous_use[index] < int'(from) - 200) continue;
      void'(fetch_paddr(trace_steps[index].pc, step_ctx(index), ok));
      if (ok) return int'(index);
    end
    return -1;
  endfunction

  // A micro-op of the lure page after the SFENCE.VMA: the page must have
  // been walked again since, and the micro-op must show the fresh answer
  function automatic void check_lure_page(lth_uop_t uop);
    lth_exc_e expected;
    bit [VPN_W-1:0] vpn;
    bit [31:0] memory_raw;
    bit memory_ok;
    bit fetch_fault;
    vpn = uop.pc[VA_W-1:PAGE_OFFSET_W];
    if (!walk_cycle.exists(vpn) || walk_cycle[vpn] <= sfence_at) begin
      tb_error(
          $sformatf(
          "back end: pc %h delivered after the SFENCE.VMA with no walk of its page since", uop.pc));
    end
    expected = fetch_fault_of(uop.pc, lure_again_ctx);
    fetch_fault = uop.exc == EXC_PAGE_FAULT || uop.exc == EXC_ACCESS_FAULT;
    if (expected != EXC_NONE && uop.exc != expected) begin
      tb_error($sformatf(
               "back end: pc %h after the SFENCE.VMA carries exc %0d, the page walk gives %0d",
               uop.pc,
               uop.exc,
               expected
               ));
    end
    if (expected == EXC_NONE) begin
      memory_raw = fetch_raw(uop.pc, lure_again_ctx, memory_ok);
      if (fetch_fault || uop.raw != memory_raw) begin
        tb_error($sformatf(
                 "back end: pc %h after the SFENCE.VMA has raw %h exc %0d, memory holds %h",
                 uop.pc,
                 uop.raw,
                 uop.exc,
                 memory_raw
                 ));
      end
    end
    if (!lure_seen) cover_hit("lure_page_fetched_after_sfence");
    lure_seen = 1'b1;
  endfunction

  // A micro-op fetched after the rewrite was acknowledged: from the rewritten
  // line it must carry the new bytes
  function automatic void check_xmod_probe(lth_uop_t uop);
    bit [PA_W-1:0] paddr;
    bit [31:0] memory_raw;
    bit ok;
    paddr = fetch_paddr(uop.pc, xmod_stream_ctx, ok);
    if (!ok || paddr[PA_W-1:LINE_OFFSET_W] != xmod_stream_paddr_line) return;
    memory_raw = fetch_raw(uop.pc, xmod_stream_ctx, ok);
    if (uop.exc == EXC_PAGE_FAULT || uop.exc == EXC_ACCESS_FAULT || uop.raw != memory_raw ||
        uop.rvc != (memory_raw[1:0] != 2'b11)) begin
      tb_error($sformatf("back end: pc %h after the rewrite of its line was acknowledged has raw %h exc %0d, memory holds %h",
                         uop.pc, uop.raw, uop.exc, memory_raw));
    end
    if (xmod_probe_seen == 0) cover_hit("xmod_new_bytes_delivered");
    xmod_probe_seen++;
  endfunction

  // Decoded fields and illegal flag against the reference model
  function automatic void check_decode(lth_uop_t uop);
    lth_decoded_t expected_dec;
    lth_exc_e expected_exc;
    string block_error;
    block_checker.push(uop);
    block_error = block_checker.error();
    if (block_error != "") tb_error({"back end: ", block_error});
    if (uop.exc == EXC_PAGE_FAULT || uop.exc == EXC_ACCESS_FAULT) return;
    lth_ref_model_pkg::ref_decode(uop.raw, uop.rvc, expected_dec, expected_exc);
    if (uop.exc != expected_exc || uop.dec != expected_dec) begin
      tb_error($sformatf(
               "back end: pc %h raw %h decodes to %s, reference %s",
               uop.pc,
               uop.raw,
               lth_ref_model_pkg::ref_dec_string(
                   uop.dec, uop.exc
               ),
               lth_ref_model_pkg::ref_dec_string(
                   expected_dec, expected_exc
               )
               ));
    end
  endfunction

  // A correct-path micro-op arrives
  function automatic void take_uop(lth_uop_t uop);
    int unsigned sfence_step;
    int poison_step;
    bit poison_now;
    lure_e lure;
    bit xmod_now;
    bit xmod_here;
    bit is_branch;
    step_t step;
    rob_entry_t entry;
    bit [31:0] memory_raw;
    bit memory_ok;
    bit [63:0] true_next;
    bit expect_fault;
    lth_ctx_t ctx;

    if (!started) begin
      tb_error($sformatf("back end: micro-op pc %h before the first redirect", uop.pc));
      return;
    end
    if (cursor >= trace_steps.size()) begin
      tb_error($sformatf("back end: micro-op pc %h past the end of the trace", uop.pc));
      return;
    end
    step = trace_steps[cursor];
    ctx  = step_ctx(cursor);

    // Block structure
    if (blocks.size() != 0 && blocks[$].idx == uop.ftq_idx && !blocks[$].closed) begin
      if (uop.offset <= last_offset || uop.pc - 64'(uop.offset) != block_base) begin
        tb_error($sformatf(
                 "back end: pc %h offset %0d does not continue block %0d",
                 uop.pc,
                 uop.offset,
                 uop.ftq_idx
                 ));
      end
    end else begin
      if (blocks.size() != 0 && !blocks[$].closed) begin
        tb_error($sformatf(
                 "back end: block %0d ended without end_of_block (next pc %h in block %0d)",
                 blocks[$].idx,
                 uop.pc,
                 uop.ftq_idx
                 ));
        blocks[$].closed = 1'b1;
      end
      if (next_idx_known && uop.ftq_idx != next_idx) begin
        tb_error($sformatf(
                 "back end: pc %h starts block %0d, expected %0d", uop.pc, uop.ftq_idx, next_idx));
      end
      if (uop.offset != 0) begin
        tb_error($sformatf(
                 "back end: pc %h starts block %0d at offset %0d", uop.pc, uop.ftq_idx, uop.offset
                 ));
      end
      if (blocks.size() >= FTQ_DEPTH) tb_error("back end: more live blocks than FTQ entries");
      blocks.push_back('{idx: uop.ftq_idx, closed: 1'b0, live: 0, committed: 0});
      block_base = uop.pc - 64'(uop.offset);
    end
    last_offset = uop.offset;
    next_idx = uop.ftq_idx + 1'b1;
    next_idx_known = 1'b1;
    if (uop.end_of_block) blocks[$].closed = 1'b1;

    // Address
    if (uop.pc != step.pc) begin
      tb_error($sformatf(
               "back end: step %0d expected pc %h, got pc %h (ftq %0d offset %0d raw %h)",
               cursor,
               step.pc,
               uop.pc,
               uop.ftq_idx,
               uop.offset,
               uop.raw
               ));
      return;
    end

    // Window of the delivery measurement
    if (measure_delivery && steady_known) begin
      if (int'(cursor) == steady_first_step && !steady_first_seen) begin
        steady_first_seen  = 1'b1;
        steady_first_cycle = tb_cycle;
      end
      if (int'(cursor) == steady_last_step && !steady_last_seen) begin
        steady_last_seen  = 1'b1;
        steady_last_cycle = tb_cycle;
      end
      if (steady_first_seen && !steady_last_seen && uop.offset == 0) steady_blocks++;
    end

    check_decode(uop);
    note_correct_uop(uop.pc);

    entry = '{
        seq: next_seq,
        pc: uop.pc,
        ftq_idx: uop.ftq_idx,
        offset: uop.offset,
        rvc: uop.rvc,
        step: cursor,
        hold: HOLD_NONE
    };
    next_seq++;
    blocks[$].live++;

    // Poisoned bytes on the correct path: take the fault, then fetch again clean
    expect_fault = step.kind == STEP_TRAP && step.cause == 64'd1;
    if (uop.exc == EXC_ACCESS_FAULT && !expect_fault && poison_explains(uop.pc, uop.rvc, ctx)) begin
      cover_hit("poison_fault_on_correct_path");
      entry.hold = HOLD_AT;
      rob.push_back(entry);
      pend = make_pending(CAUSE_EXCEPTION, entry, uop.pc, cursor, 1'b1);
      pend.need_head = 1'b1;
      pend.not_before = tb_cycle + random_range(0, trap_delay_max);
      pend_valid = 1'b1;
      return;
    end

    if (step.kind == STEP_TRAP) begin
      memory_raw = fetch_raw(uop.pc, ctx, memory_ok);
      case (step.cause)
        64'd12, 64'd1: begin
          if (uop.exc != (step.cause == 64'd12 ? EXC_PAGE_FAULT : EXC_ACCESS_FAULT)) begin
            tb_error($sformatf(
                     "back end: pc %h expected fetch fault cause %0d, got exc %0d",
                     uop.pc,
                     step.cause,
                     uop.exc
                     ));
          end
          if (uop.exc_second_half != (step.tval == uop.pc + 2)) begin
            tb_error($sformatf(
                     "back end: pc %h tval %h but exc_second_half %0d",
                     uop.pc,
                     step.tval,
                     uop.exc_second_half
                     ));
          end
          if (uop.exc_second_half) cover_hit("fetch_fault_second_half");
          if (step.cause == 64'd1) cover_hit("fetch_access_fault");
          if (!fetch_address_legal(uop.pc, ctx)) begin
            if (uop.offset != 0 || !uop.end_of_block) begin
              tb_error($sformatf(
                       "back end: fault at illegal address %h has offset %0d end_of_block %0d, not a block of its own",
                       uop.pc,
                       uop.offset,
                       uop.end_of_block
                       ));
            end
            illegal_fault_pc = uop.pc;
            illegal_fault_taken = 1'b1;
            cover_hit(step.cause == 64'd1 ? "illegal_address_access_fault" : "illegal_address_page_fault");
          end
          if (uop.raw != 0)
            tb_error($sformatf("back end: fetch fault at pc %h with raw %h", uop.pc, uop.raw));
        end
        64'd2: begin
          // Privilege and CSR checks also raise cause 2 on instructions that
          // decode legally, so the reference decoder says which one is due
          if (uop.exc != EXC_ILLEGAL && uop.exc != EXC_NONE) begin
            tb_error(
                $sformatf(
                "back end: pc %h expected illegal, got exc %0d raw %h", uop.pc, uop.exc, uop.raw));
          end
          if (step.tval != 0 && uop.raw != step.tval[31:0]) begin
            tb_error($sformatf(
                     "back end: illegal at pc %h raw %h, trace tval %h", uop.pc, uop.raw, step.tval
                     ));
          end
          if (memory_ok && uop.raw != memory_raw) begin
            tb_error($sformatf(
                     "back end: illegal at pc %h raw %h, memory %h", uop.pc, uop.raw, memory_raw));
          end
          if (uop.exc == EXC_ILLEGAL) cover_hit("illegal_instruction");
        end
        default: begin
          if (uop.exc != EXC_NONE) begin
            tb_error($sformatf(
                     "back end: pc %h (trap cause %h) got exc %0d", uop.pc, step.cause, uop.exc));
          end
          if (memory_ok && uop.raw != memory_raw) begin
            tb_error($sformatf("back end: pc %h raw %h, memory %h", uop.pc, uop.raw, memory_raw));
          end
        end
      endcase
      if (cursor + 1 >= trace_steps.size()) begin
        tb_error("back end: trace ends in a trap");
        return;
      end
      entry.hold = HOLD_AT;
      rob.push_back(entry);
      pend = make_pending(CAUSE_EXCEPTION, entry, trace_steps[cursor+1].pc, cursor + 1, 1'b1);
      pend.need_head = 1'b1;
      pend.not_before = tb_cycle + random_range(0, trap_delay_max);
      pend_valid = 1'b1;
      cursor++;
      return;
    end

    // A 32-bit instruction across a page whose second page was walked for it
    if (!uop.rvc && uop.pc[PAGE_OFFSET_W-1:1] == '1) begin
      bit [VPN_W-1:0] second_page;
      second_page = VPN_W'((uop.pc + 64'd2) >> PAGE_OFFSET_W);
      if (walk_cycle.exists(second_page) && tb_cycle - walk_cycle[second_page] < 300) begin
        cover_hit("page_crossing_second_half_walked");
      end
    end

    // Committing instruction
    if (uop.exc != EXC_NONE) begin
      tb_error($sformatf("back end: pc %h (step %0d) carries exc %0d", uop.pc, cursor, uop.exc));
    end
    if (rewrite_covers_inst(uop.pc, uop.rvc, ctx)) begin
      if (uop.rvc != step.rvc || !rewrite_raw_allowed(uop.pc, uop.raw, uop.rvc, ctx, last_redirect_cycle)) begin
        tb_error($sformatf(
                 "back end: pc %h raw %h is no version of rewritten code that a fetch after the redirect at %0d may return (memory %h)",
                 uop.pc,
                 uop.raw,
                 last_redirect_cycle,
                 rewrite_raw_now(
                     uop.pc, uop.rvc, ctx
                 )
                 ));
      end else if (uop.raw != (step.rvc ? {16'h0, step.insn[15:0]} : step.insn)) begin
        cover_hit("rewritten_code_taken");
      end
    end else if (uop.rvc != step.rvc || uop.raw != (step.rvc ? {16'h0, step.insn[15:0]} : step.insn)) begin
      tb_error($sformatf(
               "back end: pc %h expected raw %h rvc %0d, got raw %h rvc %0d",
               uop.pc,
               step.insn,
               step.rvc,
               uop.raw,
               uop.rvc
               ));
    end
    cursor++;

    // Last instruction: stop fetch behind it
    if (cursor == trace_steps.size()) begin
      entry.hold = HOLD_SERIAL;
      rob.push_back(entry);
      pend = make_pending(CAUSE_REFETCH, entry, uop.pc + size_of(uop.rvc), cursor - 1, 1'b0);
      pend.redirect.offset = uop.offset + (uop.rvc ? 6'd2 : 6'd4);
      pend.need_head = 1'b1;
      pend.commit_with = 1'b1;
      pend.final_one = 1'b1;
      pend.resume_step = cursor;
      pend_valid = 1'b1;
      return;
    end

    // Serializing instructions restart fetch behind themselves
    if (step.has_xret || step.has_satp || is_fence_i(
            uop.raw, uop.rvc
        ) || is_sfence_vma(
            uop.raw, uop.rvc
        )) begin
      lth_cause_e cause;
      cause = CAUSE_REFETCH;
      if (is_fence_i(uop.raw, uop.rvc)) cause = CAUSE_FENCE_I;
      if (is_sfence_vma(uop.raw, uop.rvc)) cause = CAUSE_SFENCE_VMA;
      entry.hold = HOLD_SERIAL;
      rob.push_back(entry);
      pend = make_pending(cause, entry, trace_steps[cursor].pc, cursor, 1'b0);
      if (cause == CAUSE_REFETCH) pend.redirect.offset = uop.offset + (uop.rvc ? 6'd2 : 6'd4);
      if (cause == CAUSE_SFENCE_VMA) begin
        if (!step.has_sfence)
          tb_error($sformatf("back end: sfence.vma at pc %h has no V record", uop.pc));
        pend.redirect.sfence_rs1_valid = uop.raw[19:15] != 0;
        pend.redirect.sfence_rs2_valid = uop.raw[24:20] != 0;
        pend.redirect.sfence_vaddr = step.sfence_rs1;
        pend.redirect.sfence_asid = step.sfence_rs2[ASID_W-1:0];
        cover_hit(pend.redirect.sfence_rs1_valid ? "sfence_rs1_register" : "sfence_rs1_x0");
        cover_hit(pend.redirect.sfence_rs2_valid ? "sfence_rs2_register" : "sfence_rs2_x0");
      end
      pend.need_head = 1'b1;
      pend.commit_with = 1'b1;
      pend_valid = 1'b1;
      return;
    end

    // Lures: just before an SFENCE.VMA, once more after it, and into a line
    // whose next fill is poisoned
    true_next = trace_steps[cursor].pc;
    lure = LURE_NONE;
    if (lure_again) begin
      lure = LURE_AGAIN;
    end else if (sfence_lure && !lure_active) begin
      sfence_step = sfence_lure_point(cursor);
      if (sfence_step != 0) lure = LURE_SFENCE;
    end
    if (lure == LURE_NONE && xmod_stream_left != 0 && cursor >= xmod_stream_next && xmod_stream_request == XMOD_STREAM_IDLE
        && !xmod_window && br_type_of(uop.raw, uop.rvc) inside {BR_COND, BR_JAL} && trace_steps[cursor].pc < uop.pc
        && (xmod_stream_any || (uc_taken_start.exists(trace_steps[cursor].pc[VA_W-1:0])
        && tb_cycle - uc_taken_start[trace_steps[cursor].pc[VA_W-1:0]] < XMOD_STREAMING_WINDOW))) begin
      lure = LURE_XMOD;
    end
    poison_now = lure == LURE_NONE && poison_lures_left != 0 && cursor >= poison_lure_next;
    if (poison_now && chance(10)) begin
      poison_step = poison_lure_target(cursor, ctx);
      if (poison_step >= 0) lure = LURE_POISON;
    end

    // Predictions of returns and indirect jumps that went somewhere else
    // than the next instruction
    if (true_next != uop.pc + size_of(uop.rvc)) begin
      case (br_type_of(uop.raw, uop.rvc))
        BR_RET: begin
          if (uop.pred_next_pc == true_next) cover_hit("return_predicted");
          if (overflow_step >= 0 && int'(cursor) > overflow_step) begin
            cover_hit("return_after_overflow");
            if (uop.pred_next_pc != true_next) cover_hit("return_mispredict_after_overflow");
          end
        end
        BR_JALR, BR_CALL_IND: begin
          if (uop.pred_next_pc == true_next) cover_hit("indirect_jump_predicted");
        end
        default: ;
      endcase
    end

    // Prediction check; a lure sends a mispredicted instruction the wrong
    // way first, like the spurious ones below
    if (uop.pred_next_pc != true_next && lure == LURE_NONE) begin
      entry.hold = HOLD_PENDING;
      rob.push_back(entry);
      pend = make_pending(CAUSE_MISPREDICT, entry, true_next, cursor, 1'b0);
      pend.redirect.br_taken = true_next != uop.pc + size_of(uop.rvc);
      pend.redirect.br_type = br_type_of(uop.raw, uop.rvc);
      pend.not_before = tb_cycle + random_range(0, mispredict_delay_max);
      if (redirect_pair_pct != 0 && chance(redirect_pair_pct)) pend = paired(pend, uop, true_next);
      pend_valid = 1'b1;
      cover_hit("mispredict");
      mispredict_count++;
      if (steady_known && int'(cursor) >= steady_first_step && int'(cursor) < steady_last_step) begin
        steady_mispredict_count++;
        if (steady_mispredict_count <= 8) begin
          $display("STATS steady-state mispredict at step %0d pc %h (%s), predicted %h, went to %h", cursor, uop.pc,
                   br_type_of(uop.raw, uop.rvc).name(), uop.pred_next_pc, true_next);
        end
      end
      return;
    end

    // Spurious mispredict: send the instruction the wrong way, then back.
    // The wrong way may lead into a line the L2 model holds garbage in, or
    // it is one of the lures. The SFENCE.VMA lure goes into a page no one
    // uses, whose walk the L2 TLB holds until the SFENCE.VMA has been taken.
    xmod_now  = xmod_lure && xmod_window && xmod_ctx == step_ctx(cursor);
    is_branch = br_type_of(uop.raw, uop.rvc) != BR_NONE;
    // No spurious mispredict while an error recovery is timed, since its
    // redirect would end the sample
    if (lure != LURE_NONE || (is_branch && ((!lth_tb_top.u_apb.recovery_open &&
                                             chance(spurious_pct)) || xmod_now))) begin
      bit [63:0] wrong;
      bit [PA_W-1:0] paddr;
      bit ok;
      wait_e wait_for;
      wait_for = WAIT_NONE;
      if (true_next != uop.pc + size_of(uop.rvc)) wrong = uop.pc + size_of(uop.rvc);
      else wrong = direct_target(uop.pc, uop.raw, uop.rvc);
      if (!is_branch) wrong = uop.pc + size_of(uop.rvc) + 64'd64;
      xmod_here = lure == LURE_NONE && xmod_window && xmod_ctx == ctx;
      if (xmod_here && (xmod_lure || chance(50))) begin
        wrong = xmod_pc;
        cover_hit("wrong_path_into_cross_modified_line");
      end
      case (lure)
        LURE_SFENCE: begin
          wrong = 64'h7000_0000 + 64'(($urandom % 4096) * 4096);
          lure_pc = wrong;
          lure_vpn = wrong[VA_W-1:PAGE_OFFSET_W];
          lure_active = 1'b1;
          lure_walked = 1'b0;
          lure_until = tb_cycle + LURE_HOLD_MAX;
          lure_step = sfence_step;
          wait_for = WAIT_LURE_WALK;
        end
        LURE_AGAIN: begin
          wrong = lure_pc;
          lure_again = 1'b0;
          lure_again_ctx = ctx;
          wait_for = WAIT_LURE_AGAIN;
        end
        LURE_XMOD: begin
          bit [PA_W-1:0] target_paddr;
          wrong = true_next;
          target_paddr = fetch_paddr(true_next, ctx, ok);
          xmod_stream_paddr_line = target_paddr[PA_W-1:LINE_OFFSET_W];
          xmod_stream_target = true_next;
          xmod_stream_ctx = ctx;
          xmod_stream_left--;
          xmod_stream_next = cursor + XMOD_STREAM_SPACING;
          wait_for = WAIT_XMOD_ACK;
          cover_hit("xmod_stream_lure");
        end
        LURE_POISON: begin
          wrong = trace_steps[poison_step].pc;
          paddr = fetch_paddr(wrong, ctx, ok);
          poison_pc = wrong;
          poison_line = paddr[PA_W-1:LINE_OFFSET_W];
          poison_next_fill[poison_line] = '1;
          poison_lures_left--;
          poison_lure_next = cursor + POISON_LURE_SPACING;
          wait_for = WAIT_POISON;
        end
        default: ;
      endcase
      entry.hold = HOLD_PENDING;
      rob.push_back(entry);
      pend = make_pending(CAUSE_MISPREDICT, entry, wrong, cursor, 1'b0);
      pend.redirect.br_taken = wrong != uop.pc + size_of(uop.rvc);
      pend.redirect.br_type = br_type_of(uop.raw, uop.rvc);
      pend.wait_for = wait_for;
      pend.spurious = 1'b1;
      pend.true_target = true_next;
      pend.fall_through = uop.pc + size_of(uop.rvc);
      pend.not_before = tb_cycle + random_range(0, mispredict_delay_max);
      pend.pair = redirect_pair_pct != 0 && wait_for == WAIT_NONE && chance(redirect_pair_pct);
      pend_valid = 1'b1;
      cover_hit("spurious_mispredict");
      return;
    end

    // Squashes at and beside end-of-block micro-ops, presented at once
    if (eob_redirect_pct != 0 && !lth_tb_top.u_apb.recovery_open) begin
      if (eob_next_armed) begin
        eob_next_armed = 1'b0;
        entry.hold = HOLD_AT;
        rob.push_back(entry);
        pend = make_pending(CAUSE_REFETCH, entry, uop.pc, entry.step, 1'b1);
        pend_valid = 1'b1;
        cover_hit("eob_refetch_next");
        return;
      end
      // A pair inside a block comes an eighth as often, since a block has
      // several micro-ops before its last one. Its squash can meet that
      // end-of-block micro-op in the output lanes.
      if (!uop.end_of_block && chance(eob_redirect_pct / 8)) begin
        entry.hold = HOLD_PENDING;
        rob.push_back(entry);
        pend =
            paired(make_pending(CAUSE_MISPREDICT, entry, true_next, cursor, 1'b0), uop, true_next);
        pend_valid = 1'b1;
        cover_hit("eob_pair_inside_block");
        return;
      end
      if (uop.end_of_block && chance(eob_redirect_pct)) begin
        case ($urandom_range(
            3
        ))
          0: begin
            entry.hold = HOLD_PENDING;
            rob.push_back(entry);
            pend = paired(make_pending(CAUSE_MISPREDICT, entry, true_next, cursor, 1'b0), uop,
                          true_next);
            cover_hit("eob_mispredict_pair");
          end
          1: begin
            entry.hold = HOLD_AT;
            rob.push_back(entry);
            pend = make_pending(CAUSE_REFETCH, entry, uop.pc, entry.step, 1'b1);
            cover_hit("eob_refetch_at");
          end
          2: begin
            // Named by the block's end offset, just after its last instruction
            entry.hold = HOLD_PENDING;
            rob.push_back(entry);
            pend = make_pending(CAUSE_REFETCH, entry, true_next, cursor, 1'b0);
            pend.redirect.offset = uop.offset + (uop.rvc ? 6'd2 : 6'd4);
            cover_hit("eob_refetch_end");
          end
          default: begin
            rob.push_back(entry);
            eob_next_armed = 1'b1;
            return;
          end
        endcase
        pend_valid = 1'b1;
        return;
      end
    end

    // First micro-op of the entry a directed test waits for
    if (start_hold_request && !start_held && uop.offset == 0 && uop.ftq_idx == start_hold_idx) begin
      entry.hold = HOLD_AT;
      start_held = 1'b1;
      start_held_seq = entry.seq;
      start_held_pc = uop.pc;
    end
    rob.push_back(entry);
  endfunction

  // The redirect's target is in the I-cache: its lines (two when the first
  // instruction crosses lines) were filled clean before the redirect and
  // have not been removed since
  function automatic bit target_resident(lth_uop_t uop);
    bit [PA_W-1:0] paddr;
    bit ok;
    paddr = fetch_paddr(measure_target, measure_ctx, ok);
    if (!ok || !line_resident(paddr[PA_W-1:LINE_OFFSET_W], measure_from)) return 1'b0;
    if (uop.rvc || uop.pc[LINE_OFFSET_W-1:0] != 6'd62) return 1'b1;
    paddr = fetch_paddr(measure_target + 64'd2, measure_ctx, ok);
    return ok && line_resident(paddr[PA_W-1:LINE_OFFSET_W], measure_from);
  endfunction

  // Micro-op cache sample: the target's block was written into the queue by
  // the micro-op cache after the redirect. Traffic elsewhere does not excuse
  // a slow hit, so any redirect with rename ready throughout gives one.
  function automatic void uc_latency_sample(lth_uop_t uop);
    int unsigned latency;
    latency = int'(tb_cycle - measure_from);
    uc_latency_samples++;
    uc_latency_sum += latency;
    if (latency > uc_latency_max) uc_latency_max = latency;
    if (measure_probe_final) begin
      probe_sample(latency);
      probe_uc_samples++;
    end
    if (measure_fill_final) fill_uc_samples++;
    cover_hit("latency_sample_uc_hit");
    if (measure_latency && latency > REDIRECT_LIMIT_UC_HIT) begin
      tb_error($sformatf("back end: redirect to %h took %0d cycles on a micro-op cache hit (limit %0d)",
                         uop.pc, latency, REDIRECT_LIMIT_UC_HIT));
    end
  endfunction

  // Redirect to a block with a line in the micro-op cache. A line that ended
  // where no prediction chose must hit even after a micro-BTB miss, and
  // any other may miss and go the I-cache way.
  function automatic void guess_sample(lth_uop_t uop, bit quiet);
    int unsigned latency;
    int unsigned limit;
    bit guess_hit;
    bit uc_written;
    bit level2;
    latency = int'(tb_cycle - measure_from);
    guess_hit = uc_guess_hit_start.exists(measure_target[VA_W-1:0]) &&
        uc_guess_hit_start[measure_target[VA_W-1:0]] > measure_from;
    uc_written = uc_block_written_cycle[uop.ftq_idx] > measure_from;
    if (guess_end != UC_END_OTHER && !lth_tb_top.u_uc_sweep.line_still_there(measure_target[VA_W-1:0],
                                                                             measure_ctx, guess_way)) begin
      guess_dropped++;
      return;
    end
    if (guess_end == UC_END_OTHER && !uc_written && !(quiet && target_resident(uop))) begin
      guess_dropped++;
      return;
    end
    if (!guess_samples.exists(guess_end)) begin
      guess_samples[guess_end] = 0;
      guess_hits[guess_end] = 0;
      guess_max[guess_end] = 0;
      guess_sum[guess_end] = 0;
    end
    guess_samples[guess_end]++;
    guess_sum[guess_end] += latency;
    if (latency > guess_max[guess_end]) guess_max[guess_end] = latency;
    if (guess_hit) begin
      guess_hits[guess_end]++;
      cover_hit($sformatf("uc_guess_redirect_%s", uc_end_name(guess_end)));
    end
    level2 = guess_hit && p3_branch_cycle[uop.ftq_idx] > measure_from;
    if (level2) begin
      level2_samples++;
      level2_sum += latency;
      if (latency > level2_max) level2_max = latency;
      cover_hit("uc_guess_hit_level2_override");
    end
    limit = guess_end == UC_END_OTHER ? REDIRECT_LIMIT_ICACHE_HIT : REDIRECT_LIMIT_UC_HIT;
    if (latency > limit) begin
      string how;
      if (level2) how = "guess hit, a branch in it taken by a p3 override";
      else if (guess_hit) how = "guess hit";
      else if (uc_written) how = "micro-op cache hit";
      else how = "micro-op cache miss";
      tb_error($sformatf("back end: redirect to %h, whose line ends at %s, took %0d cycles (limit %0d, %s)",
                         uop.pc, uc_end_name(guess_end), latency, limit, how));
    end
  endfunction

  function automatic void probe_sample(int unsigned latency);
    probe_samples++;
    probe_sum += latency;
    if (latency > probe_max) probe_max = latency;
  endfunction

  // The closing exception of a fill storm counts when a fill beat arrived
  // shortly before it or while it waited, so that fill writes were due
  function automatic void fill_sample(int unsigned latency, bit crosses);
    fill_samples++;
    fill_sum += latency;
    if (latency > fill_max) fill_max = latency;
    if (crosses && latency > fill_crossing_max) fill_crossing_max = latency;
    if (measure_fill_aimed) fill_aimed_samples++;
    if (last_beat_cycle != 0 && last_beat_cycle + FILL_BEAT_BEFORE >= measure_from) begin
      fill_beat_samples++;
      cover_hit("fill_storm_sample_near_fill");
    end
  endfunction

  // Redirect latency sample: the first micro-op after a quiet redirect
  function automatic void latency_sample(lth_uop_t uop);
    int unsigned latency;
    int unsigned limit;
    bit crosses;
    latency = int'(tb_cycle - measure_from);
    crosses = !uop.rvc && uop.pc[5:0] == 6'd62;
    limit   = crosses ? REDIRECT_BUDGET_CROSSING : REDIRECT_BUDGET;
    if (measure_probe_final) begin
      probe_sample(latency);
      if (crosses && latency > probe_crossing_max) probe_crossing_max = latency;
      if (probe_after_max != 0) begin
        if (!probe_after_samples.exists(measure_probe_after)) begin
          probe_after_samples[measure_probe_after] = 0;
          probe_after_worst[measure_probe_after]   = 0;
        end
        probe_after_samples[measure_probe_after]++;
        if (latency > probe_after_worst[measure_probe_after])
          probe_after_worst[measure_probe_after] = latency;
      end
      limit = REDIRECT_LIMIT_ICACHE_HIT;
    end
    if (measure_fill_final) fill_sample(latency, crosses);
    latency_samples++;
    latency_sum += latency;
    if (latency > latency_max) latency_max = latency;
    if (measure_latency && latency > limit) begin
      string where;
      where = "";
      if (crosses) where = " across two lines";
      tb_error($sformatf(
               "back end: redirect to %h took %0d cycles on a hit%s (limit %0d)",
               uop.pc,
               latency,
               where,
               limit
               ));
    end
  endfunction

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rob.delete();
      blocks.delete();
      next_seq = 0;
      cursor = 0;
      started = 1'b0;
      ending = 1'b0;
      pend_valid = 1'b0;
      driving = 1'b0;
      commit_driving = 1'b0;
      next_idx_known = 1'b0;
      measure_armed = 1'b0;
      foreach (p3_branch_cycle[index]) p3_branch_cycle[index] = 0;
      reset_released = 1'b0;
      block_checker = new();
      hold_until = 0;
      idle_until = 0;
      sfence_waiting = 1'b0;
      lure_active = 1'b0;
      lure_step = 0;
      lure_walked = 1'b0;
      lure_again = 1'b0;
      lure_checking = 1'b0;
      stale_hold_until = 0;
      poison_lure_next = 0;
      poison_refill_next = 0;
      poison_checking = 1'b0;
      xmod_probe_checking = 1'b0;
      xmod_stream_next = 0;
      steady_first_seen = 1'b0;
      steady_last_seen = 1'b0;
      steady_taken = 0;
      steady_blocks = 0;
      last_redirect_cycle = 0;
      last_redirect = '0;
      illegal_fault_taken = 1'b0;
      illegal_fault_pc = '0;
      pair_taken_cycle = 0;
      storm_until = 0;
      storm_holding = 1'b0;
      eob_taken_cycle = 0;
      eob_next_armed = 1'b0;
      loop_exception_at = 0;
      probe_state = PROBE_IDLE;
      probe_next_at = 0;
      probe_inv_cycle = 0;
      measure_probe_final = 1'b0;
      fill_state = FILL_IDLE;
      fill_next_at = 0;
      fill_wrong_path = 1'b0;
      last_beat_cycle = 0;
      measure_fill_final = 1'b0;
      l2tlb_hold = 1'b0;
      l2tlb_hold_lure = 1'b0;
      rename_ifu_ready <= 1'b0;
      be_ifu_redirect_valid <= 1'b0;
      be_ifu_redirect <= '0;
      be_ifu_commit_valid <= 1'b0;
      be_ifu_commit_ftq_idx <= '0;
      done <= 1'b0;
      last_commit_cycle = tb_cycle;
    end else begin
      bit redirect_handshake;
      bit commit_handshake;
      bit commits_held;
      if (!reset_released) begin
        reset_released = 1'b1;
        start_at = tb_cycle + (first_cycle_redirect ? 0 : random_range(0, start_delay_max));
      end

`ifndef LTH_TB_PORTS_ONLY
      if (lth_tb_top.u_dut.fag_recovery_override_valid && lth_tb_top.u_dut.fag_pred_override_p3) begin
        if (lth_tb_top.u_dut.fag_recovery_override.pred.taken &&
            lth_tb_top.u_dut.fag_recovery_override.pred.br_type == BR_COND)
          p3_branch_cycle[lth_tb_top.u_dut.fag_recovery_override.ptr.idx] = tb_cycle;
      end
`endif
      redirect_handshake = be_ifu_redirect_valid && ifu_be_redirect_ready;
      commit_handshake   = be_ifu_commit_valid && ifu_be_commit_ready;

      // Activity since the last redirect; a sample needs none, rename ready
      // throughout, and the target's line in the I-cache
      // With latency_traffic, L2 requests, fills and invalidations may run
      // meanwhile. A sample still needs the target in the I-cache and ITLB.
      if (!ifu_l2_inv_ready) measure_probe = 1'b1;
      if (l2_ifu_resp_valid) last_beat_cycle = tb_cycle;
      if (ifu_l2_req_valid || l2_ifu_resp_valid || measure_probe) measure_busy = 1'b1;
      if ((!latency_traffic && measure_busy) || ifu_l2tlb_req_valid) measure_quiet = 1'b0;
      // A walk of a cold page may still be answered after the closing exception
      if (fill_storms != 0 && l2tlb_outstanding) measure_quiet = 1'b0;
      if (!rename_ifu_ready) measure_ready = 1'b0;
      // A probe storm gives only the sample of its closing exception
      if (probe_storms != 0 && !measure_probe_final) measure_armed = 1'b0;
      if (fill_storms != 0 && !measure_fill_final) measure_armed = 1'b0;
      if (measure_armed && ifu_rename_valid[0]) begin
        bit sample;
        sample = measure_quiet && measure_ready && !pend_valid && !driving && !ending;
        sample = sample && ifu_rename_uop[0].pc == measure_target;
        if (measure_guess && guess_end != UC_END_NONE && measure_ready && !pend_valid && !driving && !ending
            && ifu_rename_uop[0].pc == measure_target) begin
          guess_sample(ifu_rename_uop[0], measure_quiet);
        end
        if (measure_ready && !pend_valid && !driving && !ending && ifu_rename_uop[0].pc == measure_target
            && uc_block_written_cycle[ifu_rename_uop[0].ftq_idx] > measure_from) begin
          uc_latency_sample(ifu_rename_uop[0]);
        end else if (sample && target_resident(ifu_rename_uop[0])) begin
          if (measure_busy) cover_hit("latency_sample_with_l2_traffic");
          if (measure_probe) cover_hit("latency_sample_during_probe");
          latency_sample(ifu_rename_uop[0]);
        end
        measure_armed = 1'b0;
      end

      // Micro-ops taken in the cycle that ended; a redirect taken in the same
      // cycle is younger than them
      if (rename_ifu_ready) begin
        for (int lane = 0; lane < RENAME_WIDTH; lane++) begin
          if (ifu_rename_valid[lane]) begin
            if (steady_first_seen && !steady_last_seen) steady_taken++;
            if (ifu_rename_uop[lane].end_of_block) eob_taken_cycle = tb_cycle;
            if (verbose) begin
              tb_info($sformatf(
                      "back end: %s pc %h ftq %0d offset %0d raw %h exc %0d eob %0d next %h",
                      (pend_valid || driving || ending || fill_wrong_path) ? "drop" : "take",
                      ifu_rename_uop[lane].pc,
                      ifu_rename_uop[lane].ftq_idx,
                      ifu_rename_uop[lane].offset,
                      ifu_rename_uop[lane].raw,
                      ifu_rename_uop[lane].exc,
                      ifu_rename_uop[lane].end_of_block,
                      ifu_rename_uop[lane].pred_next_pc
                      ));
            end
            if (pend_valid || driving || ending || fill_wrong_path) begin
              wrong_path_uops++;
              if (illegal_fault_taken) begin
                tb_error($sformatf("back end: pc %h delivered after the fault at illegal address %h",
                                   ifu_rename_uop[lane].pc, illegal_fault_pc));
              end
              if (xmod_probe_checking) check_xmod_probe(ifu_rename_uop[lane]);
              if (lure_checking && ifu_rename_uop[lane].pc[63:PAGE_OFFSET_W] == lure_pc[63:PAGE_OFFSET_W])
                check_lure_page(ifu_rename_uop[lane]);
              if (ifu_rename_uop[lane].exc == EXC_ACCESS_FAULT) begin
                wrong_path_faults++;
                cover_hit("access_fault_on_wrong_path");
                if (poison_checking && ifu_rename_uop[lane].pc[63:LINE_OFFSET_W] == poison_pc[63:LINE_OFFSET_W]) begin
                  if (!poison_seen) cover_hit("poison_fault_on_lured_wrong_path");
                  poison_seen = 1'b1;
                end
              end
            end else begin
              take_uop(ifu_rename_uop[lane]);
            end
          end
        end
      end

      if (redirect_handshake) begin
        driving = 1'b0;
        be_ifu_redirect_valid <= 1'b0;
        redirect_taken();
      end
      if (commit_handshake) begin
        commit_driving = 1'b0;
        be_ifu_commit_valid <= 1'b0;
        blocks_committed++;
      end
      if (lure_active && tb_cycle >= lure_until) begin
        tb_info("back end: lure walk held as long as allowed, released before the SFENCE.VMA");
        lure_active = 1'b0;
      end

      // First redirect starts fetch
      if (!started && !driving && tb_cycle >= start_at && trace_steps.size() != 0) begin
        pending_t request;
        request = '0;
        request.redirect.cause = CAUSE_REFETCH;
        request.redirect.ftq_idx = initial_ftq_idx;
        request.redirect.target = trace_steps[0].pc;
        request.redirect.ctx = step_ctx(0);
        request.initial_one = 1'b1;
        request.resume_step = 0;
        present_redirect(request);
      end

      // Commit in order up to the first held micro-op
      commits_held = (probe_state != PROBE_IDLE || fill_state != FILL_IDLE) && !ending;
      if (!commits_held && !chance(commit_stall_pct)) begin
        int unsigned budget;
        budget = random_range(1, commit_max);
        while (budget != 0 && rob.size() != 0 && rob[0].hold == HOLD_NONE) begin
          commit_head();
          budget--;
        end
      end

      // Pending redirect
      if (pend_valid && !driving && tb_cycle >= pend.not_before
          && (!pend.need_head || (rob.size() != 0 && rob[0].seq == pend.seq))) begin
        bit go;
        // A fence.i waits until every older store is made at the L2
        go = pend.redirect.cause != CAUSE_FENCE_I || committed_stores.size() == 0;
        if (pend.redirect.cause == CAUSE_SFENCE_VMA && sfence_wait_tlb != 0) begin
          if (!sfence_waiting) begin
            sfence_waiting = 1'b1;
            sfence_wait_start = tb_cycle;
          end
          go = l2tlb_outstanding || (tb_cycle - sfence_wait_start >= sfence_wait_tlb);
        end

        // Lure corrections wait until the wrong path has done its part
        if (!pend.spurious) begin
          case (pend.wait_for)
            WAIT_LURE_WALK: begin
              if (walk_cycle.exists(lure_vpn) && walk_cycle[lure_vpn] > lure_redirect_at) begin
                if (!lure_walked) cover_hit("wrong_path_walk_before_sfence");
                lure_walked = 1'b1;
              end else if (tb_cycle < lure_redirect_at + LURE_WALK_WAIT) begin
                go = 1'b0;
              end else if (lure_active) begin
                tb_info(
                    $sformatf(
                    "back end: no walk of lure page %h within %0d cycles", lure_pc, LURE_WALK_WAIT
                    ));
                lure_active = 1'b0;
              end
            end
            WAIT_LURE_AGAIN: begin
              if (!lure_seen && tb_cycle < lure_again_at + LURE_AGAIN_WAIT) go = 1'b0;
              else if (!lure_seen && lure_checking) begin
                tb_error($sformatf(
                         "back end: fetch at %h after the SFENCE.VMA delivered nothing in %0d cycles",
                         lure_pc,
                         LURE_AGAIN_WAIT
                         ));
                lure_checking = 1'b0;
              end
            end
            // The rewrite is acknowledged: fetch the target again, as a
            // wrong path that must show the new bytes
            WAIT_XMOD_ACK: begin
              go = 1'b0;
              if (xmod_stream_request == XMOD_STREAM_IDLE && line_written_at.exists(xmod_stream_paddr_line) &&
                  line_acked_at.exists(xmod_stream_paddr_line) &&
                  line_acked_at[xmod_stream_paddr_line] > line_written_at[xmod_stream_paddr_line]) begin
                pend.spurious = 1'b1;
                pend.true_target = xmod_stream_target;
                pend.wait_for = WAIT_XMOD_PROBE;
                go = 1'b1;
              end
            end
            // The new bytes were seen: put the old ones back
            WAIT_XMOD_PROBE: begin
              go = 1'b0;
              if (xmod_probe_seen != 0 || tb_cycle >= xmod_probe_at + XMOD_PROBE_WAIT) begin
                if (xmod_probe_seen == 0) begin
                  tb_error($sformatf("back end: no micro-op from the rewritten line at %h within %0d cycles",
                                     xmod_stream_target, XMOD_PROBE_WAIT));
                end
                xmod_probe_checking = 1'b0;
                xmod_stream_request = XMOD_STREAM_RESTORE;
                pend.wait_for = WAIT_XMOD_RESTORED;
              end
            end
            // Restored and acknowledged: back to the correct path, which the
            // trace checks
            WAIT_XMOD_RESTORED: begin
              go = xmod_stream_request == XMOD_STREAM_IDLE &&
                  line_acked_at[xmod_stream_paddr_line] > line_written_at[xmod_stream_paddr_line];
              if (go) cover_hit("xmod_stream_restored");
            end
            WAIT_POISON: begin
              if (!poison_seen && tb_cycle < poison_at + POISON_WAIT) go = 1'b0;
              else if (!poison_seen && poison_checking) begin
                tb_info($sformatf(
                        "back end: no access fault from the poisoned line at %h in %0d cycles",
                        poison_pc,
                        POISON_WAIT
                        ));
                poison_checking = 1'b0;
              end
            end
            default: ;
          endcase
        end
        if (go) begin
          pend_valid = 1'b0;
          present_redirect(pend);
          if (pend.storm && storm_holding && tb_cycle + 1 < storm_until) begin
            int position;
            position = rob_find(pend.seq);
            if (position >= 0) rob[position].hold = HOLD_PENDING;
          end
        end
      end

      // Directed refetch of the youngest delivered instruction, at once
      if (directed_refetch_request && tb_cycle >= directed_refetch_not_before) begin
        if (started && !ending && !pend_valid && !driving && rob.size() != 0 && rob[$].hold == HOLD_NONE) begin
          directed_refetch_request = 1'b0;
          directed_refetch_taken_at = tb_cycle + 1;
          present_redirect(make_pending(CAUSE_REFETCH, rob[$], rob[$].pc, rob[$].step, 1'b1));
          cover_hit("directed_refetch");
        end else if (tb_cycle > directed_refetch_not_before + 20) begin
          directed_refetch_request = 1'b0;
        end
      end

      // Refetch at a held first micro-op, or the hold dropped
      if (start_held) begin
        int position;
        position = rob_find(start_held_seq);
        if (position < 0) begin
          start_held = 1'b0;
        end else if (!start_hold_request) begin
          rob[position].hold = HOLD_NONE;
          start_held = 1'b0;
        end else if (start_refetch_request && !ending && !pend_valid && !driving) begin
          present_redirect(make_pending(CAUSE_REFETCH, rob[position], rob[position].pc,
                                        rob[position].step, 1'b1));
          start_hold_request = 1'b0;
          start_refetch_request = 1'b0;
          start_held = 1'b0;
          cover_hit("directed_start_refetch");
        end
      end

      // Redirect storm
      if (started && !ending && redirect_storm_permille != 0) begin
        if (tb_cycle >= storm_until && chance_permille(redirect_storm_permille)) begin
          storm_until = tb_cycle + redirect_storm_cycles;
          storms++;
          cover_hit("redirect_storm");
        end
        if (storm_holding && (tb_cycle >= storm_until || rob.size() == 0 || rob[$].seq != storm_seq)) begin
          int position;
          position = rob_find(storm_seq);
          if (position >= 0 && !(pend_valid && pend.seq == storm_seq) && !(driving && driven.seq == storm_seq)) begin
            rob[position].hold = HOLD_NONE;
            storm_holding = 1'b0;
          end else if (position < 0) begin
            storm_holding = 1'b0;
          end
        end
        if (tb_cycle < storm_until && !pend_valid && !driving && tb_cycle > last_redirect_cycle &&
            rob.size() != 0 && (rob[$].hold == HOLD_NONE || (storm_holding && rob[$].seq == storm_seq))) begin
          pending_t request;
          step_t step;
          bit [63:0] true_next;
          step = trace_steps[rob[$].step];
          true_next = trace_steps[rob[$].step+1].pc;
          request =
              make_pending(CAUSE_MISPREDICT, rob[$], true_next + 64'd64, rob[$].step + 1, 1'b0);
          request.redirect.br_type =
              br_type_of(step.rvc ? {16'h0, step.insn[15:0]} : step.insn, step.rvc);
          request.redirect.br_taken = 1'b1;
          request.spurious = 1'b1;
          request.storm = 1'b1;
          request.true_target = true_next;
          request.fall_through = rob[$].pc + size_of(rob[$].rvc);
          present_redirect(request);
          storm_holding = 1'b1;
          storm_seq = rob[$].seq;
        end
      end

      // Exception at the oldest delivered instruction into the loop
      if (loop_exceptions < loop_exception_count && loop_known && started && !ending && !pend_valid && !driving &&
          cursor >= loop_warm_step && tb_cycle >= loop_exception_at && rob.size() != 0 && rob[0].hold == HOLD_NONE) begin
        pending_t request;
        if (loop_exception(1'b0, request)) begin
          rob[0].hold = HOLD_AT;
          pend = request;
          pend.need_head = 1'b1;
          pend_valid = 1'b1;
        end
      end

      // Probe storm
      if (probe_sequences < probe_storms && loop_known && started && !ending) begin
        case (probe_state)
          PROBE_IDLE: begin
            if (tb_cycle >= probe_next_at && rob.size() != 0 && rob[0].step >= loop_warm_step) begin
              probe_state = PROBE_FILL;
              probe_fill  = random_range(PROBE_FILL_MIN, PROBE_FILL_MAX);
            end
          end
          PROBE_FILL: begin
            // The last instruction's refetch waits for it to be the oldest
            if (pend_valid && pend.need_head) begin
              probe_state = PROBE_IDLE;
            end else if (!pend_valid && !driving && rob.size() >= probe_fill) begin
              probe_line = loop_last_line + LINE_ADDR_W'(random_range(1, PROBE_OUTSIDE_LINES));
              store_inv_lines.push_back(probe_line);
              probe_state = PROBE_INV;
            end
          end
          // The first refetch is taken 1 to 3 cycles after the invalidation
          PROBE_INV: begin
            if (lth_tb_top.l2_ifu_inv_valid && ifu_l2_inv_ready && lth_tb_top.l2_ifu_inv_line == probe_line) begin
              probe_inv_cycle = tb_cycle;
              probe_refetch_from = tb_cycle + random_range(0, 2);
              probe_refetches_left = random_range(PROBE_REFETCH_MIN, PROBE_REFETCH_MAX);
              // With a window the exception is taken a set number of cycles
              // after the invalidation, behind as many refetches as fit
              if (probe_after_max != 0) begin
                probe_exception_at   = tb_cycle + random_range(probe_after_min, probe_after_max);
                probe_refetch_from   = tb_cycle;
                probe_refetches_left = int'(probe_exception_at - tb_cycle) / 2;
                if (probe_refetches_left == 0) probe_refetches_left = 1;
              end
              probe_position = rob.size();
              probe_state = PROBE_REFETCH;
              cover_hit("probe_storm");
            end
          end
          default: ;
        endcase

        // Refetches taken every other cycle, and the closing exception one
        // or two cycles after the last of them
        if (probe_state == PROBE_REFETCH && tb_cycle >= probe_refetch_from && !pend_valid && !driving &&
            tb_cycle > last_redirect_cycle) begin
          int unsigned span;
          span = probe_position - probe_refetches_left;
          probe_position = probe_position - random_range(1, span < 3 ? span : 3);
          present_redirect(make_pending(
                           CAUSE_REFETCH,
                           rob[probe_position],
                           rob[probe_position].pc,
                           rob[probe_position].step,
                           1'b1
                           ));
          probe_refetches_left--;
          if (probe_after_max != 0 && tb_cycle + 4 > probe_exception_at) probe_refetches_left = 0;
          if (probe_refetches_left == 0) begin
            probe_state = PROBE_EXCEPTION;
            probe_exception_gap = random_range(1, 2);
          end
        end else if (probe_state == PROBE_EXCEPTION && !pend_valid && !driving &&
                     tb_cycle + 1 >= (probe_after_max != 0 ? probe_exception_at :
                                      last_redirect_cycle + probe_exception_gap)) begin
          pending_t request;
          bit found;
          found = loop_exception(1'b1, request);
          if (found) begin
            request.probe_final = 1'b1;
            cover_hit("probe_storm_exception");
          end else begin
            found = loop_exception(1'b0, request);
          end
          if (found) present_redirect(request);
          else tb_error("back end: no pass of the loop left for the exception after a probe storm");
          probe_sequences++;
          probe_state   = PROBE_IDLE;
          probe_next_at = tb_cycle + random_range(PROBE_GAP_MIN, PROBE_GAP_MAX);
        end
      end

      // Fill storm
      if (fill_sequences < fill_storms && loop_known && started && !ending) begin
        case (fill_state)
          FILL_IDLE: begin
            if (tb_cycle >= fill_next_at && rob.size() != 0 && rob[0].step >= loop_warm_step) begin
              fill_state = FILL_HOLD;
              fill_held  = random_range(FILL_HELD_MIN, FILL_HELD_MAX);
            end
          end
          FILL_HOLD: begin
            if (pend_valid && pend.need_head) begin
              fill_state = FILL_IDLE;
            end else if (!pend_valid && !driving && rob.size() >= fill_held) begin
              fill_state   = FILL_STORM;
              fill_until   = tb_cycle + random_range(FILL_STORM_MIN, FILL_STORM_MAX);
              fill_next_at = tb_cycle;
              cover_hit("fill_storm");
            end
          end
          default: ;
        endcase

        // Mispredicts of the oldest delivered instruction into the cold code,
        // then the exception at it into a loop line in the I-cache
        if (fill_state == FILL_STORM && !pend_valid && !driving && tb_cycle >= fill_next_at) begin
          pending_t request;
          step_t step;
          bit found;
          if (tb_cycle < fill_until) begin
            step = trace_steps[rob[0].step];
            request = make_pending(CAUSE_MISPREDICT, rob[0], cold_target(), rob[0].step + 1, 1'b0);
            request.redirect.br_type =
                br_type_of(step.rvc ? {16'h0, step.insn[15:0]} : step.insn, step.rvc);
            request.redirect.br_taken = 1'b1;
            request.fill_storm = 1'b1;
            present_redirect(request);
            fill_next_at = tb_cycle + random_range(FILL_GAP_MIN, FILL_GAP_MAX);
          end else begin
            found = fill_storm_exception(1'b1, request);
            if (found) begin
              request.fill_aimed = 1'b1;
              cover_hit("fill_storm_exception_aimed");
            end else begin
              found = fill_storm_exception(1'b0, request);
            end
            if (found) begin
              request.fill_final = 1'b1;
              cover_hit("fill_storm_exception");
            end else begin
              found = loop_exception(1'b0, request);
            end
            if (found) present_redirect(request);
            else
              tb_error("back end: no pass of the loop left for the exception after a fill storm");
            fill_sequences++;
            fill_state   = FILL_IDLE;
            fill_next_at = tb_cycle + random_range(PROBE_GAP_MIN, PROBE_GAP_MAX);
          end
        end
      end

      // Injected interrupts and refetches
      if (started && !ending && !pend_valid && !driving && rob.size() != 0) begin
        if (chance_permille(interrupt_permille) && rob[0].hold == HOLD_NONE
            && (!interrupt_at_pc || rob[0].pc == interrupt_pc)) begin
          rob[0].hold = HOLD_AT;
          pend = make_pending(CAUSE_EXCEPTION, rob[0], rob[0].pc, rob[0].step, 1'b1);
          pend.need_head = 1'b1;
          pend_valid = 1'b1;
          cover_hit("interrupt_injected");
        end else if (chance_permille(refetch_permille)) begin
          int unsigned pick;
          pick = $urandom % rob.size();
          // Block starts are what the micro-op cache holds lines for
          if (refetch_block_start) begin
            for (int i = 0; i < rob.size(); i++) begin
              if (rob[(pick+i)%rob.size()].offset == 0) begin
                pick = (pick + i) % rob.size();
                break;
              end
            end
          end
          if (rob[pick].hold == HOLD_NONE) begin
            rob[pick].hold = HOLD_AT;
            pend = make_pending(CAUSE_REFETCH, rob[pick], rob[pick].pc, rob[pick].step, 1'b1);
            pend_valid = 1'b1;
            cover_hit("refetch_injected");
          end
        end
      end

      // FTQ commit, oldest block once its last surviving micro-op committed
      if (!commit_driving && blocks.size() != 0 && blocks[0].closed && blocks[0].live == 0
          && !chance(
              ftq_commit_stall_pct
          )) begin
        if (blocks[0].committed != 0) begin
          if (verbose) tb_info($sformatf("back end: commit block %0d", blocks[0].idx));
          be_ifu_commit_valid   <= 1'b1;
          be_ifu_commit_ftq_idx <= blocks[0].idx;
          commit_driving = 1'b1;
          if (driving) cover_hit("commit_with_redirect");
        end
        void'(blocks.pop_front());
      end

      // Directed poison on the correct path: a line the program used lately
      // and will use again is invalidated, and its next fill poisoned
      if (started && !ending && cursor >= poison_refill_next && cover_get(
              "poison_fault_on_correct_path"
          ) < poison_refill) begin
        int target;
        target = poison_refill_target(cursor);
        if (target >= 0) begin
          bit [PA_W-1:0] paddr;
          bit ok;
          paddr = fetch_paddr(trace_steps[target].pc, step_ctx(target), ok);
          store_inv_lines.push_back(paddr[PA_W-1:LINE_OFFSET_W]);
          poison_next_fill[paddr[PA_W-1:LINE_OFFSET_W]] = '1;
          cover_hit("poison_refill_requested");
        end
        poison_refill_next = cursor + POISON_LURE_SPACING;
      end

      // An FTQ start or prediction error soon after a pair, in its entry or
      // the next one, whose restart uses the PC the queue kept from the
      // second redirect
`ifndef LTH_TB_PORTS_ONLY
      if (lth_tb_top.u_dut.all_ras_err_valid[ARRAY_FTQ] && pair_taken_cycle != 0 &&
          tb_cycle - pair_taken_cycle <= PAIR_ERROR_WINDOW) begin
        lth_err_report_t report;
        report = lth_tb_top.u_dut.all_ras_err[ARRAY_FTQ];
        if (!report.location[9] && (report.location[FTQ_IDX_W-1:0] == pair_idx ||
                                    report.location[FTQ_IDX_W-1:0] == FTQ_IDX_W'(pair_idx + 1'b1)))
          cover_hit("ftq_error_after_redirect_pair");
      end
`endif

      backend_cursor = cursor;
      l2tlb_hold = sfence_waiting || tb_cycle < hold_until;
      l2tlb_hold_lure = lure_active || tb_cycle < stale_hold_until;
      l2tlb_lure_vpn = lure_vpn;
      if (started && tb_cycle >= idle_until && !lth_tb_top.u_apb.recovery_open &&
          chance_permille(idle_permille)) begin
        idle_until = tb_cycle + idle_cycles;
        cover_hit("rename_idle_window");
      end
      rename_ifu_ready <= chance(rename_ready_pct) && tb_cycle >= idle_until;
      done <= ending && blocks.size() == 0 && !commit_driving && !driving;
    end
  end

endmodule
