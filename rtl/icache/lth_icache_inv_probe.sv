// L2 invalidation probe: clear every copy of a physical line and acknowledge
//
// The set index takes two bits above the page offset from the virtual
// address, so a physical line can sit in four alias sets. An accepted
// invalidation marks the outstanding fills of its line at once, reads the
// tags of the four sets in cycles it takes from fetch, clears each valid way
// holding the line and then pulses the acknowledge. One invalidation is
// handled at a time, so acknowledges keep the order of acceptance.
module lth_icache_inv_probe
  import lth_pkg::*;
  import lth_icache_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic l2_icache_inv_valid,
    input lth_icache_line_pa_t l2_icache_inv_line,
    output logic icache_l2_inv_ready,
    output logic icache_l2_inv_ack,

    output logic probe_mshr_mark_valid,
    output lth_icache_line_pa_t probe_mshr_mark_line,

    // Tag reads
    output logic probe_arrays_read_request,
    output logic [IC_SET_W-1:0] probe_arrays_read_set,
    input logic arrays_probe_read_grant,
    input lth_icache_tag_word_t [IC_WAYS-1:0] arrays_probe_tag,

    // Compare and clear
    output logic [IC_SET_W-1:0] probe_arrays_set,
    input logic [IC_WAYS-1:0] arrays_probe_valid,
    output logic probe_all_clear_valid,
    output logic [IC_SET_W-1:0] probe_all_clear_set,
    output logic [IC_WAYS-1:0] probe_all_clear_ways
);

  logic busy_q;
  lth_icache_line_pa_t line_q;
  logic [IC_ALIAS_W:0] read_alias_q;
  logic compare_valid_q;
  logic [IC_SET_W-1:0] compare_set_q;
  logic ack_q;

  logic accept;
  logic reads_done;
  logic finish;
  logic [IC_WAYS-1:0] way_match;

  assign icache_l2_inv_ready = rst_n && !busy_q;
  assign icache_l2_inv_ack = ack_q;
  assign accept = l2_icache_inv_valid && icache_l2_inv_ready;

  // Fills in flight are marked in the cycle the invalidation is taken
  assign probe_mshr_mark_valid = accept;
  assign probe_mshr_mark_line = l2_icache_inv_line;

  // Alias sets in turn
  assign reads_done = read_alias_q == (IC_ALIAS_W + 1)'(IC_ALIASES);
  assign probe_arrays_read_request = busy_q && !reads_done;
  assign probe_arrays_read_set = {
    read_alias_q[IC_ALIAS_W-1:0], line_q[PAGE_OFFSET_W-LINE_OFFSET_W-1:0]
  };

  // Compare the tags read in the previous cycle
  assign probe_arrays_set = compare_set_q;
  always_comb begin
    for (int w = 0; w < IC_WAYS; w++) begin
      way_match[w] = arrays_probe_valid[w] && (arrays_probe_tag[w].tag == line_tag(line_q));
    end
  end

  assign probe_all_clear_valid = compare_valid_q && (|way_match);
  assign probe_all_clear_set = compare_set_q;
  assign probe_all_clear_ways = way_match;

  // The last compare clears in this cycle, so the acknowledge follows it
  assign finish = busy_q && reads_done && compare_valid_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      busy_q <= 1'b0;
      read_alias_q <= '0;
      compare_valid_q <= 1'b0;
      ack_q <= 1'b0;
    end else begin
      ack_q <= finish;
      compare_valid_q <= probe_arrays_read_request && arrays_probe_read_grant;
      if (accept) begin
        busy_q <= 1'b1;
        read_alias_q <= '0;
      end else begin
        if (finish) begin
          busy_q <= 1'b0;
        end
        if (probe_arrays_read_request && arrays_probe_read_grant) begin
          read_alias_q <= read_alias_q + 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (accept) begin
      line_q <= l2_icache_inv_line;
    end
    if (probe_arrays_read_request && arrays_probe_read_grant) begin
      compare_set_q <= probe_arrays_read_set;
    end
  end

endmodule
