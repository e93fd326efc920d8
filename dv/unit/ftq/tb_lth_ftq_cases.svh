// Directed cases of tb_lth_ftq, included in the module body

localparam int INST_BYTES = 4;
localparam int CASE_TIMEOUT = 150;

// Expected update of an entry that survives its redirect
typedef struct {
  lth_ftq_ptr_t ptr;
  logic [VA_W-1:0] start_va;
  lth_block_pred_t pred;
  bit mispredict;
  logic [BLOCK_OFFSET_W-1:0] mispredict_offset;
} expected_update_t;

string case_name;
int case_errors_at_start;
int reset_cycle;
int full_stall_cycles;

task automatic case_start(string name);
  case_name = name;
  case_errors_at_start = model.errors;
  directed_mode = 1;
  directed_ready = 1;
  directed_commit = 0;
  illegal_commit = 0;
  full_stall_cycles = 0;
endtask

task automatic case_end();
  int errors;
  errors = model.errors - case_errors_at_start;
  if (errors == 0) begin
    $display("CASE %s pass", case_name);
  end else begin
    $display("CASE %s FAIL %0d errors", case_name, errors);
  end
endtask

function automatic void expect_that(bit condition, string what);
  if (!condition) begin
    model.fail($sformatf("%s: %s", case_name, what));
  end
endfunction

// Legal M-mode target, far enough below bit 47 that sequential blocks
// stay legal
function automatic logic [XLEN-1:0] bare_target();
  logic [XLEN-1:0] va;
  va = {17'h0, 15'($urandom()), $urandom()};
  va[0] = 1'b0;
  return va;
endfunction

function automatic lth_redirect_t make_redirect(lth_cause_e cause, int seq, int offset, bit rvc,
                                                logic [XLEN-1:0] target);
  lth_redirect_t redirect;
  redirect = '0;
  redirect.cause = cause;
  redirect.ftq_idx = model.ptr_of(seq).idx;
  redirect.offset = BLOCK_OFFSET_W'(offset);
  redirect.rvc = rvc;
  redirect.target = target;
  redirect.ctx = model.ctx;
  return redirect;
endfunction

function automatic lth_block_pred_t fallthrough_pred(logic [VA_W-1:0] start_va);
  lth_block_pred_t pred;
  pred.end_offset = BLOCK_OFFSET_W'(BLOCK_WINDOW_BYTES);
  pred.taken = 1'b0;
  pred.br_type = BR_NONE;
  pred.next_va = start_va + VA_W'(BLOCK_WINDOW_BYTES);
  return pred;
endfunction

function automatic lth_block_pred_t jump_pred(int end_offset, logic [XLEN-1:0] target);
  lth_block_pred_t pred;
  pred.end_offset = BLOCK_OFFSET_W'(end_offset);
  pred.taken = 1'b1;
  pred.br_type = BR_JAL;
  pred.next_va = target[VA_W-1:0];
  return pred;
endfunction

// Inputs of a cycle in which the case drives nothing special. A redirect
// refused by ready is held; the head is committed once delivered when
// directed_commit is set.
task automatic quiet_stimulus();
  icache_ftq_req_ready_f0 = directed_ready;
  icache_ftq_prefetch_ready = chance(500);
  drive_injection(0);
  uq_recovery_restart_valid = 1'b0;
  uq_recovery_restart_pos = '0;
  uq_recovery_restart_va_valid = 1'b0;
  uq_recovery_restart_va = '0;
  for (int k = 0; k < RENAME_WIDTH; k++) begin
    uq_ftq_addr_idx_q[k] = FTQ_IDX_W'($urandom());
  end
  be_ifu_redirect_valid = redirect_hold;
  be_ifu_redirect = redirect_hold ? held_redirect : '0;
  be_ifu_commit_valid = 1'b0;
  be_ifu_commit_ftq_idx = model.ptr_of(model.head).idx;
  if (directed_commit && complete(model.head) && (model.ent[model.head].exc == EXC_NONE)) begin
    be_ifu_commit_valid = 1'b1;
  end
  drive_predictor_answers();
  drive_predecode();
endtask

// The case drives its inputs after step_begin and looks at the outputs
// of the cycle after step_end
task automatic step_begin();
  @(posedge clk);
  #(CASE_DELAY);
endtask

task automatic step_end();
  #(CHECK_DELAY - CASE_DELAY);
endtask

// Allocation may stall only when every entry is live. An entry is live
// from its allocation until its update has been emitted, because the
// update is read out of it.
function automatic void check_allocation_stall();
  if (model.gen_running && pred_fag_init_done && !fag_ftq_alloc_valid_p0) begin
    int live;
    live = model.tail - model.head + updates.size();
    if (live < FTQ_DEPTH) begin
      model.fail($sformatf("%s: allocation stalled with %0d live entries", case_name, live));
    end else begin
      full_stall_cycles++;
    end
  end
endfunction

task automatic idle(int cycles);
  repeat (cycles) begin
    step_begin();
    step_end();
  end
endtask

// Reset, then a refetch redirect to target in the first cycle after it,
// held until ready. With with_commit a commit of index 0 is presented
// in the same cycle.
task automatic directed_reset(logic [XLEN-1:0] target, bit with_commit);
  engine_on = 0;
  @(posedge clk);
  #2;
  rst_n = 1'b0;
  clear_inputs();
  repeat (3) begin
    @(posedge clk);
    #1;
    cycle++;
    check_reset_outputs();
  end
  @(posedge clk);
  #1;
  cycle++;
  reset_test_state();
  init_wait = 0;
  pred_fag_init_done = 1'b1;
  alloc_log.delete();
  fetch_log.delete();
  update_log.delete();
  rst_n = 1'b1;
  reset_cycle = cycle;
  held_redirect = make_redirect(CAUSE_REFETCH, 0, 0, 1'b0, target);
  redirect_hold = 1;
  be_ifu_redirect_valid = 1'b1;
  be_ifu_redirect = held_redirect;
  if (with_commit) begin
    be_ifu_commit_valid   = 1'b1;
    be_ifu_commit_ftq_idx = '0;
  end
  #1;
  expect_that(!ifu_be_redirect_ready && !ifu_be_commit_ready,
              "ready high in the first cycle after reset");
  engine_on = 1;
endtask

// Run until the head entry is delivered up to at least min_end
task automatic wait_head_delivered(int min_end, output bit reached);
  reached = 0;
  for (int i = 0; (i < CASE_TIMEOUT) && !reached; i++) begin
    step_begin();
    step_end();
    reached = model.held(model.head) && (model.ent[model.head].delivered_end >= min_end);
  end
  expect_that(reached, "setup: the oldest block was never delivered");
endtask

// Commit in order until the update of last_seq has been emitted
task automatic drain_through(int last_seq, output bit reached);
  lth_ftq_ptr_t last_ptr;
  last_ptr = model.ptr_of(last_seq);
  reached = 0;
  directed_commit = 1;
  for (int i = 0; (i < CASE_TIMEOUT) && !reached; i++) begin
    step_begin();
    step_end();
    foreach (update_log[u]) begin
      if (update_log[u].info.ptr == last_ptr) reached = 1;
    end
  end
  directed_commit = 0;
  expect_that(reached, $sformatf("update of entry %0d never emitted", last_seq));
endtask

function automatic void check_update(lth_pred_update_t update, expected_update_t exp, string what);
  expect_that(update.info.ptr == exp.ptr, $sformatf(
              "%s: update names entry %0h, expected %0h", what, update.info.ptr, exp.ptr));
  expect_that(update.start_va == exp.start_va, $sformatf(
              "%s: update start %0h, expected %0h", what, update.start_va, exp.start_va));
  expect_that(update.pred == exp.pred, $sformatf(
              "%s: update prediction %0h, expected %0h", what, update.pred, exp.pred));
  expect_that(
      (update.mispredict == exp.mispredict) &&
                (!exp.mispredict || (update.mispredict_offset == exp.mispredict_offset)),
      $sformatf(
      "%s: update mispredict %0b/%0d, expected %0b/%0d",
      what,
      update.mispredict,
      update.mispredict_offset,
      exp.mispredict,
      exp.mispredict_offset
      ));
endfunction

// The update log from the first update of entry exp[0] on must match exp
function automatic void check_update_sequence(expected_update_t exp[$]);
  int first;
  first = -1;
  foreach (update_log[u]) begin
    if ((first < 0) && (update_log[u].info.ptr == exp[0].ptr)) first = u;
  end
  if (first < 0) begin
    expect_that(0, "no update of the first expected entry");
    return;
  end
  foreach (exp[e]) begin
    if ((first + e) >= update_log.size()) begin
      expect_that(0, $sformatf("update %0d of %0d missing", e, exp.size()));
      return;
    end
    check_update(update_log[first+e], exp[e], $sformatf("update %0d", e));
  end
endfunction

// A micro-op queue restart and a p2 override of a younger entry in one
// cycle: delivery rewinds to the restart position, and the override
// still rewrites its entry, drops what is younger and restarts p0
task automatic case_restart_with_override();
  logic [XLEN-1:0] start;
  logic [XLEN-1:0] override_target;
  lth_block_pred_t override_pred;
  int first_seq;
  int restart_seq;
  int override_seq;
  int action_cycle;
  int fetch_mark;
  int alloc_mark;
  bit reached;
  expected_update_t exp[$];
  fetch_record_t fired[$];

  case_start("queue_restart_with_p2_override");
  start = bare_target();
  override_target = bare_target();
  override_pred = jump_pred(16, override_target);
  directed_reset(start, 0);
  first_seq = model.head;
  restart_seq = first_seq + 1;
  override_seq = first_seq + 3;

  // Wait for the fourth block to reach p2
  reached = 0;
  for (int i = 0; (i < CASE_TIMEOUT) && !reached; i++) begin
    request_t req2;
    step_begin();
    req2 = requests[(cycle+2)%4];
    if (req2.valid && (req2.seq == override_seq) && model.alive(req2.seq, req2.uid)) begin
      reached = 1;
      expect_that(model.fetch_seq > restart_seq, "setup: the restart entry was not fetched yet");
      pred_fag_resp_valid_p2 = 1'b1;
      pred_fag_resp_p2.hit = 1'b1;
      pred_fag_resp_p2.pred = override_pred;
      uq_recovery_restart_valid = 1'b1;
      uq_recovery_restart_pos.ptr = model.ptr_of(restart_seq);
      uq_recovery_restart_pos.offset = BLOCK_OFFSET_W'(12);
      uq_seq = restart_seq;
      action_cycle = cycle;
    end
    step_end();
  end
  expect_that(reached, "setup: the fourth block never reached p2");
  if (!reached) begin
    case_end();
    return;
  end
  expect_that(fag_recovery_override_valid && (fag_recovery_override.ptr == model.ptr_of(override_seq
              )) && (fag_recovery_override.pred == override_pred),
              "p2 override not raised for the fourth block");
  fetch_mark = fetch_log.size();
  alloc_mark = alloc_log.size();

  // The restart is broadcast: it covers the override's squash point
  step_begin();
  expect_that(
      recovery_all_squash_valid && recovery_all_squash.delivery_only &&
                (recovery_all_squash.pos.ptr == model.ptr_of(
      restart_seq)) && (recovery_all_squash.pos.offset == BLOCK_OFFSET_W'(12)), $sformatf(
      "squash %0h, expected the restart at entry %0d offset 12", recovery_all_squash, restart_seq));
  step_end();

  // The override's entry in the address table
  step_begin();
  uq_ftq_addr_idx_q[0] = model.ptr_of(override_seq).idx;
  step_end();
  expect_that(
      (ftq_uq_addr_q[0].start_va == start[VA_W-1:0] + VA_W'(3 * BLOCK_WINDOW_BYTES)) &&
                ftq_uq_addr_q[0].taken && (ftq_uq_addr_q[0].next_va == override_target[VA_W-1:0]),
      $sformatf("address table of the override entry %0h", ftq_uq_addr_q[0]));
  idle(12);

  // p0 restarts at the override target behind the override entry
  expect_that((alloc_log.size() > alloc_mark) && (alloc_log[alloc_mark].ptr == model.ptr_of(
              override_seq + 1
              )) && (alloc_log[alloc_mark].start_va == override_target[VA_W-1:0]) &&
                  (alloc_log[alloc_mark].cycle <= action_cycle + 3),
              "p0 did not restart at the override target behind its entry");
  if (alloc_log.size() > alloc_mark) begin
    $display("NOTE %s: p0 restarted %0d cycles after the override", case_name,
             alloc_log[alloc_mark].cycle - action_cycle);
  end

  // Delivery from the restart position, then the blocks behind it
  for (int f = fetch_mark; f < fetch_log.size(); f++) begin
    if (fetch_log[f].fired) fired.push_back(fetch_log[f]);
  end
  expect_that(fired.size() >= 4, "fewer than four fetches after the restart");
  if (fired.size() >= 4) begin
    expect_that((fired[0].req.ptr == model.ptr_of(restart_seq
                )) && (fired[0].req.begin_offset == BLOCK_OFFSET_W'(12)) &&
                    (fired[0].req.start_va == start[VA_W-1:0] + VA_W'(BLOCK_WINDOW_BYTES)) &&
                    (fired[0].req.pred == fallthrough_pred(
                fired[0].req.start_va)), $sformatf(
                "first fetch after the restart %0h, expected entry %0d from offset 12",
                fired[0].req,
                restart_seq
                ));
    expect_that((fired[1].req.ptr == model.ptr_of(restart_seq + 1
                )) && (fired[1].req.begin_offset == '0), $sformatf(
                "second fetch after the restart %0h", fired[1].req));
    expect_that((fired[2].req.ptr == model.ptr_of(override_seq
                )) && (fired[2].req.begin_offset == '0) && (fired[2].req.pred == override_pred),
                $sformatf(
                "third fetch after the restart %0h, expected the override entry", fired[2].req));
    expect_that(
        (fired[3].req.ptr == model.ptr_of(override_seq + 1
        )) && (fired[3].req.start_va == override_target[VA_W-1:0]), $sformatf(
        "fourth fetch after the restart %0h, expected the override target block", fired[3].req));
  end

  // Updates keep the restarted entries and carry the override
  drain_through(override_seq, reached);
  for (int s = first_seq; s <= override_seq; s++) begin
    expected_update_t item;
    item.ptr = model.ptr_of(s);
    item.start_va = start[VA_W-1:0] + VA_W'((s - first_seq) * BLOCK_WINDOW_BYTES);
    item.pred = (s == override_seq) ? override_pred : fallthrough_pred(item.start_va);
    item.mispredict = 0;
    item.mispredict_offset = '0;
    exp.push_back(item);
  end
  if (reached) check_update_sequence(exp);
  case_end();
endtask

// Commit of truncated entries, 40 in a row. Each block is the first after
// a redirect and the head; the FTQ fills behind it before it is cut.
//   kind 0: exception at the 4th of 8 instructions, the first three
//           committed: the entry ends at 12 and is committed
//   kind 1: fence.i at offset 0: the entry ends at 4 and is committed
//   kind 2: exception at offset 0: the entry is dropped and its index
//           goes to the next block
task automatic case_truncated_commits();
  logic [XLEN-1:0] target;
  int kind_count[3];
  expected_update_t exp[$];
  logic [VA_W-1:0] dropped_start[$];
  bit reached;

  case_start("truncated_entry_commits");
  target = bare_target();
  directed_reset(target, 0);
  kind_count = '{0, 0, 0};

  for (int n = 0; n < 40; n++) begin
    int kind;
    int x_seq;
    int point;
    int delay;
    int full_cycles;
    logic [VA_W-1:0] x_start;
    logic [XLEN-1:0] next_target;
    lth_redirect_t redirect;

    kind = (n < 9) ? (n % 3) : int'(pick(3));
    kind_count[kind]++;
    x_seq = model.head;

    // The block is delivered and the queue has been full for two cycles
    reached = 0;
    full_cycles = 0;
    for (int i = 0; (i < CASE_TIMEOUT) && !reached; i++) begin
      step_begin();
      step_end();
      full_cycles = (!fag_ftq_alloc_valid_p0 && model.gen_running) ? full_cycles + 1 : 0;
      reached = complete(x_seq) && (full_cycles >= 2);
    end
    expect_that(reached && model.held(x_seq) && (x_seq == model.head), $sformatf(
                "setup: block %0d not delivered with a full queue behind it", n));
    if (!reached) break;
    x_start = model.ent[x_seq].start_va;
    expect_that(model.ent[x_seq].pred == fallthrough_pred(x_start), $sformatf(
                "setup: block %0d is not the 8-instruction p0 guess", n));

    // Redirect, and the commit in the same cycle or up to three later
    next_target = bare_target();
    case (kind)
      0: begin
        redirect = make_redirect(CAUSE_EXCEPTION, x_seq, 3 * INST_BYTES, 1'b0, next_target);
        point = 3 * INST_BYTES;
      end
      1: begin
        redirect = make_redirect(CAUSE_FENCE_I, x_seq, 0, 1'b0, next_target);
        point = INST_BYTES;
      end
      default: begin
        redirect = make_redirect(CAUSE_EXCEPTION, x_seq, 0, 1'b0, next_target);
        point = 0;
      end
    endcase
    delay = (kind == 2) ? -1 : int'(pick(4));

    step_begin();
    be_ifu_redirect_valid = 1'b1;
    be_ifu_redirect = redirect;
    if (delay == 0) be_ifu_commit_valid = 1'b1;
    step_end();

    step_begin();
    expect_that(
        recovery_all_squash_valid && !recovery_all_squash.delivery_only &&
                  (recovery_all_squash.pos.ptr == model.ptr_of(
        x_seq)) && (int'(recovery_all_squash.pos.offset) == point), $sformatf(
        "block %0d: squash %0h, expected entry %0d offset %0d", n, recovery_all_squash, x_seq, point
        ));
    expect_that(recovery_icache_fencei_valid == (kind == 1), $sformatf(
                "block %0d: fence.i pulse %0b", n, recovery_icache_fencei_valid));
    if (delay == 1) be_ifu_commit_valid = 1'b1;
    step_end();
    expect_that(fag_ftq_alloc_valid_p0 && (ftq_fag_alloc_ptr == model.ptr_of(
                (point == 0) ? x_seq : x_seq + 1
                )) && (fag_ftq_alloc_p0.start_va == next_target[VA_W-1:0]), $sformatf(
                "block %0d: next block written at %0h, expected entry %0d",
                n,
                ftq_fag_alloc_ptr,
                (point == 0) ? x_seq : x_seq + 1
                ));

    for (int d = 2; d <= delay; d++) begin
      step_begin();
      if (d == delay) be_ifu_commit_valid = 1'b1;
      step_end();
    end

    if (kind == 2) begin
      dropped_start.push_back(x_start);
    end else begin
      expected_update_t item;
      item.ptr = model.ptr_of(x_seq);
      item.start_va = x_start;
      item.pred = fallthrough_pred(x_start);
      item.pred.end_offset = BLOCK_OFFSET_W'(point);
      item.mispredict = 0;
      item.mispredict_offset = '0;
      exp.push_back(item);
    end
  end
  idle(UPDATE_DEADLINE);

  // Each surviving entry was updated exactly once, in order, and no
  // dropped entry was
  expect_that(update_log.size() == exp.size(), $sformatf(
              "%0d updates, expected %0d", update_log.size(), exp.size()));
  foreach (update_log[u]) begin
    if (u < exp.size()) check_update(update_log[u], exp[u], $sformatf("update %0d", u));
    foreach (dropped_start[k]) begin
      expect_that(update_log[u].start_va != dropped_start[k], $sformatf(
                  "update %0d is of a dropped entry", u));
    end
  end
  expect_that(full_stall_cycles > 0, "allocation never stalled, so the leak check never ran");
  expect_that((kind_count[0] > 0) && (kind_count[1] > 0) && (kind_count[2] > 0),
              "not every kind of truncation ran");
  $display("NOTE %s: kinds %0d/%0d/%0d, %0d updates, %0d stall cycles at full", case_name,
           kind_count[0], kind_count[1], kind_count[2], update_log.size(), full_stall_cycles);
  case_end();
endtask

// A p2 override of the first block after a redirect, which p0 guessed to
// end at 32 and p2 finds taken at the instruction ending at 8. The squash
// point is (entry, 8): the entry keeps its first bytes and is not fetched
// again. With ready_late the I-cache refuses the block until after the
// override, so it is fetched once, already cut.
task automatic case_first_block_override(bit ready_late);
  logic [XLEN-1:0] target;
  logic [XLEN-1:0] override_target;
  lth_block_pred_t override_pred;
  lth_redirect_t redirect;
  int head_seq;
  int x_seq;
  int redirect_cycle;
  int x_fetches;
  int x_late_presentations;
  bit reached;

  case_start(ready_late ? "first_block_p2_override_late_ready" : "first_block_p2_override");
  directed_reset(bare_target(), 0);
  wait_head_delivered(8, reached);
  if (!reached) begin
    case_end();
    return;
  end
  head_seq = model.head;
  x_seq = head_seq + 1;
  target = bare_target();
  override_target = bare_target();
  override_pred = jump_pred(8, override_target);
  fetch_log.delete();

  // t: a mispredict at offset 4 of the head entry
  step_begin();
  redirect = make_redirect(CAUSE_MISPREDICT, head_seq, INST_BYTES, 1'b0, target);
  redirect.br_taken = 1'b1;
  redirect.br_type = BR_JAL;
  be_ifu_redirect_valid = 1'b1;
  be_ifu_redirect = redirect;
  redirect_cycle = cycle;
  step_end();

  // t+1: the first block is written and presented at f0
  step_begin();
  if (ready_late) icache_ftq_req_ready_f0 = 1'b0;
  step_end();
  expect_that(fag_ftq_alloc_valid_p0 && (ftq_fag_alloc_ptr == model.ptr_of(x_seq
              )) && (fag_ftq_alloc_p0.start_va == target[VA_W-1:0]),
              "first block not written at t+1");
  expect_that(
      ftq_icache_req_valid_f0 && (ftq_icache_req_f0.ptr == model.ptr_of(x_seq
      )) && (ftq_icache_req_f0.begin_offset == '0) && (ftq_icache_req_f0.pred == fallthrough_pred(
      target[VA_W-1:0])), $sformatf(
      "f0 at t+1 %0b %0h, expected the first block", ftq_icache_req_valid_f0, ftq_icache_req_f0));

  step_begin();
  if (ready_late) icache_ftq_req_ready_f0 = 1'b0;
  step_end();

  // t+3: p2 of the first block says taken at the instruction ending at 8
  step_begin();
  if (ready_late) icache_ftq_req_ready_f0 = 1'b0;
  expect_that(requests[(cycle+2)%4].valid && (requests[(cycle+2)%4].seq == x_seq),
              "first block not at p2 in t+3");
  pred_fag_resp_valid_p2 = 1'b1;
  pred_fag_resp_p2.hit   = 1'b1;
  pred_fag_resp_p2.pred  = override_pred;
  step_end();
  expect_that(fag_recovery_override_valid && (fag_recovery_override.ptr == model.ptr_of(x_seq
              )) && (fag_recovery_override.pred == override_pred),
              "override of the first block not raised at t+3");

  // t+4: squash at (entry, 8), p0 restarts behind the entry
  step_begin();
  if (ready_late) icache_ftq_req_ready_f0 = 1'b0;
  expect_that(
      recovery_all_squash_valid && !recovery_all_squash.delivery_only &&
                (recovery_all_squash.pos.ptr == model.ptr_of(
      x_seq)) && (recovery_all_squash.pos.offset == BLOCK_OFFSET_W'(8)), $sformatf(
      "squash %0h at t+4, expected entry %0d offset 8", recovery_all_squash, x_seq));
  step_end();
  expect_that(fag_ftq_alloc_valid_p0 && (ftq_fag_alloc_ptr == model.ptr_of(x_seq + 1
              )) && (fag_ftq_alloc_p0.start_va == override_target[VA_W-1:0]),
              "p0 did not restart at the override target in t+4");
  idle(12);

  // The first block is fetched exactly once
  x_fetches = 0;
  x_late_presentations = 0;
  foreach (fetch_log[f]) begin
    if (fetch_log[f].req.ptr == model.ptr_of(x_seq)) begin
      if (fetch_log[f].fired) begin
        x_fetches++;
        if (ready_late) begin
          expect_that(
              (fetch_log[f].cycle > redirect_cycle + 4) &&
                        (fetch_log[f].req.pred == override_pred) &&
                        (fetch_log[f].req.begin_offset == '0),
              $sformatf(
              "late fetch of the first block %0h in cycle t+%0d",
              fetch_log[f].req,
              fetch_log[f].cycle - redirect_cycle
              ));
        end
      end
      if (!ready_late && (fetch_log[f].cycle > redirect_cycle + 1)) x_late_presentations++;
    end
  end
  expect_that(x_fetches == 1, $sformatf("first block fetched %0d times", x_fetches));
  expect_that(x_late_presentations == 0, "first block presented again after its fetch");

  // Updates: the mispredicted entry and the overridden first block
  drain_through(x_seq, reached);
  if (reached) begin
    foreach (update_log[u]) begin
      if (update_log[u].info.ptr == model.ptr_of(head_seq)) begin
        expect_that(
            update_log[u].mispredict && (update_log[u].mispredict_offset ==
                      BLOCK_OFFSET_W'(INST_BYTES)) && (update_log[u].pred == jump_pred(
            2 * INST_BYTES, target)), $sformatf(
            "update of the mispredicted entry %0h", update_log[u]));
      end
      if (update_log[u].info.ptr == model.ptr_of(x_seq)) begin
        expect_that(
            (update_log[u].start_va == target[VA_W-1:0]) &&
                      (update_log[u].pred == override_pred) && !update_log[u].mispredict,
            $sformatf("update of the first block %0h", update_log[u]));
      end
    end
  end
  case_end();
endtask

// A redirect and a commit in the first cycle after reset, both held until
// ready. The queue is empty, so the commit names no entry: a back-end
// error. The model ignores it; the rest of the run must go on as if it
// had not been presented.
task automatic case_empty_commit();
  logic [XLEN-1:0] target;
  int taken_cycle;
  bit reached;

  case_start("empty_commit_after_reset");
  target = bare_target();
  directed_reset(target, 1);
  illegal_commit = 1;
  taken_cycle = -1;
  for (int i = 0; (i < 4) && (taken_cycle < 0); i++) begin
    step_begin();
    be_ifu_commit_valid   = 1'b1;
    be_ifu_commit_ftq_idx = '0;
    step_end();
    if (ifu_be_commit_ready) taken_cycle = cycle;
  end
  illegal_commit = 0;
  if (taken_cycle < 0) begin
    $display("NOTE %s: commit never taken", case_name);
  end else begin
    $display("NOTE %s: commit taken in cycle %0d after reset, %0d taken with no entry", case_name,
             taken_cycle - reset_cycle + 1, illegal_commits_taken);
  end

  // The redirect takes effect as usual
  step_begin();
  expect_that(recovery_all_squash_valid, "redirect not squashed");
  step_end();
  expect_that(fag_ftq_alloc_valid_p0 && (ftq_fag_alloc_ptr == model.ptr_of(0
              )) && (fag_ftq_alloc_p0.start_va == target[VA_W-1:0]) && ftq_icache_req_valid_f0,
              "first block not written and presented after the redirect");
  $display("NOTE %s: head index %0d after the first block was written", case_name,
           ftq_recovery_head.idx);

  // Normal traffic afterwards
  idle(20);
  drain_through(model.head + 8, reached);
  case_end();
endtask

task automatic run_directed_cases();
  case_restart_with_override();
  case_truncated_commits();
  case_first_block_override(1'b0);
  case_first_block_override(1'b1);
  run_parity_cases();
  engine_on = 0;
  directed_mode = 0;
endtask

// Parity cases. The register bank stand-in arms an injection and holds it
// until the FTQ's done; the model records which entry and group take it.

task automatic arm_injection(int bit_index);
  inject_cmd.arm = 1'b1;
  inject_cmd.array = ARRAY_FTQ;
  inject_cmd.bit_index = 10'(bit_index);
  inject_armed_cycles = 0;
endtask

// Run until the armed injection has completed
task automatic wait_injection_done(output bit done);
  int flips_before;
  flips_before = inject_flips;
  done = 0;
  for (int i = 0; (i < CASE_TIMEOUT) && !done; i++) begin
    step_begin();
    step_end();
    done = inject_flips > flips_before;
  end
  expect_that(done, "setup: the injection never took effect");
  idle(2);
endtask

function automatic bit uid_reported(int uid, int group);
  foreach (error_records[r]) begin
    if ((error_records[r].uid == uid) && error_records[r].reported && error_records[r].groups[group])
    begin
      return 1;
    end
  end
  return 0;
endfunction

// A flip in the address word of a block that waits in the queue (fetch is
// refused meanwhile) is found when fetch reads it: the block is never
// handed over, recovery squashes at (entry, 0) and p0 writes the entry again
// from the next address of the block before it
task automatic case_fetch_read_error(int group);
  logic [XLEN-1:0] start;
  int victim;
  int victim_uid;
  int restarts_before;
  bit done;
  bit refilled;

  case_start(group == 0 ? "fetch_read_error_start" : "fetch_read_error_prediction");
  start = bare_target();
  directed_reset(start, 0);
  directed_ready = 0;
  idle(6);
  arm_injection(group == 0 ? 5 : 60);
  wait_injection_done(done);
  if (!done) begin
    case_end();
    return;
  end
  victim = inject_last_seq;
  victim_uid = model.ent[victim].uid;
  expect_that(victim > model.head, "setup: the flip landed in the block at the fetch pointer");
  expect_that(model.addr_fails(victim) && (inject_last_group == group),
              "setup: the flip is not in the expected group");

  // The queue's address ports flag the failing entry, and only it
  step_begin();
  uq_ftq_addr_idx_q[0] = model.ptr_of(victim).idx;
  uq_ftq_addr_idx_q[1] = model.ptr_of(victim - 1).idx;
  step_end();
  expect_that(ftq_uq_addr_q[0].error && !ftq_uq_addr_q[1].error, $sformatf(
              "address port errors %0b and %0b, expected 1 and 0", ftq_uq_addr_q[0].error,
              ftq_uq_addr_q[1].error));
  alloc_log.delete();
  restarts_before = cover_read_restart;

  // Fetch runs up to the failing block, which is never handed over
  directed_ready = 1;
  refilled = 0;
  for (int i = 0; (i < CASE_TIMEOUT) && !refilled; i++) begin
    step_begin();
    step_end();
    foreach (alloc_log[a]) begin
      if (alloc_log[a].seq == victim) refilled = 1;
    end
  end
  expect_that(cover_read_restart == restarts_before + 1, $sformatf(
              "%0d read restarts, expected one", cover_read_restart - restarts_before));
  expect_that(refilled, "the failing entry was never written again");
  foreach (alloc_log[a]) begin
    if (alloc_log[a].seq == victim) begin
      expect_that((alloc_log[a].ptr == model.ptr_of(victim)) &&
                  (alloc_log[a].start_va == start[VA_W-1:0] + VA_W'(BLOCK_WINDOW_BYTES * victim)),
                  $sformatf("entry %0d written again at %0h", victim, alloc_log[a].start_va));
    end
  end
  idle(4);
  expect_that(uid_reported(victim_uid, group), "the error was not reported");
  case_end();
endtask

// A flip in the prediction of a block handed to fetch straight from p0.
// A queue restart in that block makes fetch read it again from offset 12,
// after its first micro-ops went to rename. The entry keeps them, takes a
// not-taken guess to the window end, is fetched again from 12, and
// prediction restarts at start + 32.
task automatic case_fetch_read_error_mid_block();
  logic [XLEN-1:0] start;
  logic [VA_W-1:0] victim_start;
  int victim;
  int victim_uid;
  int restarts_before;
  bit done;
  bit refilled;

  case_start("fetch_read_error_mid_block");
  start = bare_target();
  directed_reset(start, 0);
  idle(6);
  arm_injection(60);
  wait_injection_done(done);
  if (!done) begin
    case_end();
    return;
  end
  victim = inject_last_seq;
  victim_uid = model.ent[victim].uid;
  victim_start = model.ent[victim].start_va;
  expect_that(model.fetch_seq > victim, "setup: the failing block was not handed to fetch");
  alloc_log.delete();
  fetch_log.delete();
  restarts_before = cover_read_restart;

  step_begin();
  uq_recovery_restart_valid = 1'b1;
  uq_recovery_restart_pos.ptr = model.ptr_of(victim);
  uq_recovery_restart_pos.offset = BLOCK_OFFSET_W'(12);
  uq_seq = victim;
  step_end();

  // The restart is broadcast, and p0 restarts in the same cycle
  for (int i = 0; (i < CASE_TIMEOUT) && (cover_read_restart == restarts_before); i++) begin
    alloc_log.delete();
    step_begin();
    step_end();
  end
  refilled = alloc_log.size() > 0;
  idle(2);
  expect_that(cover_read_restart == restarts_before + 1, $sformatf(
              "%0d read restarts, expected one", cover_read_restart - restarts_before));
  expect_that(refilled && (alloc_log[0].seq == victim + 1) &&
              (alloc_log[0].start_va == victim_start + VA_W'(BLOCK_WINDOW_BYTES)),
              "prediction did not restart at start + 32 behind the failing entry");
  expect_that(model.held(victim) &&
              (model.ent[victim].pred.end_offset == BLOCK_OFFSET_W'(BLOCK_WINDOW_BYTES)) &&
              !model.ent[victim].pred_fail, "the failing entry does not end at 32");
  refilled = 0;
  foreach (fetch_log[f]) begin
    if (fetch_log[f].fired && (fetch_log[f].req.ptr == model.ptr_of(victim)) &&
        (fetch_log[f].req.begin_offset == BLOCK_OFFSET_W'(12))) begin
      refilled = 1;
    end
  end
  expect_that(refilled, "the rest of the failing entry was not fetched again from 12");
  idle(4);
  expect_that(uid_reported(victim_uid, 1), "the error was not reported");
  case_end();
endtask

// A flip in the checkpoint of a block, then a mispredict in that block: the
// restore carries the error flag, and the error is reported as a checkpoint
// error
task automatic case_checkpoint_error();
  logic [XLEN-1:0] target;
  lth_redirect_t redirect;
  int victim;
  int victim_uid;
  int errors_before;
  bit done;
  bit reached;

  case_start("checkpoint_error_restore");
  directed_reset(bare_target(), 0);
  idle(3);
  arm_injection(110 + 3);
  wait_injection_done(done);
  if (!done) begin
    case_end();
    return;
  end
  victim = inject_last_seq;
  victim_uid = model.ent[victim].uid;
  expect_that(model.ent[victim].ckpt_fail, "setup: the flip missed the checkpoint");
  reached = 0;
  for (int i = 0; (i < CASE_TIMEOUT) && !reached; i++) begin
    step_begin();
    step_end();
    reached = model.held(victim) && (model.ent[victim].delivered_end >= 8);
  end
  expect_that(reached, "setup: the block was never delivered");
  errors_before = cover_restore_error;
  target = bare_target();
  step_begin();
  redirect = make_redirect(CAUSE_MISPREDICT, victim, INST_BYTES, 1'b0, target);
  redirect.br_taken = 1'b1;
  redirect.br_type = BR_JAL;
  be_ifu_redirect_valid = 1'b1;
  be_ifu_redirect = redirect;
  step_end();
  idle(4);
  expect_that(cover_restore_error == errors_before + 1, "no restore with the error flag");
  expect_that(uid_reported(victim_uid, 2), "the error was not reported as a checkpoint error");
  case_end();
endtask

// A flip in the update metadata of a block: the block commits and sends no
// update, the next one does, and the error is reported
task automatic case_metadata_error();
  int victim;
  int victim_uid;
  int skips_before;
  bit done;
  bit reached;

  case_start("metadata_error_update");
  directed_reset(bare_target(), 0);
  idle(3);
  arm_injection(110 + 300);
  wait_injection_done(done);
  if (!done) begin
    case_end();
    return;
  end
  victim = inject_last_seq;
  victim_uid = model.ent[victim].uid;
  expect_that(model.ent[victim].meta_fail && !model.ent[victim].ckpt_fail,
              "setup: the flip is not in the metadata alone");
  skips_before = cover_update_skip;
  update_log.delete();
  drain_through(victim + 1, reached);
  foreach (update_log[u]) begin
    expect_that(update_log[u].info.ptr != model.ptr_of(victim), "update of the failing entry sent");
  end
  expect_that(cover_update_skip == skips_before + 1, "the update was not skipped");
  expect_that(uid_reported(victim_uid, 3), "the error was not reported as a metadata error");
  case_end();
endtask

// Arm held high long after the flip: exactly one word is flipped and done
// pulses once. Arm then falls and rises again for a second flip.
task automatic case_inject_once();
  int flips_before;
  int done_before;
  bit done;

  case_start("inject_once_per_arm");
  directed_reset(bare_target(), 0);
  directed_ready = 0;
  idle(3);
  flips_before = inject_flips;
  done_before = cover_inject_done;
  inject_hold = 1;
  arm_injection(110 + 200);
  wait_injection_done(done);
  idle(20);
  expect_that((inject_flips == flips_before + 1) && (cover_inject_done == done_before + 1),
              $sformatf("%0d flips and %0d done pulses while arm stayed high",
                        inject_flips - flips_before, cover_inject_done - done_before));
  inject_hold = 0;
  inject_cmd.arm = 1'b0;
  idle(2);
  arm_injection(110 + 201);
  wait_injection_done(done);
  expect_that((inject_flips == flips_before + 2) && (cover_inject_done == done_before + 2),
              "the second arm did not flip exactly one more word");
  directed_ready = 1;
  case_end();
endtask

task automatic run_parity_cases();
  case_fetch_read_error(0);
  case_fetch_read_error(1);
  case_fetch_read_error_mid_block();
  case_extend_after_start_error();
  case_rewind_after_start_error();
  case_rewind_queue_start(12);
  case_rewind_queue_start(0);
  case_checkpoint_error();
  case_metadata_error();
  case_inject_once();
  case_read_error_with_redirect();
  inject_cmd = '0;
endtask

// A flip in the start address of a block handed to fetch straight from p0,
// which p2 then extends past its old end. Fetch goes back into the entry at
// the old end: the second copy of the start rewrites the entry, the error is
// reported, and the rest of the block is fetched from start + 32.
task automatic case_extend_after_start_error();
  logic [VA_W-1:0] victim_start;
  lth_block_pred_t extend_pred;
  int victim;
  int victim_uid;
  int restarts_before;
  int flips_before;
  bit reached;
  bit refetched;

  case_start("extend_after_start_error");
  directed_reset(bare_target(), 0);
  idle(6);
  flips_before = inject_flips;
  arm_injection(7);

  // The flip lands at an allocation, and that block reaches p2 two cycles
  // later, where p2 extends it
  reached = 0;
  victim = -1;
  for (int i = 0; (i < CASE_TIMEOUT) && !reached; i++) begin
    request_t req2;
    step_begin();
    req2 = requests[(cycle+2)%4];
    if ((inject_flips > flips_before) && req2.valid && (req2.seq == inject_last_seq) &&
        model.alive(req2.seq, req2.uid)) begin
      reached = 1;
      victim = inject_last_seq;
      victim_uid = model.ent[victim].uid;
      victim_start = model.ent[victim].start_va;
      expect_that(model.ent[victim].start_fail, "setup: the flip missed the start address");
      expect_that(model.fetch_seq > victim, "setup: the block was not handed to fetch");
      extend_pred.end_offset = BLOCK_OFFSET_W'(BLOCK_WINDOW_BYTES + 2);
      extend_pred.taken = 1'b0;
      extend_pred.br_type = BR_NONE;
      extend_pred.next_va = victim_start + VA_W'(BLOCK_WINDOW_BYTES + 2);
      pred_fag_resp_valid_p2 = 1'b1;
      pred_fag_resp_p2.hit = 1'b1;
      pred_fag_resp_p2.pred = extend_pred;
      restarts_before = cover_read_restart;
      fetch_log.delete();
    end
    step_end();
  end
  expect_that(reached, "setup: the flipped block never reached p2");
  if (!reached) begin
    case_end();
    return;
  end
  idle(8);
  refetched = 0;
  foreach (fetch_log[f]) begin
    if (fetch_log[f].fired && (fetch_log[f].req.ptr == model.ptr_of(victim)) &&
        (fetch_log[f].req.begin_offset == BLOCK_OFFSET_W'(BLOCK_WINDOW_BYTES))) begin
      refetched = 1;
      expect_that(fetch_log[f].req.start_va == victim_start, $sformatf(
                  "refetch of the extended block with start %0h, expected %0h",
                  fetch_log[f].req.start_va, victim_start));
    end
  end
  expect_that(refetched, "the extended block was not fetched again from its old end");
  expect_that(cover_read_restart == restarts_before, "a read restart was raised");
  expect_that(uid_reported(victim_uid, 0), "the error was not reported");
  case_end();
endtask

// A fetch read error in the same cycle as a back-end redirect of an older
// instruction. The redirect wins and squashes the failing entry with
// everything younger, no read restart follows, the failing entry is never
// handed to fetch, and the error is still reported.
task automatic case_read_error_with_redirect();
  logic [XLEN-1:0] target;
  lth_redirect_t redirect;
  int victim;
  int victim_uid;
  int restarts_before;
  int together_before;
  bit done;
  bit reached;

  case_start("read_error_with_redirect");
  directed_reset(bare_target(), 0);
  idle(10);
  directed_ready = 0;
  idle(2);
  arm_injection(60);
  wait_injection_done(done);
  if (!done) begin
    case_end();
    return;
  end
  victim = inject_last_seq;
  victim_uid = model.ent[victim].uid;
  expect_that((model.fetch_seq < victim) && model.held(model.head) &&
              (model.ent[model.head].delivered_end >= 8),
              "setup: the failing block is not waiting behind a delivered head");
  restarts_before = cover_read_restart;
  together_before = cover_read_with_redirect;
  fetch_log.delete();
  alloc_log.delete();
  target = bare_target();

  reached = 0;
  for (int i = 0; (i < CASE_TIMEOUT) && !reached; i++) begin
    step_begin();
    icache_ftq_req_ready_f0 = 1'b1;
    if ((model.fetch_seq == victim) && !model.squash_now.valid) begin
      reached = 1;
      redirect = make_redirect(CAUSE_MISPREDICT, model.head, INST_BYTES, 1'b0, target);
      redirect.br_taken = 1'b1;
      redirect.br_type = BR_JAL;
      be_ifu_redirect_valid = 1'b1;
      be_ifu_redirect = redirect;
    end
    step_end();
  end
  expect_that(reached, "setup: fetch never reached the failing block");
  directed_ready = 1;
  alloc_log.delete();
  idle(6);
  expect_that(cover_read_with_redirect == together_before + 1,
              "the read error and the redirect did not meet in one cycle");
  expect_that(cover_read_restart == restarts_before, "a read restart followed the redirect");
  foreach (fetch_log[f]) begin
    expect_that(!(fetch_log[f].req.ptr == model.ptr_of(victim) && fetch_log[f].req.start_va !=
                  target[VA_W-1:0]), "the failing block was handed to fetch");
  end
  expect_that((alloc_log.size() > 0) && (alloc_log[0].start_va == target[VA_W-1:0]),
              "prediction did not restart at the redirect target");
  expect_that(uid_reported(victim_uid, 1), "the error was not reported");
  case_end();
endtask

// A flip in the start of a block handed to fetch straight from p0, found
// only when a queue restart rewinds into it long after its fetch. The entry
// is rewritten from the second copy and fetched again from offset 12 with no
// restart.
task automatic case_rewind_after_start_error();
  logic [VA_W-1:0] victim_start;
  int victim;
  int victim_uid;
  int restarts_before;
  bit done;
  bit refetched;

  case_start("rewind_after_start_error");
  directed_reset(bare_target(), 0);
  idle(6);
  arm_injection(7);
  wait_injection_done(done);
  if (!done) begin
    case_end();
    return;
  end
  victim = inject_last_seq;
  victim_uid = model.ent[victim].uid;
  victim_start = model.ent[victim].start_va;
  idle(14);
  expect_that(model.ent[victim].start_fail && (model.fetch_seq > victim + 10),
              "setup: the failing block is not 10 fetches behind");
  restarts_before = cover_read_restart;
  fetch_log.delete();

  step_begin();
  uq_recovery_restart_valid = 1'b1;
  uq_recovery_restart_pos.ptr = model.ptr_of(victim);
  uq_recovery_restart_pos.offset = BLOCK_OFFSET_W'(12);
  uq_seq = victim;
  step_end();
  idle(6);

  refetched = 0;
  foreach (fetch_log[f]) begin
    if (fetch_log[f].fired && (fetch_log[f].req.ptr == model.ptr_of(victim)) &&
        (fetch_log[f].req.begin_offset == BLOCK_OFFSET_W'(12))) begin
      refetched = 1;
      expect_that(fetch_log[f].req.start_va == victim_start, $sformatf(
                  "refetch with start %0h, expected %0h", fetch_log[f].req.start_va,
                  victim_start));
    end
  end
  expect_that(refetched, "the block was not fetched again from offset 12");
  expect_that(cover_read_restart == restarts_before, "a read restart was raised");
  expect_that(uid_reported(victim_uid, 0), "the error was not reported");
  case_end();
endtask

// Flips in the start of the first block after a redirect and in its second
// copy, found when a queue restart rewinds into it long after its fetch.
// Only the queue's next undelivered PC still says where the block starts.
// From offset 12 the entry is rewritten from that PC and fetched again with
// no restart. From offset 0 the entry is dropped by a read restart and
// prediction starts again at that PC.
task automatic case_rewind_queue_start(int offset);
  logic [VA_W-1:0] victim_start;
  int victim;
  int victim_uid;
  int restarts_before;
  bit done;
  bit refetched;
  bit refilled;

  case_start(offset == 0 ? "rewind_queue_start_at_entry" : "rewind_queue_start_mid_block");
  directed_reset(bare_target(), 0);
  arm_injection(7);
  wait_injection_done(done);
  if (!done) begin
    case_end();
    return;
  end
  victim = inject_last_seq;
  victim_uid = model.ent[victim].uid;
  victim_start = model.ent[victim].start_va;
  idle(14);
  expect_that((victim == 0) && !model.ent[victim].linked,
              "setup: the flip missed the first block after the redirect");
  expect_that(model.ent[victim].start_fail && (model.fetch_seq > victim + 10),
              "setup: the failing block is not 10 fetches behind");
  u_ftq.u_continue.backdoor_flip(victim % FTQ_DEPTH, 5);
  model.ent[victim].copy_fail = 1;
  restarts_before = cover_read_restart;
  fetch_log.delete();
  alloc_log.delete();

  step_begin();
  uq_recovery_restart_valid = 1'b1;
  uq_recovery_restart_pos.ptr = model.ptr_of(victim);
  uq_recovery_restart_pos.offset = BLOCK_OFFSET_W'(offset);
  uq_recovery_restart_va_valid = 1'b1;
  uq_recovery_restart_va = victim_start + VA_W'(offset);
  uq_seq = victim;
  step_end();
  idle(8);

  refetched = 0;
  foreach (fetch_log[f]) begin
    if (fetch_log[f].fired && (fetch_log[f].req.ptr == model.ptr_of(victim)) &&
        (fetch_log[f].req.begin_offset == BLOCK_OFFSET_W'(offset))) begin
      refetched = 1;
      expect_that(fetch_log[f].req.start_va == victim_start, $sformatf(
                  "refetch with start %0h, expected %0h", fetch_log[f].req.start_va,
                  victim_start));
    end
  end
  refilled = 0;
  foreach (alloc_log[a]) begin
    if ((alloc_log[a].seq == victim) && (alloc_log[a].start_va == victim_start)) refilled = 1;
  end
  if (offset == 0) begin
    expect_that(cover_read_restart == restarts_before + 1, $sformatf(
                "%0d read restarts, expected one", cover_read_restart - restarts_before));
    expect_that(refilled, "the failing entry was not written again from the queue's PC");
  end else begin
    expect_that(refetched, $sformatf("the block was not fetched again from offset %0d", offset));
    expect_that(cover_read_restart == restarts_before, "a read restart was raised");
  end
  expect_that(uid_reported(victim_uid, 0), "the error was not reported");
  case_end();
endtask

// Failing starts that only the second copy can rebuild
task automatic run_copy_cases();
  inject_random = 0;
  case_rewind_start_released();
  case_refetch_start_first_block(12);
  case_refetch_start_first_block(0);
  case_extend_start_first_block();
  inject_cmd = '0;
  engine_on = 0;
  directed_mode = 0;
endtask

// Fetch is sent back into a failing block and the second copy of the start
// must rewrite it. The block was fetched long before, and the case looks for
// its refetch from offset with the right start, no read restart and the
// error reported.
task automatic expect_copy_refetch(int victim, int victim_uid, logic [VA_W-1:0] victim_start,
                                   int offset, int restarts_before);
  bit refetched;
  refetched = 0;
  foreach (fetch_log[f]) begin
    if (fetch_log[f].fired && (fetch_log[f].req.ptr == model.ptr_of(victim)) &&
        (fetch_log[f].req.begin_offset == BLOCK_OFFSET_W'(offset))) begin
      refetched = 1;
      expect_that(fetch_log[f].req.start_va == victim_start, $sformatf(
                  "refetch with start %0h, expected %0h", fetch_log[f].req.start_va,
                  victim_start));
    end
  end
  expect_that(refetched, $sformatf("the block was not fetched again from offset %0d", offset));
  expect_that(cover_read_restart == restarts_before, "a read restart was raised");
  expect_that(!model.ent[victim].start_fail, "the failing start was not rewritten");
  expect_that(uid_reported(victim_uid, 0), "the error was not reported");
endtask

// A flip in the start of a linked block whose predecessor has been committed
// and released, so no held block says where it starts. A micro-op cache
// refetch (a queue restart without a PC) rewinds into it at offset 12 long
// after its fetch.
task automatic case_rewind_start_released();
  logic [VA_W-1:0] victim_start;
  int victim;
  int victim_uid;
  int restarts_before;
  bit done;
  bit reached;

  case_start("rewind_start_error_released");
  directed_reset(bare_target(), 0);
  idle(6);
  arm_injection(7);
  wait_injection_done(done);
  if (!done) begin
    case_end();
    return;
  end
  victim = inject_last_seq;
  victim_uid = model.ent[victim].uid;
  victim_start = model.ent[victim].start_va;

  // Commit up to the block before the victim and let its update leave
  reached = 0;
  directed_commit = 1;
  for (int i = 0; (i < CASE_TIMEOUT) && !reached; i++) begin
    step_begin();
    if (model.head >= victim) directed_commit = 0;
    step_end();
    reached = model.head >= victim;
  end
  directed_commit = 0;
  idle(14);
  expect_that(reached && (model.head == victim), "setup: the victim is not the oldest block");
  expect_that(model.ent[victim].linked && !model.prev_says_start(victim),
              "setup: the block before the victim is still held");
  expect_that(model.ent[victim].start_fail && (model.fetch_seq > victim + 10),
              "setup: the failing block is not 10 fetches behind");
  restarts_before = cover_read_restart;
  fetch_log.delete();

  step_begin();
  uq_recovery_restart_valid = 1'b1;
  uq_recovery_restart_pos.ptr = model.ptr_of(victim);
  uq_recovery_restart_pos.offset = BLOCK_OFFSET_W'(12);
  uq_seq = victim;
  step_end();
  idle(8);

  expect_copy_refetch(victim, victim_uid, victim_start, 12, restarts_before);
  case_end();
endtask

// A flip in the start of the first block after a redirect, which no block
// before it links to. A micro-op cache refetch rewinds into it long after its
// fetch, from inside the block or from its start.
task automatic case_refetch_start_first_block(int offset);
  logic [VA_W-1:0] victim_start;
  int victim;
  int victim_uid;
  int restarts_before;
  bit done;

  case_start(offset == 0 ? "refetch_start_error_first_block_at_entry" :
                           "refetch_start_error_first_block_mid_block");
  directed_reset(bare_target(), 0);
  arm_injection(7);
  wait_injection_done(done);
  if (!done) begin
    case_end();
    return;
  end
  victim = inject_last_seq;
  victim_uid = model.ent[victim].uid;
  victim_start = model.ent[victim].start_va;
  idle(14);
  expect_that((victim == 0) && !model.ent[victim].linked,
              "setup: the flip missed the first block after the redirect");
  expect_that(model.ent[victim].start_fail && (model.fetch_seq > victim + 10),
              "setup: the failing block is not 10 fetches behind");
  restarts_before = cover_read_restart;
  fetch_log.delete();

  step_begin();
  uq_recovery_restart_valid = 1'b1;
  uq_recovery_restart_pos.ptr = model.ptr_of(victim);
  uq_recovery_restart_pos.offset = BLOCK_OFFSET_W'(offset);
  uq_seq = victim;
  step_end();
  idle(8);

  expect_copy_refetch(victim, victim_uid, victim_start, offset, restarts_before);
  case_end();
endtask

// A flip in the start of the first block after a redirect, long after its
// fetch, when predecode extends the block past its old end by a 32-bit
// instruction that starts 2 bytes before it. Fetch goes back into the entry
// at the old end.
task automatic case_extend_start_first_block();
  logic [VA_W-1:0] victim_start;
  lth_block_pred_t extend_pred;
  int victim;
  int victim_uid;
  int restarts_before;
  bit done;

  case_start("extend_start_error_first_block");
  directed_reset(bare_target(), 0);
  arm_injection(7);
  wait_injection_done(done);
  if (!done) begin
    case_end();
    return;
  end
  victim = inject_last_seq;
  victim_uid = model.ent[victim].uid;
  victim_start = model.ent[victim].start_va;
  idle(14);
  expect_that((victim == 0) && !model.ent[victim].linked,
              "setup: the flip missed the first block after the redirect");
  expect_that(model.ent[victim].start_fail && (model.fetch_seq > victim + 10),
              "setup: the failing block is not 10 fetches behind");
  expect_that(complete(victim) &&
              (model.ent[victim].pred.end_offset == BLOCK_OFFSET_W'(BLOCK_WINDOW_BYTES)),
              "setup: the failing block does not end at 32 or was not delivered");
  restarts_before = cover_read_restart;
  fetch_log.delete();

  extend_pred.end_offset = BLOCK_OFFSET_W'(BLOCK_WINDOW_BYTES + 2);
  extend_pred.taken = 1'b0;
  extend_pred.br_type = BR_NONE;
  extend_pred.next_va = victim_start + VA_W'(BLOCK_WINDOW_BYTES + 2);
  step_begin();
  predecode_recovery_fix_valid_f4 = 1'b1;
  predecode_recovery_fix_f4.ptr = model.ptr_of(victim);
  predecode_recovery_fix_f4.old_end_offset = BLOCK_OFFSET_W'(BLOCK_WINDOW_BYTES);
  predecode_recovery_fix_f4.pred = extend_pred;
  predecode_recovery_fix_f4.extend = 1'b1;
  fix_seq = victim;
  model.ent[victim].delivered_end = BLOCK_WINDOW_BYTES - 2;
  step_end();
  idle(8);

  expect_copy_refetch(victim, victim_uid, victim_start, BLOCK_WINDOW_BYTES, restarts_before);
  case_end();
endtask
