// FTQ stored words and error field groups
package lth_ftq_pkg;
  import lth_pkg::*;

  // Field group named in an ARRAY_FTQ error location, bits 9:8
  typedef enum logic [1:0] {
    FTQ_GROUP_START = 2'd0,
    FTQ_GROUP_PRED  = 2'd1,
    FTQ_GROUP_CKPT  = 2'd2,
    FTQ_GROUP_META  = 2'd3
  } lth_ftq_group_e;

  // Address word of an entry, written at allocation, start address in bit 0
  typedef struct packed {
    logic pred_parity;
    lth_block_pred_t pred;
    logic start_parity;
    lth_exc_e exc;
    logic [VA_W-1:0] start_va;
  } lth_ftq_addr_word_t;

  localparam int unsigned FTQ_ADDR_WORD_W = $bits(lth_ftq_addr_word_t);

  // Checkpoint and metadata word, 45 data bits and a parity bit per slice
  localparam int unsigned FTQ_META_SLICE_W = 45;
  localparam int unsigned FTQ_META_W = $bits(lth_ckpt_t) + PRED_META_W;
  localparam int unsigned FTQ_META_SLICES = (FTQ_META_W + FTQ_META_SLICE_W - 1) / FTQ_META_SLICE_W;
  localparam int unsigned FTQ_FINAL_WORD_W = FTQ_META_SLICES * (FTQ_META_SLICE_W + 1);

  // Block facts from predecode, without the pointer
  typedef struct packed {
    logic [BLOCK_OFFSET_W-1:0] end_offset;
    logic [BLOCK_HALFWORDS-1:0] cond_mask;
    lth_br_type_e last_br_type;
    logic [BLOCK_OFFSET_W-1:0] last_br_offset;
    logic [VA_W-1:0] last_br_target;
  } lth_ftq_facts_t;

  // Even parity of the two groups of the address word
  function automatic logic ftq_start_parity(logic [VA_W-1:0] start_va, lth_exc_e exc);
    return ^{exc, start_va};
  endfunction

  function automatic logic ftq_pred_parity(lth_block_pred_t pred);
    return ^pred;
  endfunction

endpackage
