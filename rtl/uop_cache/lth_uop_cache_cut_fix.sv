// Correction for a squash that ends a micro-op cache block inside one of its
// instructions
//
// An override with an aliased BTB entry can cut a block after the micro-op
// cache has decided it, at a point inside a 32-bit instruction. The block
// keeps that instruction, which then ends it, so the entry must end after it
// and the next block must start there. We look for such a point on the block
// that u2 loads, the blocks in the output register and the skid entry and
// the block the queue took in the cycle before, and a cycle later send the
// correction that ends the entry after the instruction, not taken.
module lth_uop_cache_cut_fix
  import lth_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic squash_valid,
    input lth_fetch_pos_t squash_pos,
    input logic squash_continue,

    // Block loaded into the output register or the skid entry, with the
    // point that cut it
    input logic load_valid,
    input lth_ftq_ptr_t load_ptr,
    input logic [VA_W-1:0] load_start_va,
    input logic load_cut,
    input logic [BLOCK_OFFSET_W-1:0] load_cut_offset,
    input logic [UC_WIDTH-1:0] load_lane_valid,
    input lth_uq_entry_t [UC_WIDTH-1:0] load_lane_entry,
    input logic load_skid,

    // Output register, its take by the queue, and the skid entry
    input logic [UC_WIDTH-1:0] out_valid,
    input logic [UC_WIDTH-1:0] out_kept,
    input lth_uq_entry_t [UC_WIDTH-1:0] out_entry,
    input logic out_taken,
    input logic out_refill,
    input logic [UC_WIDTH-1:0] skid_valid,
    input lth_uq_entry_t [UC_WIDTH-1:0] skid_entry,

    output logic fix_valid,
    output lth_fetch_fix_t fix
);

  localparam int unsigned HALVES = 2 ** (BLOCK_OFFSET_W - 1);

  logic [VA_W-1:0] out_start_q;
  logic [VA_W-1:0] skid_start_q;
  logic sent_valid_q;
  lth_ftq_ptr_t sent_ptr_q;
  logic [VA_W-1:0] sent_start_q;
  logic [HALVES-1:0] sent_inside_q;
  logic [HALVES-1:0] load_inside;
  logic [HALVES-1:0] out_inside;
  logic [HALVES-1:0] skid_inside;
  logic [HALVES-1:0] kept_inside;
  logic cut_now;
  logic sent_hit;
  logic out_hit;
  logic skid_hit;
  logic load_hit;
  logic hit;
  lth_ftq_ptr_t hit_ptr;
  logic [VA_W-1:0] hit_start;
  logic [BLOCK_OFFSET_W-1:0] hit_offset;
  lth_block_pred_t hit_pred;

  // Halfwords that are the second half of a 32-bit lane
  function automatic logic [HALVES-1:0] inside_of(logic [UC_WIDTH-1:0] valid,
                                                  lth_uq_entry_t [UC_WIDTH-1:0] entry);
    logic [HALVES-1:0] second;
    second = '0;
    for (int k = 0; k < UC_WIDTH; k++) begin
      if (valid[k] && !entry[k].rvc) begin
        second[entry[k].pos.offset[BLOCK_OFFSET_W-1:1]+(BLOCK_OFFSET_W-1)'(1)] = 1'b1;
      end
    end
    return second;
  endfunction

  assign load_inside = inside_of(load_lane_valid, load_lane_entry);
  assign out_inside = inside_of(out_valid, out_entry);
  assign skid_inside = inside_of(skid_valid, skid_entry);
  assign kept_inside = inside_of(out_valid & out_kept, out_entry);

  // Point inside a kept instruction
  assign cut_now = squash_valid && !squash_continue;
  assign sent_hit = cut_now && sent_valid_q && (sent_ptr_q == squash_pos.ptr) &&
      sent_inside_q[squash_pos.offset[BLOCK_OFFSET_W-1:1]];
  assign out_hit = cut_now && (out_valid != '0) && (out_entry[0].pos.ptr == squash_pos.ptr) &&
      out_inside[squash_pos.offset[BLOCK_OFFSET_W-1:1]];
  assign skid_hit = cut_now && (skid_valid != '0) && (skid_entry[0].pos.ptr == squash_pos.ptr) &&
      skid_inside[squash_pos.offset[BLOCK_OFFSET_W-1:1]];
  assign load_hit = load_valid && load_cut && load_inside[load_cut_offset[BLOCK_OFFSET_W-1:1]];
  assign hit = sent_hit || out_hit || skid_hit || load_hit;

  // The oldest block goes first: the one taken, the output register, then
  // the skid entry
  always_comb begin
    if (sent_hit) begin
      hit_ptr = sent_ptr_q;
      hit_start = sent_start_q;
      hit_offset = squash_pos.offset;
    end else if (out_hit) begin
      hit_ptr = out_entry[0].pos.ptr;
      hit_start = out_start_q;
      hit_offset = squash_pos.offset;
    end else if (skid_hit) begin
      hit_ptr = skid_entry[0].pos.ptr;
      hit_start = skid_start_q;
      hit_offset = squash_pos.offset;
    end else begin
      hit_ptr = load_ptr;
      hit_start = load_start_va;
      hit_offset = load_cut_offset;
    end
    hit_pred.end_offset = hit_offset + BLOCK_OFFSET_W'(2);
    hit_pred.taken = 1'b0;
    hit_pred.br_type = BR_NONE;
    hit_pred.next_va = hit_start + VA_W'(hit_offset) + VA_W'(2);
  end

  always_ff @(posedge clk) begin
    if (out_refill) begin
      out_start_q <= skid_start_q;
    end else if (load_valid && !load_skid) begin
      out_start_q <= load_start_va;
    end
    if (load_valid && load_skid) begin
      skid_start_q <= load_start_va;
    end
  end

  // Block written by the queue, as its lanes stand after this cycle's squash
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sent_valid_q <= 1'b0;
    end else begin
      sent_valid_q <= out_taken && ((out_valid & out_kept) != '0);
    end
  end

  always_ff @(posedge clk) begin
    if (out_taken) begin
      sent_ptr_q <= out_entry[0].pos.ptr;
      sent_start_q <= out_start_q;
      sent_inside_q <= kept_inside;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fix_valid <= 1'b0;
    end else begin
      fix_valid <= hit;
    end
  end

  always_ff @(posedge clk) begin
    if (hit) begin
      fix.ptr <= hit_ptr;
      fix.old_end_offset <= hit_offset;
      fix.pred <= hit_pred;
      fix.extend <= 1'b0;
    end
  end

endmodule
