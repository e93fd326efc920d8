// Reference model of lth_rstack

// The testbench reads the class members directly
/* verilator lint_off UNUSEDSIGNAL */
/* verilator lint_off DECLFILENAME */
package lth_rstack_ref_pkg;
  import lth_pkg::*;

  localparam int unsigned DEPTH = RSTACK_DEPTH;

  class rstack_model;
    bit valid[DEPTH];
    bit bad[DEPTH];
    // Addresses are not reset, so an entry's stored address is known only
    // once it has been written
    bit known[DEPTH];
    logic [VA_W-1:0] addr[DEPTH];
    logic [RSTACK_PTR_W-1:0] top;

    // One-shot flip armed for the next push
    bit flip_armed;
    int flip_bit;
    bit flip_written;

    function new();
      reset();
    endfunction

    function void reset();
      for (int i = 0; i < DEPTH; i++) begin
        valid[i] = 1'b0;
        bad[i]   = 1'b0;
        known[i] = 1'b0;
        addr[i]  = '0;
      end
      top = '0;
      flip_armed = 1'b0;
      flip_bit = 0;
      flip_written = 1'b0;
    endfunction

    function void write_entry(logic [RSTACK_PTR_W-1:0] index, logic [VA_W-1:0] value,
                              bit take_flip);
      valid[index] = 1'b1;
      addr[index]  = value;
      bad[index]   = 1'b0;
      known[index] = 1'b1;
      if (take_flip && flip_armed) begin
        if (flip_bit < int'(VA_W)) begin
          addr[index][flip_bit] = !value[flip_bit];
          bad[index] = 1'b1;
        end
        flip_armed   = 1'b0;
        flip_written = 1'b1;
      end
    endfunction

    function void push(logic [VA_W-1:0] value);
      top = top + 1'b1;
      write_entry(top, value, 1'b1);
    endfunction

    // Returns whether the pop is owed a report
    function bit pop();
      bit failing;
      failing = valid[top] && bad[top];
      top = top - 1'b1;
      return failing;
    endfunction

    // Both bits set is a push
    function bit apply_op(lth_rstack_op_t op);
      if (op.push) begin
        push(op.push_addr);
        return 1'b0;
      end
      if (op.pop) return pop();
      return 1'b0;
    endfunction

    // Restore, or clear, then the redirecting instruction's own operation,
    // whose pop is never reported
    function void repair(lth_rstack_repair_t r);
      if (r.clear) begin
        for (int i = 0; i < DEPTH; i++) valid[i] = 1'b0;
        top = '0;
      end else begin
        top = r.state.top;
        write_entry(top, {r.state.top_entry[VA_W-1:1], 1'b0}, 1'b0);
        bad[top] = r.state.top_entry[0];
      end
      void'(apply_op(r.op));
    endfunction

    // A stored bit flipped in place: every single flip toggles the parity
    // check, and an address bit also changes the address
    function void flip_stored(logic [RSTACK_PTR_W-1:0] index, bit parity_bit, int bit_index);
      if (!parity_bit) addr[index][bit_index] = !addr[index][bit_index];
      bad[index] = !bad[index];
    endfunction

    function bit top_valid();
      return valid[top] && !bad[top];
    endfunction

    // Bit 0 of the checkpoint's address marks a valid entry that fails parity
    function logic [VA_W-1:0] checkpoint_entry();
      return {addr[top][VA_W-1:1], valid[top] && bad[top]};
    endfunction
  endclass

endpackage
