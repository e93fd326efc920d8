// Micro-op cache line state in flops: valid bits, covered ends, fixed-end
// bits, purge keys and the pseudo-LRU trees, with the build write's way
module lth_uop_cache_lines
  import lth_pkg::*;
  import lth_uop_cache_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic clear_valid,
    input logic [UC_PURGES-1:0] purge_valid,
    input logic [UC_PURGES-1:0][IC_SET_W-1:0] purge_set,
    input logic [UC_PURGES-1:0][IC_WAYS-1:0] purge_ways,

    // Set of the lookup in u1
    input logic [UC_SET_W-1:0] lookup_set,
    output logic [UC_WAYS-1:0] lookup_valid,
    output logic [BLOCK_OFFSET_W-1:0] lookup_covered[UC_WAYS],
    output logic [UC_WAYS-1:0] lookup_fixed_end,
    output lth_uc_start_key_t lookup_start_key[UC_WAYS],
    output lth_uc_spill_key_t lookup_spill_key[UC_WAYS],
    input logic tag_error_valid,
    input logic [UC_WAYS-1:0] tag_error_ways,
    input logic touch_valid,
    input logic [UC_WAY_W-1:0] touch_way,

    // Line of a hit refused in u2
    input logic refuse_valid,
    input logic [UC_SET_W-1:0] refuse_set,
    input logic [UC_WAY_W-1:0] refuse_way,

    // Build write
    input logic write_fire,
    input logic write_purged,
    input logic [UC_SET_W-1:0] write_set,
    input logic write_replace,
    input logic [UC_WAY_W-1:0] write_replace_way,
    input logic [BLOCK_OFFSET_W-1:0] write_covered_end,
    input lth_uc_start_key_t write_start_key,
    input lth_uc_spill_key_t write_spill_key,
    input lth_uc_slot_t [UC_SLOTS-1:0] write_row,
    output logic [UC_WAY_W-1:0] write_way
);

  logic [UC_WAYS-1:0] valid_q[UC_SETS];
  logic [BLOCK_OFFSET_W-1:0] covered_q[UC_SETS][UC_WAYS];
  logic [UC_WAYS-1:0] fixed_end_q[UC_SETS];
  lth_uc_start_key_t start_key_q[UC_SETS][UC_WAYS];
  lth_uc_spill_key_t spill_key_q[UC_SETS][UC_WAYS];
  logic [UC_PLRU_W-1:0] plru_q[UC_SETS];
  logic [UC_WAYS-1:0] write_set_valid;
  logic write_fixed_end;
  logic [UC_PURGES-1:0][IC_SET_W-1:0] purge_previous;
  logic [UC_WAYS-1:0] purge_hit[UC_SETS];

  assign lookup_valid = valid_q[lookup_set];
  assign lookup_fixed_end = fixed_end_q[lookup_set];
  assign lookup_covered = covered_q[lookup_set];
  assign lookup_start_key = start_key_q[lookup_set];
  assign lookup_spill_key = spill_key_q[lookup_set];

  // Build write way: the recorded way, an invalid way, then the victim
  assign write_set_valid = valid_q[write_set];

  always_comb begin
    write_way = uc_plru_victim(plru_q[write_set]);
    for (int w = UC_WAYS - 1; w >= 0; w--) begin
      if (!write_set_valid[w]) begin
        write_way = UC_WAY_W'(w);
      end
    end
    if (write_replace) begin
      write_way = write_replace_way;
    end
  end

  // Purge keys of I-cache set S: start lines in UC set S, spill lines in S-1
  always_comb begin
    for (int p = 0; p < UC_PURGES; p++) begin
      purge_previous[p] = purge_set[p] - 1'b1;
    end
    for (int s = 0; s < UC_SETS; s++) begin
      for (int w = 0; w < UC_WAYS; w++) begin
        purge_hit[s][w] = 1'b0;
        for (int p = 0; p < UC_PURGES; p++) begin
          if (purge_valid[p] &&
              (((UC_SET_W'(s) == purge_set[p][UC_SET_W-1:0]) &&
                (start_key_q[s][w].set_high == purge_set[p][IC_SET_W-1:UC_SET_W]) &&
                purge_ways[p][start_key_q[s][w].way]) ||
               ((UC_SET_W'(s) == purge_previous[p][UC_SET_W-1:0]) && spill_key_q[s][w].valid &&
                (start_key_q[s][w].set_high == purge_previous[p][IC_SET_W-1:UC_SET_W]) &&
                purge_ways[p][spill_key_q[s][w].way]))) begin
            purge_hit[s][w] = 1'b1;
          end
        end
      end
    end
  end

  // Valid bits: clear, then the write, then invalidations
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int s = 0; s < UC_SETS; s++) begin
        valid_q[s] <= '0;
      end
    end else begin
      for (int s = 0; s < UC_SETS; s++) begin
        for (int w = 0; w < UC_WAYS; w++) begin
          if (clear_valid) begin
            valid_q[s][w] <= 1'b0;
          end else if (write_fire && (UC_SET_W'(s) == write_set) && (UC_WAY_W'(w) == write_way)) begin
            valid_q[s][w] <= !write_purged;
          end else if (purge_hit[s][w] ||
                       (tag_error_valid && (UC_SET_W'(s) == lookup_set) && tag_error_ways[w]) ||
                       (refuse_valid && (UC_SET_W'(s) == refuse_set) &&
                        (UC_WAY_W'(w) == refuse_way))) begin
            valid_q[s][w] <= 1'b0;
          end
        end
      end
    end
  end

  // A guess may take a line only when its end does not depend on a
  // prediction: eight micro-ops or a direct jump. No instruction is longer
  // than 4 bytes, so a line that reaches the window end holds eight.
  always_comb begin
    write_fixed_end = write_row[UC_SLOTS-1].valid;
    for (int k = 0; k < UC_SLOTS; k++) begin
      if (write_row[k].valid && ((k == UC_SLOTS - 1) || !write_row[(k+1)%UC_SLOTS].valid) &&
          ((write_row[k].br_type == BR_JAL) || (write_row[k].br_type == BR_CALL))) begin
        write_fixed_end = 1'b1;
      end
    end

    // A p3 override at a conditional branch that ends within the first
    // UC_GUESS_BRANCH_END bytes lands while a guess hit is written to the
    // queue, and the queue then holds the first micro-op for a cycle. We
    // leave such a line to the I-cache path for guesses.
    for (int k = 0; k < UC_SLOTS; k++) begin
      if (write_row[k].valid && (write_row[k].br_type == BR_COND) &&
          ((write_row[k].offset + (write_row[k].rvc ? BLOCK_OFFSET_W'(2) : BLOCK_OFFSET_W'(4))) <=
           BLOCK_OFFSET_W'(UC_GUESS_BRANCH_END))) begin
        write_fixed_end = 1'b0;
      end
    end
  end

  // Line facts are only read under a valid bit
  always_ff @(posedge clk) begin
    if (write_fire) begin
      covered_q[write_set][write_way]   <= write_covered_end;
      fixed_end_q[write_set][write_way] <= write_fixed_end;
      start_key_q[write_set][write_way] <= write_start_key;
      spill_key_q[write_set][write_way] <= write_spill_key;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int s = 0; s < UC_SETS; s++) begin
        plru_q[s] <= '0;
      end
    end else if (touch_valid) begin
      plru_q[lookup_set] <= uc_plru_touch(plru_q[lookup_set], touch_way);
    end else if (write_fire) begin
      plru_q[write_set] <= uc_plru_touch(plru_q[write_set], write_way);
    end
  end

endmodule
