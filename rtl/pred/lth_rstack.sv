// Return stack
//
// A circular stack of return addresses in flops. Calls push and returns pop
// at p2, and a push past the last entry wraps and overwrites the oldest one.
// A repair puts back the checkpointed top pointer and top entry, or clears
// the stack, and then applies the redirecting block's own push or pop.
module lth_rstack
  import lth_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Prediction
    output logic rstack_pred_top_valid,
    output logic [VA_W-1:0] rstack_pred_top_addr,
    output lth_rstack_state_t rstack_pred_state,
    input logic pred_rstack_op_valid_p2,
    input lth_rstack_op_t pred_rstack_op_p2,
    input logic pred_rstack_repair_valid,
    input lth_rstack_repair_t pred_rstack_repair,

    // Parity events and error injection
    output logic rstack_ras_err_valid,
    output lth_err_report_t rstack_ras_err,
    input lth_inject_t ras_rstack_inject,
    output logic rstack_ras_inject_done
);

  localparam int unsigned INJECT_W = $bits(lth_inject_t) - $bits(lth_array_e) - 1;

  logic [RSTACK_PTR_W-1:0] top_q;
  logic [RSTACK_DEPTH-1:0] valid_q;
  logic [VA_W-1:0] addr_q[RSTACK_DEPTH];
  logic [RSTACK_DEPTH-1:0] parity_q;

  logic top_bad;
  logic [RSTACK_PTR_W-1:0] base_top;
  lth_rstack_op_t op;
  logic op_valid;
  logic restore;
  logic [RSTACK_PTR_W-1:0] push_top;
  logic [RSTACK_PTR_W-1:0] next_top;
  logic [VA_W-1:0] push_flip;

  logic inject_request;
  logic inject_seen_q;
  logic inject_armed_q;
  logic inject_flip;
  logic [INJECT_W-1:0] inject_bit_q;
  logic inject_done_q;
  logic err_valid_q;
  logic [RSTACK_PTR_W-1:0] err_top_q;

  // Top of stack
  assign top_bad = ^{addr_q[top_q], parity_q[top_q]};
  assign rstack_pred_top_valid = valid_q[top_q] && !top_bad;
  assign rstack_pred_top_addr = addr_q[top_q];
  assign rstack_pred_state.top = top_q;

  // Instruction addresses are even, so the checkpoint reuses bit 0 of the top
  // entry to mark a valid entry that fails parity. A restore must not give such
  // an entry fresh parity, or a flipped address would be predicted as good.
  assign rstack_pred_state.top_entry = {addr_q[top_q][VA_W-1:1], valid_q[top_q] && top_bad};

  // Repair first, then the block's own operation
  assign restore = pred_rstack_repair_valid && !pred_rstack_repair.clear;
  assign op_valid = pred_rstack_repair_valid || pred_rstack_op_valid_p2;
  assign op = pred_rstack_repair_valid ? pred_rstack_repair.op : pred_rstack_op_p2;

  always_comb begin
    base_top = top_q;
    if (pred_rstack_repair_valid) begin
      base_top = pred_rstack_repair.clear ? '0 : pred_rstack_repair.state.top;
    end
  end

  assign push_top = base_top + 1'b1;

  always_comb begin
    next_top = base_top;
    if (op_valid && op.push) begin
      next_top = push_top;
    end else if (op_valid && op.pop) begin
      next_top = base_top - 1'b1;
    end
  end

  // One flip per rising edge of the injection request, on the next push.
  // Dropping the request before that cancels the flip.
  assign inject_request = ras_rstack_inject.arm && (ras_rstack_inject.array == ARRAY_RSTACK);
  assign inject_flip = inject_armed_q && inject_request;

  always_comb begin
    push_flip = '0;
    if (inject_flip && (inject_bit_q < INJECT_W'(VA_W))) begin
      push_flip[inject_bit_q[$clog2(VA_W)-1:0]] = 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      top_q   <= '0;
      valid_q <= '0;
    end else begin
      top_q <= next_top;
      if (pred_rstack_repair_valid && pred_rstack_repair.clear) begin
        valid_q <= '0;
      end
      if (restore) begin
        valid_q[pred_rstack_repair.state.top] <= 1'b1;
      end
      if (op_valid && op.push) begin
        valid_q[push_top] <= 1'b1;
      end
    end
  end

  // A restore and a push write different entries
  always_ff @(posedge clk) begin
    if (restore) begin
      addr_q[pred_rstack_repair.state.top] <= {pred_rstack_repair.state.top_entry[VA_W-1:1], 1'b0};
      parity_q[pred_rstack_repair.state.top] <= ^pred_rstack_repair.state.top_entry;
    end
    if (op_valid && op.push) begin
      addr_q[push_top]   <= op.push_addr ^ push_flip;
      parity_q[push_top] <= ^op.push_addr;
    end
  end

  // Parity event on a pop of a failing entry, and one-shot injection
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      err_valid_q <= 1'b0;
      err_top_q <= '0;
      inject_seen_q <= 1'b0;
      inject_armed_q <= 1'b0;
      inject_bit_q <= '0;
      inject_done_q <= 1'b0;
    end else begin
      err_valid_q <= !pred_rstack_repair_valid && pred_rstack_op_valid_p2 &&
          pred_rstack_op_p2.pop && valid_q[top_q] && top_bad;
      err_top_q <= top_q;
      inject_seen_q <= inject_request;
      inject_done_q <= inject_flip && op_valid && op.push;
      if (inject_request && !inject_seen_q) begin
        inject_armed_q <= 1'b1;
        inject_bit_q   <= ras_rstack_inject.bit_index;
      end else if ((op_valid && op.push) || !inject_request) begin
        inject_armed_q <= 1'b0;
      end
    end
  end

  assign rstack_ras_err_valid = err_valid_q;
  assign rstack_ras_err.array = ARRAY_RSTACK;
  assign rstack_ras_err.location = ERR_LOCATION_W'(err_top_q);
  assign rstack_ras_err.corrected = 1'b1;
  assign rstack_ras_inject_done = inject_done_q;

endmodule
