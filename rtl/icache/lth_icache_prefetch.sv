// Prefetch: next line after a demand miss, and lines the FTQ points at
//
// One candidate is held at a time. An FTQ candidate is translated through
// the ITLB prefetch port and dropped unless it hits. A translated candidate
// reads the tags in a cycle nobody else uses the arrays, and in the next
// cycle it takes a prefetch MSHR if the line is neither present in its set
// nor in flight. A next-line candidate replaces whatever is held, and any
// candidate may be dropped.
module lth_icache_prefetch
  import lth_pkg::*;
  import lth_icache_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic recovery_icache_squash_valid,

    input logic ftq_icache_prefetch_valid,
    // Only the line of the prefetch address matters
    /* verilator lint_off UNUSEDSIGNAL */
    input logic [VA_W-1:0] ftq_icache_prefetch_va,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic icache_ftq_prefetch_ready,

    // Next line after a demand miss, already physical
    input logic lookup_prefetch_next_valid,
    input lth_icache_line_pa_t lookup_prefetch_next_line,
    input logic [IC_SET_W-1:0] lookup_prefetch_next_set,

    output logic icache_itlb_pf_valid,
    output logic [VPN_W-1:0] icache_itlb_pf_vpn,
    // The prefetch port answers with a hit or nothing
    /* verilator lint_off UNUSEDSIGNAL */
    input lth_itlb_resp_t itlb_icache_pf_resp,
    /* verilator lint_on UNUSEDSIGNAL */

    // Tag probe
    output logic prefetch_arrays_read_request,
    output logic [IC_SET_W-1:0] prefetch_arrays_read_set,
    input logic arrays_prefetch_read_grant,
    input lth_icache_tag_word_t [IC_WAYS-1:0] arrays_prefetch_tag,
    output logic [IC_SET_W-1:0] prefetch_arrays_set,
    input logic [IC_WAYS-1:0] arrays_prefetch_valid,

    // Request
    output lth_icache_line_pa_t prefetch_mshr_line,
    input logic mshr_prefetch_inflight,
    input logic mshr_prefetch_free,
    output logic prefetch_mshr_allocate,
    output logic [IC_SET_W-1:0] prefetch_mshr_set,
    input logic lookup_mshr_allocate_f2,
    input logic mshr_all_install_valid,
    input logic [IC_SET_W-1:0] mshr_all_install_set
);

  // Candidate: the line is virtual until translated
  logic candidate_valid_q;
  logic candidate_physical_q;
  lth_icache_line_pa_t candidate_line_q;
  logic [IC_SET_W-1:0] candidate_set_q;

  // Tag compare
  logic compare_valid_q;
  lth_icache_line_pa_t compare_line_q;
  logic [IC_SET_W-1:0] compare_set_q;

  logic ftq_accept;
  logic translate;
  logic probe_grant;
  logic present;

  assign icache_ftq_prefetch_ready = rst_n && !candidate_valid_q;
  assign ftq_accept = ftq_icache_prefetch_valid && icache_ftq_prefetch_ready &&
      !lookup_prefetch_next_valid && !recovery_icache_squash_valid;

  // Translation, hit only
  assign translate = candidate_valid_q && !candidate_physical_q;
  assign icache_itlb_pf_valid = translate;
  assign icache_itlb_pf_vpn = candidate_line_q[LINE_ADDR_W-1:PAGE_OFFSET_W-LINE_OFFSET_W];

  // Probe in a free array cycle
  assign prefetch_arrays_read_request = candidate_valid_q && candidate_physical_q;
  assign prefetch_arrays_read_set = candidate_set_q;
  assign probe_grant = prefetch_arrays_read_request && arrays_prefetch_read_grant;

  // A fill into the probed set since the read, or a demand request in this
  // cycle, could make a second MSHR for the line, so the candidate is dropped
  assign prefetch_arrays_set = compare_set_q;
  always_comb begin
    present = 1'b0;
    for (int w = 0; w < IC_WAYS; w++) begin
      if (arrays_prefetch_valid[w] && (arrays_prefetch_tag[w].tag == line_tag(
              compare_line_q
          ))) begin
        present = 1'b1;
      end
    end
  end

  assign prefetch_mshr_line = compare_line_q;
  assign prefetch_mshr_set = compare_set_q;
  assign prefetch_mshr_allocate = compare_valid_q && !present && !mshr_prefetch_inflight &&
      mshr_prefetch_free && !lookup_mshr_allocate_f2 &&
      !(mshr_all_install_valid && (mshr_all_install_set == compare_set_q));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      candidate_valid_q <= 1'b0;
      candidate_physical_q <= 1'b0;
      compare_valid_q <= 1'b0;
    end else begin
      compare_valid_q <= probe_grant;
      if (lookup_prefetch_next_valid) begin
        candidate_valid_q <= 1'b1;
        candidate_physical_q <= 1'b1;
      end else if (ftq_accept) begin
        candidate_valid_q <= 1'b1;
        candidate_physical_q <= 1'b0;
      end else if (recovery_icache_squash_valid || probe_grant ||
                   (translate && !itlb_icache_pf_resp.hit)) begin
        candidate_valid_q <= 1'b0;
      end else if (translate) begin
        candidate_physical_q <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (lookup_prefetch_next_valid) begin
      candidate_line_q <= lookup_prefetch_next_line;
      candidate_set_q  <= lookup_prefetch_next_set;
    end else if (ftq_accept) begin
      candidate_line_q <= ftq_icache_prefetch_va[VA_W-1:LINE_OFFSET_W];
      candidate_set_q  <= ftq_icache_prefetch_va[LINE_OFFSET_W+IC_SET_W-1:LINE_OFFSET_W];
    end else if (translate) begin
      candidate_line_q <= {
        itlb_icache_pf_resp.ppn, candidate_line_q[PAGE_OFFSET_W-LINE_OFFSET_W-1:0]
      };
    end
    if (probe_grant) begin
      compare_line_q <= candidate_line_q;
      compare_set_q  <= candidate_set_q;
    end
  end

endmodule
