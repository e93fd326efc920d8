// Reference model of lth_rstack

package lth_rstack_ref_pkg;
  import lth_pkg::*;

  localparam int unsigned DEPTH = RSTACK_DEPTH;

  // What a pop expects on the error port
  typedef struct {
    bit expected;
    bit optional;
    logic [RSTACK_PTR_W-1:0] location;
  } pop_report_t;

  class rstack_model;
    bit valid[DEPTH];
    bit bad[DEPTH];
    // An entry whose state the specification leaves open is not checked
    // until it is written again
    bit unknown[DEPTH];
    logic [VA_W-1:0] addr[DEPTH];
    logic [RSTACK_PTR_W-1:0] top;
    logic [RSTACK_PTR_W-1:0] reset_top;
    bit top_known;

    // One-shot flip armed for the next word written
    bit flip_armed;
    bit flip_written;

    function new();
      reset();
    endfunction

    function void reset();
      for (int i = 0; i < DEPTH; i++) begin
        valid[i] = 1'b0;
        bad[i] = 1'b0;
        unknown[i] = 1'b0;
        addr[i] = '0;
      end
      top = '0;
      reset_top = '0;
      top_known = 1'b0;
      flip_armed = 1'b0;
      flip_written = 1'b0;
    endfunction

    // The reset value of the pointer is not specified, so it is read once
    function void learn_top(logic [RSTACK_PTR_W-1:0] value);
      top = value;
      reset_top = value;
      top_known = 1'b1;
    endfunction

    function void write_entry(logic [RSTACK_PTR_W-1:0] index, logic [VA_W-1:0] value);
      valid[index] = 1'b1;
      addr[index] = value;
      bad[index] = flip_armed;
      unknown[index] = 1'b0;
      if (flip_armed) begin
        flip_armed   = 1'b0;
        flip_written = 1'b1;
      end
    endfunction

    function void push(logic [VA_W-1:0] value);
      top = top + 1'b1;
      write_entry(top, value);
    endfunction

    // A failing entry that was popped is left open, because whether the
    // pop clears it is not specified
    function pop_report_t pop();
      pop_report_t report;
      report.expected = valid[top] && bad[top] && !unknown[top];
      report.optional = unknown[top];
      report.location = top;
      if (report.expected) unknown[top] = 1'b1;
      top = top - 1'b1;
      return report;
    endfunction

    function pop_report_t apply_op(lth_rstack_op_t op);
      pop_report_t report;
      report = '{default: 0};
      if (op.pop) report = pop();
      if (op.push) push(op.push_addr);
      return report;
    endfunction

    // Restore, or clear, then the redirecting instruction's own operation.
    // A clear takes nothing from the failing checkpoint and leaves the stack
    // as reset left it, as the history's clear does.
    function pop_report_t repair(lth_rstack_repair_t r);
      if (r.clear) begin
        for (int i = 0; i < DEPTH; i++) begin
          valid[i] = 1'b0;
          bad[i] = 1'b0;
          unknown[i] = 1'b0;
        end
        top = reset_top;
      end else begin
        top = r.state.top;
        write_entry(top, r.state.top_entry);
      end
      return apply_op(r.op);
    endfunction

    function bit top_checkable();
      return top_known && !unknown[top];
    endfunction

    function bit top_valid();
      return valid[top] && !bad[top];
    endfunction

    function int depth_valid();
      int n;
      n = 0;
      for (int i = 0; i < DEPTH; i++) n += valid[i];
      return n;
    endfunction
  endclass

endpackage
