// Unit testbench of lth_tage and lth_ittage against lth_tage_ref_pkg

// Struct fields and loop variables are wider than the parts the checks use
/* verilator lint_off UNUSEDSIGNAL */
module tb_lth_tage;
  import lth_pkg::*;
  import lth_tage_ref_pkg::*;

  localparam int unsigned MAX_ERRORS = 10;
  localparam int unsigned UPDATE_WAIT_LIMIT = 3000;
  localparam int unsigned RESET_PERIOD = 20000;

  typedef enum int {
    OUT_TAKEN,
    OUT_NOT_TAKEN,
    OUT_BIASED,
    OUT_LOOP,
    OUT_PATTERN,
    OUT_HISTORY,
    OUT_KINDS
  } outcome_e;

  typedef struct {
    logic [VA_W-1:0] pc;
    logic [BTB_SLOTS-1:0] cond;
    outcome_e kind[BTB_SLOTS];
    int period[BTB_SLOTS];
    logic [31:0] pattern[BTB_SLOTS];
    int distance[BTB_SLOTS];
    bit indirect;
    logic [VA_W-1:0] targets[4];
    int target_period;
  } block_t;

  // A lookup on its way to p2
  typedef struct {
    int epoch;
    int block;
    int iteration;
    logic [VA_W-1:0] pc;
    lth_ghist_state_t hist;
  } lookup_t;

  // The block whose mispredict waits for its repair
  typedef struct {
    bit valid;
    int cycle;
    bit clear;
    lth_ghist_state_t state;
    lth_hist_push_t bits;
    int block;
    int iteration;
  } repair_plan_t;

  typedef enum int {
    COV_LOOKUP_BEFORE_INIT,
    COV_RESET_IN_TRAFFIC,
    COV_FIRST_CYCLE_LOOKUP,
    COV_REPAIR_STATE,
    COV_REPAIR_CLEAR,
    COV_REPAIR_OVER_PUSH,
    COV_REFETCH_REPAIR,
    COV_PUSH_TWO,
    COV_UPDATE_HELD_BY_BANK,
    COV_UPDATE_HELD_BY_READY,
    COV_FUZZ_UPDATE,
    COV_INJECT_OTHER_CLASS,
    COV_MISPREDICT,
    COV_DIRECTED_ALLOCATION,
    COV_INJECT_ARMED_IN_WALK,
    COV_LOOKUP_REPAIRED,
    COV_DIRECTED_RESTART_LOOKUP,
    COV_DIRECTED_REPAIR_TWO_BITS,
    COV_COUNT
  } cov_e;

  logic clk;
  logic rst_n;

  logic req_valid_p0;
  logic [VA_W-1:0] req_pc_p0;
  logic resp_valid_p2;
  lth_tage_resp_t resp_p2;
  lth_ghist_state_t hist;
  lth_ghist_state_t lookup_hist_p0;
  logic push_valid_p2;
  lth_hist_push_t push_p2;
  logic repair_valid;
  lth_ghist_repair_t repair;
  logic update_valid;
  lth_tage_update_t update;
  logic update_ready;
  logic init_done;
  logic err_valid;
  lth_err_report_t err;
  lth_inject_t inject;
  logic inject_done;

  logic it_resp_valid_p2;
  lth_ittage_resp_t it_resp_p2;
  logic it_update_valid;
  lth_ittage_update_t it_update;
  logic it_update_ready;
  logic it_init_done;
  logic it_err_valid;
  lth_err_report_t it_err;
  lth_inject_t it_inject;
  logic it_inject_done;
  lth_ghist_state_t it_req_hist;

  lth_tage u_dut (
      .clk                         (clk),
      .rst_n                       (rst_n),
      .pred_tage_req_valid_p0      (req_valid_p0),
      .pred_tage_req_pc_p0         (req_pc_p0),
      .tage_pred_resp_valid_p2     (resp_valid_p2),
      .tage_pred_resp_p2           (resp_p2),
      .tage_pred_hist              (hist),
      .tage_pred_lookup_hist_p0    (lookup_hist_p0),
      .pred_tage_hist_push_valid_p2(push_valid_p2),
      .pred_tage_hist_push_p2      (push_p2),
      .pred_tage_repair_valid      (repair_valid),
      .pred_tage_repair            (repair),
      .pred_tage_update_valid      (update_valid),
      .pred_tage_update            (update),
      .tage_pred_update_ready      (update_ready),
      .tage_pred_init_done         (init_done),
      .tage_ras_err_valid          (err_valid),
      .tage_ras_err                (err),
      .ras_tage_inject             (inject),
      .tage_ras_inject_done        (inject_done)
  );

  // The indirect predictor looks up every block with the same history
  lth_ittage u_ittage (
      .clk                      (clk),
      .rst_n                    (rst_n),
      .pred_ittage_req_valid_p0 (req_valid_p0),
      .pred_ittage_req_pc_p0    (req_pc_p0),
      .pred_ittage_req_hist_p0  (it_req_hist),
      .ittage_pred_resp_valid_p2(it_resp_valid_p2),
      .ittage_pred_resp_p2      (it_resp_p2),
      .pred_ittage_update_valid (it_update_valid),
      .pred_ittage_update       (it_update),
      .ittage_pred_update_ready (it_update_ready),
      .ittage_pred_init_done    (it_init_done),
      .ittage_ras_err_valid     (it_err_valid),
      .ittage_ras_err           (it_err),
      .ras_ittage_inject        (it_inject),
      .ittage_ras_inject_done   (it_inject_done)
  );

  initial clk = 1'b0;
  always #5 clk = ~clk;

  tage_model model;
  ittage_model it_model;
  int errors;
  int cycle;
  int cov[COV_COUNT];

  function automatic void fail(string what);
    errors++;
    $display("ERROR @%0d: %s", cycle, what);
    if (errors >= MAX_ERRORS) $fatal(1, "FAIL: too many errors");
  endfunction

  // Blocks walked in a loop, and the predictor top stand-in
  // ---------------------------------------------------------------------------

  block_t blocks[$];
  int position;
  int iteration;
  lookup_t inflight[$];
  lookup_t lookup_p1;
  lookup_t lookup_p2;
  bit have_p1, have_p2;
  int epoch;
  bit wrong_path;
  repair_plan_t plan;
  lth_tage_update_t commits[$];
  int update_wait;
  bit last_answer_valid;
  lookup_t last_answer;
  lth_ghist_state_t last_checkpoint;
  lth_hist_push_t last_actual;
  int inject_age;
  bit inject_was_done;
  lth_ittage_update_t it_commits[$];
  int it_update_wait;
  int it_inject_age;
  bit it_inject_was_done;

  function automatic logic [VA_W-1:0] random_pc();
    logic [VA_W-1:0] pc;
    pc = VA_W'({$urandom, $urandom});
    pc[0] = 1'b0;
    // Keep most blocks in a few regions so tags and rows meet
    if ($urandom_range(3) != 0) pc[VA_W-1:34] = '0;
    return pc;
  endfunction

  // Mostly repeating outcomes, so the long histories recur
  function automatic outcome_e pick_kind();
    int draw;
    draw = $urandom_range(99);
    if (draw < 10) return OUT_TAKEN;
    if (draw < 20) return OUT_NOT_TAKEN;
    if (draw < 25) return OUT_BIASED;
    if (draw < 55) return OUT_LOOP;
    if (draw < 80) return OUT_PATTERN;
    return OUT_HISTORY;
  endfunction

  function automatic void new_program();
    int length;
    blocks.delete();
    length = $urandom_range(16, 2);
    for (int b = 0; b < length; b++) begin
      block_t block;
      block.pc   = random_pc();
      block.cond = BTB_SLOTS'($urandom_range(3));
      for (int s = 0; s < BTB_SLOTS; s++) begin
        block.kind[s] = pick_kind();
        block.period[s] = $urandom_range(8, 2);
        block.pattern[s] = $urandom;
        block.distance[s] = $urandom_range(137, 0);
      end
      block.indirect = ($urandom_range(2) == 0);
      foreach (block.targets[t]) block.targets[t] = random_pc();
      block.target_period = $urandom_range(4, 1);
      blocks.push_back(block);
    end
    position  = 0;
    iteration = 0;

    // Lookups of the old set are dropped, and so is a waiting mispredict
    epoch++;
    plan = '{default: 0};
    wrong_path = 1'b0;
    last_answer_valid = 1'b0;
  endfunction

  function automatic logic outcome(int b, int iter, int slot);
    block_t block;
    block = blocks[b];
    case (block.kind[slot])
      OUT_TAKEN: return 1'b1;
      OUT_NOT_TAKEN: return 1'b0;
      OUT_BIASED: return $urandom_range(9) != 0;
      OUT_LOOP: return (iter % block.period[slot]) != (block.period[slot] - 1);
      OUT_PATTERN: return block.pattern[slot][iter%block.period[slot]];
      default: return model.history_bit(block.distance[slot]) ^ model.history_bit(slot);
    endcase
  endfunction

  // Indirect target: cycles with the iteration, or follows a history bit
  function automatic logic [VA_W-1:0] actual_target(int b, int iter);
    block_t block;
    block = blocks[b];
    if (block.target_period == 4) return block.targets[model.history_bit(0)];
    return block.targets[iter%block.target_period];
  endfunction

  // Direction bits of a block along a path: slots with a conditional
  // branch, in order, up to the first taken one
  function automatic lth_hist_push_t path_bits(logic [BTB_SLOTS-1:0] cond,
                                               logic [BTB_SLOTS-1:0] taken);
    lth_hist_push_t bits;
    bits = '0;
    for (int s = 0; s < BTB_SLOTS; s++) begin
      if (cond[s]) begin
        bits.taken[bits.count[0]] = taken[s];
        bits.count++;
        if (taken[s]) break;
      end
    end
    return bits;
  endfunction


  // Random metadata that still keeps the plan's own rules: the victim lies
  // above the provider and the failing table is not the provider
  function automatic lth_tage_update_t fuzz(lth_tage_update_t u);
    int p;
    int victim;
    int failing;
    u.meta = '0;
    p = $urandom_range(TAGE_TABLES);
    u.meta[META_PROVIDER+:3] = 3'(p);
    if (p > 0) begin
      u.meta[META_PROVIDER_INDEX+:TABLE_ROW_BITS] = TABLE_ROW_BITS'($urandom);
      u.meta[META_PROVIDER_ROW+:TABLE_ROW_W] = TABLE_ROW_W'($urandom);
    end
    u.meta[META_ALT_TAKEN+:BTB_SLOTS] = BTB_SLOTS'($urandom);
    if ((p < TAGE_TABLES) && ($urandom_range(3) != 0)) begin
      victim = $urandom_range(TAGE_TABLES, p + 1);
      u.meta[META_VICTIM+:3] = 3'(victim);
      u.meta[META_VICTIM_INDEX+:TABLE_ROW_BITS] = TABLE_ROW_BITS'($urandom);
      u.meta[META_VICTIM_ALLOCATE] = 1'($urandom);
      if (u.meta[META_VICTIM_ALLOCATE]) begin
        u.meta[META_VICTIM_IMAGE+ROW_TAG+:TAG_W] = TAG_W'($urandom);
      end else begin
        u.meta[META_VICTIM_IMAGE+:TABLE_ROW_W] = TABLE_ROW_W'($urandom);
      end
    end
    failing = $urandom_range(TAGE_TABLES);
    if ((failing != p) && ($urandom_range(1) == 0)) begin
      u.meta[META_PERR_TABLE+:3] = 3'(failing);
      u.meta[META_PERR_INDEX+:TABLE_ROW_BITS] = TABLE_ROW_BITS'($urandom);
    end
    u.meta[META_BIM_CTR+:4] = 4'($urandom);
    u.meta[META_BIM_PERR] = ($urandom_range(7) == 0);
    u.br_valid = BTB_SLOTS'($urandom);
    u.taken = BTB_SLOTS'($urandom);
    u.mispredict = BTB_SLOTS'($urandom);
    return u;
  endfunction

  // What the stand-in does with the answer in p2 this cycle: push the
  // predicted path, plan a repair on a mispredict, queue the commit
  task automatic take_answer();
    lookup_t look;
    logic [BTB_SLOTS-1:0] actual;
    lth_hist_push_t predicted_bits, actual_bits;
    lth_tage_update_t u;
    logic [BTB_SLOTS-1:0] reached;

    push_valid_p2 = 1'b0;
    push_p2 = '0;
    if (!have_p2 || (lookup_p2.epoch != epoch)) return;
    look = lookup_p2;
    push_valid_p2 = 1'b1;
    if (wrong_path) begin
      push_p2 = path_bits(blocks[look.block].cond, model.resp_p2.taken);
      return;
    end

    for (int s = 0; s < BTB_SLOTS; s++) actual[s] = outcome(look.block, look.iteration, s);
    predicted_bits = path_bits(blocks[look.block].cond, model.resp_p2.taken);
    actual_bits = path_bits(blocks[look.block].cond, actual);
    push_p2 = predicted_bits;
    if (predicted_bits.count == 2) cov[COV_PUSH_TWO]++;

    // Commit of this block
    reached = '0;
    for (int s = 0; s < BTB_SLOTS; s++) begin
      if (blocks[look.block].cond[s]) begin
        reached[s] = 1'b1;
        if (actual[s]) break;
      end
    end
    u = '0;
    u.start_va = look.pc;
    u.hist = look.hist;
    u.br_valid = reached;
    u.taken = actual & reached;
    u.mispredict = (model.resp_p2.taken ^ actual) & reached;
    u.meta = model.resp_p2.meta;
    u.keep = |u.mispredict;
    if ($urandom_range(99) < 3) begin
      u = fuzz(u);
      cov[COV_FUZZ_UPDATE]++;
    end
    commits.push_back(u);

    // Indirect target of the block, mispredicted when the answer missed or
    // was wrong, or now and then because the BTB's target was used
    if (blocks[look.block].indirect) begin
      lth_ittage_update_t iu;
      logic [VA_W-1:0] target;
      target = actual_target(look.block, look.iteration);
      iu = '0;
      iu.start_va = look.pc;
      iu.hist = look.hist;
      iu.target = target;
      iu.mispredict = !it_model.resp_p2.hit || (it_model.resp_p2.target != target) ||
          ($urandom_range(19) == 0);
      iu.meta = it_model.resp_p2.meta;
      iu.keep = iu.mispredict;
      if ($urandom_range(99) < 3) begin
        iu.meta = ITTAGE_META_W'({$urandom_range(3), $urandom}) & ITTAGE_META_W'(19'h7ffff);
        iu.hist.fold_idx = (TAGE_TABLES * TAGE_FOLD_IDX_W)'({$urandom, $urandom});
        iu.hist.fold_tag = (TAGE_TABLES * TAGE_FOLD_TAG_W)'({$urandom, $urandom});
        iu.mispredict = 1'($urandom);
      end
      it_commits.push_back(iu);
    end

    last_answer_valid = 1'b1;
    last_answer = look;
    last_checkpoint = model.hist;
    last_actual = actual_bits;

    if (predicted_bits != actual_bits) begin
      cov[COV_MISPREDICT]++;
      wrong_path = 1'b1;
      plan.valid = 1'b1;
      plan.cycle = cycle + $urandom_range(4, 0);
      plan.clear = ($urandom_range(19) == 0);
      plan.state = model.hist;
      plan.bits = actual_bits;
      plan.block = look.block;
      plan.iteration = look.iteration;
    end
  endtask

  // Go on after block b and squash what is in flight
  function automatic void resume_after(int b, int iter);
    position  = b + 1;
    iteration = iter;
    if (position == blocks.size()) begin
      position  = 0;
      iteration = iter + 1;
    end
    epoch++;
    wrong_path = 1'b0;
    // A cleared history leaves older checkpoints without their bits
    last_answer_valid = 1'b0;
  endfunction

  task automatic drive_cycle(bit force_lookup);
    bit   lookup_now;
    logic bank;

    // p2 answer, then a repair that may override the push
    take_answer();
    repair_valid = 1'b0;
    repair = '0;
    if (plan.valid && (cycle >= plan.cycle)) begin
      repair_valid = 1'b1;
      repair.clear = plan.clear;
      repair.state = plan.state;
      repair.push  = plan.bits;
      if (plan.clear) cov[COV_REPAIR_CLEAR]++;
      else cov[COV_REPAIR_STATE]++;
      if (push_valid_p2) cov[COV_REPAIR_OVER_PUSH]++;
      resume_after(plan.block, plan.iteration);
      plan.valid = 1'b0;
    end else if (!wrong_path && last_answer_valid && ($urandom_range(299) == 0)) begin
      // Refetch after the last answered block
      repair_valid = 1'b1;
      repair.state = last_checkpoint;
      repair.push  = last_actual;
      cov[COV_REFETCH_REPAIR]++;
      if (push_valid_p2) cov[COV_REPAIR_OVER_PUSH]++;
      resume_after(last_answer.block, last_answer.iteration);
    end

    // p0 lookup of the next block
    lookup_now = ($urandom_range(9) < 8) || force_lookup;
    req_valid_p0 = lookup_now;
    it_req_hist = model.lookup_hist(repair_valid, repair);
    req_pc_p0 = lookup_now ? blocks[position].pc : VA_W'({$urandom, $urandom});
    if (lookup_now) begin
      lookup_t look;
      look.epoch = epoch;
      look.block = position;
      look.iteration = iteration;
      look.pc = blocks[position].pc;
      look.hist = it_req_hist;
      inflight.push_back(look);
      if (!init_done) cov[COV_LOOKUP_BEFORE_INIT]++;
      position++;
      if (position == blocks.size()) begin
        position = 0;
        iteration++;
      end
    end

    // Commit-time update, never into the bank p0 reads
    update_valid = 1'b0;
    update = commits.size() != 0 ? commits[0] : '0;
    if (commits.size() != 0) begin
      bank = commits[0].start_va[PRED_BANK_BIT];
      if (lookup_now && (req_pc_p0[PRED_BANK_BIT] == bank)) begin
        cov[COV_UPDATE_HELD_BY_BANK]++;
      end else if ($urandom_range(9) < 8) begin
        update_valid = 1'b1;
      end
    end

    it_update_valid = 1'b0;
    it_update = (it_commits.size() != 0) ? it_commits[0] : '0;
    if (it_commits.size() != 0) begin
      bank = it_commits[0].start_va[PRED_BANK_BIT];
      if (!(lookup_now && (req_pc_p0[PRED_BANK_BIT] == bank)) && ($urandom_range(9) < 8)) begin
        it_update_valid = 1'b1;
      end
    end

    // Injections, held until done. One armed during the walk waits for the
    // first update.
    if (it_inject.arm && it_inject_was_done) begin
      it_inject = '0;
    end else if (it_inject.arm) begin
      it_inject_age++;
      if ((it_inject.array != ARRAY_ITTAGE) && (it_inject_age > 20)) it_inject = '0;
    end else if ($urandom_range(199) == 0) begin
      it_inject.arm = 1'b1;
      it_inject.array = ($urandom_range(9) == 0) ? ARRAY_TAGE : ARRAY_ITTAGE;
      it_inject.bit_index = 10'($urandom_range(63));
      it_inject_age = 0;
    end
    it_inject_was_done = 1'b0;

    if (inject.arm && inject_was_done) begin
      inject = '0;
    end else if (inject.arm) begin
      inject_age++;
      if ((inject.array != ARRAY_TAGE) && (inject_age > 20)) begin
        cov[COV_INJECT_OTHER_CLASS]++;
        inject = '0;
      end
    end else if ($urandom_range(199) == 0) begin
      inject.arm = 1'b1;
      inject.array = ($urandom_range(9) == 0) ? ARRAY_BTB : ARRAY_TAGE;
      inject.bit_index = 10'($urandom_range(19));
      inject_age = 0;
    end
    inject_was_done = 1'b0;
    if ((inject.arm || it_inject.arm) && !init_done) cov[COV_INJECT_ARMED_IN_WALK]++;
  endtask

  // Checks
  // ---------------------------------------------------------------------------

  // Registered outputs, before the inputs of the cycle are driven
  task automatic check_registered();
    bit expected_init;
    logic [TAGE_FOLD_IDX_W-1:0] raw_idx;
    logic [TAGE_FOLD_TAG_W-1:0] raw_tag;

    if (resp_valid_p2 !== model.valid_p2) begin
      fail($sformatf("answer valid %b, expected %b", resp_valid_p2, model.valid_p2));
    end else if (resp_valid_p2 && (resp_p2 !== model.resp_p2)) begin
      fail($sformatf(
           "answer for pc %h: taken %b meta %h, expected taken %b meta %h",
           lookup_p2.pc,
           resp_p2.taken,
           resp_p2.meta,
           model.resp_p2.taken,
           model.resp_p2.meta
           ));
    end
    if (err_valid !== model.err_valid_p2) begin
      fail($sformatf(
           "error report valid %b, expected %b (expected location %h)",
           err_valid,
           model.err_valid_p2,
           model.err_p2.location
           ));
    end else if (err_valid && (err !== model.err_p2)) begin
      fail($sformatf("error report %p, expected %p", err, model.err_p2));
    end
    expected_init = model.init_done();
    if (init_done !== expected_init) begin
      fail($sformatf(
           "init done %b, expected %b after %0d edges", init_done, expected_init, model.init_edges
           ));
    end

    // Indirect predictor
    if (it_resp_valid_p2 !== it_model.valid_p2) begin
      fail($sformatf("indirect answer valid %b, expected %b", it_resp_valid_p2, it_model.valid_p2));
    end else if (it_resp_valid_p2 && (it_resp_p2 !== it_model.resp_p2)) begin
      fail($sformatf("indirect answer %p, expected %p", it_resp_p2, it_model.resp_p2));
    end
    if (it_err_valid !== it_model.err_valid_p2) begin
      fail($sformatf(
           "indirect error report valid %b, expected %b", it_err_valid, it_model.err_valid_p2));
    end else if (it_err_valid && (it_err !== it_model.err_p2)) begin
      fail($sformatf("indirect error report %p, expected %p", it_err, it_model.err_p2));
    end
    expected_init = it_model.init_done();
    if (it_init_done !== expected_init) begin
      fail($sformatf("indirect init done %b, expected %b", it_init_done, expected_init));
    end

    // History against the model and against folds of the raw bits
    if (hist !== model.hist) begin
      fail($sformatf("history %p, expected %p", hist, model.hist));
    end
    for (int k = 0; k < TAGE_TABLES; k++) begin
      raw_idx = model.raw_fold_idx(k);
      raw_tag = model.raw_fold_tag(k);
      if ((hist.fold_idx[k] !== raw_idx) || (hist.fold_tag[k] !== raw_tag)) begin
        fail($sformatf(
             "table %0d folds %h/%h, raw history gives %h/%h",
             k + 1,
             hist.fold_idx[k],
             hist.fold_tag[k],
             raw_idx,
             raw_tag
             ));
      end
    end
  endtask

  // Outputs that may follow this cycle's inputs
  task automatic check_handshakes();
    bit expected_done;
    lth_ghist_state_t expected_lookup;
    expected_lookup = model.lookup_hist(repair_valid, repair);
    if (lookup_hist_p0 !== expected_lookup) begin
      fail($sformatf(
           "lookup history %p, expected %p (repair %b)",
           lookup_hist_p0,
           expected_lookup,
           repair_valid
           ));
    end
    if (repair_valid && (expected_lookup != model.hist)) cov[COV_LOOKUP_REPAIRED]++;
    if (update_ready !== model.init_done()) begin
      fail($sformatf("update ready %b, expected %b", update_ready, model.init_done()));
    end
    expected_done = update_valid && update_ready && model.update(update, inject, 1'b0);
    if (inject_done !== expected_done) begin
      fail($sformatf("inject done %b, expected %b", inject_done, expected_done));
    end
    inject_was_done = inject_done;

    if (it_update_ready !== it_model.init_done()) begin
      fail($sformatf("indirect update ready %b, expected %b", it_update_ready, it_model.init_done()
           ));
    end
    expected_done = it_update_valid && it_update_ready &&
        it_model.update(it_update, it_inject, 1'b0);
    if (it_inject_done !== expected_done) begin
      fail($sformatf("indirect inject done %b, expected %b", it_inject_done, expected_done));
    end
    it_inject_was_done = it_inject_done;
  endtask

  task automatic check_reset_quiet();
    if (resp_valid_p2 !== 1'b0 || update_ready !== 1'b0 || init_done !== 1'b0 ||
        err_valid !== 1'b0 || inject_done !== 1'b0 || it_resp_valid_p2 !== 1'b0 ||
        it_update_ready !== 1'b0 || it_init_done !== 1'b0 || it_err_valid !== 1'b0 ||
        it_inject_done !== 1'b0) begin
      fail("valid, ready or done high in reset");
    end
  endtask

  // Clock edge: advance the stand-in's pipeline and the model
  task automatic clock_edge();
    bit fire;
    bit it_fire;
    it_fire = it_update_valid && it_update_ready;
    it_model.clock(req_valid_p0, req_pc_p0, it_req_hist, it_fire, it_update, it_inject);
    if (it_fire) begin
      void'(it_commits.pop_front());
      it_update_wait = 0;
    end else if (it_commits.size() != 0) begin
      it_update_wait++;
      if (it_update_wait > UPDATE_WAIT_LIMIT) begin
        $fatal(1, "FAIL: indirect update not taken in %0d cycles", it_update_wait);
      end
    end
    fire = update_valid && update_ready;
    model.clock(req_valid_p0, req_pc_p0, push_valid_p2, push_p2, repair_valid, repair, fire, update,
                inject);
    if (fire) begin
      void'(commits.pop_front());
      update_wait = 0;
    end else if (commits.size() != 0) begin
      if (!update_ready) cov[COV_UPDATE_HELD_BY_READY]++;
      update_wait++;
      if (update_wait > UPDATE_WAIT_LIMIT)
        $fatal(1, "FAIL: update not taken in %0d cycles", update_wait);
    end
    have_p2   = have_p1;
    lookup_p2 = lookup_p1;
    have_p1   = req_valid_p0;
    if (req_valid_p0) lookup_p1 = inflight.pop_front();
  endtask

  task automatic drive_idle();
    req_valid_p0 = 1'b0;
    req_pc_p0 = '0;
    push_valid_p2 = 1'b0;
    push_p2 = '0;
    repair_valid = 1'b0;
    repair = '0;
    update_valid = 1'b0;
    update = '0;
    inject = '0;
    it_req_hist = '0;
    it_update_valid = 1'b0;
    it_update = '0;
    it_inject = '0;
  endtask

  task automatic clear_standin();
    inflight.delete();
    commits.delete();
    have_p1 = 1'b0;
    have_p2 = 1'b0;
    plan = '{default: 0};
    wrong_path = 1'b0;
    last_answer_valid = 1'b0;
    update_wait = 0;
    inject_was_done = 1'b0;
    it_commits.delete();
    it_update_wait = 0;
    it_inject_was_done = 1'b0;
    position = 0;
    iteration = 0;
    epoch++;
  endtask

  // One cycle of a directed sequence: no push or repair, a lookup or the
  // head update
  task automatic directed_cycle(bit lookup, logic [VA_W-1:0] pc);
    check_registered();
    drive_idle();
    it_req_hist = model.hist;
    if (lookup) begin
      lookup_t look;
      look.epoch = -1;
      look.block = 0;
      look.iteration = 0;
      look.pc = pc;
      look.hist = model.hist;
      inflight.push_back(look);
      req_valid_p0 = 1'b1;
      req_pc_p0 = pc;
    end else if (commits.size() != 0) begin
      update_valid = 1'b1;
      update = commits[0];
    end
    #1;
    check_handshakes();
    @(posedge clk);
    clock_edge();
    cycle++;
    @(negedge clk);
  endtask

  // Allocation into each table in turn: an update that names table k as
  // its victim, then a lookup under the same history, which must find the
  // new row as provider
  task automatic directed_allocation();
    lth_tage_update_t u;
    logic [VA_W-1:0] pc;
    commits.delete();
    it_commits.delete();
    update_wait = 0;
    it_update_wait = 0;
    for (int k = 1; k <= TAGE_TABLES; k++) begin
      repeat (3) directed_cycle(1'b0, '0);
      pc = random_pc();
      u = '0;
      u.start_va = pc;
      u.hist = model.hist;
      u.br_valid = 2'b01;
      u.taken = 2'b01;
      u.mispredict = 2'b01;
      u.keep = 1'b1;
      u.meta[META_BIM_CTR+:4] = 4'b0101;
      u.meta[META_VICTIM+:3] = 3'(k);
      u.meta[META_VICTIM_ALLOCATE] = 1'b1;
      u.meta[META_VICTIM_INDEX+:TABLE_ROW_BITS] = table_row_index(pc, model.hist.fold_idx[k-1]);
      u.meta[META_VICTIM_IMAGE+ROW_TAG+:TAG_W] = table_tag(pc, model.hist.fold_tag[k-1]);
      commits.push_back(u);
      while (commits.size() != 0) directed_cycle(1'b0, '0);
      directed_cycle(1'b1, pc);
      cov[COV_DIRECTED_ALLOCATION]++;
    end
    repeat (3) directed_cycle(1'b0, '0);
    new_program();
  endtask

  // History made of known bits pushed since a clear, oldest first
  function automatic lth_ghist_state_t history_of(bit bits[$]);
    lth_ghist_state_t h;
    h = '0;
    h.ptr = GHIST_PTR_W'(bits.size());
    for (int k = 0; k < TAGE_TABLES; k++) begin
      for (int i = 0; (i < HIST_LENGTH[k]) && (i < bits.size()); i++) begin
        h.fold_idx[k][i%TAGE_FOLD_IDX_W] ^= bits[bits.size()-1-i];
        h.fold_tag[k][i%TAGE_FOLD_TAG_W] ^= bits[bits.size()-1-i];
      end
    end
    return h;
  endfunction

  // One directed cycle with any of a lookup, a p2 push and a repair, and
  // the lookup history it must use when one is given
  task automatic directed_step(
      bit lookup, logic [VA_W-1:0] pc, bit push_now, lth_hist_push_t push_bits, bit repair_now,
      lth_ghist_repair_t repair_bits, bit check_lookup, lth_ghist_state_t expected_lookup);
    check_registered();
    drive_idle();
    push_valid_p2 = push_now;
    push_p2 = push_bits;
    repair_valid = repair_now;
    repair = repair_bits;
    it_req_hist = model.lookup_hist(repair_now, repair_bits);
    if (lookup) begin
      lookup_t look;
      look.epoch = -1;
      look.block = 0;
      look.iteration = 0;
      look.pc = pc;
      look.hist = it_req_hist;
      inflight.push_back(look);
      req_valid_p0 = 1'b1;
      req_pc_p0 = pc;
    end
    #1;
    if (check_lookup && (lookup_hist_p0 !== expected_lookup)) begin
      fail($sformatf(
           "lookup history %p in the repair cycle, expected %p", lookup_hist_p0, expected_lookup));
    end
    check_handshakes();
    @(posedge clk);
    clock_edge();
    cycle++;
    @(negedge clk);
  endtask

  function automatic lth_hist_push_t random_two_bits();
    lth_hist_push_t bits;
    bits.count = 2'd2;
    bits.taken = BTB_SLOTS'($urandom);
    return bits;
  endfunction

  // The restart lookup after a redirect indexes with the repaired history,
  // and the repair pushes both conditional slots of the cut block. The
  // register holds 40 bits, the checkpoint 30, and the redirect is at slot
  // 1 of a block whose slot 0 was not taken, so the repair pushes 0 then 1.
  // A row allocated in table 6 under the repaired history must provide the
  // restart lookup's answer.
  task automatic directed_repair();
    bit bits[$];
    lth_ghist_state_t checkpoint;
    lth_ghist_state_t repaired;
    lth_ghist_repair_t r;
    lth_hist_push_t two;
    lth_tage_update_t u;
    logic [VA_W-1:0] pc;
    commits.delete();
    it_commits.delete();
    update_wait = 0;
    it_update_wait = 0;
    repeat (3) directed_cycle(1'b0, '0);

    // Cleared history, then 30 correct-path bits and 10 wrong-path bits
    r = '0;
    r.clear = 1'b1;
    directed_step(1'b0, '0, 1'b0, '0, 1'b1, r, 1'b1, '0);
    bits.delete();
    repeat (15) begin
      two = random_two_bits();
      bits.push_back(two.taken[0]);
      bits.push_back(two.taken[1]);
      directed_step(1'b0, '0, 1'b1, two, 1'b0, '0, 1'b0, '0);
    end
    checkpoint = history_of(bits);
    if (hist !== checkpoint)
      fail($sformatf("history %p after 30 bits, expected %p", hist, checkpoint));
    repeat (5) directed_step(1'b0, '0, 1'b1, random_two_bits(), 1'b0, '0, 1'b0, '0);

    // Slot 0 not taken, slot 1 taken
    two.count = 2'd2;
    two.taken = 2'b10;
    r.clear = 1'b0;
    r.state = checkpoint;
    r.push = two;
    bits.push_back(1'b0);
    bits.push_back(1'b1);
    repaired = history_of(bits);

    pc = random_pc();
    u = '0;
    u.start_va = pc;
    u.hist = repaired;
    u.br_valid = 2'b01;
    u.taken = 2'b01;
    u.mispredict = 2'b01;
    u.keep = 1'b1;
    u.meta[META_BIM_CTR+:4] = 4'b0101;
    u.meta[META_VICTIM+:3] = 3'(TAGE_TABLES);
    u.meta[META_VICTIM_ALLOCATE] = 1'b1;
    u.meta[META_VICTIM_INDEX+:TABLE_ROW_BITS] =
        table_row_index(pc, repaired.fold_idx[TAGE_TABLES-1]);
    u.meta[META_VICTIM_IMAGE+ROW_TAG+:TAG_W] = table_tag(pc, repaired.fold_tag[TAGE_TABLES-1]);
    commits.push_back(u);
    while (commits.size() != 0) directed_cycle(1'b0, '0);

    // Restart lookup in the repair cycle, next to a p2 push the repair overrides
    directed_step(1'b1, pc, 1'b1, random_two_bits(), 1'b1, r, 1'b1, repaired);
    cov[COV_DIRECTED_REPAIR_TWO_BITS]++;
    if (hist !== repaired)
      fail($sformatf("history %p after the repair, expected %p", hist, repaired));
    directed_cycle(1'b0, '0);
    if (!resp_valid_p2 || (resp_p2.meta[META_PROVIDER+:3] != 3'(TAGE_TABLES))) begin
      fail($sformatf(
           "restart lookup answered by table %0d, the row was allocated in table %0d",
           resp_p2.meta[META_PROVIDER+:3],
           TAGE_TABLES
           ));
    end
    cov[COV_DIRECTED_RESTART_LOOKUP]++;

    // A cleared checkpoint with both bits pushed on top
    two = random_two_bits();
    r = '0;
    r.clear = 1'b1;
    r.state = checkpoint;
    r.push = two;
    bits.delete();
    bits.push_back(two.taken[0]);
    bits.push_back(two.taken[1]);
    directed_step(1'b1, pc, 1'b0, '0, 1'b1, r, 1'b1, history_of(bits));
    if (hist !== history_of(bits)) fail("history after a cleared repair of two bits");
    repeat (3) directed_cycle(1'b0, '0);
    new_program();
  endtask

  task automatic apply_reset(int cycles);
    rst_n = 1'b0;
    drive_idle();
    clear_standin();
    model.reset();
    it_model.reset();
    repeat (cycles) begin
      #1;
      check_reset_quiet();
      @(negedge clk);
    end
    rst_n = 1'b1;
  endtask

  // Main loop
  // ---------------------------------------------------------------------------

  int unsigned seed;
  int unsigned cycles;

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("cycles=%d", cycles)) cycles = 60000;
    void'($urandom(seed));
    $display("tb_lth_tage: seed %0d, %0d cycles", seed, cycles);
    errors = 0;
    cycle  = 0;
    epoch  = 0;
    foreach (cov[i]) cov[i] = 0;
    model = new();
    it_model = new();
    drive_idle();
    new_program();

    // A real falling edge, so the asynchronous reset acts before the first clock
    rst_n = 1'b1;
    #1 rst_n = 1'b0;
    @(negedge clk);
    apply_reset(3);

    while (cycle < int'(cycles)) begin
      if ((cycle % 6000) == 5999) new_program();
      if ((cycle % RESET_PERIOD) == 3000) directed_allocation();
      if ((cycle % RESET_PERIOD) == 9000) directed_repair();

      // Reset in mid-traffic, then a lookup in the first cycle after it
      if ((cycle % RESET_PERIOD) == RESET_PERIOD - 1) begin
        cov[COV_RESET_IN_TRAFFIC]++;
        apply_reset($urandom_range(4, 1));
        check_registered();
        drive_cycle(1'b1);
        cov[COV_FIRST_CYCLE_LOOKUP]++;
      end else begin
        check_registered();
        drive_cycle(1'b0);
      end
      #1;
      check_handshakes();
      @(posedge clk);
      clock_edge();
      cycle++;
      @(negedge clk);
    end

    // Every scenario must have happened
    $display("model events: provider %p, allocated %p (index 0: none free)", model.events.provider,
             model.events.allocated);
    $display("  alt_used %0d alt_from_table %0d bim_changed %0d provider_written %0d",
             model.events.alt_used, model.events.alt_from_table, model.events.bim_changed,
             model.events.provider_written);
    $display("  u_set %0d u_cleared %0d bim_perr %0d table_perr %0d parity_rewrite %0d",
             model.events.u_set, model.events.u_cleared, model.events.bim_perr,
             model.events.table_perr, model.events.parity_rewrite);
    $display("  two_errors %0d inject_done %0d inject_outside %0d both_slots_written %0d",
             model.events.two_errors, model.events.inject_done, model.events.inject_outside,
             model.events.both_slots_written);
    for (int k = 1; k <= TAGE_TABLES; k++) begin
      if (model.events.provider[k] == 0) fail($sformatf("table %0d never provided", k));
      if (model.events.allocated[k] == 0) fail($sformatf("table %0d never allocated", k));
    end
    if (model.events.alloc_blocked == 0) fail("no allocation found every candidate useful");
    if (model.events.alt_from_table == 0) fail("no answer came from a tagged alternate");
    if (model.events.u_set == 0 || model.events.u_cleared == 0) fail("usefulness never moved");
    if (model.events.bim_perr == 0 || model.events.table_perr == 0) fail("parity never failed");
    if (model.events.inject_outside == 0) fail("no injection past the stored width");
    if (model.events.both_slots_written == 0) fail("no provider update of both slots");
    $display("indirect events: hit %0d perr %0d allocated %0d replaced %0d rewrite %0d",
             it_model.events.hit, it_model.events.perr, it_model.events.allocated,
             it_model.events.replaced, it_model.events.parity_rewrite);
    $display("  inject_done %0d inject_outside %0d", it_model.events.inject_done,
             it_model.events.inject_outside);
    if (it_model.events.hit == 0 || it_model.events.perr == 0 || it_model.events.replaced == 0 ||
        it_model.events.parity_rewrite == 0 || it_model.events.inject_outside == 0) begin
      fail("an indirect predictor case never happened");
    end
    for (int i = 0; i < COV_COUNT; i++) begin
      cov_e item;
      item = cov_e'(i);
      $display("  %-26s %0d", item.name(), cov[i]);
      if (cov[i] == 0) fail($sformatf("scenario %s never happened", item.name()));
    end
    if (errors != 0) $fatal(1, "FAIL: %0d errors", errors);
    $display("PASS: tb_lth_tage seed %0d, %0d cycles", seed, cycle);
    $finish;
  end

  // Overall time limit
  initial begin
    #(64'd20 * 64'd1000000);
    $fatal(1, "FAIL: testbench time limit reached");
  end

endmodule
