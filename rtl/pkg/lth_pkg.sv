// Shared widths, types and helpers of the Lethem-IFU front end
package lth_pkg;

  // Not every build uses every shared constant
  /* verilator lint_off UNUSEDPARAM */

  // The layout of a unit alone may shrink a size below with a define named
  // after it (LTH_FTQ_DEPTH for FTQ_DEPTH), see syn/layout_sizes.tsv. Every
  // other build takes the value given here.

  // Architectural widths
  localparam int unsigned XLEN = 64;
  localparam int unsigned VA_W = 48;
  localparam int unsigned PA_W = 48;
  localparam int unsigned PAGE_OFFSET_W = 12;
  localparam int unsigned VPN_W = VA_W - PAGE_OFFSET_W;
  localparam int unsigned PPN_W = PA_W - PAGE_OFFSET_W;
  localparam int unsigned VPN_LEVEL_W = 9;
  localparam int unsigned ASID_W = 16;
  localparam int unsigned PRIV_W = 2;
  localparam int unsigned SATP_MODE_W = 4;
  localparam int unsigned INST_W = 32;
  localparam int unsigned HALF_W = 16;
  localparam int unsigned REG_ADDR_W = 5;
  localparam int unsigned IMM_W = 32;

  // Cache lines and the L2 channel
  localparam int unsigned LINE_BYTES = 64;
  localparam int unsigned LINE_OFFSET_W = 6;
  localparam int unsigned LINE_BITS = LINE_BYTES * 8;
  localparam int unsigned LINE_ADDR_W = PA_W - LINE_OFFSET_W;
  localparam int unsigned LINE_HALFWORDS = LINE_BYTES / 2;
  localparam int unsigned L2_BEAT_BITS = 256;
  localparam int unsigned L2_BEATS = LINE_BITS / L2_BEAT_BITS;
`ifdef LTH_MSHR_COUNT
  localparam int unsigned MSHR_COUNT = `LTH_MSHR_COUNT;
`else
  localparam int unsigned MSHR_COUNT = 4;
`endif
  localparam int unsigned MSHR_IDX_W = $clog2(MSHR_COUNT);

  // I-cache geometry
`ifdef LTH_IC_WAYS
  localparam int unsigned IC_WAYS = `LTH_IC_WAYS;
`else
  localparam int unsigned IC_WAYS = 4;
`endif
  localparam int unsigned IC_WAY_W = $clog2(IC_WAYS);
`ifdef LTH_IC_SETS
  localparam int unsigned IC_SETS = `LTH_IC_SETS;
`else
  localparam int unsigned IC_SETS = 256;
`endif
  localparam int unsigned IC_SET_W = $clog2(IC_SETS);
  localparam int unsigned IC_TAG_W = PA_W - PAGE_OFFSET_W;
  localparam int unsigned IC_DATA_PARITY_W = 16;

  // ITLB
  localparam int unsigned ITLB_ENTRIES = 48;
  localparam int unsigned ITLB_IDX_W = $clog2(ITLB_ENTRIES);

  // Fetch blocks
  localparam int unsigned BLOCK_WINDOW_BYTES = 32;
  localparam int unsigned BLOCK_MAX_INSTS = 8;
  localparam int unsigned BLOCK_SLOT_W = $clog2(BLOCK_MAX_INSTS);
  // Byte offset of an instruction or end in a block (ends go up to 34)
  localparam int unsigned BLOCK_OFFSET_W = 6;
  localparam int unsigned BLOCK_HALFWORDS = BLOCK_WINDOW_BYTES / 2;

  // Queues and widths
`ifdef LTH_FTQ_DEPTH
  localparam int unsigned FTQ_DEPTH = `LTH_FTQ_DEPTH;
`else
  localparam int unsigned FTQ_DEPTH = 32;
`endif
  localparam int unsigned FTQ_IDX_W = $clog2(FTQ_DEPTH);
  localparam int unsigned UQ_DEPTH = 64;
  localparam int unsigned UQ_IDX_W = $clog2(UQ_DEPTH);
  localparam int unsigned RENAME_WIDTH = 6;
  localparam int unsigned DECODE_WIDTH = 4;
  localparam int unsigned UC_WIDTH = 8;
  localparam int unsigned UQ_WRITE_WIDTH = 8;

  // Micro-op cache
`ifdef LTH_UC_SETS
  localparam int unsigned UC_SETS = `LTH_UC_SETS;
`else
  localparam int unsigned UC_SETS = 64;
`endif
`ifdef LTH_UC_WAYS
  localparam int unsigned UC_WAYS = `LTH_UC_WAYS;
`else
  localparam int unsigned UC_WAYS = 8;
`endif

  // Branch prediction geometry
`ifdef LTH_UBTB_ENTRIES
  localparam int unsigned UBTB_ENTRIES = `LTH_UBTB_ENTRIES;
`else
  localparam int unsigned UBTB_ENTRIES = 64;
`endif
  localparam int unsigned BTB_SLOTS = 2;
  localparam int unsigned BTB_L1_SETS = 512;
`ifdef LTH_BTB_L1_WAYS
  localparam int unsigned BTB_L1_WAYS = `LTH_BTB_L1_WAYS;
`else
  localparam int unsigned BTB_L1_WAYS = 4;
`endif
  localparam int unsigned BTB_L2_SETS = 1024;
`ifdef LTH_BTB_L2_WAYS
  localparam int unsigned BTB_L2_WAYS = `LTH_BTB_L2_WAYS;
`else
  localparam int unsigned BTB_L2_WAYS = 6;
`endif
  localparam int unsigned PRED_BANKS = 2;
  localparam int unsigned TAGE_BASE_ENTRIES = 4096;
  localparam int unsigned TAGE_TABLE_ENTRIES = 1024;
  localparam int unsigned GHIST_LEN = 256;
  localparam int unsigned GHIST_PTR_W = $clog2(GHIST_LEN);
  localparam int unsigned TAGE_TABLES = 6;
  localparam int unsigned TAGE_FOLD_IDX_W = 10;
  localparam int unsigned TAGE_FOLD_TAG_W = 9;
  localparam int unsigned ITTAGE_ENTRIES = 512;
`ifdef LTH_RSTACK_DEPTH
  localparam int unsigned RSTACK_DEPTH = `LTH_RSTACK_DEPTH;
`else
  localparam int unsigned RSTACK_DEPTH = 32;
`endif
  localparam int unsigned RSTACK_PTR_W = $clog2(RSTACK_DEPTH);
`ifdef LTH_BPU_UPDATE_DEPTH
  localparam int unsigned BPU_UPDATE_DEPTH = `LTH_BPU_UPDATE_DEPTH;
`else
  localparam int unsigned BPU_UPDATE_DEPTH = 8;
`endif

  // Update metadata carried from prediction to commit, one slice a unit
  localparam int unsigned BTB_META_W = 16;
  localparam int unsigned TAGE_META_W = 128;
  localparam int unsigned ITTAGE_META_W = 48;
  // The history a block's lookup used at p0, which its update indexes with
  localparam int unsigned HIST_META_W = GHIST_PTR_W +
      TAGE_TABLES * (TAGE_FOLD_IDX_W + TAGE_FOLD_TAG_W);
  localparam int unsigned PRED_META_W = BTB_META_W + TAGE_META_W + ITTAGE_META_W + HIST_META_W;
  localparam int unsigned BTB_META_LSB = 0;
  localparam int unsigned TAGE_META_LSB = BTB_META_LSB + BTB_META_W;
  localparam int unsigned ITTAGE_META_LSB = TAGE_META_LSB + TAGE_META_W;
  localparam int unsigned HIST_META_LSB = ITTAGE_META_LSB + ITTAGE_META_W;

  // APB
  localparam int unsigned APB_ADDR_W = 12;
  localparam int unsigned APB_DATA_W = 32;
  localparam int unsigned APB_STRB_W = APB_DATA_W / 8;

  // Reset initialization walk bound in cycles
  localparam int unsigned INIT_WALK_CYCLES = 1100;

  // Privilege levels and translation modes
  typedef enum logic [PRIV_W-1:0] {
    PRIV_U = 2'd0,
    PRIV_S = 2'd1,
    PRIV_RESERVED = 2'd2,
    PRIV_M = 2'd3
  } lth_priv_e;

  typedef enum logic [SATP_MODE_W-1:0] {
    SATP_BARE = 4'd0,
    SATP_SV39 = 4'd8,
    SATP_SV48 = 4'd9
  } lth_satp_mode_e;

  typedef struct packed {
    lth_priv_e priv;
    lth_satp_mode_e mode;
    logic [ASID_W-1:0] asid;
  } lth_ctx_t;

  // Back-end redirect causes
  typedef enum logic [2:0] {
    CAUSE_MISPREDICT = 3'd0,
    CAUSE_EXCEPTION = 3'd1,
    CAUSE_REFETCH = 3'd2,
    CAUSE_FENCE_I = 3'd3,
    CAUSE_SFENCE_VMA = 3'd4
  } lth_cause_e;

  // Control-transfer types
  typedef enum logic [2:0] {
    BR_NONE = 3'd0,
    BR_COND = 3'd1,
    BR_JAL = 3'd2,
    BR_JALR = 3'd3,
    BR_CALL = 3'd4,
    BR_CALL_IND = 3'd5,
    BR_RET = 3'd6
  } lth_br_type_e;

  // Exception code carried by a micro-op
  typedef enum logic [1:0] {
    EXC_NONE = 2'd0,
    EXC_PAGE_FAULT = 2'd1,
    EXC_ACCESS_FAULT = 2'd2,
    EXC_ILLEGAL = 2'd3
  } lth_exc_e;

  typedef enum logic [1:0] {
    PAGE_4K   = 2'd0,
    PAGE_2M   = 2'd1,
    PAGE_1G   = 2'd2,
    PAGE_512G = 2'd3
  } lth_page_size_e;

  // Decoded operations, one per RV64GC mnemonic after RVC expansion
  typedef enum logic [7:0] {
    OP_NONE,
    // RV64I
    OP_LUI,
    OP_AUIPC,
    OP_JAL,
    OP_JALR,
    OP_BEQ,
    OP_BNE,
    OP_BLT,
    OP_BGE,
    OP_BLTU,
    OP_BGEU,
    OP_LB,
    OP_LH,
    OP_LW,
    OP_LD,
    OP_LBU,
    OP_LHU,
    OP_LWU,
    OP_SB,
    OP_SH,
    OP_SW,
    OP_SD,
    OP_ADDI,
    OP_SLTI,
    OP_SLTIU,
    OP_XORI,
    OP_ORI,
    OP_ANDI,
    OP_SLLI,
    OP_SRLI,
    OP_SRAI,
    OP_ADD,
    OP_SUB,
    OP_SLL,
    OP_SLT,
    OP_SLTU,
    OP_XOR,
    OP_SRL,
    OP_SRA,
    OP_OR,
    OP_AND,
    OP_ADDIW,
    OP_SLLIW,
    OP_SRLIW,
    OP_SRAIW,
    OP_ADDW,
    OP_SUBW,
    OP_SLLW,
    OP_SRLW,
    OP_SRAW,
    OP_FENCE,
    OP_ECALL,
    OP_EBREAK,
    // Zifencei and Zicsr
    OP_FENCE_I,
    OP_CSRRW,
    OP_CSRRS,
    OP_CSRRC,
    OP_CSRRWI,
    OP_CSRRSI,
    OP_CSRRCI,
    // Privileged
    OP_MRET,
    OP_SRET,
    OP_WFI,
    OP_SFENCE_VMA,
    // M
    OP_MUL,
    OP_MULH,
    OP_MULHSU,
    OP_MULHU,
    OP_DIV,
    OP_DIVU,
    OP_REM,
    OP_REMU,
    OP_MULW,
    OP_DIVW,
    OP_DIVUW,
    OP_REMW,
    OP_REMUW,
    // A
    OP_LR_W,
    OP_SC_W,
    OP_AMOSWAP_W,
    OP_AMOADD_W,
    OP_AMOXOR_W,
    OP_AMOAND_W,
    OP_AMOOR_W,
    OP_AMOMIN_W,
    OP_AMOMAX_W,
    OP_AMOMINU_W,
    OP_AMOMAXU_W,
    OP_LR_D,
    OP_SC_D,
    OP_AMOSWAP_D,
    OP_AMOADD_D,
    OP_AMOXOR_D,
    OP_AMOAND_D,
    OP_AMOOR_D,
    OP_AMOMIN_D,
    OP_AMOMAX_D,
    OP_AMOMINU_D,
    OP_AMOMAXU_D,
    // F
    OP_FLW,
    OP_FSW,
    OP_FMADD_S,
    OP_FMSUB_S,
    OP_FNMSUB_S,
    OP_FNMADD_S,
    OP_FADD_S,
    OP_FSUB_S,
    OP_FMUL_S,
    OP_FDIV_S,
    OP_FSQRT_S,
    OP_FSGNJ_S,
    OP_FSGNJN_S,
    OP_FSGNJX_S,
    OP_FMIN_S,
    OP_FMAX_S,
    OP_FCVT_W_S,
    OP_FCVT_WU_S,
    OP_FMV_X_W,
    OP_FEQ_S,
    OP_FLT_S,
    OP_FLE_S,
    OP_FCLASS_S,
    OP_FCVT_S_W,
    OP_FCVT_S_WU,
    OP_FMV_W_X,
    OP_FCVT_L_S,
    OP_FCVT_LU_S,
    OP_FCVT_S_L,
    OP_FCVT_S_LU,
    // D
    OP_FLD,
    OP_FSD,
    OP_FMADD_D,
    OP_FMSUB_D,
    OP_FNMSUB_D,
    OP_FNMADD_D,
    OP_FADD_D,
    OP_FSUB_D,
    OP_FMUL_D,
    OP_FDIV_D,
    OP_FSQRT_D,
    OP_FSGNJ_D,
    OP_FSGNJN_D,
    OP_FSGNJX_D,
    OP_FMIN_D,
    OP_FMAX_D,
    OP_FCVT_S_D,
    OP_FCVT_D_S,
    OP_FEQ_D,
    OP_FLT_D,
    OP_FLE_D,
    OP_FCLASS_D,
    OP_FCVT_W_D,
    OP_FCVT_WU_D,
    OP_FCVT_D_W,
    OP_FCVT_D_WU,
    OP_FCVT_L_D,
    OP_FCVT_LU_D,
    OP_FMV_X_D,
    OP_FCVT_D_L,
    OP_FCVT_D_LU,
    OP_FMV_D_X
  } lth_op_e;

  // Decoded micro-op body, as written into the micro-op queue
  typedef struct packed {
    lth_op_e op;
    logic rd_valid;
    logic rd_fp;
    logic [REG_ADDR_W-1:0] rd;
    logic rs1_valid;
    logic rs1_fp;
    logic [REG_ADDR_W-1:0] rs1;
    logic rs2_valid;
    logic rs2_fp;
    logic [REG_ADDR_W-1:0] rs2;
    logic rs3_valid;
    logic [REG_ADDR_W-1:0] rs3;
    logic [IMM_W-1:0] imm;
    logic [2:0] rm;
  } lth_decoded_t;

  // Micro-op at the rename port
  typedef struct packed {
    logic [XLEN-1:0] pc;
    logic [FTQ_IDX_W-1:0] ftq_idx;
    logic [BLOCK_OFFSET_W-1:0] offset;
    logic rvc;
    logic [INST_W-1:0] raw;
    logic end_of_block;
    logic pred_taken;
    logic [XLEN-1:0] pred_next_pc;
    lth_decoded_t dec;
    lth_exc_e exc;
    logic exc_second_half;
  } lth_uop_t;

  // Back-end redirect
  typedef struct packed {
    lth_cause_e cause;
    logic [FTQ_IDX_W-1:0] ftq_idx;
    logic [BLOCK_OFFSET_W-1:0] offset;
    logic rvc;
    logic [XLEN-1:0] target;
    logic br_taken;
    lth_br_type_e br_type;
    logic sfence_rs1_valid;
    logic sfence_rs2_valid;
    logic [XLEN-1:0] sfence_vaddr;
    logic [ASID_W-1:0] sfence_asid;
    lth_ctx_t ctx;
  } lth_redirect_t;

  // L2 channels
  typedef struct packed {
    logic [LINE_ADDR_W-1:0] line_addr;
    logic [MSHR_IDX_W-1:0]  mshr;
  } lth_l2_req_t;

  typedef struct packed {
    logic [L2_BEAT_BITS-1:0] data;
    logic beat;
    logic [MSHR_IDX_W-1:0] mshr;
    logic poison;
  } lth_l2_resp_t;

  // L2 TLB channels
  typedef struct packed {
    logic [VPN_W-1:0] vpn;
    lth_satp_mode_e mode;
    logic [ASID_W-1:0] asid;
    lth_priv_e priv;
  } lth_l2tlb_req_t;

  typedef struct packed {
    logic [PPN_W-1:0] ppn;
    lth_page_size_e page_size;
    logic perm_x;
    logic perm_u;
    logic global_map;
    logic page_fault;
    logic access_fault;
  } lth_l2tlb_resp_t;

  // FTQ pointer with a wrap bit, so age compares need no head pointer
  typedef struct packed {
    logic wrap;
    logic [FTQ_IDX_W-1:0] idx;
  } lth_ftq_ptr_t;

  // A is younger than B when (A - B) mod 2*depth lies in 1 .. depth-1
  function automatic logic ftq_younger(lth_ftq_ptr_t a, lth_ftq_ptr_t b);
    logic [FTQ_IDX_W:0] diff;
    diff = a - b;
    return (diff != '0) && !diff[FTQ_IDX_W];
  endfunction

  // Position of an instruction: FTQ entry and byte offset from the block start
  typedef struct packed {
    lth_ftq_ptr_t ptr;
    logic [BLOCK_OFFSET_W-1:0] offset;
  } lth_fetch_pos_t;

  // True when position P is at or after squash point S
  function automatic logic pos_squashed(lth_fetch_pos_t p, lth_fetch_pos_t s);
    return ftq_younger(p.ptr, s.ptr) || ((p.ptr == s.ptr) && (p.offset >= s.offset));
  endfunction

  // Prediction of one fetch block
  typedef struct packed {
    logic [BLOCK_OFFSET_W-1:0] end_offset;
    logic taken;
    lth_br_type_e br_type;
    logic [VA_W-1:0] next_va;
  } lth_block_pred_t;

  // Block written into the FTQ at p0
  typedef struct packed {
    logic [VA_W-1:0] start_va;
    lth_block_pred_t pred;
    lth_exc_e addr_exc;
  } lth_ftq_alloc_t;

  // Every predictor array is split in two banks by this address bit of the
  // block start, so an update can be written while prediction reads the
  // other bank
  localparam int unsigned PRED_BANK_BIT = 5;

  // One branch of a BTB entry. Slot 0 holds only conditional branches, slot
  // 1 any control transfer, and a valid slot 1 is the block's last
  // instruction.
  typedef struct packed {
    logic valid;
    logic [BLOCK_OFFSET_W-1:0] offset;
    lth_br_type_e br_type;
    logic rvc;
    logic [VA_W-1:0] target;
  } lth_btb_slot_t;

  // BTB entry as seen at the unit's ports: the fall-through end when no slot
  // is taken, and the branches of the block
  typedef struct packed {
    logic [BLOCK_OFFSET_W-1:0] end_offset;
    lth_btb_slot_t [BTB_SLOTS-1:0] slot;
  } lth_btb_entry_t;

  typedef struct packed {
    logic hit;
    lth_btb_entry_t entry;
    logic [BTB_META_W-1:0] meta;
  } lth_btb_resp_t;

  // Commit-time BTB write: the block's corrected entry, the metadata its
  // prediction carried, and whether the write must never be dropped
  typedef struct packed {
    logic [VA_W-1:0] start_va;
    lth_btb_entry_t entry;
    logic [BTB_META_W-1:0] meta;
    logic keep;
  } lth_btb_update_t;

  // Global history bits of one block, oldest first in bit 0
  typedef struct packed {
    logic [1:0] count;
    logic [BTB_SLOTS-1:0] taken;
  } lth_hist_push_t;

  // Speculative global history state, as checkpointed
  typedef struct packed {
    logic [GHIST_PTR_W-1:0] ptr;
    logic [TAGE_TABLES-1:0][TAGE_FOLD_IDX_W-1:0] fold_idx;
    logic [TAGE_TABLES-1:0][TAGE_FOLD_TAG_W-1:0] fold_tag;
  } lth_ghist_state_t;

  // History restore on a redirect: the entry's checkpoint (or a cleared
  // history when the checkpoint failed parity), then the redirecting
  // instruction's own bits
  typedef struct packed {
    logic clear;
    lth_ghist_state_t state;
    lth_hist_push_t push;
  } lth_ghist_repair_t;

  // TAGE answer for the two slots of a block
  typedef struct packed {
    logic [BTB_SLOTS-1:0] taken;
    logic [TAGE_META_W-1:0] meta;
  } lth_tage_resp_t;

  typedef struct packed {
    logic [VA_W-1:0] start_va;
    lth_ghist_state_t hist;
    logic [BTB_SLOTS-1:0] br_valid;
    logic [BTB_SLOTS-1:0] taken;
    logic [BTB_SLOTS-1:0] mispredict;
    logic [TAGE_META_W-1:0] meta;
    logic keep;
  } lth_tage_update_t;

  typedef struct packed {
    logic hit;
    logic [VA_W-1:0] target;
    logic [ITTAGE_META_W-1:0] meta;
  } lth_ittage_resp_t;

  typedef struct packed {
    logic [VA_W-1:0] start_va;
    lth_ghist_state_t hist;
    logic [VA_W-1:0] target;
    logic mispredict;
    logic [ITTAGE_META_W-1:0] meta;
    logic keep;
  } lth_ittage_update_t;

  // Return-stack operation of one block, at p2 or in a repair
  typedef struct packed {
    logic push;
    logic pop;
    logic [VA_W-1:0] push_addr;
  } lth_rstack_op_t;

  typedef struct packed {
    logic [RSTACK_PTR_W-1:0] top;
    logic [VA_W-1:0] top_entry;
  } lth_rstack_state_t;

  typedef struct packed {
    logic clear;
    lth_rstack_state_t state;
    lth_rstack_op_t op;
  } lth_rstack_repair_t;

  // Predictor checkpoint, taken at p2 before the block's own effect
  typedef struct packed {
    lth_ghist_state_t ghist;
    lth_rstack_state_t rstack;
  } lth_ckpt_t;

  // Final prediction written at p2, rewritten at p3
  typedef struct packed {
    lth_ftq_ptr_t ptr;
    lth_block_pred_t pred;
    lth_ckpt_t ckpt;
    logic [PRED_META_W-1:0] meta;
  } lth_ftq_final_t;

  // Main predictor lookup and answers
  typedef struct packed {
    logic [VA_W-1:0] pc;
    lth_ftq_ptr_t ptr;
  } lth_pred_req_t;

  typedef struct packed {
    logic hit;
    lth_block_pred_t pred;
    lth_ckpt_t ckpt;
    logic [PRED_META_W-1:0] meta;
  } lth_pred_resp_t;

  // Block facts learned by predecode
  typedef struct packed {
    lth_ftq_ptr_t ptr;
    logic [BLOCK_OFFSET_W-1:0] end_offset;
    logic [BLOCK_HALFWORDS-1:0] cond_mask;
    lth_br_type_e last_br_type;
    logic [BLOCK_OFFSET_W-1:0] last_br_offset;
    logic [VA_W-1:0] last_br_target;
  } lth_block_info_t;

  // Commit-time predictor update
  typedef struct packed {
    logic [VA_W-1:0] start_va;
    lth_block_pred_t pred;
    lth_block_info_t info;
    logic mispredict;
    logic [BLOCK_OFFSET_W-1:0] mispredict_offset;
    logic actual_taken;
    logic [VA_W-1:0] actual_target;
    lth_ckpt_t ckpt;
    logic [PRED_META_W-1:0] meta;
  } lth_pred_update_t;

  // Block handed to a delivery path at f0 / u0
  typedef struct packed {
    lth_ftq_ptr_t ptr;
    logic [VA_W-1:0] start_va;
    logic [BLOCK_OFFSET_W-1:0] begin_offset;
    lth_block_pred_t pred;
    lth_exc_e addr_exc;
  } lth_fetch_req_t;

  // One line access returned by the I-cache at the end of f2
  typedef struct packed {
    lth_ftq_ptr_t ptr;
    logic [VA_W-1:0] start_va;
    lth_block_pred_t pred;
    logic [VA_W-LINE_OFFSET_W-1:0] line_va;
    logic [BLOCK_OFFSET_W-1:0] first_offset;
    logic [BLOCK_OFFSET_W-1:0] last_offset;
    logic last_access;
    logic [LINE_BITS-1:0] data;
    lth_exc_e exc;
    logic [L2_BEATS-1:0] poison;
    logic installed;
    logic [IC_SET_W-1:0] set;
    logic [IC_WAY_W-1:0] way;
  } lth_fetch_line_t;

  // Fetch-side correction raised by predecode
  typedef struct packed {
    lth_ftq_ptr_t ptr;
    logic [BLOCK_OFFSET_W-1:0] old_end_offset;
    lth_block_pred_t pred;
    logic extend;
  } lth_fetch_fix_t;

  // Instruction leaving predecode at the end of f4
  typedef struct packed {
    lth_fetch_pos_t pos;
    logic rvc;
    logic [INST_W-1:0] raw;
    logic [INST_W-1:0] expanded;
    logic end_of_block;
    lth_exc_e exc;
    logic exc_second_half;
    logic installed;
  } lth_fetch_inst_t;

  // Micro-op queue entry, without its PC
  typedef struct packed {
    lth_fetch_pos_t pos;
    logic rvc;
    logic [INST_W-1:0] raw;
    logic end_of_block;
    lth_decoded_t dec;
    lth_exc_e exc;
    logic exc_second_half;
  } lth_uq_entry_t;

  // Squash point broadcast by recovery control
  typedef struct packed {
    lth_fetch_pos_t pos;
    logic delivery_only;
  } lth_squash_t;

  // SFENCE.VMA operands
  typedef struct packed {
    logic rs1_valid;
    logic rs2_valid;
    logic [VA_W-1:0] vaddr;
    logic [ASID_W-1:0] asid;
  } lth_sfence_t;

  // FTQ address table view for the queue's output stage. Error is set when
  // the entry's start address or prediction fails its parity check on this
  // read, and the other fields are then not to be used.
  typedef struct packed {
    logic [VA_W-1:0] start_va;
    logic [BLOCK_OFFSET_W-1:0] end_offset;
    logic taken;
    logic [VA_W-1:0] next_va;
    logic addr_fault;
    logic error;
  } lth_ftq_addr_t;

  // Instructions of a block that come before a restart offset: how many, and
  // which halfwords start a conditional branch
  typedef struct packed {
    logic [BLOCK_SLOT_W-1:0] count;
    logic [BLOCK_HALFWORDS-1:0] cond_mask;
  } lth_block_prior_t;

  // ITLB answer to a fetch lookup
  typedef struct packed {
    logic hit;
    logic miss;
    lth_exc_e exc;
    logic [PPN_W-1:0] ppn;
  } lth_itlb_resp_t;

  // Array classes for parity events and error injection
  typedef enum logic [3:0] {
    ARRAY_IC_TAG = 4'd0,
    ARRAY_IC_DATA = 4'd1,
    ARRAY_UC_TAG = 4'd2,
    ARRAY_UC_DATA = 4'd3,
    ARRAY_ITLB = 4'd4,
    ARRAY_FTQ = 4'd5,
    ARRAY_UQ = 4'd6,
    ARRAY_BTB = 4'd7,
    ARRAY_UBTB = 4'd8,
    ARRAY_TAGE = 4'd9,
    ARRAY_ITTAGE = 4'd10,
    ARRAY_RSTACK = 4'd11
  } lth_array_e;

  localparam int unsigned ARRAY_CLASSES = 12;

  localparam int unsigned ERR_LOCATION_W = 16;

  // Error-report record, one a class and cycle. The location is the failing
  // row (and way where the array has ways) as each unit's specification
  // gives it. Corrected means the error was recovered by invalidation and
  // refetch, or cost at most a misprediction.
  typedef struct packed {
    lth_array_e array;
    logic [ERR_LOCATION_W-1:0] location;
    logic corrected;
  } lth_err_report_t;

  // Error injection: flip one bit of the next word written to one array
  typedef struct packed {
    logic arm;
    lth_array_e array;
    logic [9:0] bit_index;
  } lth_inject_t;

  /* verilator lint_on UNUSEDPARAM */

  // Sign extension of a fetch address for the context's mode
  function automatic logic [XLEN-1:0] va_extend(logic [VA_W-1:0] va, lth_satp_mode_e mode);
    if (mode == SATP_BARE) begin
      return {{(XLEN - VA_W) {1'b0}}, va};
    end
    return {{(XLEN - VA_W) {va[VA_W-1]}}, va};
  endfunction

  // Line of the first address past the lower legal range (2^48 wraps to 0)
  function automatic logic [VA_W-LINE_OFFSET_W-1:0] va_top_line(lth_satp_mode_e mode);
    case (mode)
      SATP_SV39: return (VA_W - LINE_OFFSET_W)'(64'h0000_0040_0000_0000 >> LINE_OFFSET_W);
      SATP_SV48: return (VA_W - LINE_OFFSET_W)'(64'h0000_8000_0000_0000 >> LINE_OFFSET_W);
      default:   return '0;
    endcase
  endfunction

  // The line is the last one below the top of the lower legal range
  function automatic logic va_in_top_line(logic [VA_W-LINE_OFFSET_W-1:0] line,
                                          lth_satp_mode_e mode);
    return line == (va_top_line(mode) - 1'b1);
  endfunction

  // Address after a block in 64 bits. A fall-through that crossed the top
  // of the lower legal range is not wrapped or sign-extended, so it stays
  // illegal. The branch type plays no part.
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic [XLEN-1:0] next_va_extend(lth_block_pred_t pred,
                                                     lth_satp_mode_e mode);
    logic crossed;
    crossed = !pred.taken && (pred.next_va[VA_W-1:LINE_OFFSET_W] == va_top_line(mode)) &&
        ({1'b0, pred.next_va[LINE_OFFSET_W-1:0]} < {1'b0, pred.end_offset});
    if (crossed) begin
      return {{(XLEN - VA_W - 1) {1'b0}}, mode == SATP_BARE, pred.next_va};
    end
    return va_extend(pred.next_va, mode);
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // Effective translation mode: M-mode fetches are never translated
  // The ASID plays no part in the mode
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic lth_satp_mode_e ctx_mode(lth_ctx_t ctx);
    return (ctx.priv == PRIV_M) ? SATP_BARE : ctx.mode;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

endpackage
