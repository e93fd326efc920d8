// Unit testbench of lth_rstack against lth_rstack_ref_pkg

// Struct fields are wider than the parts the checks use
/* verilator lint_off UNUSEDSIGNAL */
module tb_lth_rstack;
  import lth_pkg::*;
  import lth_rstack_ref_pkg::*;

  localparam int unsigned MAX_ERRORS = 10;
  localparam int unsigned CHECKPOINTS = 64;
  localparam int unsigned INJECT_BIT_LIMIT = 1024;

  typedef enum int {
    COV_PUSH,
    COV_POP,
    COV_POP_EMPTY,
    COV_DEEP_WRAP,
    COV_RETURN_PAST_WRAP,
    COV_RESTORE,
    COV_RESTORE_RANDOM_STATE,
    COV_RESTORE_CLEAR,
    COV_RESTORE_PUSH,
    COV_RESTORE_POP,
    COV_RESTORE_OVER_OP,
    COV_PARITY_REPORT,
    COV_FAILING_TOP_BURIED,
    COV_FAILING_TOP_RESTORED,
    COV_INJECT_CANCEL,
    COV_INJECT_OTHER_CLASS,
    COV_RESET_IN_TRAFFIC,
    COV_FIRST_CYCLE_OP,
    COV_FIRST_CYCLE_REPAIR,
    COV_FIRST_CYCLE_ARM,
    COV_FLIP_BY_REPAIR,
    COV_FLIP_PAST_WORD,
    COV_PUSH_AND_POP,
    COV_BACKDOOR_ADDRESS,
    COV_BACKDOOR_PARITY,
    COV_FAILING_CHECKPOINT,
    COV_COUNT
  } cov_e;

  localparam string COV_NAME[COV_COUNT] = '{
      "push",
      "pop",
      "pop_empty",
      "deep_wrap",
      "return_past_wrap",
      "restore",
      "restore_random_state",
      "restore_clear",
      "restore_push",
      "restore_pop",
      "restore_over_op",
      "parity_report",
      "failing_top_buried",
      "failing_top_restored",
      "inject_cancel",
      "inject_other_class",
      "reset_in_traffic",
      "first_cycle_op",
      "first_cycle_repair",
      "first_cycle_arm",
      "flip_by_repair",
      "flip_past_word",
      "push_and_pop",
      "backdoor_address",
      "backdoor_parity",
      "failing_checkpoint"
  };

  // A report the error port owes for a pop
  typedef struct {
    int cycle;
    logic [RSTACK_PTR_W-1:0] location;
  } owed_report_t;

  logic clk;
  logic rst_n;

  logic top_valid;
  logic [VA_W-1:0] top_addr;
  lth_rstack_state_t state;
  logic op_valid_p2;
  lth_rstack_op_t op_p2;
  logic repair_valid;
  lth_rstack_repair_t repair;
  logic err_valid;
  lth_err_report_t err;
  lth_inject_t inject;
  logic inject_done;

  lth_rstack u_dut (
      .clk                     (clk),
      .rst_n                   (rst_n),
      .rstack_pred_top_valid   (top_valid),
      .rstack_pred_top_addr    (top_addr),
      .rstack_pred_state       (state),
      .pred_rstack_op_valid_p2 (op_valid_p2),
      .pred_rstack_op_p2       (op_p2),
      .pred_rstack_repair_valid(repair_valid),
      .pred_rstack_repair      (repair),
      .rstack_ras_err_valid    (err_valid),
      .rstack_ras_err          (err),
      .ras_rstack_inject       (inject),
      .rstack_ras_inject_done  (inject_done)
  );

  initial clk = 1'b0;
  always #5 clk = ~clk;

  rstack_model model;
  int errors;
  int cycle;
  int cycle_limit;
  int cov[COV_COUNT];
  owed_report_t owed[$];
  lth_rstack_state_t checkpoints[$];
  int flip_write_cycle;
  bit drop_arm;
  bit armed_before;
  bit trace;

  function automatic void fail(string what);
    errors++;
    $display("ERROR @%0d: %s", cycle, what);
    if (errors >= MAX_ERRORS) $fatal(1, "FAIL: too many errors");
  endfunction

  function automatic logic [VA_W-1:0] random_addr();
    logic [VA_W-1:0] value;
    value = VA_W'({$urandom, $urandom});
    value[0] = 1'b0;
    return value;
  endfunction

  function automatic lth_rstack_op_t make_op(bit push, bit pop);
    lth_rstack_op_t op;
    op.push = push;
    op.pop = pop;
    op.push_addr = random_addr();
    return op;
  endfunction

  // Both bits set is a push, which the predictor top never sends
  function automatic lth_rstack_op_t random_op();
    if ($urandom_range(49) == 0) return make_op(1'b1, 1'b1);
    case ($urandom_range(
        2
    ))
      0: return make_op(1'b1, 1'b0);
      1: return make_op(1'b0, 1'b1);
      default: return make_op(1'b0, 1'b0);
    endcase
  endfunction

  // Outputs against the model
  // ---------------------------------------------------------------------------

  task automatic check_outputs();
    logic [VA_W-1:0] expected_entry;
    if (!rst_n) begin
      if (top_valid) fail("top valid during reset");
      if (err_valid) fail("error report during reset");
      if (inject_done) fail("injection done during reset");
      return;
    end

    if (state.top != model.top) begin
      fail($sformatf("top pointer %0d, model %0d", state.top, model.top));
    end
    if (top_valid != model.top_valid()) begin
      fail($sformatf(
           "top valid %0b, model %0b (entry %0d valid %0b failing %0b)",
           top_valid,
           model.top_valid(),
           model.top,
           model.valid[model.top],
           model.bad[model.top]
           ));
    end
    if (model.top_valid() && (top_addr != model.addr[model.top])) begin
      fail($sformatf("top address %h, model %h", top_addr, model.addr[model.top]));
    end
    expected_entry = model.checkpoint_entry();
    if (model.known[model.top] && (state.top_entry != expected_entry)) begin
      fail($sformatf("checkpoint top entry %h, model %h", state.top_entry, expected_entry));
    end
  endtask

  // A failing pop is reported in the next cycle, and the injection done
  // pulses in the cycle after the flipped push
  task automatic check_reports();
    if (!rst_n) return;

    if (err_valid) begin
      if ((owed.size() == 0) || (owed[0].cycle != cycle - 1)) begin
        fail($sformatf("report of entry %0d that no pop of the last cycle owed", err.location));
      end else begin
        if (err.array != ARRAY_RSTACK) fail($sformatf("report of class %0d", err.array));
        if (!err.corrected) fail("report not marked corrected");
        if (err.location != ERR_LOCATION_W'(owed[0].location)) begin
          fail($sformatf("report of entry %0d, popped entry %0d", err.location, owed[0].location));
        end
        cov[COV_PARITY_REPORT]++;
        void'(owed.pop_front());
      end
    end
    while ((owed.size() != 0) && (owed[0].cycle < cycle)) begin
      fail($sformatf(
           "no report for the failing entry %0d popped at %0d", owed[0].location, owed[0].cycle));
      void'(owed.pop_front());
    end

    if (inject_done) begin
      if (!model.flip_written || (flip_write_cycle != cycle - 1)) begin
        fail("injection done in a cycle that does not follow the injected push");
      end
      model.flip_written = 1'b0;
      drop_arm = 1'b1;
    end else if (model.flip_written && (flip_write_cycle < cycle)) begin
      fail("no injection done in the cycle after the injected push");
      model.flip_written = 1'b0;
      drop_arm = 1'b1;
    end
  endtask

  // The cycle's inputs as the model takes them at the edge
  function automatic void apply_inputs();
    bit was_armed;
    bit failing_top;
    if (!rst_n) return;
    was_armed   = model.flip_armed;
    failing_top = model.valid[model.top] && model.bad[model.top];
    if (trace) begin
      $display(
          "@%0d top %0d valid %0b | op %0b push %0b pop %0b | repair %0b clear %0b top %0d op %0b%0b",
          cycle, state.top, top_valid, op_valid_p2, op_p2.push, op_p2.pop, repair_valid,
          repair.clear, repair.state.top, repair.op.push, repair.op.pop);
    end

    if (repair_valid) begin
      cov[COV_RESTORE]++;
      if (repair.clear) cov[COV_RESTORE_CLEAR]++;
      if (repair.op.push) cov[COV_RESTORE_PUSH]++;
      if (repair.op.pop) cov[COV_RESTORE_POP]++;
      if (op_valid_p2 && (op_p2.push || op_p2.pop)) cov[COV_RESTORE_OVER_OP]++;
      if (failing_top) cov[COV_FAILING_TOP_RESTORED]++;
      if (was_armed && repair.op.push) cov[COV_FLIP_BY_REPAIR]++;
      model.repair(repair);
    end else if (op_valid_p2) begin
      if (op_p2.push && op_p2.pop) cov[COV_PUSH_AND_POP]++;
      if (op_p2.push) begin
        cov[COV_PUSH]++;
        if (failing_top) cov[COV_FAILING_TOP_BURIED]++;
      end else if (op_p2.pop) begin
        cov[COV_POP]++;
        if (!model.valid[model.top]) cov[COV_POP_EMPTY]++;
      end
      if (model.apply_op(op_p2)) begin
        owed_report_t entry;
        entry.cycle = cycle;
        entry.location = model.top + 1'b1;
        owed.push_back(entry);
      end
    end
    if (was_armed && !model.flip_armed) begin
      flip_write_cycle = cycle;
      if (model.flip_bit >= int'(VA_W)) cov[COV_FLIP_PAST_WORD]++;
    end

    // Injection edges take effect for the pushes after this cycle
    if (inject.arm && (inject.array == ARRAY_RSTACK) && !armed_before) begin
      model.flip_armed = 1'b1;
      model.flip_bit   = int'(inject.bit_index);
    end
    if (!inject.arm) model.flip_armed = 1'b0;
  endfunction

  // Checks and the model, once a cycle in mid-cycle. They sit in one
  // process rather than in the stepping task, because every call of a task
  // is expanded in place and the build grew with each scenario.
  always @(negedge clk) begin
    check_outputs();
    if (rst_n) begin
      lth_rstack_state_t seen;
      seen = state;
      if (model.top_valid()) checkpoints.push_back(seen);
      if (checkpoints.size() > CHECKPOINTS) void'(checkpoints.pop_front());
    end
    apply_inputs();
    check_reports();
    armed_before = inject.arm && (inject.array == ARRAY_RSTACK);
    cycle++;
    if (cycle > cycle_limit + 100000) $fatal(1, "FAIL: watchdog at cycle %0d", cycle);
  end

  // One clock cycle of inputs
  task automatic step(bit op_valid_in, lth_rstack_op_t op_in, bit repair_valid_in,
                      lth_rstack_repair_t repair_in);
    op_valid_p2 = op_valid_in;
    op_p2 = op_in;
    repair_valid = repair_valid_in;
    repair = repair_in;
    if (drop_arm) begin
      inject.arm = 1'b0;
      drop_arm   = 1'b0;
    end
    @(posedge clk);
    #1;
  endtask

  task automatic idle(int cycles);
    repeat (cycles) step(1'b0, make_op(1'b0, 1'b0), 1'b0, '0);
  endtask

  task automatic push(logic [VA_W-1:0] value);
    lth_rstack_op_t op;
    op = make_op(1'b1, 1'b0);
    op.push_addr = value;
    step(1'b1, op, 1'b0, '0);
  endtask

  task automatic pop();
    step(1'b1, make_op(1'b0, 1'b1), 1'b0, '0);
  endtask

  // A repair from a checkpoint the unit showed, or from a made-up one
  function automatic lth_rstack_repair_t random_repair();
    lth_rstack_repair_t r;
    r.clear = ($urandom_range(9) == 0);
    if ((checkpoints.size() == 0) || ($urandom_range(4) == 0)) begin
      r.state.top = RSTACK_PTR_W'($urandom);
      r.state.top_entry = random_addr();
      cov[COV_RESTORE_RANDOM_STATE]++;
    end else begin
      r.state = checkpoints[$urandom_range(checkpoints.size()-1)];
    end
    r.op = random_op();
    return r;
  endfunction

  // Traffic
  // ---------------------------------------------------------------------------

  task automatic random_traffic(int cycles, int push_pct, int repair_pct);
    repeat (cycles) begin
      bit op_valid_now;
      lth_rstack_op_t op;
      op_valid_now = ($urandom_range(99) < 80);
      op = ($urandom_range(99) < push_pct) ? make_op(1'b1, 1'b0) : make_op(1'b0, 1'b1);
      if ($urandom_range(99) < repair_pct) step(op_valid_now, op, 1'b1, random_repair());
      else step(op_valid_now, op, 1'b0, '0);
    end
  endtask

  // Calls far past the depth, then the returns, then one more round with a
  // mispredicted return repaired from a checkpoint taken in the middle
  task automatic deep_recursion();
    int depth;
    lth_rstack_state_t middle;
    lth_rstack_repair_t r;
    depth = $urandom_range(90, 33);
    for (int d = 0; d < depth; d++) begin
      push(random_addr());
      if (d == RSTACK_DEPTH) cov[COV_DEEP_WRAP]++;
    end
    for (int d = 0; d < depth + 2; d++) begin
      if (d == RSTACK_DEPTH) cov[COV_RETURN_PAST_WRAP]++;
      pop();
    end

    for (int d = 0; d < depth; d++) begin
      if (d == depth / 2) middle = state;
      push(random_addr());
    end
    for (int d = 0; d < depth / 3; d++) pop();
    r.clear = 1'b0;
    r.state = middle;
    r.op = make_op(1'b0, 1'b1);
    step(1'b0, make_op(1'b0, 1'b0), 1'b1, r);
    for (int d = 0; d < depth; d++) pop();
  endtask

  // Arbitrary pushes and pops, then a restore to a checkpoint taken before
  task automatic restore_after_sequence();
    lth_rstack_state_t saved;
    lth_rstack_repair_t r;
    int length;
    repeat ($urandom_range(5, 1)) push(random_addr());
    saved  = state;
    length = $urandom_range(40, 1);
    repeat (length) begin
      lth_rstack_op_t op;
      op = random_op();
      step(op.push || op.pop, op, 1'b0, '0);
    end
    r.clear = 1'b0;
    r.state = saved;
    r.op = random_op();
    // Same-cycle operation, which the restore must override
    step(1'b1, make_op(1'b1, 1'b0), 1'b1, r);
    repeat (3) pop();
  endtask

  // Mostly address bits, now and then an index past the word
  task automatic arm(lth_array_e array);
    inject.arm   = 1'b1;
    inject.array = array;
    if ($urandom_range(7) == 0) begin
      inject.bit_index = 10'($urandom_range(INJECT_BIT_LIMIT - 1, VA_W));
    end else begin
      inject.bit_index = 10'($urandom_range(VA_W - 1));
    end
    idle(1);
  endtask

  // A flipped push from p2 or from a repair, then the failing entry popped,
  // buried, restored over, or met again after a trip round the stack
  task automatic parity_case(bit first_cycle);
    int wait_cycles;
    if (!first_cycle) push(random_addr());
    arm(ARRAY_RSTACK);
    idle($urandom_range(2));
    if ((checkpoints.size() != 0) && ($urandom_range(2) == 0)) begin
      lth_rstack_repair_t r;
      r.clear = 1'b0;
      r.state = checkpoints[$];
      r.op = make_op(1'b0, 1'b0);
      // The restore's own write takes no flip
      step(1'b0, make_op(1'b0, 1'b0), 1'b1, r);
      r.op = make_op(1'b1, 1'b0);
      step(1'b1, make_op(1'b1, 1'b0), 1'b1, r);
    end else begin
      push(random_addr());
    end
    wait_cycles = 0;
    while (inject.arm && (wait_cycles < 8)) begin
      idle(1);
      wait_cycles++;
    end
    if (inject.arm) begin
      fail("injection still armed after the push");
      inject.arm = 1'b0;
    end

    case ($urandom_range(
        4
    ))
      0: begin
        pop();
        pop();
      end
      1: begin
        push(random_addr());
        pop();
        pop();
      end
      2: begin
        lth_rstack_repair_t r;
        r.clear = 1'b0;
        r.state.top = state.top;
        r.state.top_entry = random_addr();
        r.op = make_op(1'b0, 1'b0);
        step(1'b0, make_op(1'b0, 1'b0), 1'b1, r);
        pop();
      end
      3: begin
        repeat (RSTACK_DEPTH + 1) pop();
        idle(1);
      end
      default: begin
        idle(3);
        pop();
      end
    endcase
  endtask

  // A flipped entry checkpointed while on top, buried, then restored from
  // that checkpoint. It must come back failing and be reported when popped,
  // whichever bit flipped (bit 0 would give an odd return target).
  task automatic failing_checkpoint_case();
    lth_rstack_state_t  saved;
    lth_rstack_repair_t r;
    inject.arm = 1'b1;
    inject.array = ARRAY_RSTACK;
    inject.bit_index = ($urandom_range(1) == 0) ? 10'd0 : 10'($urandom_range(VA_W - 1));
    idle(1);
    push(random_addr());
    idle(2);
    inject.arm = 1'b0;
    saved = state;
    push(random_addr());
    push(random_addr());
    r.clear = 1'b0;
    r.state = saved;
    r.op = make_op(1'b0, 1'b0);
    step(1'b0, make_op(1'b0, 1'b0), 1'b1, r);
    if (top_valid) fail("restored failing entry is offered as a return target");
    cov[COV_FAILING_CHECKPOINT]++;
    pop();
    idle(2);
  endtask

  // Bits flipped in place below the top, then met by pops, and now and then
  // restored over first
  task automatic backdoor_case();
    int depth;
    logic [RSTACK_PTR_W-1:0] index;
    bit parity_bit;
    int bit_index;
    repeat (6) push(random_addr());
    depth = $urandom_range(4, 1);
    index = model.top - RSTACK_PTR_W'(depth);
    parity_bit = ($urandom_range(5) == 0);
    bit_index = $urandom_range(VA_W - 1);
    if (parity_bit) begin
      u_dut.parity_q[index] = !u_dut.parity_q[index];
      cov[COV_BACKDOOR_PARITY]++;
    end else begin
      u_dut.addr_q[index][bit_index] = !u_dut.addr_q[index][bit_index];
      cov[COV_BACKDOOR_ADDRESS]++;
    end
    model.flip_stored(index, parity_bit, bit_index);
    if ($urandom_range(3) == 0) begin
      lth_rstack_repair_t r;
      r.clear = 1'b0;
      r.state.top = index;
      r.state.top_entry = random_addr();
      r.op = make_op(1'b0, 1'b0);
      step(1'b0, make_op(1'b0, 1'b0), 1'b1, r);
    end
    repeat (depth + 2) pop();
  endtask

  // Armed and cancelled before any write, then armed for another class
  task automatic inject_cancel_case();
    arm(ARRAY_RSTACK);
    idle($urandom_range(2));
    inject.arm = 1'b0;
    idle(2);
    push(random_addr());
    pop();
    cov[COV_INJECT_CANCEL]++;

    arm(ARRAY_TAGE);
    push(random_addr());
    idle(2);
    pop();
    inject.arm = 1'b0;
    idle(1);
    cov[COV_INJECT_OTHER_CLASS]++;
  endtask

  // Reset raised in mid-cycle under traffic, random inputs while it is low,
  // and an operation or a repair in the first cycle after it
  task automatic reset_case(bit in_traffic, output bit arm_next);
    #1;
    rst_n = 1'b0;
    model.reset();
    owed.delete();
    checkpoints.delete();
    inject   = '0;
    drop_arm = 1'b0;
    if (in_traffic) cov[COV_RESET_IN_TRAFFIC]++;
    repeat ($urandom_range(
        4, 1
    )) begin
      lth_rstack_op_t op;
      op = random_op();
      step(1'b1, op, 1'b1,
           '{
               clear: 1'b0,
               state: '{top: RSTACK_PTR_W'($urandom), top_entry: random_addr()},
               op: random_op()
           });
    end
    #2;
    rst_n = 1'b1;
    #1;
    arm_next = 1'b0;
    case ($urandom_range(
        3
    ))
      0: begin
        cov[COV_FIRST_CYCLE_REPAIR]++;
        step(1'b0, make_op(1'b0, 1'b0), 1'b1, random_repair());
      end
      1: begin
        // An injection armed in the first cycle is a rising edge like any other
        cov[COV_FIRST_CYCLE_ARM]++;
        arm_next = 1'b1;
      end
      default: begin
        cov[COV_FIRST_CYCLE_OP]++;
        push(random_addr());
      end
    endcase
  endtask

  // Sequence
  // ---------------------------------------------------------------------------

  typedef enum int {
    SC_RESET,
    SC_DEEP,
    SC_RESTORE,
    SC_PARITY,
    SC_CANCEL,
    SC_BACKDOOR,
    SC_FAILING_CHECKPOINT,
    SC_TRAFFIC
  } scenario_e;

  scenario_e plan[$];
  bit first_cycle_arm;
  int traffic_cycles;
  int traffic_push_pct;
  int traffic_repair_pct;

  // Random traffic is mostly calls, mostly returns, or mixed with repairs
  function automatic scenario_e pick_scenario();
    case ($urandom_range(
        19
    ))
      0: return SC_DEEP;
      1, 2: return SC_RESTORE;
      3, 4: return SC_PARITY;
      5: return SC_CANCEL;
      6: return SC_RESET;
      7, 8: return SC_BACKDOOR;
      9: return SC_FAILING_CHECKPOINT;
      default: begin
        case ($urandom_range(
            4
        ))
          0, 1: begin
            traffic_cycles = $urandom_range(200, 20);
            traffic_push_pct = 80;
            traffic_repair_pct = 2;
          end
          2, 3: begin
            traffic_cycles = $urandom_range(200, 20);
            traffic_push_pct = 20;
            traffic_repair_pct = 2;
          end
          default: begin
            traffic_cycles = $urandom_range(100, 10);
            traffic_push_pct = 50;
            traffic_repair_pct = 8;
          end
        endcase
        return SC_TRAFFIC;
      end
    endcase
  endfunction

  initial begin
    int seed;
    string name;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("cycles=%d", cycle_limit)) cycle_limit = 40000;
    void'($urandom(seed));
    trace = $test$plusargs("trace");
    model = new();
    errors = 0;
    cycle = 0;
    drop_arm = 1'b0;
    armed_before = 1'b0;
    inject = '0;
    op_valid_p2 = 1'b0;
    op_p2 = '0;
    repair_valid = 1'b0;
    repair = '0;

    rst_n = 1'b0;
    repeat (3) @(posedge clk);
    #1;

    // Directed cases first, then random traffic with them mixed in. Each
    // scenario is called from one place only, to keep the build small.
    plan = '{
        SC_RESET,
        SC_DEEP,
        SC_RESTORE,
        SC_PARITY,
        SC_CANCEL,
        SC_BACKDOOR,
        SC_FAILING_CHECKPOINT,
        SC_RESET
    };
    first_cycle_arm = 1'b0;
    while ((plan.size() != 0) || first_cycle_arm || (cycle < cycle_limit)) begin
      scenario_e next;
      if (first_cycle_arm) next = SC_PARITY;
      else if (plan.size() != 0) next = plan.pop_front();
      else next = pick_scenario();
      case (next)
        SC_RESET: reset_case(cycle > 10, first_cycle_arm);
        SC_DEEP: deep_recursion();
        SC_RESTORE: restore_after_sequence();
        SC_PARITY: begin
          parity_case(first_cycle_arm);
          first_cycle_arm = 1'b0;
        end
        SC_CANCEL: inject_cancel_case();
        SC_BACKDOOR: backdoor_case();
        SC_FAILING_CHECKPOINT: failing_checkpoint_case();
        default: random_traffic(traffic_cycles, traffic_push_pct, traffic_repair_pct);
      endcase
    end

    idle(4);
    for (int k = 0; k < COV_COUNT; k++) begin
      $display("cover %s: %0d", COV_NAME[k], cov[k]);
      if (cov[k] == 0) fail($sformatf("cover point %s never hit", COV_NAME[k]));
    end
    if (errors != 0) begin
      $display("FAIL: %0d errors in %0d cycles", errors, cycle);
      $fatal(1, "FAIL");
    end
    $display("PASS: return stack, %0d cycles, seed %0d", cycle, seed);
    $finish;
  end

endmodule
