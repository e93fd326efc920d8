// Assertions on the predecode handshakes, lane order and block bookkeeping
module lth_predecode_checker
  import lth_pkg::*;
  import lth_predecode_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic recovery_predecode_squash_valid,
    // Only the block and end offset of squashes and summaries are checked
    /* verilator lint_off UNUSEDSIGNAL */
    input lth_squash_t recovery_predecode_squash,
    input lth_block_info_t predecode_ftq_info_f4,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic icache_predecode_valid_f2,
    input logic predecode_icache_ready_f2,
    input logic predecode_recovery_fix_valid_f4,
    input lth_fetch_fix_t predecode_recovery_fix_f4,
    input logic predecode_ftq_info_valid_f4,
    input logic [DECODE_WIDTH-1:0] predecode_decode_valid_f4,
    input lth_fetch_inst_t [DECODE_WIDTH-1:0] predecode_decode_inst_f4,
    input logic decode_predecode_ready_f4,
    input logic [BUFFER_DEPTH-1:0] buffer_slot_valid,
    input logic held_valid,
    input logic block_valid,
    input logic cut_overflow,
    input logic uc_predecode_take_valid,
    input lth_ftq_ptr_t uc_predecode_take_ptr,
    input logic icache_predecode_oldest_valid,
    input lth_ftq_ptr_t icache_predecode_oldest_ptr,
    input logic [CUT_DEPTH-1:0] cut_valid,
    input lth_fetch_pos_t [CUT_DEPTH-1:0] cut_pos
);

  // Strictly later in program order
  function automatic logic pos_after(lth_fetch_pos_t later, lth_fetch_pos_t earlier);
    return ftq_younger(later.ptr, earlier.ptr) ||
        ((later.ptr == earlier.ptr) && (later.offset > earlier.offset));
  endfunction

  logic squash;
  lth_fetch_pos_t squash_pos;
  logic [DECODE_WIDTH-1:0] taken_lanes;
  logic lanes_in_order;
  logic ends_close_lanes;
  logic window_kept;

  // Last position handed to decode and the last block ended, since a squash.
  // A pointer compare is only meaningful while both entries are live. The
  // delivered block stays live while it is open, because the FTQ frees an
  // entry only after its last instruction. Once it has ended and predecode
  // holds nothing, the entry can commit and the micro-op cache can stream a
  // whole FTQ lap before the next access arrives, so we drop every record
  // of an ended block at that point.
  logic idle;
  logic delivered_open_q;
  logic delivered_valid_q;
  lth_fetch_pos_t delivered_pos_q;
  logic ended_valid_q;
  lth_ftq_ptr_t ended_ptr_q;
  logic [BLOCK_OFFSET_W-1:0] ended_offset_q;
  logic first_after_last;
  logic reopens_ended;

  // Corrections and summaries seen per block
  logic fixed_valid_q;
  logic fixed_closed_q;
  lth_ftq_ptr_t fixed_ptr_q;
  logic [BLOCK_OFFSET_W-1:0] fixed_end_q;
  logic summary_valid_q;
  lth_ftq_ptr_t summary_ptr_q;
  logic [BLOCK_OFFSET_W-1:0] summary_end_q;

  assign squash = recovery_predecode_squash_valid;
  assign squash_pos = recovery_predecode_squash.pos;
  assign taken_lanes = decode_predecode_ready_f4 ? predecode_decode_valid_f4 : '0;

  always_comb begin
    lanes_in_order = 1'b1;
    ends_close_lanes = 1'b1;
    window_kept = 1'b1;
    for (int k = 0; k < DECODE_WIDTH; k++) begin
      if (predecode_decode_valid_f4[k] &&
          (predecode_decode_inst_f4[k].pos.offset >= BLOCK_OFFSET_W'(BLOCK_WINDOW_BYTES))) begin
        window_kept = 1'b0;
      end
      if ((k > 0) && predecode_decode_valid_f4[k]) begin
        if (!pos_after(
                predecode_decode_inst_f4[k].pos,
                predecode_decode_inst_f4[(k+DECODE_WIDTH-1)%DECODE_WIDTH].pos
            )) begin
          lanes_in_order = 1'b0;
        end
        if (predecode_decode_inst_f4[(k+DECODE_WIDTH-1)%DECODE_WIDTH].end_of_block &&
            (predecode_decode_inst_f4[k].pos.ptr == predecode_decode_inst_f4[(k+DECODE_WIDTH-1)%DECODE_WIDTH].pos.ptr)) begin
          ends_close_lanes = 1'b0;
        end
      end
    end
  end

  assign idle = (buffer_slot_valid == '0) && (predecode_decode_valid_f4 == '0) &&
      !(icache_predecode_valid_f2 && predecode_icache_ready_f2);

  assign first_after_last = !delivered_valid_q || !predecode_decode_valid_f4[0] || pos_after(
      predecode_decode_inst_f4[0].pos, delivered_pos_q
  );
  assign reopens_ended = ended_valid_q && predecode_decode_valid_f4[0] &&
      (predecode_decode_inst_f4[0].pos.ptr == ended_ptr_q) &&
      (predecode_decode_inst_f4[0].pos.offset >= ended_offset_q);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      delivered_valid_q <= 1'b0;
      delivered_open_q <= 1'b0;
      ended_valid_q <= 1'b0;
    end else if (squash) begin
      delivered_valid_q <= 1'b0;
      if (ended_valid_q && pos_squashed(
              '{ptr: ended_ptr_q, offset: ended_offset_q}, squash_pos
          )) begin
        ended_valid_q <= 1'b0;
      end
    end else if (idle) begin
      if (!delivered_open_q) begin
        delivered_valid_q <= 1'b0;
      end
      ended_valid_q <= 1'b0;
    end else begin
      for (int k = 0; k < DECODE_WIDTH; k++) begin
        if (taken_lanes[k]) begin
          delivered_valid_q <= 1'b1;
          delivered_open_q  <= !predecode_decode_inst_f4[k].end_of_block;
          delivered_pos_q   <= predecode_decode_inst_f4[k].pos;
          if (predecode_decode_inst_f4[k].end_of_block) begin
            ended_valid_q <= 1'b1;
            ended_ptr_q <= predecode_decode_inst_f4[k].pos.ptr;
            ended_offset_q <= predecode_decode_inst_f4[k].pos.offset;
          end
        end
      end
    end
  end

  // A squash in the cycle of a correction or summary discards it when it
  // covers the block
  function automatic logic covers(lth_ftq_ptr_t ptr, logic [BLOCK_OFFSET_W-1:0] end_offset);
    return squash && (ftq_younger(ptr, squash_pos.ptr) ||
                      ((ptr == squash_pos.ptr) && (squash_pos.offset < end_offset)));
  endfunction

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fixed_valid_q   <= 1'b0;
      fixed_closed_q  <= 1'b0;
      summary_valid_q <= 1'b0;
    end else begin
      if (fixed_valid_q && (covers(fixed_ptr_q, fixed_end_q) || (idle && fixed_closed_q))) begin
        fixed_valid_q <= 1'b0;
      end
      if (predecode_recovery_fix_valid_f4 && !covers(
              predecode_recovery_fix_f4.ptr, predecode_recovery_fix_f4.old_end_offset
          )) begin
        fixed_valid_q <= 1'b1;
        fixed_closed_q <= !predecode_recovery_fix_f4.extend;
        fixed_ptr_q <= predecode_recovery_fix_f4.ptr;
        fixed_end_q <= predecode_recovery_fix_f4.extend ?
            predecode_recovery_fix_f4.old_end_offset : predecode_recovery_fix_f4.pred.end_offset;
      end
      if (summary_valid_q && (covers(summary_ptr_q, summary_end_q) || idle)) begin
        summary_valid_q <= 1'b0;
      end
      if (predecode_ftq_info_valid_f4 && !covers(
              predecode_ftq_info_f4.ptr, predecode_ftq_info_f4.last_br_offset + 1'b1
          )) begin
        summary_valid_q <= 1'b1;
        summary_ptr_q   <= predecode_ftq_info_f4.ptr;
        summary_end_q   <= predecode_ftq_info_f4.end_offset;
      end
    end
  end

  // The flag is set by the falling edge of reset, so the quiet checks start at
  // the first clock edge of reset. A testbench must give that falling edge
  // before the first clock edge. Without it the unit stays unreset until the
  // first clock edge, and the checks start only at the second.
  // verilator lint_off PROCASSINIT
  // Testbench-only flag: the declaration gives its start value
  logic reset_applied_q = 1'b0;
  // verilator lint_on PROCASSINIT
  // The flag samples the asynchronous reset on purpose
  /* verilator lint_off SYNCASYNCNET */
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reset_applied_q <= 1'b1;
    end
  end
  /* verilator lint_on SYNCASYNCNET */

  // Assertions sample the asynchronous reset as a disable condition
  /* verilator lint_off SYNCASYNCNET */

  // Reset. The check assumes reset starts with a falling edge of rst_n, as
  // the reset synchronizer provides.
  a_quiet_in_reset :
  assert property (@(posedge clk)
    !rst_n && reset_applied_q |-> ((predecode_decode_valid_f4 == '0) && !predecode_icache_ready_f2 &&
                !predecode_recovery_fix_valid_f4 && !predecode_ftq_info_valid_f4));

  // Decode handshake
  a_lanes_packed :
  assert property (@(posedge clk) disable iff (!rst_n)
    (predecode_decode_valid_f4 & (predecode_decode_valid_f4 + 1'b1)) == '0);

  a_output_held :
  assert property (@(posedge clk) disable iff (!rst_n)
    ((|predecode_decode_valid_f4) && !decode_predecode_ready_f4 && !squash) |=>
      ((predecode_decode_valid_f4 == $past(
      predecode_decode_valid_f4
  )) && (predecode_decode_inst_f4 == $past(
      predecode_decode_inst_f4
  ))));

  a_lanes_in_order :
  assert property (@(posedge clk) disable iff (!rst_n) lanes_in_order);

  a_positions_increase :
  assert property (@(posedge clk) disable iff (!rst_n) first_after_last);

  a_window_kept :
  assert property (@(posedge clk) disable iff (!rst_n) window_kept);

  // Block ends
  a_end_closes_lanes :
  assert property (@(posedge clk) disable iff (!rst_n) ends_close_lanes);

  a_end_once :
  assert property (@(posedge clk) disable iff (!rst_n) !reopens_ended);

  a_fix_once :
  assert property (@(posedge clk) disable iff (!rst_n)
    !(predecode_recovery_fix_valid_f4 && fixed_valid_q && fixed_closed_q &&
      (predecode_recovery_fix_f4.ptr == fixed_ptr_q)));

  a_fix_extends_by_one_halfword :
  assert property (@(posedge clk) disable iff (!rst_n)
    !(predecode_recovery_fix_valid_f4 && predecode_recovery_fix_f4.extend) ||
      ((predecode_recovery_fix_f4.pred.end_offset ==
        predecode_recovery_fix_f4.old_end_offset + BLOCK_OFFSET_W'(2)) &&
       !predecode_recovery_fix_f4.pred.taken));

  a_summary_once :
  assert property (@(posedge clk) disable iff (!rst_n)
    !(predecode_ftq_info_valid_f4 && summary_valid_q &&
      (predecode_ftq_info_f4.ptr == summary_ptr_q)));

  // Fetch buffer
  a_buffer_packed :
  assert property (@(posedge clk) disable iff (!rst_n)
    (buffer_slot_valid & (buffer_slot_valid + 1'b1)) == '0);

  a_push_has_room :
  assert property (@(posedge clk) disable iff (!rst_n)
    !(icache_predecode_valid_f2 && predecode_icache_ready_f2 && buffer_slot_valid[BUFFER_DEPTH-1]));

  a_cut_room :
  assert property (@(posedge clk) disable iff (!rst_n) !cut_overflow);

  // No access of a block the micro-op cache took reaches predecode, so none
  // of its squash points may stay
  for (genvar c = 0; c < CUT_DEPTH; c++) begin : g_cut
    a_no_point_of_taken_block :
    assert property (@(posedge clk) disable iff (!rst_n) uc_predecode_take_valid |=>
      !(cut_valid[c] && (cut_pos[c].ptr == $past(
        uc_predecode_take_ptr
    ))));
  end

  // A point stays only while the I-cache holds an access of its block or an
  // older one
  logic oldest_valid_q;
  lth_ftq_ptr_t oldest_ptr_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      oldest_valid_q <= 1'b0;
      oldest_ptr_q   <= '0;
    end else begin
      oldest_valid_q <= icache_predecode_oldest_valid;
      oldest_ptr_q   <= icache_predecode_oldest_ptr;
    end
  end

  for (genvar c = 0; c < CUT_DEPTH; c++) begin : g_cut_held
    a_point_in_flight :
    assert property (@(posedge clk) disable iff (!rst_n)
      cut_valid[c] |-> (oldest_valid_q && !ftq_younger(
        oldest_ptr_q, cut_pos[c].ptr
    )));
  end

  a_held_in_block :
  assert property (@(posedge clk) disable iff (!rst_n) !held_valid || block_valid);

  /* verilator lint_on SYNCASYNCNET */

endmodule

bind lth_predecode lth_predecode_checker u_lth_predecode_checker (
    .clk                            (clk),
    .rst_n                          (rst_n),
    .recovery_predecode_squash_valid(recovery_predecode_squash_valid),
    .recovery_predecode_squash      (recovery_predecode_squash),
    .icache_predecode_valid_f2      (icache_predecode_valid_f2),
    .predecode_icache_ready_f2      (predecode_icache_ready_f2),
    .predecode_recovery_fix_valid_f4(predecode_recovery_fix_valid_f4),
    .predecode_recovery_fix_f4      (predecode_recovery_fix_f4),
    .predecode_ftq_info_valid_f4    (predecode_ftq_info_valid_f4),
    .predecode_ftq_info_f4          (predecode_ftq_info_f4),
    .predecode_decode_valid_f4      (predecode_decode_valid_f4),
    .predecode_decode_inst_f4       (predecode_decode_inst_f4),
    .decode_predecode_ready_f4      (decode_predecode_ready_f4),
    .buffer_slot_valid              (u_buffer.slot_valid_q),
    .held_valid                     (held_valid_q),
    .block_valid                    (block_valid_q),
    .cut_overflow                   (cut_overflow),
    .uc_predecode_take_valid        (uc_predecode_take_valid),
    .uc_predecode_take_ptr          (uc_predecode_take_ptr),
    .icache_predecode_oldest_valid  (icache_predecode_oldest_valid),
    .icache_predecode_oldest_ptr    (icache_predecode_oldest_ptr),
    .cut_valid                      (u_cut.cut_valid_q),
    .cut_pos                        (u_cut.cut_pos_q)
);
