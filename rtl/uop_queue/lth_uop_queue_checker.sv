// Assertions on micro-op queue order, conservation and handshakes
//
// Every property is one clocked boolean expression so the same set can be
// proved on a small queue (DEPTH = 8) as well as simulated at full depth.
module lth_uop_queue_checker
  import lth_pkg::*;
#(
    parameter  int unsigned DEPTH = UQ_DEPTH,
    localparam int unsigned IDX_W = $clog2(DEPTH),
    localparam int unsigned PTR_W = IDX_W + 1
) (
    input logic clk,
    input logic rst_n,
    input logic recovery_uq_squash_valid,
    input lth_fetch_pos_t recovery_uq_squash_pos,
    input logic recovery_uq_continue,
    input logic [DECODE_WIDTH-1:0] decode_uq_valid_d1,
    input lth_uq_entry_t [DECODE_WIDTH-1:0] decode_uq_entry_d1,
    input logic uq_decode_ready_d1,
    input logic [UC_WIDTH-1:0] uc_uq_valid_u2,
    input lth_uq_entry_t [UC_WIDTH-1:0] uc_uq_entry_u2,
    input logic uq_uc_ready_u2,
    input logic [RENAME_WIDTH-1:0] uq_rename_valid,
    input logic rename_uq_ready,
    input logic uq_recovery_restart_valid,
    input logic uq_recovery_ftq_error_valid,
    input logic uq_ras_err_valid,
    input logic [RENAME_WIDTH-1:0] out_parity_error,
    input logic [RENAME_WIDTH-1:0] out_addr_error,
    input logic discard,
    input logic write_drop,
    input logic [PTR_W-1:0] head_q,
    input logic [PTR_W-1:0] tail_q,
    input lth_fetch_pos_t slot_pos_q[DEPTH],
    input lth_uq_entry_t out_entry[RENAME_WIDTH],
    input logic [RENAME_WIDTH-1:0] out_mark,
    input logic [RENAME_WIDTH-1:0] out_taken,
    input logic recovery_uq_cut_pred_valid,
    input logic recovery_uq_cut_taken,
    input logic [$clog2(UQ_WRITE_WIDTH+1)-1:0] write_count,
    input logic write_in_order,
    input logic [RENAME_WIDTH-1:0] stream_valid,
    input lth_uq_entry_t stream_entry[RENAME_WIDTH],
    input logic [FTQ_IDX_W-1:0] uq_ftq_addr_idx_q[RENAME_WIDTH]
);

  localparam int unsigned COUNT_W = 32;
  localparam int unsigned ROOM = BLOCK_MAX_INSTS;

  logic [PTR_W-1:0] occupancy;
  logic [COUNT_W-1:0] in_total_q;
  logic [COUNT_W-1:0] out_total_q;
  logic [COUNT_W-1:0] squashed_total_q;
  logic [COUNT_W-1:0] written;
  logic [COUNT_W-1:0] delivered;
  logic [COUNT_W-1:0] squashed;
  logic [RENAME_WIDTH-1:0] lane_delivered;
  lth_fetch_pos_t last_pos_q;
  logic last_valid_q;
  lth_fetch_pos_t newest_pos;
  logic out_of_order;
  logic group_out_of_order;
  logic stale_end;
  logic [COUNT_W-1:0] dropped;
  logic bad_to_rename;
  logic discard_q;
  logic [COUNT_W-1:0] offered;
  logic [RENAME_WIDTH-1:0] rename_valid_q;
  lth_fetch_pos_t last_written_pos;
  logic missing_end;

  // Position of the last micro-op written this cycle, by either path
  always_comb begin
    if (uq_uc_ready_u2) begin
      last_written_pos = uc_uq_entry_u2[3'(write_count-1'b1)].pos;
    end else begin
      last_written_pos = decode_uq_entry_d1[2'(write_count-1'b1)].pos;
    end
  end

  // Strictly later position in FTQ order
  function automatic logic pos_after(lth_fetch_pos_t a, lth_fetch_pos_t b);
    return ftq_younger(a.ptr, b.ptr) || ((a.ptr == b.ptr) && (a.offset > b.offset));
  endfunction

  assign occupancy = tail_q - head_q;

  // Micro-ops in, out and squashed this cycle
  always_comb begin
    written = '0;
    if (uq_decode_ready_d1) begin
      for (int lane = 0; lane < DECODE_WIDTH; lane++) begin
        written = written + COUNT_W'(decode_uq_valid_d1[lane] && !(recovery_uq_squash_valid &&
            pos_squashed(decode_uq_entry_d1[lane].pos, recovery_uq_squash_pos)));
      end
    end
    if (uq_uc_ready_u2) begin
      for (int lane = 0; lane < UC_WIDTH; lane++) begin
        written = written + COUNT_W'(uc_uq_valid_u2[lane] && !(recovery_uq_squash_valid &&
            pos_squashed(uc_uq_entry_u2[lane].pos, recovery_uq_squash_pos)));
      end
    end
  end

  always_comb begin
    delivered = '0;
    for (int k = 0; k < RENAME_WIDTH; k++) begin
      lane_delivered[k] = rename_uq_ready && uq_rename_valid[k] &&
          !(recovery_uq_squash_valid && pos_squashed(out_entry[k].pos, recovery_uq_squash_pos));
      delivered = delivered + COUNT_W'(lane_delivered[k]);
    end
  end

  always_comb begin
    squashed = '0;
    for (int i = 0; i < DEPTH; i++) begin
      logic [IDX_W-1:0] distance;
      distance = IDX_W'(i) - head_q[IDX_W-1:0];
      if (recovery_uq_squash_valid && (PTR_W'(distance) < occupancy) && pos_squashed(
              slot_pos_q[i], recovery_uq_squash_pos
          )) begin
        squashed = squashed + 1'b1;
      end
    end
  end

  // A discard drops every micro-op held except the lanes offered in front
  // of the failing one, which rename takes or which stay offered
  always_comb begin
    offered = '0;
    for (int k = 0; k < RENAME_WIDTH; k++) begin
      offered = offered + COUNT_W'(uq_rename_valid[k]);
    end
  end

  assign dropped = discard ? (COUNT_W'(occupancy) - offered) : squashed;

  // No micro-op that failed a check is offered to rename
  always_comb begin
    bad_to_rename = 1'b0;
    for (int k = 0; k < RENAME_WIDTH; k++) begin
      if (uq_rename_valid[k] && (out_parity_error[k] || out_addr_error[k])) begin
        bad_to_rename = 1'b1;
      end
    end
  end

  // The output lanes hold PCs formed from the FTQ a cycle or more ago, and
  // the FTQ passes a cut's new prediction on only in the cut's own cycle. A
  // squash must therefore never leave an end-of-block micro-op of its own
  // block in the output lanes, except the one that ends where a cut ends the
  // block or runs across the cut, which the queue marks itself, and one that
  // already falls through to the point of a cut that is not taken. Nor may
  // it leave that micro-op without the mark. Lanes of a faulting block keep
  // the mark of their delivery path.
  always_comb begin
    stale_end = 1'b0;
    missing_end = 1'b0;
    for (int k = 0; k < RENAME_WIDTH; k++) begin
      logic [BLOCK_OFFSET_W:0] lane_end;
      logic reaches_cut;
      logic falls_to_cut;
      lane_end = {1'b0, out_entry[k].pos.offset} +
          (out_entry[k].rvc ? (BLOCK_OFFSET_W + 1)'(2) : (BLOCK_OFFSET_W + 1)'(4));
      reaches_cut = !recovery_uq_continue && (lane_end >= {1'b0, recovery_uq_squash_pos.offset});
      falls_to_cut = !recovery_uq_continue && recovery_uq_cut_pred_valid &&
          !recovery_uq_cut_taken && !out_taken[k] &&
          (lane_end == {1'b0, recovery_uq_squash_pos.offset});
      if (recovery_uq_squash_valid && uq_rename_valid[k] &&
          (out_entry[k].pos.ptr == recovery_uq_squash_pos.ptr)) begin
        if (out_entry[k].end_of_block && !(reaches_cut && out_mark[k]) && !falls_to_cut) begin
          stale_end = 1'b1;
        end
        if (!out_entry[k].end_of_block && reaches_cut && (out_entry[k].exc != EXC_PAGE_FAULT) &&
            (out_entry[k].exc != EXC_ACCESS_FAULT)) begin
          missing_end = 1'b1;
        end
      end
    end
  end

  // Delivery order within one squash epoch
  always_comb begin
    logic have_previous;
    out_of_order = 1'b0;
    have_previous = last_valid_q;
    newest_pos = last_pos_q;
    for (int k = 0; k < RENAME_WIDTH; k++) begin
      if (lane_delivered[k]) begin
        if (have_previous && !pos_after(out_entry[k].pos, newest_pos)) begin
          out_of_order = 1'b1;
        end
        have_previous = 1'b1;
        newest_pos = out_entry[k].pos;
      end
    end
  end

  // Positions inside an accepted decode group
  always_comb begin
    group_out_of_order = 1'b0;
    for (int lane = 1; lane < DECODE_WIDTH; lane++) begin
      if (uq_decode_ready_d1 && decode_uq_valid_d1[lane] && !pos_after(
              decode_uq_entry_d1[lane].pos, decode_uq_entry_d1[lane-1].pos
          )) begin
        group_out_of_order = 1'b1;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_total_q <= '0;
      out_total_q <= '0;
      squashed_total_q <= '0;
      last_valid_q <= 1'b0;
      last_pos_q <= '0;
      discard_q <= 1'b0;
      rename_valid_q <= '0;
    end else begin
      discard_q <= discard;
      rename_valid_q <= uq_rename_valid;
      in_total_q <= in_total_q + (write_drop ? '0 : written);
      out_total_q <= out_total_q + delivered;
      squashed_total_q <= squashed_total_q + dropped;
      last_pos_q <= newest_pos;
      if (delivered != '0) begin
        last_valid_q <= 1'b1;
      end else if (recovery_uq_squash_valid) begin
        last_valid_q <= 1'b0;
      end
    end
  end

  // The flag is set by the falling edge of reset, so the quiet checks start at
  // the first clock edge of reset. When random initial state leaves the
  // synchronized reset low from time zero there is no falling edge, the first
  // clock edge resets the unit, and the checks start at the second edge.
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

  a_conservation :
  assert property (@(posedge clk) disable iff (!rst_n)
    in_total_q == out_total_q + squashed_total_q + COUNT_W'(occupancy));

  a_bounded :
  assert property (@(posedge clk) disable iff (!rst_n) occupancy <= PTR_W'(DEPTH));

  a_delivery_order :
  assert property (@(posedge clk) disable iff (!rst_n) !out_of_order);

  a_write_needs_ready :
  assert property (@(posedge clk) disable iff (!rst_n)
    (write_count == '0) || (uq_decode_ready_d1 && decode_uq_valid_d1[0]) ||
    (uq_uc_ready_u2 && uc_uq_valid_u2[0]));

  a_ready_has_room :
  assert property (@(posedge clk) disable iff (!rst_n)
    !(uq_decode_ready_d1 || uq_uc_ready_u2) ||
    ((PTR_W'(DEPTH) - occupancy) >= PTR_W'(ROOM)));

  // In a squash cycle only lanes before the squash point are written
  a_no_squashed_write :
  assert property (@(posedge clk) disable iff (!rst_n)
    !recovery_uq_squash_valid || (write_count == '0) ||
    !pos_squashed(
      last_written_pos, recovery_uq_squash_pos
  ));

  a_write_in_ftq_order :
  assert property (@(posedge clk) disable iff (!rst_n) (write_count == '0) || write_in_order);

  a_decode_group_order :
  assert property (@(posedge clk) disable iff (!rst_n) !group_out_of_order);

  a_decode_lanes_packed :
  assert property (@(posedge clk) disable iff (!rst_n)
    (decode_uq_valid_d1 & (decode_uq_valid_d1 + 1'b1)) == '0);

  a_no_missing_end :
  assert property (@(posedge clk) disable iff (!rst_n) !missing_end);

  a_no_stale_end :
  assert property (@(posedge clk) disable iff (!rst_n) !stale_end);

  a_rename_lanes_packed :
  assert property (@(posedge clk) disable iff (!rst_n)
    (uq_rename_valid & (uq_rename_valid + 1'b1)) == '0);

  a_no_bad_uop_to_rename :
  assert property (@(posedge clk) disable iff (!rst_n) !bad_to_rename);

  a_restart_follows_discard :
  assert property (@(posedge clk) disable iff (!rst_n)
    (uq_recovery_restart_valid || uq_recovery_ftq_error_valid) == discard_q);

  a_one_request :
  assert property (@(posedge clk) disable iff (!rst_n)
    !(uq_recovery_restart_valid && uq_recovery_ftq_error_valid));

  a_nothing_new_after_discard :
  assert property (@(posedge clk) disable iff (!rst_n)
    !discard_q || ((uq_rename_valid & ~rename_valid_q) == '0));

  // The FTQ table is read ahead of the write lanes' accept
  for (genvar i = 0; i < RENAME_WIDTH; i++) begin : g_stream
    a_stream_reads_own_entry :
    assert property (@(posedge clk) disable iff (!rst_n)
      !stream_valid[i] || (uq_ftq_addr_idx_q[i] == stream_entry[i].pos.ptr.idx));
  end

  a_report_follows_parity :
  assert property (@(posedge clk) disable iff (!rst_n) !uq_ras_err_valid || discard_q);

  a_quiet_in_reset :
  assert property (@(posedge clk)
    rst_n || !reset_applied_q || (!uq_decode_ready_d1 && !uq_uc_ready_u2 && (uq_rename_valid == '0)));

  /* verilator lint_on SYNCASYNCNET */

endmodule

bind lth_uop_queue lth_uop_queue_checker #(
    .DEPTH(DEPTH)
) u_lth_uop_queue_checker (
    .clk                        (clk),
    .rst_n                      (rst_n),
    .recovery_uq_squash_valid   (recovery_uq_squash_valid),
    .recovery_uq_squash_pos     (recovery_uq_squash.pos),
    .recovery_uq_continue       (recovery_uq_continue),
    .decode_uq_valid_d1         (decode_uq_valid_d1),
    .decode_uq_entry_d1         (decode_uq_entry_d1),
    .uq_decode_ready_d1         (uq_decode_ready_d1),
    .uc_uq_valid_u2             (uc_uq_valid_u2),
    .uc_uq_entry_u2             (uc_uq_entry_u2),
    .uq_uc_ready_u2             (uq_uc_ready_u2),
    .uq_rename_valid            (uq_rename_valid),
    .rename_uq_ready            (rename_uq_ready),
    .uq_recovery_restart_valid  (uq_recovery_restart_valid),
    .uq_recovery_ftq_error_valid(uq_recovery_ftq_error_valid),
    .uq_ras_err_valid           (uq_ras_err_valid),
    .out_parity_error           (uq_parity_error_q),
    .out_addr_error             (out_addr_error_q),
    .discard                    (discard),
    .write_drop                 (write_drop),
    .head_q                     (head_q),
    .tail_q                     (tail_q),
    .slot_pos_q                 (slot_pos_q),
    .out_entry                  (out_entry_shown),
    .out_mark                   (out_mark),
    .out_taken                  (out_shown_taken),
    .recovery_uq_cut_pred_valid (recovery_uq_cut_pred_valid),
    .recovery_uq_cut_taken      (recovery_uq_cut_taken),
    .write_count                (write_count),
    .write_in_order             (write_in_order),
    .stream_valid               (stream_valid),
    .stream_entry               (stream_entry),
    .uq_ftq_addr_idx_q          (uq_ftq_addr_idx_q)
);
