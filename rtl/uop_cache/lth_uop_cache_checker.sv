// Assertions on micro-op cache lookups, output lanes and clears
module lth_uop_cache_checker
  import lth_pkg::*;
  import lth_uop_cache_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic recovery_uc_squash_valid,
    input logic recovery_uc_clear_valid,
    input logic uc_ftq_req_ready_u0,
    input logic u1_valid_q,
    input logic [UC_WAYS-1:0] way_match,
    input logic [UC_WAYS-1:0] way_hit,
    input logic take,
    input logic u1_hit,
    input logic u1_kill,
    input logic u2_valid_q,
    input logic u2_kill,
    input logic load_out,
    input logic data_error,
    input logic write_fire,
    input logic write_valid,
    input logic accept_u0,
    input logic [UC_SET_W-1:0] write_set,
    input logic [UC_WAY_W-1:0] write_way,
    input logic write_purged,
    input lth_uc_start_key_t write_start_key,
    input lth_uc_spill_key_t write_spill_key,
    input logic [UC_PURGES-1:0] icache_uc_purge_valid,
    input logic [UC_PURGES-1:0][IC_SET_W-1:0] icache_uc_purge_set,
    input logic [UC_PURGES-1:0][IC_WAYS-1:0] icache_uc_purge_ways,
    input logic [UC_WIDTH-1:0] uc_uq_valid_u2,
    input lth_uq_entry_t [UC_WIDTH-1:0] uc_uq_entry_u2,
    input logic uq_uc_ready_u2,
    input logic uc_icache_take_valid_u1,
    input logic uc_recovery_refetch_valid,
    input logic uc_ftq_info_valid,
    input logic [UC_BUILDS-1:0] build_busy,
    input logic [UC_WAYS-1:0] valid_q[UC_SETS],
    input logic u1_guess_q,
    input logic [UC_WAYS-1:0] u1_fixed_ways,
    input logic [UC_WAY_W-1:0] hit_way,
    input logic u2_guess_q,
    input logic uc_ftq_fix_valid,
    input logic uc_ftq_fix_yield
);

  logic [UC_WIDTH-1:0] lanes_ordered;
  logic any_line_valid;
  logic write_line_purged;
  int unsigned write_waited_q;

  // The flag is set by the falling edge of reset, so the quiet checks start at
  // the first clock edge of reset. When random initial state leaves the
  // synchronized reset low from time zero there is no falling edge, the first
  // clock edge resets the unit, and the checks start at the second edge.
  // verilator lint_off PROCASSINIT
  // Testbench-only flag: the declaration gives its start value
  logic reset_applied_q = 1'b0;
  // verilator lint_on PROCASSINIT
  // The flag and the assertions sample the asynchronous reset on purpose
  /* verilator lint_off SYNCASYNCNET */
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reset_applied_q <= 1'b1;
    end
  end

  always_comb begin
    for (int k = 0; k < UC_WIDTH; k++) begin
      lanes_ordered[k] = (k == 0) || !uc_uq_valid_u2[k] ||
          (uc_uq_entry_u2[k].pos.offset > uc_uq_entry_u2[(k+UC_WIDTH-1)%UC_WIDTH].pos.offset);
    end
  end

  always_comb begin
    any_line_valid = 1'b0;
    for (int s = 0; s < UC_SETS; s++) begin
      any_line_valid = any_line_valid || (valid_q[s] != '0);
    end
  end

  // Purges that name a line of the build being written
  always_comb begin
    logic [IC_SET_W-1:0] start_set;
    logic [IC_SET_W-1:0] spill_set;
    start_set = {write_start_key.set_high, write_set};
    spill_set = start_set + 1'b1;
    write_line_purged = 1'b0;
    for (int p = 0; p < UC_PURGES; p++) begin
      if (icache_uc_purge_valid[p] && (((icache_uc_purge_set[p] == start_set) &&
           icache_uc_purge_ways[p][write_start_key.way]) || (write_spill_key.valid &&
           (icache_uc_purge_set[p] == spill_set) && icache_uc_purge_ways[p][write_spill_key.way]))) begin
        write_line_purged = 1'b1;
      end
    end
  end

  // Cycles the oldest completed build has waited for its write
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_waited_q <= 0;
    end else if (!write_valid || write_fire || recovery_uc_squash_valid) begin
      write_waited_q <= 0;
    end else begin
      write_waited_q <= write_waited_q + 1;
    end
  end

  // Lookups
  a_one_way_hits :
  assert property (@(posedge clk) disable iff (!rst_n) !u1_valid_q || $onehot0(way_match));

  a_hit_in_one_way :
  assert property (@(posedge clk) disable iff (!rst_n) !(u1_valid_q && u1_hit) || $onehot(way_hit));

  a_take_is_hit :
  assert property (@(posedge clk) disable iff (!rst_n) !take || (u1_valid_q && u1_hit));

  a_guess_takes_fixed_end :
  assert property (@(posedge clk) disable iff (!rst_n) !(take && u1_guess_q) || u1_fixed_ways[hit_way]);

  a_yield_only_on_guess :
  assert property (@(posedge clk) disable iff (!rst_n)
    !(uc_ftq_fix_valid && uc_ftq_fix_yield) || u2_guess_q);

  a_take_port :
  assert property (@(posedge clk) disable iff (!rst_n) uc_icache_take_valid_u1 == take);

  // u2_free leaves the u2 kill out and relies on this
  a_u2_kill_kills_u1 :
  assert property (@(posedge clk) disable iff (!rst_n)
    !(u2_valid_q && u2_kill && u1_valid_q && !u1_kill));

  a_write_not_with_read :
  assert property (@(posedge clk) disable iff (!rst_n) !(write_fire && take));

  // A write that meets a purge of its own lines leaves the line invalid
  a_purge_voids_write :
  assert property (@(posedge clk) disable iff (!rst_n)
    !(write_fire && write_line_purged && !write_purged));
  a_purged_write_invalid :
  assert property (@(posedge clk) disable iff (!rst_n)
    (write_fire && write_line_purged) |=> !valid_q[$past(
      write_set
  )][$past(
      write_way
  )]);

  a_write_wait_bounded :
  assert property (@(posedge clk) disable iff (!rst_n)
    !(write_valid && (write_waited_q >= UC_WRITE_WAIT) && !recovery_uc_squash_valid && accept_u0));

  // Output lanes
  a_lanes_packed :
  assert property (@(posedge clk) disable iff (!rst_n)
    (uc_uq_valid_u2 & (uc_uq_valid_u2 + 1'b1)) == '0);

  a_lanes_ordered :
  assert property (@(posedge clk) disable iff (!rst_n) &lanes_ordered);

  a_lanes_held :
  assert property (@(posedge clk) disable iff (!rst_n)
    ((uc_uq_valid_u2 != '0) && !uq_uc_ready_u2 && !recovery_uc_squash_valid) |=>
      ((uc_uq_valid_u2 == $past(
      uc_uq_valid_u2
  )) && (uc_uq_entry_u2 == $past(
      uc_uq_entry_u2
  ))));

  a_no_bad_row_out :
  assert property (@(posedge clk) disable iff (!rst_n) !(load_out && data_error));

  a_refetch_not_with_info :
  assert property (@(posedge clk) disable iff (!rst_n) !(uc_recovery_refetch_valid && uc_ftq_info_valid));

  // Clears
  a_clear_leaves_nothing :
  assert property (@(posedge clk) disable iff (!rst_n)
    recovery_uc_clear_valid |=> (!any_line_valid && (build_busy == '0)));

  // Reset
  a_quiet_in_reset :
  assert property (@(posedge clk)
    rst_n || !reset_applied_q || (!uc_ftq_req_ready_u0 && (uc_uq_valid_u2 == '0) &&
    !uc_icache_take_valid_u1));

  /* verilator lint_on SYNCASYNCNET */

endmodule

bind lth_uop_cache lth_uop_cache_checker u_lth_uop_cache_checker (
    .clk                      (clk),
    .rst_n                    (rst_n),
    .recovery_uc_squash_valid (recovery_uc_squash_valid),
    .recovery_uc_clear_valid  (recovery_uc_clear_valid),
    .uc_ftq_req_ready_u0      (uc_ftq_req_ready_u0),
    .u1_valid_q               (u1_valid_q),
    .way_match                (way_match),
    .way_hit                  (way_hit),
    .take                     (take),
    .u1_hit                   (u1_hit),
    .u1_kill                  (u1_kill),
    .u2_valid_q               (u2_valid_q),
    .u2_kill                  (u2_kill),
    .load_out                 (load_out),
    .data_error               (data_error),
    .write_fire               (write_fire),
    .write_valid              (write_valid),
    .accept_u0                (accept_u0),
    .write_set                (write_set),
    .write_way                (write_way),
    .write_purged             (write_purged),
    .write_start_key          (write_start_key),
    .write_spill_key          (write_spill_key),
    .icache_uc_purge_valid    (icache_uc_purge_valid),
    .icache_uc_purge_set      (icache_uc_purge_set),
    .icache_uc_purge_ways     (icache_uc_purge_ways),
    .uc_uq_valid_u2           (uc_uq_valid_u2),
    .uc_uq_entry_u2           (uc_uq_entry_u2),
    .uq_uc_ready_u2           (uq_uc_ready_u2),
    .uc_icache_take_valid_u1  (uc_icache_take_valid_u1),
    .uc_recovery_refetch_valid(uc_recovery_refetch_valid),
    .uc_ftq_info_valid        (uc_ftq_info_valid),
    .build_busy               (build_busy),
    .valid_q                  (u_lines.valid_q),
    .u1_guess_q               (u1_guess_q),
    .u1_fixed_ways            (line_fixed_end),
    .hit_way                  (hit_way),
    .u2_guess_q               (u2_guess_q),
    .uc_ftq_fix_valid         (uc_ftq_fix_valid),
    .uc_ftq_fix_yield         (uc_ftq_fix_yield)
);
