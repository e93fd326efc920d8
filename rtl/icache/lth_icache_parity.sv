// Parity check of every tag and data read, invalidation of failing ways
//
// In the cycle after any array read we check the tag word of every valid way,
// and on a fetch read also the data halves it brought in, against the parity
// bits kept in the tag word. Failing ways are cleared at the end of that cycle
// through the invalidation probe's clear path, which also purges their
// micro-op cache lines. Each failing way is reported once, one report a cycle
// per class, and array reads are held while more reports wait than the
// queues can take.
module lth_icache_parity
  import lth_pkg::*;
  import lth_icache_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // The read as it was granted
    input logic all_arrays_read_valid,
    input logic [IC_SET_W-1:0] all_arrays_read_set,
    input logic [IC_HALVES-1:0] all_arrays_read_halves,

    // Words read in the previous cycle
    input lth_icache_tag_word_t [IC_WAYS-1:0] arrays_parity_tag,
    input logic [IC_WAYS-1:0][LINE_BITS-1:0] arrays_parity_data,
    input logic [IC_WAYS-1:0] arrays_parity_tag_error,
    output logic [IC_SET_W-1:0] parity_arrays_set,
    input logic [IC_WAYS-1:0] arrays_parity_valid,

    // Probe clears in, merged clears out
    input logic probe_parity_clear_valid,
    input logic [IC_SET_W-1:0] probe_parity_clear_set,
    input logic [IC_WAYS-1:0] probe_parity_clear_ways,
    output logic parity_all_clear_valid,
    output logic [IC_SET_W-1:0] parity_all_clear_set,
    output logic [IC_WAYS-1:0] parity_all_clear_ways,
    output logic [IC_WAYS-1:0] parity_all_fail_ways,
    output logic parity_arrays_read_hold,

    output logic icache_ras_tag_err_valid,
    output lth_err_report_t icache_ras_tag_err,
    output logic icache_ras_data_err_valid,
    output lth_err_report_t icache_ras_data_err
);

  localparam int unsigned CLASSES = 2;
  localparam int unsigned CLASS_TAG = 0;
  localparam int unsigned CLASS_DATA = 1;
  localparam int unsigned SLOTS = 2;
  localparam int unsigned GROUPS_PER_HALF = IC_DATA_PARITY_W / IC_HALVES;

  // Read being checked
  logic check_valid_q;
  logic [IC_SET_W-1:0] check_set_q;
  logic [IC_HALVES-1:0] check_halves_q;

  // Per-way results
  logic [IC_WAYS-1:0][IC_DATA_PARITY_W-1:0] group_mismatch;
  logic [IC_DATA_PARITY_W-1:0] group_checked;
  logic [IC_WAYS-1:0] data_mismatch;
  logic [IC_WAYS-1:0] tag_fail;
  logic [IC_WAYS-1:0] data_fail;
  logic [CLASSES-1:0][IC_WAYS-1:0] class_fail;

  // Report queues, slot 0 is the one being reported
  logic [CLASSES-1:0][SLOTS-1:0][IC_WAYS-1:0] slot_ways_q;
  logic [CLASSES-1:0][SLOTS-1:0][IC_WAYS-1:0] slot_ways_d;
  logic [CLASSES-1:0][SLOTS-1:0][IC_SET_W-1:0] slot_set_q;
  logic [CLASSES-1:0][SLOTS-1:0][IC_SET_W-1:0] slot_set_d;
  logic [CLASSES-1:0][IC_WAY_W-1:0] report_way;
  logic [CLASSES-1:0] report_valid;
  // Read by the bound checker
  /* verilator lint_off UNUSEDSIGNAL */
  logic [CLASSES-1:0] queue_overflow;
  /* verilator lint_on UNUSEDSIGNAL */
  logic hold_d;
  logic hold_q;

  // Lowest way of a mask
  function automatic logic [IC_WAY_W-1:0] lowest_way(logic [IC_WAYS-1:0] ways);
    logic [IC_WAY_W-1:0] way;
    way = '0;
    for (int w = IC_WAYS - 1; w >= 0; w--) begin
      if (ways[w]) begin
        way = IC_WAY_W'(w);
      end
    end
    return way;
  endfunction

  // Groups that the read brought in
  always_comb begin
    for (int g = 0; g < IC_DATA_PARITY_W; g++) begin
      group_checked[g] = check_halves_q[g/GROUPS_PER_HALF];
    end
  end

  // Compare
  assign parity_arrays_set = check_set_q;

  always_comb begin
    for (int w = 0; w < IC_WAYS; w++) begin
      group_mismatch[w] = line_parity(arrays_parity_data[w]) ^ arrays_parity_tag[w].data_parity;
      data_mismatch[w]  = |(group_mismatch[w] & group_checked);
    end
  end

  // A failing tag word also spoils the data parity bits it holds, so such a
  // way counts as a tag error only
  assign tag_fail = check_valid_q ? (arrays_parity_valid & arrays_parity_tag_error) : '0;
  assign data_fail = check_valid_q ? (arrays_parity_valid & ~arrays_parity_tag_error &
                                      data_mismatch) : '0;
  assign class_fail[CLASS_TAG] = tag_fail;
  assign class_fail[CLASS_DATA] = data_fail;
  assign parity_all_fail_ways = tag_fail | data_fail;

  assign parity_all_clear_valid = probe_parity_clear_valid || (parity_all_fail_ways != '0);
  // A probe compares the tags of the read being checked, so both name one set
  assign parity_all_clear_set = probe_parity_clear_valid ? probe_parity_clear_set : check_set_q;
  assign parity_all_clear_ways = probe_parity_clear_ways | parity_all_fail_ways;

  // Report queues: report the lowest way of slot 0, then move up and append
  always_comb begin
    hold_d = 1'b0;
    for (int c = 0; c < CLASSES; c++) begin
      logic [SLOTS-1:0][ IC_WAYS-1:0] left_ways;
      logic [SLOTS-1:0][IC_SET_W-1:0] left_set;
      report_valid[c] = slot_ways_q[c][0] != '0;
      report_way[c] = lowest_way(slot_ways_q[c][0]);
      left_ways = slot_ways_q[c];
      left_set = slot_set_q[c];
      if (report_valid[c]) begin
        left_ways[0][report_way[c]] = 1'b0;
      end
      if (left_ways[0] == '0) begin
        left_ways[0] = left_ways[1];
        left_set[0]  = left_set[1];
        left_ways[1] = '0;
      end
      slot_ways_d[c] = left_ways;
      slot_set_d[c] = left_set;
      queue_overflow[c] = 1'b0;
      if (class_fail[c] != '0) begin
        if (left_ways[0] == '0) begin
          slot_ways_d[c][0] = class_fail[c];
          slot_set_d[c][0]  = check_set_q;
        end else if (left_ways[1] == '0) begin
          slot_ways_d[c][1] = class_fail[c];
          slot_set_d[c][1]  = check_set_q;
        end else begin
          queue_overflow[c] = 1'b1;
        end
      end
      // One more read may already be in the check stage when the hold starts
      if ((slot_ways_d[c][1] != '0) ||
          ((slot_ways_d[c][0] & (slot_ways_d[c][0] - 1'b1)) != '0)) begin
        hold_d = 1'b1;
      end
    end
  end

  assign parity_arrays_read_hold   = hold_q;

  // Reports
  assign icache_ras_tag_err_valid  = report_valid[CLASS_TAG];
  assign icache_ras_data_err_valid = report_valid[CLASS_DATA];

  always_comb begin
    icache_ras_tag_err.array = ARRAY_IC_TAG;
    icache_ras_tag_err.location = ERR_LOCATION_W'({
      slot_set_q[CLASS_TAG][0], report_way[CLASS_TAG]
    });
    icache_ras_tag_err.corrected = 1'b1;
    icache_ras_data_err.array = ARRAY_IC_DATA;
    icache_ras_data_err.location = ERR_LOCATION_W'({
      slot_set_q[CLASS_DATA][0], report_way[CLASS_DATA]
    });
    icache_ras_data_err.corrected = 1'b1;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      check_valid_q <= 1'b0;
      hold_q <= 1'b0;
      slot_ways_q <= '0;
    end else begin
      check_valid_q <= all_arrays_read_valid;
      hold_q <= hold_d;
      slot_ways_q <= slot_ways_d;
    end
  end

  always_ff @(posedge clk) begin
    if (all_arrays_read_valid) begin
      check_set_q <= all_arrays_read_set;
      check_halves_q <= all_arrays_read_halves;
    end
    slot_set_q <= slot_set_d;
  end

endmodule
