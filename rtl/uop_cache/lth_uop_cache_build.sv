// Micro-op cache build slots
//
// A lookup that misses claims a slot, which then collects the I-cache line
// facts and the decoder's micro-ops of its FTQ entry. A slot whose block is
// complete, installed, unpoisoned and fault-free offers itself for the one
// line write a cycle. Purges of its lines, squashes into its entry and the
// fence.i / SFENCE.VMA clear drop it at any point.
module lth_uop_cache_build
  import lth_pkg::*;
  import lth_uop_cache_pkg::*;
  import lth_predecode_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic clear_valid,
    input logic squash_valid,
    input lth_fetch_pos_t squash_pos,
    input logic [UC_PURGES-1:0] purge_valid,
    input logic [UC_PURGES-1:0][IC_SET_W-1:0] purge_set,
    input logic [UC_PURGES-1:0][IC_WAYS-1:0] purge_ways,

    // Lookup in its decision cycle
    input  lth_uc_tag_t                 lookup_tag,
    input  logic         [UC_SET_W-1:0] lookup_set,
    output logic                        lookup_dup,
    output logic                        slot_free,
    input  logic                        alloc_valid,
    input  lth_ftq_ptr_t                alloc_ptr,
    input  logic         [    VA_W-1:0] alloc_start_va,
    input  lth_uc_tag_t                 alloc_tag,
    input  logic                        alloc_replace,
    input  logic         [UC_WAY_W-1:0] alloc_replace_way,

    // Block facts
    input logic line_valid,
    // Only the pointer, line address, fault, poison, installed and way are used
    /* verilator lint_off UNUSEDSIGNAL */
    input lth_fetch_line_t line,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic [DECODE_WIDTH-1:0] decode_valid,
    input lth_uq_entry_t [DECODE_WIDTH-1:0] decode_entry,
    input logic stream_written,
    input lth_ftq_ptr_t stream_ptr,

    // Line write
    output logic write_valid,
    output logic write_purged,
    output logic [UC_SET_W-1:0] write_set,
    output lth_uc_tag_t write_tag,
    output logic write_replace,
    output logic [UC_WAY_W-1:0] write_replace_way,
    output logic [BLOCK_OFFSET_W-1:0] write_covered_end,
    output lth_uc_start_key_t write_start_key,
    output lth_uc_spill_key_t write_spill_key,
    output lth_uc_slot_t [UC_SLOTS-1:0] write_row,
    input logic write_take,

    output logic [UC_BUILDS-1:0] slot_busy
);

  typedef struct packed {
    lth_ftq_ptr_t ptr;
    logic [VA_W-1:0] start_va;
    lth_uc_tag_t tag;
    logic replace;
    logic [UC_WAY_W-1:0] replace_way;
    logic start_seen;
    logic [IC_WAY_W-1:0] start_way;
    logic spill_seen;
    logic [IC_WAY_W-1:0] spill_way;
    logic bad;
    logic complete;
    logic [UC_COUNT_W-1:0] count;
    logic [BLOCK_OFFSET_W-1:0] covered_end;
  } build_t;

  logic [UC_BUILDS-1:0] busy_q;
  build_t build_q[UC_BUILDS];
  lth_uc_slot_t [UC_SLOTS-1:0] uops_q[UC_BUILDS];

  logic [UC_BUILDS-1:0] drop;
  logic [UC_BUILDS-1:0] cancel;
  logic [UC_BUILDS-1:0] purged;
  logic [UC_BUILDS-1:0] spill_needed;
  logic [UC_BUILDS-1:0] writable;
  logic [UC_BUILDS-1:0] useless;
  logic [UC_BUILDS-1:0] alloc_hot;
  logic [UC_BUILDS-1:0] write_hot;
  logic [UC_BUILD_W-1:0] write_idx;
  logic [UC_BUILDS-1:0] line_hit;
  logic [UC_BUILDS-1:0][DECODE_WIDTH-1:0] lane_hit;
  logic [UC_BUILDS-1:0] end_now;
  logic [UC_BUILDS-1:0] holds_squashed;
  logic [DECODE_WIDTH-1:0] lane_live;
  logic [UC_BUILDS-1:0] passed;
  lth_uc_slot_t [DECODE_WIDTH-1:0] lane_slot;
  logic [DECODE_WIDTH-1:0] lane_fault;
  logic [DECODE_WIDTH-1:0][BLOCK_OFFSET_W-1:0] lane_end;

  logic [VA_W-LINE_OFFSET_W-1:0] line_start[UC_BUILDS];

  // Decoder lanes in line format, with their predecode bits. A lane that this
  // cycle's squash removes is not written to the queue.
  always_comb begin
    for (int k = 0; k < DECODE_WIDTH; k++) begin
      lane_live[k] = decode_valid[k] &&
          !(squash_valid && pos_squashed(decode_entry[k].pos, squash_pos));
      lane_slot[k].valid = 1'b1;
      lane_slot[k].offset = decode_entry[k].pos.offset;
      lane_slot[k].rvc = decode_entry[k].rvc;
      lane_slot[k].raw = decode_entry[k].raw;
      lane_slot[k].dec = decode_entry[k].dec;
      lane_slot[k].exc = decode_entry[k].exc;
      lane_slot[k].br_type = lth_predecode_br_type(decode_entry[k].raw);
      lane_fault[k] = (decode_entry[k].exc == EXC_PAGE_FAULT) ||
          (decode_entry[k].exc == EXC_ACCESS_FAULT) || decode_entry[k].exc_second_half;
      lane_end[k] = decode_entry[k].pos.offset +
          (decode_entry[k].rvc ? BLOCK_OFFSET_W'(2) : BLOCK_OFFSET_W'(4));
    end
  end

  // A squash inside the entry drops the slot only when it removes the whole
  // entry or a micro-op already collected: a fetch-side correction that ends
  // the block early leaves the rest of it coming
  always_comb begin
    for (int b = 0; b < UC_BUILDS; b++) begin
      holds_squashed[b] = 1'b0;
      for (int s = 0; s < UC_SLOTS; s++) begin
        if (uops_q[b][s].valid && (uops_q[b][s].offset >= squash_pos.offset)) begin
          holds_squashed[b] = 1'b1;
        end
      end
    end
  end

  // Drops and the write candidate
  always_comb begin
    for (int b = 0; b < UC_BUILDS; b++) begin
      logic squashed;
      logic [IC_SET_W-1:0] start_set;
      line_start[b] = build_q[b].start_va[VA_W-1:LINE_OFFSET_W];
      start_set = build_q[b].start_va[LINE_OFFSET_W+:IC_SET_W];
      squashed = squash_valid && (ftq_younger(build_q[b].ptr, squash_pos.ptr) ||
                                  ((build_q[b].ptr == squash_pos.ptr) &&
                                   ((squash_pos.offset == '0) || holds_squashed[b])));
      purged[b] = 1'b0;
      for (int p = 0; p < UC_PURGES; p++) begin
        if (purge_valid[p] &&
            ((build_q[b].start_seen && (purge_set[p] == start_set) &&
              purge_ways[p][build_q[b].start_way]) ||
             (build_q[b].spill_seen && (purge_set[p] == start_set + 1'b1) &&
              purge_ways[p][build_q[b].spill_way]))) begin
          purged[b] = 1'b1;
        end
      end
      drop[b] = busy_q[b] && (clear_valid || squashed || purged[b] || passed[b]);
      cancel[b] = clear_valid || squashed;
      spill_needed[b] = ({1'b0, build_q[b].start_va[LINE_OFFSET_W-1:0]} +
                         (LINE_OFFSET_W + 1)'(build_q[b].covered_end)) >
          (LINE_OFFSET_W + 1)'(LINE_BYTES);
      useless[b] = build_q[b].bad || !build_q[b].start_seen ||
          (spill_needed[b] && !build_q[b].spill_seen);
      writable[b] = busy_q[b] && build_q[b].complete && !useless[b];
    end
  end

  // We pick the slot to write from flops, and a squash or clear of that slot
  // in this cycle only cancels the write. This keeps the squash compare off
  // the way choice and the array address. A purge in the write cycle lets
  // the write go ahead and leaves the line invalid, so the I-cache's purge,
  // which comes late in the cycle, reaches only the written valid bit and
  // not the write enables. A written slot is complete, so it is never passed.
  always_comb begin
    write_hot = '0;
    write_idx = '0;
    for (int b = UC_BUILDS - 1; b >= 0; b--) begin
      if (writable[b]) begin
        write_hot = UC_BUILDS'(1) << b;
        write_idx = UC_BUILD_W'(b);
      end
    end
  end

  assign write_valid = (write_hot & ~cancel) != '0;
  assign write_purged = (write_hot & purged) != '0;
  assign write_set = uc_set_of(build_q[write_idx].start_va);
  assign write_tag = build_q[write_idx].tag;
  assign write_replace = build_q[write_idx].replace;
  assign write_replace_way = build_q[write_idx].replace_way;
  assign write_covered_end = build_q[write_idx].covered_end;
  assign write_start_key.set_high = build_q[write_idx].start_va[LINE_OFFSET_W+UC_SET_W+:UC_SET_HIGH_W];
  assign write_start_key.way = build_q[write_idx].start_way;
  assign write_spill_key.valid = spill_needed[write_idx];
  assign write_spill_key.way = build_q[write_idx].spill_way;
  assign write_row = uops_q[write_idx];

  // Duplicates are matched on start address and context, and a free slot
  // is the lowest one not busy
  always_comb begin
    lookup_dup = 1'b0;
    for (int b = 0; b < UC_BUILDS; b++) begin
      if (busy_q[b] && (build_q[b].tag == lookup_tag) && (uc_set_of(
              build_q[b].start_va
          ) == lookup_set)) begin
        lookup_dup = 1'b1;
      end
    end
  end

  always_comb begin
    alloc_hot = '0;
    for (int b = UC_BUILDS - 1; b >= 0; b--) begin
      if (!busy_q[b]) begin
        alloc_hot = UC_BUILDS'(1) << b;
      end
    end
  end

  assign slot_free = !(&busy_q);

  // Facts matched on the FTQ pointer. The queue is written in FTQ order, so
  // once a younger block is written an unfinished block never finishes (a
  // fetch fault ends it without an end-of-block micro-op, for one).
  always_comb begin
    for (int b = 0; b < UC_BUILDS; b++) begin
      line_hit[b] = line_valid && busy_q[b] && !build_q[b].complete && (line.ptr == build_q[b].ptr);
      end_now[b] = 1'b0;
      passed[b] = !build_q[b].complete && stream_written && ftq_younger(stream_ptr, build_q[b].ptr);
      for (int k = 0; k < DECODE_WIDTH; k++) begin
        lane_hit[b][k] = lane_live[k] && busy_q[b] && !build_q[b].complete &&
            (decode_entry[k].pos.ptr == build_q[b].ptr);
        end_now[b] = end_now[b] || (lane_hit[b][k] && decode_entry[k].end_of_block);
      end
      for (int k = 0; k < DECODE_WIDTH; k++) begin
        if (lane_live[k] && !build_q[b].complete && !end_now[b] && ftq_younger(
                decode_entry[k].pos.ptr, build_q[b].ptr
            )) begin
          passed[b] = 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      busy_q <= '0;
    end else begin
      for (int b = 0; b < UC_BUILDS; b++) begin
        if (drop[b] || (write_take && write_hot[b]) ||
            (busy_q[b] && build_q[b].complete && useless[b])) begin
          busy_q[b] <= 1'b0;
        end else if (alloc_valid && alloc_hot[b]) begin
          busy_q[b] <= 1'b1;
        end
      end
    end
  end

  // Slot contents only matter while busy
  always_ff @(posedge clk) begin
    for (int b = 0; b < UC_BUILDS; b++) begin
      if (alloc_valid && alloc_hot[b] && !busy_q[b]) begin
        build_q[b].ptr <= alloc_ptr;
        build_q[b].start_va <= alloc_start_va;
        build_q[b].tag <= alloc_tag;
        build_q[b].replace <= alloc_replace;
        build_q[b].replace_way <= alloc_replace_way;
        build_q[b].start_seen <= 1'b0;
        build_q[b].start_way <= '0;
        build_q[b].spill_seen <= 1'b0;
        build_q[b].spill_way <= '0;
        build_q[b].bad <= 1'b0;
        build_q[b].complete <= 1'b0;
        build_q[b].count <= '0;
        build_q[b].covered_end <= '0;
        for (int s = 0; s < UC_SLOTS; s++) begin
          uops_q[b][s].valid <= 1'b0;
        end
      end else if (busy_q[b]) begin
        // Line accesses
        if (line_hit[b]) begin
          if ((line.exc != EXC_NONE) || (line.poison != '0) || !line.installed) begin
            build_q[b].bad <= 1'b1;
          end
          if (line.line_va == line_start[b]) begin
            build_q[b].start_seen <= 1'b1;
            build_q[b].start_way  <= line.way;
          end else if (line.line_va == line_start[b] + 1'b1) begin
            build_q[b].spill_seen <= 1'b1;
            build_q[b].spill_way  <= line.way;
          end else begin
            build_q[b].bad <= 1'b1;
          end
        end

        // Micro-ops, appended in lane order
        begin
          logic [UC_COUNT_W:0] position;
          position = {1'b0, build_q[b].count};
          for (int k = 0; k < DECODE_WIDTH; k++) begin
            if (lane_hit[b][k]) begin
              if (position >= (UC_COUNT_W + 1)'(UC_SLOTS)) begin
                build_q[b].bad <= 1'b1;
              end else begin
                uops_q[b][UC_SLOT_IDX_W'(position)] <= lane_slot[k];
              end
              if (lane_fault[k]) begin
                build_q[b].bad <= 1'b1;
              end
              if (decode_entry[k].end_of_block) begin
                build_q[b].complete <= 1'b1;
                build_q[b].covered_end <= lane_end[k];
              end
              position = position + 1'b1;
            end
          end
          if (position > (UC_COUNT_W + 1)'(UC_SLOTS)) begin
            build_q[b].count <= UC_COUNT_W'(UC_SLOTS);
          end else begin
            build_q[b].count <= UC_COUNT_W'(position);
          end
        end
      end
    end
  end

  assign slot_busy = busy_q;

endmodule
