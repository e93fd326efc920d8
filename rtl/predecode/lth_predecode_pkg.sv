// Widths and types shared by the predecode stages
package lth_predecode_pkg;
  import lth_pkg::*;

  // Block frame: halfwords at block offsets 0 .. 32
  localparam int unsigned FRAME_HALFWORDS = BLOCK_HALFWORDS + 1;
  localparam int unsigned FRAME_POS_W = $clog2(FRAME_HALFWORDS + 1);
  localparam int unsigned FRAME_GROUPS = (FRAME_HALFWORDS + 3) / 4;
  localparam int unsigned BLOCK_COUNT_W = BLOCK_SLOT_W + 1;

  // Fetch buffer between f3 and f4
  localparam int unsigned BUFFER_DEPTH = 2;

  // Squash points kept for line accesses still in the I-cache. Overrides cut
  // blocks that may all still sit in its block and output queues, each with
  // a p2 and a p3 point.
  localparam int unsigned CUT_DEPTH = 8;

  // A block holds at most this many conditional branches, one a BTB slot
  localparam int unsigned BLOCK_MAX_CONDS = 2;

  // JAL reach (+-1 MiB) plus the offset in the block, as a signed byte distance
  localparam int unsigned JUMP_DISTANCE_W = 22;

  // Lane rank counts saturate one above the last lane
  localparam int unsigned RANK_W = $clog2(DECODE_WIDTH + 1);

  // Major opcodes the boundary and branch logic looks at
  localparam logic [6:0] OPCODE_BRANCH = 7'b1100011;
  localparam logic [6:0] OPCODE_JALR = 7'b1100111;
  localparam logic [6:0] OPCODE_JAL = 7'b1101111;

  // One line access laid out on the block frame with its instruction starts
  typedef struct packed {
    lth_ftq_ptr_t ptr;
    logic [VA_W-1:0] start_va;
    lth_block_pred_t pred;
    logic last_access;
    logic restart;
    logic [BLOCK_SLOT_W-1:0] prior_count;
    logic [BLOCK_HALFWORDS-1:0] prior_cond_mask;
    logic [1:0] prior_cond_count;
    logic [FRAME_HALFWORDS-1:0][HALF_W-1:0] half;
    logic [FRAME_HALFWORDS-1:0] start;
    logic [FRAME_HALFWORDS-1:0] wide;
    logic [FRAME_HALFWORDS-1:0] complete;
    lth_exc_e [FRAME_HALFWORDS-1:0] exc;
    logic [FRAME_HALFWORDS-1:0] second_half;
    logic [FRAME_HALFWORDS-1:0] installed;
    logic [FRAME_HALFWORDS-1:0] jump;
    logic [FRAME_HALFWORDS-1:0] cond;
    logic first_cond;
    logic [BLOCK_OFFSET_W-1:0] last_offset;
    logic [JUMP_DISTANCE_W-1:0] jump_distance;
  } lth_predecode_entry_t;

  // Last instruction of a finished block, waiting for its target add
  typedef struct packed {
    lth_ftq_ptr_t ptr;
    logic [VA_W-1:0] start_va;
    logic [BLOCK_OFFSET_W-1:0] end_offset;
    logic [BLOCK_HALFWORDS-1:0] cond_mask;
    lth_br_type_e br_type;
    logic [BLOCK_OFFSET_W-1:0] br_offset;
    logic [INST_W-1:0] br_raw;
  } lth_predecode_last_t;

  // Line access or buffer entry of a block whose prediction a cut corrected.
  // When the block grew past the cut, the access no longer reaches the end,
  // and an access that reaches the end of a cut is now the block's last.
  function automatic lth_predecode_entry_t lth_predecode_patch(
      lth_predecode_entry_t entry, lth_block_pred_t pred, logic [BLOCK_OFFSET_W-1:0] offset);
    lth_predecode_entry_t result;
    result = entry;
    result.pred = pred;
    if (pred.end_offset > offset) begin
      result.last_access = 1'b0;
    end else if (entry.last_offset >= pred.end_offset) begin
      result.last_access = 1'b1;
    end
    return result;
  endfunction

  function automatic logic is_link(logic [REG_ADDR_W-1:0] register);
    return (register == 5'd1) || (register == 5'd5);
  endfunction

  // Branch type of an instruction (a compressed one in bits 15:0). Only the
  // opcode, funct3 and register fields matter.
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic lth_br_type_e lth_predecode_br_type(logic [INST_W-1:0] raw);
    lth_br_type_e br_type;
    br_type = BR_NONE;
    if (raw[1:0] == 2'b11) begin
      if (raw[6:0] == OPCODE_JAL) begin
        br_type = is_link(raw[11:7]) ? BR_CALL : BR_JAL;
      end else if ((raw[6:0] == OPCODE_JALR) && (raw[14:12] == 3'b000)) begin
        if (is_link(raw[11:7])) begin
          br_type = BR_CALL_IND;
        end else if ((raw[11:7] == 5'd0) && is_link(raw[19:15])) begin
          br_type = BR_RET;
        end else begin
          br_type = BR_JALR;
        end
      end else if ((raw[6:0] == OPCODE_BRANCH) && (raw[14:13] != 2'b01)) begin
        br_type = BR_COND;
      end
    end else if (raw[1:0] == 2'b01) begin
      if (raw[15:13] == 3'b101) begin
        br_type = BR_JAL;
      end else if (raw[15:14] == 2'b11) begin
        br_type = BR_COND;
      end
    end else if ((raw[1:0] == 2'b10) && (raw[15:13] == 3'b100) && (raw[6:2] == 5'd0) &&
                 (raw[11:7] != 5'd0)) begin
      if (raw[12]) begin
        br_type = BR_CALL_IND;
      end else begin
        br_type = is_link(raw[11:7]) ? BR_RET : BR_JALR;
      end
    end
    return br_type;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // Signed distance from a direct branch or jump to its target
  function automatic logic [20:0] lth_predecode_direct_distance(logic [INST_W-1:0] raw);
    logic [20:0] distance;
    distance = '0;
    if (raw[1:0] == 2'b11) begin
      if (raw[6:0] == OPCODE_JAL) begin
        distance = {raw[31], raw[19:12], raw[20], raw[30:21], 1'b0};
      end else begin
        distance = {{8{raw[31]}}, raw[31], raw[7], raw[30:25], raw[11:8], 1'b0};
      end
    end else if (raw[15:13] == 3'b101) begin
      distance = {
        {9{raw[12]}}, raw[12], raw[8], raw[10:9], raw[6], raw[7], raw[2], raw[11], raw[5:3], 1'b0
      };
    end else begin
      distance = {{12{raw[12]}}, raw[12], raw[6:5], raw[2], raw[11:10], raw[4:3], 1'b0};
    end
    return distance;
  endfunction

endpackage
