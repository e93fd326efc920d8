// BTB geometry, stored entry format, index and tag functions
package lth_btb_pkg;
  import lth_pkg::*;

  // Not every build uses every constant
  /* verilator lint_off UNUSEDPARAM */

  // Rows and ways of one bank
  localparam int unsigned BTB_L1_ROWS = BTB_L1_SETS / PRED_BANKS;
  localparam int unsigned BTB_L2_ROWS = BTB_L2_SETS / PRED_BANKS;
  localparam int unsigned BTB_L1_ROW_W = $clog2(BTB_L1_ROWS);
  localparam int unsigned BTB_L2_ROW_W = $clog2(BTB_L2_ROWS);
  localparam int unsigned BTB_L1_WAY_W = $clog2(BTB_L1_WAYS);
  localparam int unsigned BTB_L2_WAY_W = $clog2(BTB_L2_WAYS);
  localparam int unsigned BTB_WAY_W = BTB_L2_WAY_W;

  // Tag and hash
  localparam int unsigned BTB_HASH_W = 8;
  localparam int unsigned BTB_WINDOW_W = 4;
  localparam int unsigned BTB_TAG_W = BTB_WINDOW_W + BTB_L1_ROW_W + BTB_HASH_W;

  // Slot fields as stored
  localparam int unsigned BTB_SLOT_OFFSET_W = 4;
  localparam int unsigned BTB_TARGET_LOW_W = 12;
  localparam int unsigned BTB_REGION_HI_W = VA_W - BTB_TARGET_LOW_W - 1;

  // Meta fields
  localparam int unsigned BTB_META_LEVEL_W = 2;

  typedef enum logic [1:0] {
    REGION_SAME = 2'd0,
    REGION_UP   = 2'd1,
    REGION_DOWN = 2'd2
  } lth_btb_region_e;

  typedef enum logic [BTB_META_LEVEL_W-1:0] {
    LEVEL_MISS = 2'd0,
    LEVEL_L1   = 2'd1,
    LEVEL_L2   = 2'd2
  } lth_btb_level_e;

  // Slot 0: conditional branch, target close to the block start
  typedef struct packed {
    lth_btb_region_e region;
    logic [BTB_TARGET_LOW_W-1:0] target_low;
    logic rvc;
    logic [BTB_SLOT_OFFSET_W-1:0] offset;
    logic valid;
  } lth_btb_near_slot_t;

  // Slot 1: any transfer, full target
  typedef struct packed {
    logic [VA_W-2:0] target;
    logic rvc;
    lth_br_type_e br_type;
    logic [BTB_SLOT_OFFSET_W-1:0] offset;
    logic valid;
  } lth_btb_far_slot_t;

  typedef struct packed {
    lth_btb_far_slot_t slot1;
    lth_btb_near_slot_t slot0;
    logic [BLOCK_OFFSET_W-1:0] end_offset;
    logic [BTB_TAG_W-1:0] tag;
    logic valid;
  } lth_btb_word_t;

  localparam int unsigned BTB_WORD_W = $bits(lth_btb_word_t);
  localparam int unsigned BTB_STORED_W = BTB_WORD_W + 1;
  /* verilator lint_on UNUSEDPARAM */

  typedef struct packed {
    logic [BTB_META_W-BTB_META_LEVEL_W-BTB_WAY_W-2:0] zero;
    logic promoted;
    logic [BTB_WAY_W-1:0] way;
    lth_btb_level_e level;
  } lth_btb_meta_t;

  // Promotion and invalidation of one lookup, written in one or two beats
  typedef struct packed {
    logic bank;
    logic [BTB_L1_ROW_W-1:0] row1;
    logic [BTB_L2_ROW_W-1:0] row2;
    logic [BTB_L2_ROW_W-1:0] victim_row2;
    logic [BTB_L1_WAYS-1:0] l1_mask;
    logic l1_fill;
    logic [BTB_L1_WAY_W-1:0] l1_way;
    lth_btb_word_t block_word;
    logic [BTB_L2_WAYS-1:0] l2_mask;
    logic [BTB_L2_WAY_W-1:0] l2_way;
    logic victim_here;
    logic victim_away;
    lth_btb_word_t victim_word;
  } lth_btb_own_t;

  // Upper target bits as seen from one block start
  typedef struct packed {
    logic [BTB_REGION_HI_W-1:0] same;
    logic [BTB_REGION_HI_W-1:0] up;
    logic [BTB_REGION_HI_W-1:0] down;
  } lth_btb_region_t;

  // Each function reads only its own bits of the start or tag
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic btb_bank(logic [VA_W-1:0] pc);
    return pc[PRED_BANK_BIT];
  endfunction

  function automatic logic [BTB_HASH_W-1:0] btb_hash(logic [VA_W-1:0] pc);
    return pc[29:22] ^ pc[37:30] ^ pc[45:38] ^ {6'b0, pc[47:46]};
  endfunction

  function automatic logic [BTB_L1_ROW_W-1:0] btb_row1(logic [VA_W-1:0] pc);
    return pc[13:6] ^ pc[21:14];
  endfunction

  function automatic logic [BTB_TAG_W-1:0] btb_tag(logic [VA_W-1:0] pc);
    return {pc[4:1], pc[21:14], btb_hash(pc)};
  endfunction

  function automatic logic [BTB_L2_ROW_W-1:0] btb_row2(logic [BTB_TAG_W-1:0] tag,
                                                       logic [BTB_L1_ROW_W-1:0] row1);
    return {tag[0], row1};
  endfunction

  function automatic lth_btb_region_t btb_region(logic [VA_W-1:0] pc);
    lth_btb_region_t region;
    region.same = pc[VA_W-1:BTB_TARGET_LOW_W+1];
    region.up   = region.same + 1'b1;
    region.down = region.same - 1'b1;
    return region;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // Stored word of a committed block. Bit 5 and bit 0 of an offset and bit 0
  // of a target are not kept.
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic lth_btb_word_t btb_encode(lth_btb_entry_t entry, logic [VA_W-1:0] start_va);
    lth_btb_word_t word;
    lth_btb_region_t region;
    logic [BTB_REGION_HI_W-1:0] target_hi;

    word = '0;
    word.valid = 1'b1;
    word.tag = btb_tag(start_va);
    word.end_offset = entry.end_offset;

    region = btb_region(start_va);
    target_hi = entry.slot[0].target[VA_W-1:BTB_TARGET_LOW_W+1];
    if (entry.slot[0].valid) begin
      word.slot0.valid = 1'b1;
      if (target_hi == region.same) begin
        word.slot0.region = REGION_SAME;
      end else if (target_hi == region.up) begin
        word.slot0.region = REGION_UP;
      end else if (target_hi == region.down) begin
        word.slot0.region = REGION_DOWN;
      end else begin
        word.slot0.valid = 1'b0;
      end
    end
    if (word.slot0.valid) begin
      word.slot0.offset = entry.slot[0].offset[BTB_SLOT_OFFSET_W:1];
      word.slot0.rvc = entry.slot[0].rvc;
      word.slot0.target_low = entry.slot[0].target[BTB_TARGET_LOW_W:1];
    end else begin
      word.slot0.region = REGION_SAME;
    end

    if (entry.slot[1].valid) begin
      word.slot1.valid = 1'b1;
      word.slot1.offset = entry.slot[1].offset[BTB_SLOT_OFFSET_W:1];
      word.slot1.br_type = entry.slot[1].br_type;
      word.slot1.rvc = entry.slot[1].rvc;
      word.slot1.target = entry.slot[1].target[VA_W-1:1];
    end
    return word;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // Entry as read back by a lookup; tag and valid are checked elsewhere
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic lth_btb_entry_t btb_decode(lth_btb_word_t word, lth_btb_region_t region);
    lth_btb_entry_t entry;
    logic [BTB_REGION_HI_W-1:0] target_hi;

    entry = '0;
    entry.end_offset = word.end_offset;

    unique case (word.slot0.region)
      REGION_UP: target_hi = region.up;
      REGION_DOWN: target_hi = region.down;
      default: target_hi = region.same;
    endcase
    entry.slot[0].valid = word.slot0.valid;
    entry.slot[0].offset = {1'b0, word.slot0.offset, 1'b0};
    entry.slot[0].br_type = word.slot0.valid ? BR_COND : BR_NONE;
    entry.slot[0].rvc = word.slot0.rvc;
    entry.slot[0].target = word.slot0.valid ? {target_hi, word.slot0.target_low, 1'b0} : '0;

    entry.slot[1].valid = word.slot1.valid;
    entry.slot[1].offset = {1'b0, word.slot1.offset, 1'b0};
    entry.slot[1].br_type = word.slot1.br_type;
    entry.slot[1].rvc = word.slot1.rvc;
    entry.slot[1].target = {word.slot1.target, 1'b0};
    return entry;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

endpackage
