// Types shared by the predictor top and its update pipeline
package lth_bpu_pkg;
  import lth_pkg::*;

  // Branch slot of a block as the BTB answered it at prediction
  typedef struct packed {
    logic valid;
    logic [BLOCK_OFFSET_W-1:0] offset;
    logic rvc;
    lth_br_type_e br_type;
  } lth_bpu_slot_t;

  // What the update needs from the block's prediction, kept per FTQ entry
  typedef struct packed {
    logic [BLOCK_OFFSET_W-1:0] end_offset;
    logic [VA_W-1:0] slot0_target;
    logic [VA_W-1:0] slot1_target;
    lth_bpu_slot_t [BTB_SLOTS-1:0] slot;
    logic [BTB_SLOTS-1:0] taken;
  } lth_bpu_note_t;

  // What a repair needs, kept per FTQ entry
  typedef struct packed {
    logic [VA_W-1:1] start;
    lth_bpu_slot_t [BTB_SLOTS-1:0] slot;
  } lth_bpu_repair_note_t;

  // Unit updates of one committed block
  typedef struct packed {
    logic bank;
    logic keep;
    logic btb_valid;
    lth_btb_update_t btb;
    logic tage_valid;
    lth_tage_update_t tage;
    logic ittage_valid;
    lth_ittage_update_t ittage;
  } lth_bpu_record_t;

  // Helpers read only some fields of a slot
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic [BLOCK_OFFSET_W-1:0] slot_end(lth_bpu_slot_t slot);
    return slot.offset + (slot.rvc ? BLOCK_OFFSET_W'(2) : BLOCK_OFFSET_W'(4));
  endfunction

  function automatic lth_bpu_slot_t slot_of(lth_btb_slot_t slot);
    lth_bpu_slot_t result;
    result.valid = slot.valid;
    result.offset = slot.offset;
    result.rvc = slot.rvc;
    result.br_type = slot.br_type;
    return result;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // Block start plus an offset in the window: only the low bits are added,
  // and the upper part comes from a copy incremented a stage earlier
  function automatic logic [VA_W-1:0] start_plus(logic [VA_W-1:0] start,
                                                 logic [VA_W-1:LINE_OFFSET_W] start_hi_next,
                                                 logic [BLOCK_OFFSET_W-1:0] offset);
    logic [LINE_OFFSET_W:0] low;
    low = {1'b0, start[LINE_OFFSET_W-1:0]} + (LINE_OFFSET_W + 1)'(offset);
    return {
      low[LINE_OFFSET_W] ? start_hi_next : start[VA_W-1:LINE_OFFSET_W], low[LINE_OFFSET_W-1:0]
    };
  endfunction

endpackage
