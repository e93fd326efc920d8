// Fetch buffer between f3 and f4: a short queue of line accesses laid out on
// the block frame. The head is rewritten as f4 takes its instructions, and a
// squash clears the starts it covers in every slot.
module lth_predecode_buffer
  import lth_pkg::*;
  import lth_predecode_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic recovery_buffer_squash_valid,
    input lth_fetch_pos_t recovery_buffer_squash_pos,
    input logic recovery_buffer_cut_valid,
    input lth_block_pred_t recovery_buffer_cut_pred,
    input logic bound_buffer_push_f3,
    input lth_predecode_entry_t bound_buffer_entry_f3,
    input logic select_buffer_pop_f4,
    input logic select_buffer_update_f4,
    input logic [FRAME_HALFWORDS-1:0] select_buffer_remaining_f4,
    output logic buffer_select_valid_f4,
    output lth_predecode_entry_t buffer_select_entry_f4,
    output logic buffer_select_next_valid_f4,
    output lth_ftq_ptr_t buffer_select_next_ptr_f4,
    output logic buffer_select_next_cond_f4,
    output logic buffer_bound_room
);

  logic [BUFFER_DEPTH-1:0] slot_valid_q;
  lth_predecode_entry_t [BUFFER_DEPTH-1:0] slot_entry_q;

  logic [BUFFER_DEPTH-1:0] shifted_valid;
  lth_predecode_entry_t [BUFFER_DEPTH-1:0] shifted_entry;
  logic [BUFFER_DEPTH-1:0] pushed_valid;
  lth_predecode_entry_t [BUFFER_DEPTH-1:0] pushed_entry;
  logic [BUFFER_DEPTH-1:0] slot_younger;
  logic [BUFFER_DEPTH-1:0] slot_same;
  logic push_younger;
  logic push_same;
  logic [BUFFER_DEPTH-1:0] shifted_younger;
  logic [BUFFER_DEPTH-1:0] shifted_same;
  logic [BUFFER_DEPTH-1:0] pushed_younger;
  logic [BUFFER_DEPTH-1:0] pushed_same;
  logic [BUFFER_DEPTH-1:0] slot_valid_next;
  lth_predecode_entry_t [BUFFER_DEPTH-1:0] slot_entry_next;
  logic slot_load;

  // Squash compares. They are made on the stored and incoming entries and
  // then follow the entries through the pop and push muxes, so that the
  // late pop does not wait for a pointer compare.
  always_comb begin
    for (int s = 0; s < BUFFER_DEPTH; s++) begin
      slot_younger[s] = ftq_younger(slot_entry_q[s].ptr, recovery_buffer_squash_pos.ptr);
      slot_same[s] = (slot_entry_q[s].ptr == recovery_buffer_squash_pos.ptr);
    end
  end

  assign push_younger = ftq_younger(bound_buffer_entry_f3.ptr, recovery_buffer_squash_pos.ptr);
  assign push_same = (bound_buffer_entry_f3.ptr == recovery_buffer_squash_pos.ptr);

  // Pop or rewrite the head
  always_comb begin
    shifted_valid = slot_valid_q;
    shifted_entry = slot_entry_q;
    shifted_younger = slot_younger;
    shifted_same = slot_same;
    if (select_buffer_pop_f4) begin
      for (int s = 0; s < BUFFER_DEPTH - 1; s++) begin
        shifted_valid[s] = slot_valid_q[s+1];
        shifted_entry[s] = slot_entry_q[s+1];
        shifted_younger[s] = slot_younger[s+1];
        shifted_same[s] = slot_same[s+1];
      end
      shifted_valid[BUFFER_DEPTH-1] = 1'b0;
    end else if (select_buffer_update_f4) begin
      shifted_entry[0].start   = select_buffer_remaining_f4;
      shifted_entry[0].restart = 1'b0;
    end
  end

  // Push into the first free slot
  always_comb begin
    pushed_valid = shifted_valid;
    pushed_entry = shifted_entry;
    pushed_younger = shifted_younger;
    pushed_same = shifted_same;
    for (int s = 0; s < BUFFER_DEPTH; s++) begin
      if (bound_buffer_push_f3 && !shifted_valid[s] && ((s == 0) || shifted_valid[(s+BUFFER_DEPTH-1)%BUFFER_DEPTH])) begin
        pushed_valid[s] = 1'b1;
        pushed_entry[s] = bound_buffer_entry_f3;
        pushed_younger[s] = push_younger;
        pushed_same[s] = push_same;
      end
    end
  end

  // Squash: younger entries go, the squashed entry keeps the starts before
  // the squash offset and takes the corrected prediction of a cut
  always_comb begin
    slot_valid_next = pushed_valid;
    slot_entry_next = pushed_entry;
    if (recovery_buffer_squash_valid) begin
      for (int s = 0; s < BUFFER_DEPTH; s++) begin
        if (pushed_younger[s]) begin
          slot_valid_next[s] = 1'b0;
        end
        if (pushed_same[s]) begin
          if (recovery_buffer_cut_valid) begin
            slot_entry_next[s] = lth_predecode_patch(pushed_entry[s], recovery_buffer_cut_pred,
                                                     recovery_buffer_squash_pos.offset);
          end
          for (int p = 0; p < FRAME_HALFWORDS; p++) begin
            if ((BLOCK_OFFSET_W + 1)'(2 * p) >= {1'b0, recovery_buffer_squash_pos.offset}) begin
              slot_entry_next[s].start[p] = 1'b0;
            end
          end
        end
      end
    end
  end

  // Payload flops load only when some slot changes
  assign slot_load = select_buffer_pop_f4 || select_buffer_update_f4 || bound_buffer_push_f3 ||
      recovery_buffer_squash_valid;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_valid_q <= '0;
    end else begin
      slot_valid_q <= slot_valid_next;
    end
  end

  always_ff @(posedge clk) begin
    if (slot_load) begin
      slot_entry_q <= slot_entry_next;
    end
  end

  assign buffer_select_valid_f4 = slot_valid_q[0];
  assign buffer_select_entry_f4 = slot_entry_q[0];
  assign buffer_select_next_valid_f4 = slot_valid_q[1];
  assign buffer_select_next_ptr_f4 = slot_entry_q[1].ptr;
  assign buffer_select_next_cond_f4 = slot_entry_q[1].first_cond;
  assign buffer_bound_room = !slot_valid_next[BUFFER_DEPTH-1];

endmodule
