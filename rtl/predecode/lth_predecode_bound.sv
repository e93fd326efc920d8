// f3 instruction boundaries. The line access is rotated onto the block frame
// (one halfword per block offset 0 .. 32), the first half of an instruction
// held back from the previous access is put in front of it, and the
// instruction starts are found from the chain start. The start chain runs in
// groups of four halfwords, each solved for all of its entry phases and then
// selected group by group, so the depth grows with the group count rather
// than with the halfword count.
module lth_predecode_bound
  import lth_pkg::*;
  import lth_predecode_pkg::*;
(
    // The line address, set and way are not needed to find instructions
    /* verilator lint_off UNUSEDSIGNAL */
    input lth_fetch_line_t bound_line,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic bound_continue,
    input logic bound_held_valid,
    input logic [HALF_W-1:0] bound_held_half,
    input logic bound_held_installed,
    input logic [BLOCK_OFFSET_W:0] bound_keep_offset,
    input logic bound_restart,
    input logic [BLOCK_SLOT_W-1:0] bound_prior_count,
    input logic [BLOCK_HALFWORDS-1:0] bound_prior_cond_mask,
    input logic [1:0] bound_prior_cond_count,
    output lth_predecode_entry_t bound_entry,
    output logic bound_hold_valid,
    output logic [HALF_W-1:0] bound_hold_half,
    output logic bound_hold_installed
);

  logic [LINE_HALFWORDS-1:0][HALF_W-1:0] line_half;
  logic [FRAME_POS_W-1:0] first_pos;
  logic [FRAME_POS_W-1:0] last_pos;
  logic [FRAME_POS_W-1:0] held_pos;
  logic [FRAME_POS_W-1:0] chain_pos;
  logic held_here;
  logic exc_access;

  logic [FRAME_HALFWORDS-1:0][HALF_W-1:0] frame_half;
  logic [FRAME_HALFWORDS-1:0] frame_beat;
  logic [FRAME_HALFWORDS-1:0] in_access;
  logic [FRAME_HALFWORDS-1:0] available;
  logic [FRAME_HALFWORDS-1:0] held_slot;
  logic [FRAME_HALFWORDS-1:0] chain_slot;
  logic [FRAME_HALFWORDS-1:0] keep;
  logic [FRAME_HALFWORDS-1:0] wide;
  logic [FRAME_HALFWORDS-1:0] poisoned;
  logic [FRAME_HALFWORDS:0] poisoned_next;
  logic [FRAME_HALFWORDS:0] available_next;

  // Start chain per group and entry phase: idle (chain not begun), head
  // (group begins with an instruction), tail (group begins with the second
  // half of a 32-bit instruction)
  logic [FRAME_GROUPS-1:0][3:0] group_start_idle;
  logic [FRAME_GROUPS-1:0][3:0] group_start_head;
  logic [FRAME_GROUPS-1:0][3:0] group_start_tail;
  logic [FRAME_GROUPS-1:0] group_exit_idle;
  logic [FRAME_GROUPS-1:0] group_exit_head;
  logic [FRAME_GROUPS-1:0] group_exit_tail;
  logic [FRAME_GROUPS-1:0] group_idle;
  logic [FRAME_GROUPS:0] group_tail_in;
  logic [FRAME_GROUPS*4-1:0] chain_start;

  logic [FRAME_HALFWORDS-1:0] start;
  logic [FRAME_HALFWORDS-1:0] complete;
  logic [FRAME_HALFWORDS-1:0] first_bad;
  logic [FRAME_HALFWORDS-1:0] second_bad;
  logic [FRAME_HALFWORDS-1:0] open_start;
  logic [FRAME_HALFWORDS-1:0] fault_start;
  logic [FRAME_HALFWORDS-1:0] jump;
  logic [FRAME_HALFWORDS-1:0] cond;
  logic [FRAME_HALFWORDS-1:0] jump_start;
  logic [FRAME_HALFWORDS-1:0] jump_first;
  logic [FRAME_HALFWORDS-1:0][JUMP_DISTANCE_W-1:0] jump_distance;

  // Frame layout
  assign line_half  = bound_line.data;
  assign first_pos  = FRAME_POS_W'(bound_line.first_offset[BLOCK_OFFSET_W-1:1]);
  assign last_pos   = FRAME_POS_W'(bound_line.last_offset[BLOCK_OFFSET_W-1:1]);
  assign held_here  = bound_continue && bound_held_valid;
  assign held_pos   = first_pos - FRAME_POS_W'(1);
  assign chain_pos  = held_here ? held_pos : first_pos;
  assign exc_access = (bound_line.exc != EXC_NONE);

  always_comb begin
    for (int p = 0; p < FRAME_HALFWORDS; p++) begin
      logic [LINE_OFFSET_W-2:0] line_pos;
      line_pos = bound_line.start_va[LINE_OFFSET_W-1:1] + (LINE_OFFSET_W - 1)'(p);
      held_slot[p] = held_here && (held_pos == FRAME_POS_W'(p));
      chain_slot[p] = (chain_pos == FRAME_POS_W'(p));
      in_access[p] = (FRAME_POS_W'(p) >= first_pos) && (FRAME_POS_W'(p) < last_pos);
      available[p] = in_access[p] || held_slot[p];
      frame_half[p] = held_slot[p] ? bound_held_half : line_half[line_pos];
      frame_beat[p] = line_pos[LINE_OFFSET_W-2];
      poisoned[p] = in_access[p] && bound_line.poison[frame_beat[p]];
      keep[p] = ((BLOCK_OFFSET_W + 1)'(2 * p) < bound_keep_offset);
      wide[p] = (frame_half[p][1:0] == 2'b11);
    end
  end

  assign poisoned_next  = {1'b0, poisoned} >> 1;
  assign available_next = {1'b0, available} >> 1;

  // Start chain inside each group, for every entry phase
  always_comb begin
    for (int g = 0; g < FRAME_GROUPS; g++) begin
      logic active_idle;
      logic active_head;
      logic active_tail;
      logic tail_idle;
      logic tail_head;
      logic tail_tail;
      active_idle = 1'b0;
      active_head = 1'b1;
      active_tail = 1'b1;
      tail_idle   = 1'b0;
      tail_head   = 1'b0;
      tail_tail   = 1'b1;
      for (int j = 0; j < 4; j++) begin
        if (g * 4 + j < FRAME_HALFWORDS) begin
          group_start_idle[g][j] = chain_slot[g*4+j] || (active_idle && !tail_idle);
          group_start_head[g][j] = chain_slot[g*4+j] || (active_head && !tail_head);
          group_start_tail[g][j] = chain_slot[g*4+j] || (active_tail && !tail_tail);
          active_idle = active_idle || chain_slot[g*4+j];
          tail_idle = group_start_idle[g][j] && wide[g*4+j];
          tail_head = group_start_head[g][j] && wide[g*4+j];
          tail_tail = group_start_tail[g][j] && wide[g*4+j];
        end else begin
          group_start_idle[g][j] = 1'b0;
          group_start_head[g][j] = 1'b0;
          group_start_tail[g][j] = 1'b0;
        end
      end
      group_exit_idle[g] = tail_idle;
      group_exit_head[g] = tail_head;
      group_exit_tail[g] = tail_tail;
      group_idle[g] = (FRAME_POS_W'(g * 4) <= chain_pos);
    end
  end

  // Group selection ripples one 2:1 mux per group
  always_comb begin
    group_tail_in[0] = 1'b0;
    for (int g = 0; g < FRAME_GROUPS; g++) begin
      if (group_idle[g]) begin
        chain_start[g*4+:4] = group_start_idle[g];
        group_tail_in[g+1]  = group_exit_idle[g];
      end else if (group_tail_in[g]) begin
        chain_start[g*4+:4] = group_start_tail[g];
        group_tail_in[g+1]  = group_exit_tail[g];
      end else begin
        chain_start[g*4+:4] = group_start_head[g];
        group_tail_in[g+1]  = group_exit_head[g];
      end
    end
  end

  // Faults, lengths and starts. An access with exc carries no data, so only
  // its first instruction exists, sized as a 32-bit one.
  always_comb begin
    for (int p = 0; p < FRAME_HALFWORDS; p++) begin
      if (exc_access) begin
        start[p] = chain_slot[p] && keep[p];
        first_bad[p] = !held_slot[p];
        second_bad[p] = held_slot[p];
        complete[p] = 1'b1;
      end else begin
        start[p] = chain_start[p] && available[p] && keep[p];
        first_bad[p] = poisoned[p];
        second_bad[p] = wide[p] && available_next[p] && poisoned_next[p];
        complete[p] = !wide[p] || available_next[p] || first_bad[p];
      end
      open_start[p]  = start[p] && !complete[p];
      fault_start[p] = start[p] && (first_bad[p] || second_bad[p]);
    end
  end

  // Control-transfer classes and the distance of a JAL from the block start
  always_comb begin
    for (int p = 0; p < FRAME_HALFWORDS; p++) begin
      logic [INST_W-1:0] word;
      logic [20:0] offset_wide;
      logic [11:0] offset_short;
      word = {((p + 1 < FRAME_HALFWORDS) ? frame_half[(p+1)%FRAME_HALFWORDS] : '0), frame_half[p]};
      offset_wide = {word[31], word[19:12], word[20], word[30:21], 1'b0};
      offset_short = {
        word[12], word[8], word[10:9], word[6], word[7], word[2], word[11], word[5:3], 1'b0
      };
      if (wide[p]) begin
        jump[p] = (word[6:0] == OPCODE_JAL);
        cond[p] = (word[6:0] == OPCODE_BRANCH) && (word[14:13] != 2'b01);
        jump_distance[p] = JUMP_DISTANCE_W'(signed'(offset_wide)) + JUMP_DISTANCE_W'(2 * p);
      end else begin
        jump[p] = (word[1:0] == 2'b01) && (word[15:13] == 3'b101);
        cond[p] = (word[1:0] == 2'b01) && (word[15:14] == 2'b11);
        jump_distance[p] = JUMP_DISTANCE_W'(signed'(offset_short)) + JUMP_DISTANCE_W'(2 * p);
      end
      jump_start[p] = start[p] && jump[p] && complete[p] && !fault_start[p];
    end
  end

  // First jump of the access; later ones lie past the block end
  assign jump_first = jump_start & (~jump_start + FRAME_HALFWORDS'(1));

  always_comb begin
    bound_entry.jump_distance = '0;
    for (int p = 0; p < FRAME_HALFWORDS; p++) begin
      bound_entry.jump_distance |= jump_distance[p] & {JUMP_DISTANCE_W{jump_first[p]}};
    end
  end

  // Entry
  always_comb begin
    bound_entry.ptr = bound_line.ptr;
    bound_entry.start_va = bound_line.start_va;
    bound_entry.pred = bound_line.pred;
    bound_entry.last_access = bound_line.last_access;
    bound_entry.restart = bound_restart;
    bound_entry.prior_count = bound_prior_count;
    bound_entry.prior_cond_mask = bound_prior_cond_mask;
    bound_entry.prior_cond_count = bound_prior_cond_count;
    bound_entry.half = frame_half;
    bound_entry.start = start;
    bound_entry.wide = exc_access ? '1 : wide;
    bound_entry.complete = complete;
    bound_entry.jump = jump & ~fault_start;
    // Conditional branches are kept at every instruction start of the
    // access, squashed or not, because a block ends before its third one.
    // One whose first half arrived counts even when its second half faults.
    bound_entry.cond = cond & chain_start[FRAME_HALFWORDS-1:0] & available & ~first_bad;
    bound_entry.first_cond = |(cond & ~first_bad & start & (~start + FRAME_HALFWORDS'(1)));
    bound_entry.last_offset = bound_line.last_offset;
    for (int p = 0; p < FRAME_HALFWORDS; p++) begin
      if (exc_access) begin
        bound_entry.exc[p] = bound_line.exc;
      end else if (first_bad[p] || second_bad[p]) begin
        bound_entry.exc[p] = EXC_ACCESS_FAULT;
      end else begin
        bound_entry.exc[p] = EXC_NONE;
      end
      bound_entry.second_half[p] = !first_bad[p] && second_bad[p];
      bound_entry.installed[p]   = bound_line.installed && (!held_slot[p] || bound_held_installed);
    end
  end

  // First half held for the next access
  assign bound_hold_valid = !exc_access && (|open_start) && !(|fault_start);
  assign bound_hold_half = frame_half[last_pos-FRAME_POS_W'(1)];
  assign bound_hold_installed = bound_line.installed;

endmodule
