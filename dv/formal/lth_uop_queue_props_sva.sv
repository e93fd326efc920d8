// Micro-op queue order and conservation checks for simulation, the
// concurrent form of the formal proof's properties
module lth_uop_queue_props_sva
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
    input logic [DECODE_WIDTH-1:0] decode_uq_valid_d1,
    input lth_uq_entry_t [DECODE_WIDTH-1:0] decode_uq_entry_d1,
    input logic uq_decode_ready_d1,
    input logic [UC_WIDTH-1:0] uc_uq_valid_u2,
    input lth_uq_entry_t [UC_WIDTH-1:0] uc_uq_entry_u2,
    input logic uq_uc_ready_u2,
    input logic [RENAME_WIDTH-1:0] uq_rename_valid,
    input lth_uop_t [RENAME_WIDTH-1:0] uq_rename_uop,
    input logic rename_uq_ready,
    input logic [PTR_W-1:0] head_q,
    input logic [PTR_W-1:0] tail_q,
    input logic [UQ_WRITE_WIDTH-1:0] bank_write
);

  localparam int unsigned LANES = UQ_WRITE_WIDTH;
  localparam int unsigned ROOM = BLOCK_MAX_INSTS;
  localparam int unsigned DRAIN_W = 8;
  localparam int unsigned DRAIN_LIMIT = (DEPTH - 1) / RENAME_WIDTH;
  localparam int unsigned COUNT_W = 32;
  localparam int unsigned FIRST_SKIP = 3;

  logic decode_write;
  logic uc_write;
  logic write;
  logic [LANES-1:0] write_kept;
  lth_uq_entry_t [LANES-1:0] write_entry;
  lth_fetch_pos_t [LANES-1:0] write_pos;
  logic group_in_order;
  logic first_after_bound;
  // Only the formal harness looks at the bound itself and the idle state
  /* verilator lint_off UNUSEDSIGNAL */
  logic [LANES-1:0] write_valid;
  logic bound_valid;
  logic bound_inclusive;
  lth_fetch_pos_t bound_pos;
  logic early_idle;
  /* verilator lint_on UNUSEDSIGNAL */

  // Write count and the picks
  logic [COUNT_W-1:0] written_q;
  logic [COUNT_W-1:0] written_next;
  logic [COUNT_W-1:0] early_pick_q;
  logic [COUNT_W-1:0] late_pick_q;
  logic [COUNT_W-1:0] gap_q;
  logic [LANES-1:0] write_early;
  logic [LANES-1:0] write_late;
  logic restart;

  logic [RENAME_WIDTH-1:0] out_early;
  logic [RENAME_WIDTH-1:0] out_late;

  logic early_live;
  lth_fetch_pos_t early_pos;
  logic [RENAME_WIDTH-1:0] early_take;
  logic [DRAIN_W-1:0] early_drain;
  logic late_idle;
  logic late_live;
  lth_fetch_pos_t late_pos;
  logic [RENAME_WIDTH-1:0] late_take;
  logic [DRAIN_W-1:0] late_drain;

  logic [PTR_W-1:0] occupancy;
  logic late_after_early;

  lth_uop_queue_ref u_ref (
      .clk              (clk),
      .rst_n            (rst_n),
      .squash_valid     (recovery_uq_squash_valid),
      .squash_pos       (recovery_uq_squash_pos),
      .decode_valid     (decode_uq_valid_d1),
      .decode_entry     (decode_uq_entry_d1),
      .decode_ready     (uq_decode_ready_d1),
      .uc_valid         (uc_uq_valid_u2),
      .uc_entry         (uc_uq_entry_u2),
      .uc_ready         (uq_uc_ready_u2),
      .decode_write     (decode_write),
      .uc_write         (uc_write),
      .write_valid      (write_valid),
      .write_kept       (write_kept),
      .write_entry      (write_entry),
      .group_in_order   (group_in_order),
      .bound_valid      (bound_valid),
      .bound_inclusive  (bound_inclusive),
      .bound_pos        (bound_pos),
      .first_after_bound(first_after_bound)
  );

  assign write = decode_write || uc_write;

  // Without a solver, the watched micro-ops are picked by write count: once a
  // pair has left, the next pair starts three micro-ops later, its members
  // 1 .. DEPTH apart. They are recognized at rename by position, which is
  // unique among the micro-ops held.
  always_comb begin
    logic [COUNT_W-1:0] count;
    count = written_q;
    for (int lane = 0; lane < LANES; lane++) begin
      write_pos[lane] = write_entry[lane].pos;
      write_early[lane] = write_kept[lane] && (count == early_pick_q);
      write_late[lane] = write_kept[lane] && (count == late_pick_q);
      count = count + COUNT_W'(write_kept[lane]);
    end
    written_next = count;
  end

  assign restart = !late_idle && !late_live && !early_live;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      written_q <= '0;
      early_pick_q <= COUNT_W'(FIRST_SKIP);
      late_pick_q <= COUNT_W'(FIRST_SKIP + 1);
      gap_q <= 2;
    end else begin
      written_q <= written_next;
      if (restart) begin
        early_pick_q <= written_next + COUNT_W'(FIRST_SKIP);
        late_pick_q <= written_next + COUNT_W'(FIRST_SKIP) + gap_q;
        gap_q <= (gap_q >= COUNT_W'(DEPTH)) ? 1 : gap_q + 1'b1;
      end
    end
  end

  // Watched micro-ops at rename, by position
  always_comb begin
    for (int k = 0; k < RENAME_WIDTH; k++) begin
      out_early[k] = early_live && uq_rename_valid[k] &&
          (uq_rename_uop[k].ftq_idx == early_pos.ptr.idx) &&
          (uq_rename_uop[k].offset == early_pos.offset);
      out_late[k] = late_live && uq_rename_valid[k] &&
          (uq_rename_uop[k].ftq_idx == late_pos.ptr.idx) &&
          (uq_rename_uop[k].offset == late_pos.offset);
    end
  end

  lth_uop_queue_token #(
      .DRAIN_W(DRAIN_W)
  ) u_early (
      .clk         (clk),
      .rst_n       (rst_n),
      .restart     (restart),
      .write_hit   (write_early),
      .write_pos   (write_pos),
      .squash_valid(recovery_uq_squash_valid),
      .squash_pos  (recovery_uq_squash_pos),
      .out_hit     (out_early),
      .rename_ready(rename_uq_ready),
      .idle        (early_idle),
      .live        (early_live),
      .pos         (early_pos),
      .take        (early_take),
      .drain       (early_drain)
  );

  lth_uop_queue_token #(
      .DRAIN_W(DRAIN_W)
  ) u_late (
      .clk         (clk),
      .rst_n       (rst_n),
      .restart     (restart),
      .write_hit   (write_late),
      .write_pos   (write_pos),
      .squash_valid(recovery_uq_squash_valid),
      .squash_pos  (recovery_uq_squash_pos),
      .out_hit     (out_late),
      .rename_ready(rename_uq_ready),
      .idle        (late_idle),
      .live        (late_live),
      .pos         (late_pos),
      .take        (late_take),
      .drain       (late_drain)
  );

  assign occupancy = tail_q - head_q;
  assign late_after_early = (early_take & (late_take - 1'b1)) != '0;

  // Assertions sample the asynchronous reset as a disable condition
  /* verilator lint_off SYNCASYNCNET */

  // Input rules
  m_decode_packed :
  assume property (@(posedge clk) disable iff (!rst_n)
    (decode_uq_valid_d1 & (decode_uq_valid_d1 + 1'b1)) == '0);

  m_uc_packed :
  assume property (@(posedge clk) disable iff (!rst_n)
    (uc_uq_valid_u2 & (uc_uq_valid_u2 + 1'b1)) == '0);

  m_one_path :
  assume property (@(posedge clk) disable iff (!rst_n) !(decode_write && uc_write));

  m_group_in_order :
  assume property (@(posedge clk) disable iff (!rst_n) write |-> group_in_order);

  m_ftq_order :
  assume property (@(posedge clk) disable iff (!rst_n) write |-> first_after_bound);

  // Order, loss and duplication of the watched micro-ops
  a_early_once :
  assert property (@(posedge clk) disable iff (!rst_n)
    (early_take != '0) |-> early_live && ((early_take & (early_take - 1'b1)) == '0));

  a_late_once :
  assert property (@(posedge clk) disable iff (!rst_n)
    (late_take != '0) |-> late_live && ((late_take & (late_take - 1'b1)) == '0));

  a_late_after_early :
  assert property (@(posedge clk) disable iff (!rst_n)
    (late_take != '0) && early_live |-> late_after_early);

  a_early_drains :
  assert property (@(posedge clk) disable iff (!rst_n)
    early_live |-> early_drain <= DRAIN_W'(DRAIN_LIMIT));

  a_late_drains :
  assert property (@(posedge clk) disable iff (!rst_n)
    late_live |-> late_drain <= DRAIN_W'(DRAIN_LIMIT));

  // Queue invariants
  a_occupancy_bound :
  assert property (@(posedge clk) disable iff (!rst_n) occupancy <= PTR_W'(DEPTH));

  a_ready_has_room :
  assert property (@(posedge clk) disable iff (!rst_n)
    uq_decode_ready_d1 |-> (PTR_W'(DEPTH) - occupancy) >= PTR_W'(ROOM));

  a_write_needs_ready :
  assert property (@(posedge clk) disable iff (!rst_n) (bank_write != '0) |-> write);

  a_rename_lanes_packed :
  assert property (@(posedge clk) disable iff (!rst_n)
    (uq_rename_valid & (uq_rename_valid + 1'b1)) == '0);

  a_quiet_in_reset :
  assert property (@(posedge clk)
    !rst_n |-> !uq_decode_ready_d1 && !uq_uc_ready_u2 && (uq_rename_valid == '0));

  /* verilator lint_on SYNCASYNCNET */

endmodule

bind lth_uop_queue lth_uop_queue_props_sva #(
    .DEPTH(DEPTH)
) u_lth_uop_queue_props_sva (
    .clk                     (clk),
    .rst_n                   (rst_n),
    .recovery_uq_squash_valid(recovery_uq_squash_valid),
    .recovery_uq_squash_pos  (recovery_uq_squash.pos),
    .decode_uq_valid_d1      (decode_uq_valid_d1),
    .decode_uq_entry_d1      (decode_uq_entry_d1),
    .uq_decode_ready_d1      (uq_decode_ready_d1),
    .uc_uq_valid_u2          (uc_uq_valid_u2),
    .uc_uq_entry_u2          (uc_uq_entry_u2),
    .uq_uc_ready_u2          (uq_uc_ready_u2),
    .uq_rename_valid         (uq_rename_valid),
    .uq_rename_uop           (uq_rename_uop),
    .rename_uq_ready         (rename_uq_ready),
    .head_q                  (head_q),
    .tail_q                  (tail_q),
    .bank_write              (bank_write)
);
