// Reference model of RVC expansion, decode and the fetch-block rule
package lth_ref_model_pkg;

  import lth_pkg::*;

  // Operand roles of one encoding row
  typedef enum logic [1:0] {
    REG_NONE,
    REG_INT,
    REG_FP,
    REG_UIMM
  } ref_reg_e;

  typedef enum logic [3:0] {
    IMM_ZERO,
    IMM_I,
    IMM_S,
    IMM_B,
    IMM_U,
    IMM_J,
    IMM_SHAMT6,
    IMM_SHAMT5,
    IMM_UPPER12,
    IMM_AQRL
  } ref_imm_e;

  typedef struct packed {
    ref_reg_e rd;
    ref_reg_e rs1;
    ref_reg_e rs2;
    logic rs3;
    ref_imm_e imm;
    logic rm;
  } ref_form_t;

  typedef struct packed {
    logic [31:0] mask;
    logic [31:0] match;
    lth_op_e op;
    ref_form_t form;
  } ref_row_t;

  // Forms
  localparam ref_form_t FORM_U = '{REG_INT, REG_NONE, REG_NONE, 1'b0, IMM_U, 1'b0};
  localparam ref_form_t FORM_J = '{REG_INT, REG_NONE, REG_NONE, 1'b0, IMM_J, 1'b0};
  localparam ref_form_t FORM_I = '{REG_INT, REG_INT, REG_NONE, 1'b0, IMM_I, 1'b0};
  localparam ref_form_t FORM_SH6 = '{REG_INT, REG_INT, REG_NONE, 1'b0, IMM_SHAMT6, 1'b0};
  localparam ref_form_t FORM_SH5 = '{REG_INT, REG_INT, REG_NONE, 1'b0, IMM_SHAMT5, 1'b0};
  localparam ref_form_t FORM_B = '{REG_NONE, REG_INT, REG_INT, 1'b0, IMM_B, 1'b0};
  localparam ref_form_t FORM_S = '{REG_NONE, REG_INT, REG_INT, 1'b0, IMM_S, 1'b0};
  localparam ref_form_t FORM_R = '{REG_INT, REG_INT, REG_INT, 1'b0, IMM_ZERO, 1'b0};
  localparam ref_form_t FORM_FENCE = '{REG_NONE, REG_NONE, REG_NONE, 1'b0, IMM_UPPER12, 1'b0};
  localparam ref_form_t FORM_SYS = '{REG_NONE, REG_NONE, REG_NONE, 1'b0, IMM_ZERO, 1'b0};
  localparam ref_form_t FORM_SFENCE = '{REG_NONE, REG_INT, REG_INT, 1'b0, IMM_ZERO, 1'b0};
  localparam ref_form_t FORM_CSR = '{REG_INT, REG_INT, REG_NONE, 1'b0, IMM_UPPER12, 1'b0};
  localparam ref_form_t FORM_CSRI = '{REG_INT, REG_UIMM, REG_NONE, 1'b0, IMM_UPPER12, 1'b0};
  localparam ref_form_t FORM_LR = '{REG_INT, REG_INT, REG_NONE, 1'b0, IMM_AQRL, 1'b0};
  localparam ref_form_t FORM_AMO = '{REG_INT, REG_INT, REG_INT, 1'b0, IMM_AQRL, 1'b0};
  localparam ref_form_t FORM_FLOAD = '{REG_FP, REG_INT, REG_NONE, 1'b0, IMM_I, 1'b0};
  localparam ref_form_t FORM_FSTORE = '{REG_NONE, REG_INT, REG_FP, 1'b0, IMM_S, 1'b0};
  localparam ref_form_t FORM_FMA = '{REG_FP, REG_FP, REG_FP, 1'b1, IMM_ZERO, 1'b1};
  localparam ref_form_t FORM_FF_RM = '{REG_FP, REG_FP, REG_FP, 1'b0, IMM_ZERO, 1'b1};
  localparam ref_form_t FORM_FF = '{REG_FP, REG_FP, REG_FP, 1'b0, IMM_ZERO, 1'b0};
  localparam ref_form_t FORM_F1_RM = '{REG_FP, REG_FP, REG_NONE, 1'b0, IMM_ZERO, 1'b1};
  localparam ref_form_t FORM_F2X_RM = '{REG_INT, REG_FP, REG_NONE, 1'b0, IMM_ZERO, 1'b1};
  localparam ref_form_t FORM_F2X = '{REG_INT, REG_FP, REG_NONE, 1'b0, IMM_ZERO, 1'b0};
  localparam ref_form_t FORM_FCMP = '{REG_INT, REG_FP, REG_FP, 1'b0, IMM_ZERO, 1'b0};
  localparam ref_form_t FORM_X2F_RM = '{REG_FP, REG_INT, REG_NONE, 1'b0, IMM_ZERO, 1'b1};
  localparam ref_form_t FORM_X2F = '{REG_FP, REG_INT, REG_NONE, 1'b0, IMM_ZERO, 1'b0};

  // Fixed-field masks
  localparam logic [31:0] MASK_OPC = 32'h0000_007f;
  localparam logic [31:0] MASK_F3 = 32'h0000_707f;
  localparam logic [31:0] MASK_F7 = 32'hfe00_707f;
  localparam logic [31:0] MASK_F7_RM = 32'hfe00_007f;
  localparam logic [31:0] MASK_F7_RS2_RM = 32'hfff0_007f;
  localparam logic [31:0] MASK_F7_RS2 = 32'hfff0_707f;
  localparam logic [31:0] MASK_SH6 = 32'hfc00_707f;
  localparam logic [31:0] MASK_AMO = 32'hf800_707f;
  localparam logic [31:0] MASK_LR = 32'hf9f0_707f;
  localparam logic [31:0] MASK_FMA = 32'h0600_007f;
  localparam logic [31:0] MASK_SFENCE = 32'hfe00_7fff;
  localparam logic [31:0] MASK_WORD = 32'hffff_ffff;

  // Major opcodes
  localparam logic [6:0] OPC_LOAD = 7'h03;
  localparam logic [6:0] OPC_LOAD_FP = 7'h07;
  localparam logic [6:0] OPC_MISC_MEM = 7'h0f;
  localparam logic [6:0] OPC_OP_IMM = 7'h13;
  localparam logic [6:0] OPC_AUIPC = 7'h17;
  localparam logic [6:0] OPC_OP_IMM_32 = 7'h1b;
  localparam logic [6:0] OPC_STORE = 7'h23;
  localparam logic [6:0] OPC_STORE_FP = 7'h27;
  localparam logic [6:0] OPC_AMO = 7'h2f;
  localparam logic [6:0] OPC_OP = 7'h33;
  localparam logic [6:0] OPC_LUI = 7'h37;
  localparam logic [6:0] OPC_OP_32 = 7'h3b;
  localparam logic [6:0] OPC_MADD = 7'h43;
  localparam logic [6:0] OPC_MSUB = 7'h47;
  localparam logic [6:0] OPC_NMSUB = 7'h4b;
  localparam logic [6:0] OPC_NMADD = 7'h4f;
  localparam logic [6:0] OPC_OP_FP = 7'h53;
  localparam logic [6:0] OPC_BRANCH = 7'h63;
  localparam logic [6:0] OPC_JALR = 7'h67;
  localparam logic [6:0] OPC_JAL = 7'h6f;
  localparam logic [6:0] OPC_SYSTEM = 7'h73;

  localparam int unsigned ROWS = 160;

  // Match value with funct7, rs2, funct3 and opcode placed
  function automatic logic [31:0] fields(logic [6:0] funct7, logic [4:0] rs2, logic [2:0] funct3,
                                         logic [6:0] opcode);
    return {funct7, rs2, 5'd0, funct3, 5'd0, opcode};
  endfunction

  function automatic lth_op_e op_after(lth_op_e op, int distance);
    return lth_op_e'(int'(op) + distance);
  endfunction

  function automatic ref_row_t row(logic [31:0] mask, logic [31:0] match, lth_op_e op,
                                   ref_form_t form);
    return '{mask, match, op, form};
  endfunction

  // Encoding table, one row per operation
  function automatic void build_table(ref ref_row_t rows[ROWS]);
    int n;
    lth_op_e op;
    n = 0;

    // Upper immediates and jumps
    rows[n++] = row(MASK_OPC, fields(0, 0, 0, OPC_LUI), OP_LUI, FORM_U);
    rows[n++] = row(MASK_OPC, fields(0, 0, 0, OPC_AUIPC), OP_AUIPC, FORM_U);
    rows[n++] = row(MASK_OPC, fields(0, 0, 0, OPC_JAL), OP_JAL, FORM_J);
    rows[n++] = row(MASK_F3, fields(0, 0, 0, OPC_JALR), OP_JALR, FORM_I);

    // Branches
    rows[n++] = row(MASK_F3, fields(0, 0, 0, OPC_BRANCH), OP_BEQ, FORM_B);
    rows[n++] = row(MASK_F3, fields(0, 0, 1, OPC_BRANCH), OP_BNE, FORM_B);
    rows[n++] = row(MASK_F3, fields(0, 0, 4, OPC_BRANCH), OP_BLT, FORM_B);
    rows[n++] = row(MASK_F3, fields(0, 0, 5, OPC_BRANCH), OP_BGE, FORM_B);
    rows[n++] = row(MASK_F3, fields(0, 0, 6, OPC_BRANCH), OP_BLTU, FORM_B);
    rows[n++] = row(MASK_F3, fields(0, 0, 7, OPC_BRANCH), OP_BGEU, FORM_B);

    // Loads and stores, funct3 0 up
    op = OP_LB;
    for (int funct3 = 0; funct3 < 7; funct3++) begin
      rows[n++] = row(MASK_F3, fields(0, 0, 3'(funct3), OPC_LOAD), op, FORM_I);
      op = op_after(op, 1);
    end
    op = OP_SB;
    for (int funct3 = 0; funct3 < 4; funct3++) begin
      rows[n++] = row(MASK_F3, fields(0, 0, 3'(funct3), OPC_STORE), op, FORM_S);
      op = op_after(op, 1);
    end

    // Register-immediate
    rows[n++] = row(MASK_F3, fields(0, 0, 0, OPC_OP_IMM), OP_ADDI, FORM_I);
    rows[n++] = row(MASK_F3, fields(0, 0, 2, OPC_OP_IMM), OP_SLTI, FORM_I);
    rows[n++] = row(MASK_F3, fields(0, 0, 3, OPC_OP_IMM), OP_SLTIU, FORM_I);
    rows[n++] = row(MASK_F3, fields(0, 0, 4, OPC_OP_IMM), OP_XORI, FORM_I);
    rows[n++] = row(MASK_F3, fields(0, 0, 6, OPC_OP_IMM), OP_ORI, FORM_I);
    rows[n++] = row(MASK_F3, fields(0, 0, 7, OPC_OP_IMM), OP_ANDI, FORM_I);
    rows[n++] = row(MASK_SH6, fields(7'h00, 0, 1, OPC_OP_IMM), OP_SLLI, FORM_SH6);
    rows[n++] = row(MASK_SH6, fields(7'h00, 0, 5, OPC_OP_IMM), OP_SRLI, FORM_SH6);
    rows[n++] = row(MASK_SH6, fields(7'h20, 0, 5, OPC_OP_IMM), OP_SRAI, FORM_SH6);

    // Register-register
    rows[n++] = row(MASK_F7, fields(7'h00, 0, 0, OPC_OP), OP_ADD, FORM_R);
    rows[n++] = row(MASK_F7, fields(7'h20, 0, 0, OPC_OP), OP_SUB, FORM_R);
    rows[n++] = row(MASK_F7, fields(7'h00, 0, 1, OPC_OP), OP_SLL, FORM_R);
    rows[n++] = row(MASK_F7, fields(7'h00, 0, 2, OPC_OP), OP_SLT, FORM_R);
    rows[n++] = row(MASK_F7, fields(7'h00, 0, 3, OPC_OP), OP_SLTU, FORM_R);
    rows[n++] = row(MASK_F7, fields(7'h00, 0, 4, OPC_OP), OP_XOR, FORM_R);
    rows[n++] = row(MASK_F7, fields(7'h00, 0, 5, OPC_OP), OP_SRL, FORM_R);
    rows[n++] = row(MASK_F7, fields(7'h20, 0, 5, OPC_OP), OP_SRA, FORM_R);
    rows[n++] = row(MASK_F7, fields(7'h00, 0, 6, OPC_OP), OP_OR, FORM_R);
    rows[n++] = row(MASK_F7, fields(7'h00, 0, 7, OPC_OP), OP_AND, FORM_R);

    // Word forms
    rows[n++] = row(MASK_F3, fields(0, 0, 0, OPC_OP_IMM_32), OP_ADDIW, FORM_I);
    rows[n++] = row(MASK_F7, fields(7'h00, 0, 1, OPC_OP_IMM_32), OP_SLLIW, FORM_SH5);
    rows[n++] = row(MASK_F7, fields(7'h00, 0, 5, OPC_OP_IMM_32), OP_SRLIW, FORM_SH5);
    rows[n++] = row(MASK_F7, fields(7'h20, 0, 5, OPC_OP_IMM_32), OP_SRAIW, FORM_SH5);
    rows[n++] = row(MASK_F7, fields(7'h00, 0, 0, OPC_OP_32), OP_ADDW, FORM_R);
    rows[n++] = row(MASK_F7, fields(7'h20, 0, 0, OPC_OP_32), OP_SUBW, FORM_R);
    rows[n++] = row(MASK_F7, fields(7'h00, 0, 1, OPC_OP_32), OP_SLLW, FORM_R);
    rows[n++] = row(MASK_F7, fields(7'h00, 0, 5, OPC_OP_32), OP_SRLW, FORM_R);
    rows[n++] = row(MASK_F7, fields(7'h20, 0, 5, OPC_OP_32), OP_SRAW, FORM_R);

    // Fences and system
    rows[n++] = row(MASK_F3, fields(0, 0, 0, OPC_MISC_MEM), OP_FENCE, FORM_FENCE);
    rows[n++] = row(MASK_WORD, 32'h0000_0073, OP_ECALL, FORM_SYS);
    rows[n++] = row(MASK_WORD, 32'h0010_0073, OP_EBREAK, FORM_SYS);
    rows[n++] = row(MASK_F3, fields(0, 0, 1, OPC_MISC_MEM), OP_FENCE_I, FORM_FENCE);
    rows[n++] = row(MASK_F3, fields(0, 0, 1, OPC_SYSTEM), OP_CSRRW, FORM_CSR);
    rows[n++] = row(MASK_F3, fields(0, 0, 2, OPC_SYSTEM), OP_CSRRS, FORM_CSR);
    rows[n++] = row(MASK_F3, fields(0, 0, 3, OPC_SYSTEM), OP_CSRRC, FORM_CSR);
    rows[n++] = row(MASK_F3, fields(0, 0, 5, OPC_SYSTEM), OP_CSRRWI, FORM_CSRI);
    rows[n++] = row(MASK_F3, fields(0, 0, 6, OPC_SYSTEM), OP_CSRRSI, FORM_CSRI);
    rows[n++] = row(MASK_F3, fields(0, 0, 7, OPC_SYSTEM), OP_CSRRCI, FORM_CSRI);
    rows[n++] = row(MASK_WORD, 32'h3020_0073, OP_MRET, FORM_SYS);
    rows[n++] = row(MASK_WORD, 32'h1020_0073, OP_SRET, FORM_SYS);
    rows[n++] = row(MASK_WORD, 32'h1050_0073, OP_WFI, FORM_SYS);
    rows[n++] = row(MASK_SFENCE, fields(7'h09, 0, 0, OPC_SYSTEM), OP_SFENCE_VMA, FORM_SFENCE);

    // Multiply and divide
    op = OP_MUL;
    for (int funct3 = 0; funct3 < 8; funct3++) begin
      rows[n++] = row(MASK_F7, fields(7'h01, 0, 3'(funct3), OPC_OP), op, FORM_R);
      op = op_after(op, 1);
    end
    rows[n++] = row(MASK_F7, fields(7'h01, 0, 0, OPC_OP_32), OP_MULW, FORM_R);
    rows[n++] = row(MASK_F7, fields(7'h01, 0, 4, OPC_OP_32), OP_DIVW, FORM_R);
    rows[n++] = row(MASK_F7, fields(7'h01, 0, 5, OPC_OP_32), OP_DIVUW, FORM_R);
    rows[n++] = row(MASK_F7, fields(7'h01, 0, 6, OPC_OP_32), OP_REMW, FORM_R);
    rows[n++] = row(MASK_F7, fields(7'h01, 0, 7, OPC_OP_32), OP_REMUW, FORM_R);

    // Atomics, word then doubleword, in lth_op_e order
    for (int funct3 = 2; funct3 <= 3; funct3++) begin
      logic [2:0] width;
      width = 3'(funct3);
      op = (funct3 == 2) ? OP_LR_W : OP_LR_D;
      rows[n++] = row(MASK_LR, fields({5'b00010, 2'b00}, 0, width, OPC_AMO), op, FORM_LR);
      rows[n++] =
          row(MASK_AMO, fields({5'b00011, 2'b00}, 0, width, OPC_AMO), op_after(op, 1), FORM_AMO);
      rows[n++] =
          row(MASK_AMO, fields({5'b00001, 2'b00}, 0, width, OPC_AMO), op_after(op, 2), FORM_AMO);
      rows[n++] =
          row(MASK_AMO, fields({5'b00000, 2'b00}, 0, width, OPC_AMO), op_after(op, 3), FORM_AMO);
      rows[n++] =
          row(MASK_AMO, fields({5'b00100, 2'b00}, 0, width, OPC_AMO), op_after(op, 4), FORM_AMO);
      rows[n++] =
          row(MASK_AMO, fields({5'b01100, 2'b00}, 0, width, OPC_AMO), op_after(op, 5), FORM_AMO);
      rows[n++] =
          row(MASK_AMO, fields({5'b01000, 2'b00}, 0, width, OPC_AMO), op_after(op, 6), FORM_AMO);
      rows[n++] =
          row(MASK_AMO, fields({5'b10000, 2'b00}, 0, width, OPC_AMO), op_after(op, 7), FORM_AMO);
      rows[n++] =
          row(MASK_AMO, fields({5'b10100, 2'b00}, 0, width, OPC_AMO), op_after(op, 8), FORM_AMO);
      rows[n++] =
          row(MASK_AMO, fields({5'b11000, 2'b00}, 0, width, OPC_AMO), op_after(op, 9), FORM_AMO);
      rows[n++] =
          row(MASK_AMO, fields({5'b11100, 2'b00}, 0, width, OPC_AMO), op_after(op, 10), FORM_AMO);
    end

    // Floating point, single (fmt 0) then double (fmt 1)
    for (int fmt = 0; fmt <= 1; fmt++) begin
      logic [1:0] f;
      logic [2:0] width;
      f = 2'(fmt);
      width = (fmt == 0) ? 3'd2 : 3'd3;
      rows[n++] =
          row(MASK_F3, fields(0, 0, width, OPC_LOAD_FP), fmt == 0 ? OP_FLW : OP_FLD, FORM_FLOAD);
      rows[n++] =
          row(MASK_F3, fields(0, 0, width, OPC_STORE_FP), fmt == 0 ? OP_FSW : OP_FSD, FORM_FSTORE);
      op = (fmt == 0) ? OP_FMADD_S : OP_FMADD_D;
      rows[n++] = row(MASK_FMA, fields({5'd0, f}, 0, 0, OPC_MADD), op, FORM_FMA);
      rows[n++] = row(MASK_FMA, fields({5'd0, f}, 0, 0, OPC_MSUB), op_after(op, 1), FORM_FMA);
      rows[n++] = row(MASK_FMA, fields({5'd0, f}, 0, 0, OPC_NMSUB), op_after(op, 2), FORM_FMA);
      rows[n++] = row(MASK_FMA, fields({5'd0, f}, 0, 0, OPC_NMADD), op_after(op, 3), FORM_FMA);
      op = (fmt == 0) ? OP_FADD_S : OP_FADD_D;
      rows[n++] = row(MASK_F7_RM, fields({5'b00000, f}, 0, 0, OPC_OP_FP), op, FORM_FF_RM);
      rows[n++] =
          row(MASK_F7_RM, fields({5'b00001, f}, 0, 0, OPC_OP_FP), op_after(op, 1), FORM_FF_RM);
      rows[n++] =
          row(MASK_F7_RM, fields({5'b00010, f}, 0, 0, OPC_OP_FP), op_after(op, 2), FORM_FF_RM);
      rows[n++] =
          row(MASK_F7_RM, fields({5'b00011, f}, 0, 0, OPC_OP_FP), op_after(op, 3), FORM_FF_RM);
      rows[n++] =
          row(MASK_F7_RS2_RM, fields({5'b01011, f}, 0, 0, OPC_OP_FP), op_after(op, 4), FORM_F1_RM);
      rows[n++] = row(MASK_F7, fields({5'b00100, f}, 0, 0, OPC_OP_FP), op_after(op, 5), FORM_FF);
      rows[n++] = row(MASK_F7, fields({5'b00100, f}, 0, 1, OPC_OP_FP), op_after(op, 6), FORM_FF);
      rows[n++] = row(MASK_F7, fields({5'b00100, f}, 0, 2, OPC_OP_FP), op_after(op, 7), FORM_FF);
      rows[n++] = row(MASK_F7, fields({5'b00101, f}, 0, 0, OPC_OP_FP), op_after(op, 8), FORM_FF);
      rows[n++] = row(MASK_F7, fields({5'b00101, f}, 0, 1, OPC_OP_FP), op_after(op, 9), FORM_FF);
    end

    // Single-precision conversions, moves, compares and class
    rows[n++] = row(MASK_F7_RS2_RM, fields(7'h60, 0, 0, OPC_OP_FP), OP_FCVT_W_S, FORM_F2X_RM);
    rows[n++] = row(MASK_F7_RS2_RM, fields(7'h60, 1, 0, OPC_OP_FP), OP_FCVT_WU_S, FORM_F2X_RM);
    rows[n++] = row(MASK_F7_RS2, fields(7'h70, 0, 0, OPC_OP_FP), OP_FMV_X_W, FORM_F2X);
    rows[n++] = row(MASK_F7, fields(7'h50, 0, 2, OPC_OP_FP), OP_FEQ_S, FORM_FCMP);
    rows[n++] = row(MASK_F7, fields(7'h50, 0, 1, OPC_OP_FP), OP_FLT_S, FORM_FCMP);
    rows[n++] = row(MASK_F7, fields(7'h50, 0, 0, OPC_OP_FP), OP_FLE_S, FORM_FCMP);
    rows[n++] = row(MASK_F7_RS2, fields(7'h70, 0, 1, OPC_OP_FP), OP_FCLASS_S, FORM_F2X);
    rows[n++] = row(MASK_F7_RS2_RM, fields(7'h68, 0, 0, OPC_OP_FP), OP_FCVT_S_W, FORM_X2F_RM);
    rows[n++] = row(MASK_F7_RS2_RM, fields(7'h68, 1, 0, OPC_OP_FP), OP_FCVT_S_WU, FORM_X2F_RM);
    rows[n++] = row(MASK_F7_RS2, fields(7'h78, 0, 0, OPC_OP_FP), OP_FMV_W_X, FORM_X2F);
    rows[n++] = row(MASK_F7_RS2_RM, fields(7'h60, 2, 0, OPC_OP_FP), OP_FCVT_L_S, FORM_F2X_RM);
    rows[n++] = row(MASK_F7_RS2_RM, fields(7'h60, 3, 0, OPC_OP_FP), OP_FCVT_LU_S, FORM_F2X_RM);
    rows[n++] = row(MASK_F7_RS2_RM, fields(7'h68, 2, 0, OPC_OP_FP), OP_FCVT_S_L, FORM_X2F_RM);
    rows[n++] = row(MASK_F7_RS2_RM, fields(7'h68, 3, 0, OPC_OP_FP), OP_FCVT_S_LU, FORM_X2F_RM);

    // Double-precision conversions, moves, compares and class
    rows[n++] = row(MASK_F7_RS2_RM, fields(7'h20, 1, 0, OPC_OP_FP), OP_FCVT_S_D, FORM_F1_RM);
    rows[n++] = row(MASK_F7_RS2_RM, fields(7'h21, 0, 0, OPC_OP_FP), OP_FCVT_D_S, FORM_F1_RM);
    rows[n++] = row(MASK_F7, fields(7'h51, 0, 2, OPC_OP_FP), OP_FEQ_D, FORM_FCMP);
    rows[n++] = row(MASK_F7, fields(7'h51, 0, 1, OPC_OP_FP), OP_FLT_D, FORM_FCMP);
    rows[n++] = row(MASK_F7, fields(7'h51, 0, 0, OPC_OP_FP), OP_FLE_D, FORM_FCMP);
    rows[n++] = row(MASK_F7_RS2, fields(7'h71, 0, 1, OPC_OP_FP), OP_FCLASS_D, FORM_F2X);
    rows[n++] = row(MASK_F7_RS2_RM, fields(7'h61, 0, 0, OPC_OP_FP), OP_FCVT_W_D, FORM_F2X_RM);
    rows[n++] = row(MASK_F7_RS2_RM, fields(7'h61, 1, 0, OPC_OP_FP), OP_FCVT_WU_D, FORM_F2X_RM);
    rows[n++] = row(MASK_F7_RS2_RM, fields(7'h69, 0, 0, OPC_OP_FP), OP_FCVT_D_W, FORM_X2F_RM);
    rows[n++] = row(MASK_F7_RS2_RM, fields(7'h69, 1, 0, OPC_OP_FP), OP_FCVT_D_WU, FORM_X2F_RM);
    rows[n++] = row(MASK_F7_RS2_RM, fields(7'h61, 2, 0, OPC_OP_FP), OP_FCVT_L_D, FORM_F2X_RM);
    rows[n++] = row(MASK_F7_RS2_RM, fields(7'h61, 3, 0, OPC_OP_FP), OP_FCVT_LU_D, FORM_F2X_RM);
    rows[n++] = row(MASK_F7_RS2, fields(7'h71, 0, 0, OPC_OP_FP), OP_FMV_X_D, FORM_F2X);
    rows[n++] = row(MASK_F7_RS2_RM, fields(7'h69, 2, 0, OPC_OP_FP), OP_FCVT_D_L, FORM_X2F_RM);
    rows[n++] = row(MASK_F7_RS2_RM, fields(7'h69, 3, 0, OPC_OP_FP), OP_FCVT_D_LU, FORM_X2F_RM);
    rows[n++] = row(MASK_F7_RS2, fields(7'h79, 0, 0, OPC_OP_FP), OP_FMV_D_X, FORM_X2F);

    if (n != ROWS) begin
      $fatal(1, "lth_ref_model_pkg: encoding table holds %0d rows, expected %0d", n, ROWS);
    end
  endfunction

  // Table decoder; a class so that the table is built once and its code is not inlined
  class ref_isa;
    static ref_row_t rows[ROWS];
    static bit built = 1'b0;

    static function void prepare();
      if (!built) begin
        build_table(rows);
        built = 1'b1;
      end
    endfunction

    static function ref_row_t row_at(int index);
      prepare();
      return rows[index];
    endfunction

    // Table lookup: number of matching rows and the last one
    static function int match(input logic [31:0] inst, output ref_row_t hit);
      int count;
      prepare();
      count = 0;
      hit   = '0;
      foreach (rows[i]) begin
        if ((inst & rows[i].mask) == rows[i].match) begin
          hit = rows[i];
          count++;
        end
      end
      return count;
    endfunction

    // Immediate of a legal encoding
    static function logic [31:0] imm(logic [31:0] inst, ref_imm_e kind);
      case (kind)
        IMM_I: return {{20{inst[31]}}, inst[31:20]};
        IMM_S: return {{20{inst[31]}}, inst[31:25], inst[11:7]};
        IMM_B: return {{19{inst[31]}}, inst[31], inst[7], inst[30:25], inst[11:8], 1'b0};
        IMM_U: return {inst[31:12], 12'd0};
        IMM_J: return {{11{inst[31]}}, inst[31], inst[19:12], inst[20], inst[30:21], 1'b0};
        IMM_SHAMT6: return {26'd0, inst[25:20]};
        IMM_SHAMT5: return {27'd0, inst[24:20]};
        IMM_UPPER12: return {20'd0, inst[31:20]};
        IMM_AQRL: return {30'd0, inst[26:25]};
        default: return '0;
      endcase
    endfunction

    // Decode of one 32-bit instruction
    static function void decode32(input logic [31:0] inst, output lth_decoded_t dec,
                                  output lth_exc_e exc);
      ref_row_t hit;
      int count;
      dec   = '0;
      exc   = EXC_ILLEGAL;
      count = match(inst, hit);
      if (count > 1) begin
        $fatal(1, "lth_ref_model_pkg: %08h matches %0d table rows", inst, count);
      end
      if (count == 0) begin
        return;
      end

      // Rounding modes 5 and 6 are reserved
      if (hit.form.rm && ((inst[14:12] == 3'd5) || (inst[14:12] == 3'd6))) begin
        return;
      end
      exc = EXC_NONE;
      dec.op = hit.op;

      // Destination: integer x0 is no destination
      if (hit.form.rd == REG_FP) begin
        dec.rd_valid = 1'b1;
        dec.rd_fp = 1'b1;
        dec.rd = inst[11:7];
      end else if ((hit.form.rd == REG_INT) && (inst[11:7] != 5'd0)) begin
        dec.rd_valid = 1'b1;
        dec.rd = inst[11:7];
      end

      // Sources
      if (hit.form.rs1 != REG_NONE) begin
        dec.rs1_valid = (hit.form.rs1 != REG_UIMM);
        dec.rs1_fp = (hit.form.rs1 == REG_FP);
        dec.rs1 = inst[19:15];
      end
      if (hit.form.rs2 != REG_NONE) begin
        dec.rs2_valid = 1'b1;
        dec.rs2_fp = (hit.form.rs2 == REG_FP);
        dec.rs2 = inst[24:20];
      end
      if (hit.form.rs3) begin
        dec.rs3_valid = 1'b1;
        dec.rs3 = inst[31:27];
      end

      dec.imm = imm(inst, hit.form.imm);
      dec.rm  = hit.form.rm ? inst[14:12] : 3'd0;
    endfunction
  endclass

  // 32-bit encoders used by the expansion
  function automatic logic [31:0] enc_i(logic [11:0] imm, logic [4:0] rs1, logic [2:0] funct3,
                                        logic [4:0] rd, logic [6:0] opcode);
    return {imm, rs1, funct3, rd, opcode};
  endfunction

  function automatic logic [31:0] enc_s(logic [11:0] imm, logic [4:0] rs2, logic [4:0] rs1,
                                        logic [2:0] funct3, logic [6:0] opcode);
    return {imm[11:5], rs2, rs1, funct3, imm[4:0], opcode};
  endfunction

  function automatic logic [31:0] enc_r(logic [6:0] funct7, logic [4:0] rs2, logic [4:0] rs1,
                                        logic [2:0] funct3, logic [4:0] rd, logic [6:0] opcode);
    return {funct7, rs2, rs1, funct3, rd, opcode};
  endfunction

  function automatic logic [31:0] enc_b(logic [12:0] imm, logic [4:0] rs2, logic [4:0] rs1,
                                        logic [2:0] funct3);
    return {imm[12], imm[10:5], rs2, rs1, funct3, imm[4:1], imm[11], OPC_BRANCH};
  endfunction

  function automatic logic [31:0] enc_j(logic [20:0] imm, logic [4:0] rd);
    return {imm[20], imm[10:1], imm[11], imm[19:12], rd, OPC_JAL};
  endfunction

  // RV64C expansion; a halfword with bits 1:0 = 11 is no compressed instruction
  function automatic logic [31:0] ref_rvc_expand(input logic [15:0] half, output bit illegal);
    logic [ 4:0] rd;
    logic [ 4:0] rs2;
    logic [ 4:0] rd_short;
    logic [ 4:0] rs2_short;
    logic [11:0] imm6;
    logic [ 5:0] shamt;
    logic [ 5:0] lui_imm;
    logic [ 9:0] addi4spn;
    logic [ 9:0] addi16sp;
    logic [ 7:0] ld_offset;
    logic [ 6:0] lw_offset;
    logic [ 8:0] ldsp_offset;
    logic [ 7:0] lwsp_offset;
    logic [ 8:0] sdsp_offset;
    logic [ 7:0] swsp_offset;
    logic [11:0] j_offset;
    logic [ 8:0] b_offset;

    rd = half[11:7];
    rs2 = half[6:2];
    rd_short = {2'b01, half[9:7]};
    rs2_short = {2'b01, half[4:2]};
    imm6 = {{7{half[12]}}, half[6:2]};
    shamt = {half[12], half[6:2]};
    lui_imm = {half[12], half[6:2]};
    addi4spn = {half[10:7], half[12:11], half[5], half[6], 2'b00};
    addi16sp = {half[12], half[4:3], half[5], half[2], half[6], 4'd0};
    ld_offset = {half[6:5], half[12:10], 3'd0};
    lw_offset = {half[5], half[12:10], half[6], 2'd0};
    ldsp_offset = {half[4:2], half[12], half[6:5], 3'd0};
    lwsp_offset = {half[3:2], half[12], half[6:4], 2'd0};
    sdsp_offset = {half[9:7], half[12:10], 3'd0};
    swsp_offset = {half[8:7], half[12:9], 2'd0};
    j_offset = {
      half[12], half[8], half[10:9], half[6], half[7], half[2], half[11], half[5:3], 1'b0
    };
    b_offset = {half[12], half[6:5], half[2], half[11:10], half[4:3], 1'b0};
    illegal = 1'b0;

    case ({
      half[1:0], half[15:13]
    })
      // Quadrant 0
      5'b00_000: begin
        illegal = (addi4spn == '0);
        return enc_i({2'b00, addi4spn}, 5'd2, 3'd0, rs2_short, OPC_OP_IMM);
      end
      5'b00_001: return enc_i({4'd0, ld_offset}, rd_short, 3'd3, rs2_short, OPC_LOAD_FP);
      5'b00_010: return enc_i({5'd0, lw_offset}, rd_short, 3'd2, rs2_short, OPC_LOAD);
      5'b00_011: return enc_i({4'd0, ld_offset}, rd_short, 3'd3, rs2_short, OPC_LOAD);
      5'b00_101: return enc_s({4'd0, ld_offset}, rs2_short, rd_short, 3'd3, OPC_STORE_FP);
      5'b00_110: return enc_s({5'd0, lw_offset}, rs2_short, rd_short, 3'd2, OPC_STORE);
      5'b00_111: return enc_s({4'd0, ld_offset}, rs2_short, rd_short, 3'd3, OPC_STORE);

      // Quadrant 1
      5'b01_000: return enc_i(imm6, rd, 3'd0, rd, OPC_OP_IMM);
      5'b01_001: begin
        illegal = (rd == 5'd0);
        return enc_i(imm6, rd, 3'd0, rd, OPC_OP_IMM_32);
      end
      5'b01_010: return enc_i(imm6, 5'd0, 3'd0, rd, OPC_OP_IMM);
      5'b01_011: begin
        if (rd == 5'd2) begin
          illegal = (addi16sp == '0);
          return enc_i({{2{addi16sp[9]}}, addi16sp}, 5'd2, 3'd0, 5'd2, OPC_OP_IMM);
        end
        illegal = (lui_imm == '0);
        return {{14{lui_imm[5]}}, lui_imm, rd, OPC_LUI};
      end
      5'b01_100: begin
        case (half[11:10])
          2'b00: return {6'b000000, shamt, rd_short, 3'd5, rd_short, OPC_OP_IMM};
          2'b01: return {6'b010000, shamt, rd_short, 3'd5, rd_short, OPC_OP_IMM};
          2'b10: return enc_i(imm6, rd_short, 3'd7, rd_short, OPC_OP_IMM);
          default: begin
            case ({
              half[12], half[6:5]
            })
              3'b000: return enc_r(7'h20, rs2_short, rd_short, 3'd0, rd_short, OPC_OP);
              3'b001: return enc_r(7'h00, rs2_short, rd_short, 3'd4, rd_short, OPC_OP);
              3'b010: return enc_r(7'h00, rs2_short, rd_short, 3'd6, rd_short, OPC_OP);
              3'b011: return enc_r(7'h00, rs2_short, rd_short, 3'd7, rd_short, OPC_OP);
              3'b100: return enc_r(7'h20, rs2_short, rd_short, 3'd0, rd_short, OPC_OP_32);
              3'b101: return enc_r(7'h00, rs2_short, rd_short, 3'd0, rd_short, OPC_OP_32);
              default: begin
                illegal = 1'b1;
                return '0;
              end
            endcase
          end
        endcase
      end
      5'b01_101: return enc_j({{9{j_offset[11]}}, j_offset}, 5'd0);
      5'b01_110: return enc_b({{4{b_offset[8]}}, b_offset}, 5'd0, rd_short, 3'd0);
      5'b01_111: return enc_b({{4{b_offset[8]}}, b_offset}, 5'd0, rd_short, 3'd1);

      // Quadrant 2
      5'b10_000: return {6'b000000, shamt, rd, 3'd1, rd, OPC_OP_IMM};
      5'b10_001: return enc_i({3'd0, ldsp_offset}, 5'd2, 3'd3, rd, OPC_LOAD_FP);
      5'b10_010: begin
        illegal = (rd == 5'd0);
        return enc_i({4'd0, lwsp_offset}, 5'd2, 3'd2, rd, OPC_LOAD);
      end
      5'b10_011: begin
        illegal = (rd == 5'd0);
        return enc_i({3'd0, ldsp_offset}, 5'd2, 3'd3, rd, OPC_LOAD);
      end
      5'b10_100: begin
        if (!half[12]) begin
          if (rs2 == 5'd0) begin
            illegal = (rd == 5'd0);
            return enc_i(12'd0, rd, 3'd0, 5'd0, OPC_JALR);
          end
          return enc_r(7'h00, rs2, 5'd0, 3'd0, rd, OPC_OP);
        end
        if (rs2 != 5'd0) begin
          return enc_r(7'h00, rs2, rd, 3'd0, rd, OPC_OP);
        end
        if (rd == 5'd0) begin
          return 32'h0010_0073;
        end
        return enc_i(12'd0, rd, 3'd0, 5'd1, OPC_JALR);
      end
      5'b10_101: return enc_s({3'd0, sdsp_offset}, rs2, 5'd2, 3'd3, OPC_STORE_FP);
      5'b10_110: return enc_s({4'd0, swsp_offset}, rs2, 5'd2, 3'd2, OPC_STORE);
      5'b10_111: return enc_s({3'd0, sdsp_offset}, rs2, 5'd2, 3'd3, OPC_STORE);

      // Quadrant 0 funct3 100 is reserved, quadrant 3 is not compressed
      default: begin
        illegal = 1'b1;
        return '0;
      end
    endcase
  endfunction

  // Decoded fields of a micro-op; with rvc set, raw[15:0] is the halfword
  function automatic void ref_decode(input logic [31:0] raw, input bit rvc,
                                     output lth_pkg::lth_decoded_t dec,
                                     output lth_pkg::lth_exc_e exc);
    logic [31:0] inst;
    bit illegal;
    dec  = '0;
    exc  = EXC_ILLEGAL;
    inst = raw;
    if (rvc) begin
      inst = ref_rvc_expand(raw[15:0], illegal);
      if (illegal) begin
        return;
      end
    end
    ref_isa::decode32(inst, dec, exc);
  endfunction

  function automatic string ref_reg_string(string name, logic valid, logic fp, logic [4:0] index);
    string prefix;
    if (!valid && (index == '0) && !fp) begin
      return "";
    end
    prefix = fp ? "f" : "x";
    if (!valid) begin
      prefix = {"!", prefix};
    end
    return $sformatf(" %s=%s%0d", name, prefix, index);
  endfunction

  // Encoding as printed in reports: "rvc 7301" or "03f11093"
  function automatic string ref_encoding_string(logic [31:0] raw, bit rvc);
    if (rvc) begin
      return $sformatf("rvc %04h", raw[15:0]);
    end
    return $sformatf("%08h", raw);
  endfunction

  // One-line summary, "!" marks an index carried with its valid bit clear
  function automatic string ref_dec_string(lth_decoded_t dec, lth_exc_e exc);
    string text;
    text = $sformatf("%s %s", exc.name(), dec.op.name());
    text = {text, ref_reg_string("rd", dec.rd_valid, dec.rd_fp, dec.rd)};
    text = {text, ref_reg_string("rs1", dec.rs1_valid, dec.rs1_fp, dec.rs1)};
    text = {text, ref_reg_string("rs2", dec.rs2_valid, dec.rs2_fp, dec.rs2)};
    text = {text, ref_reg_string("rs3", dec.rs3_valid, dec.rs3_valid, dec.rs3)};
    return {text, $sformatf(" imm=%08h rm=%0d", dec.imm, dec.rm)};
  endfunction

  // Fetch-block rule checker for the micro-ops taken at rename.
  //   push(u)              every micro-op taken, in order
  //   squash(idx, offset)  every redirect taken, at its squash point: the
  //                        redirect's offset, plus the instruction size for
  //                        mispredict, fence.i and SFENCE.VMA redirects
  //   error()              violations found since the last call, one a line,
  //                        or "" when there are none
  // It takes either every micro-op taken or only the correct-path ones, as
  // long as squash is called for every redirect. violations counts every
  // violation so far. A fresh entry starts at offset 0. An entry cut by a
  // squash may also continue exactly at its cut point with the same block
  // start, as a refetch into the same entry would, unless allow_resume is
  // cleared.
  class ref_block_checker;
    bit allow_resume = 1'b1;
    int unsigned violations = 0;
    int unsigned pushed = 0;

    typedef struct {
      bit live;
      bit closed;
      longint unsigned seq;
      logic [XLEN-1:0] start;
      int count;
      logic [BLOCK_HALFWORDS-1:0] slots;
      logic [BLOCK_HALFWORDS-1:0] conds;
      int next_offset;
      int cut_offset;
    } entry_t;

    local entry_t entries[FTQ_DEPTH];
    local string pending[$];
    local longint unsigned seq = 0;
    local bit have_last = 1'b0;
    local int last_idx;
    local bit expect_idx_valid = 1'b0;
    local int expect_idx;
    local bit expect_pc_valid = 1'b0;
    local logic [XLEN-1:0] expect_pc;
    local lth_uop_t last_uop;

    function new();
      foreach (entries[i]) begin
        entries[i] = '{default: 0};
      end
    endfunction

    local function void fail(lth_uop_t u, string what);
      violations++;
      pending.push_back(
          $sformatf("fetch block: ftq %0d offset %0d pc %016h: %s", u.ftq_idx, u.offset, u.pc, what
          ));
    endfunction

    function void push(lth_uop_t u);
      int idx;
      int size;
      bit fresh;
      bit cond;
      int conds_before;
      idx  = int'(u.ftq_idx);
      size = u.rvc ? 2 : 4;
      cond = u.dec.op inside {OP_BEQ, OP_BNE, OP_BLT, OP_BGE, OP_BLTU, OP_BGEU};
      pushed++;

      // Offset range
      if ((u.offset >= BLOCK_WINDOW_BYTES) || u.offset[0]) begin
        fail(u, "offset outside 0..30 or odd");
      end

      // Entry boundaries
      fresh = !entries[idx].live || entries[idx].closed;
      if (have_last && (last_idx != idx) && entries[last_idx].live && !entries[last_idx].closed)
      begin
        fail(u, $sformatf("entry %0d left without end_of_block", last_idx));
        entries[last_idx].closed = 1'b1;
      end
      if (fresh && allow_resume && entries[idx].live && (entries[idx].cut_offset > 0) &&
          (int'(u.offset) == entries[idx].cut_offset) &&
          (u.pc == entries[idx].start + XLEN'(u.offset))) begin
        fresh = 1'b0;
        entries[idx].closed = 1'b0;
        entries[idx].cut_offset = 0;
      end
      if (fresh) begin
        if (expect_idx_valid && (idx != expect_idx)) begin
          fail(u, $sformatf("new block in entry %0d, expected entry %0d", idx, expect_idx));
        end
        if (u.offset != 0) begin
          fail(u, "first micro-op of a fresh entry not at offset 0");
        end
        if (expect_pc_valid && (u.pc != expect_pc)) begin
          fail(u, $sformatf("block starts at %016h, previous block predicted %016h", u.pc, expect_pc
               ));
        end
        entries[idx] = '{
            live: 1'b1,
            closed: 1'b0,
            seq: seq++,
            start: u.pc - XLEN'(u.offset),
            count: 0,
            slots: '0,
            conds: '0,
            next_offset: int'(u.offset),
            cut_offset: 0
        };
        expect_idx_valid = 1'b1;
        expect_idx = (idx + 1) % FTQ_DEPTH;
      end

      // Position within the entry
      if (int'(u.offset) != entries[idx].next_offset) begin
        fail(u, $sformatf("offset not contiguous, expected %0d", entries[idx].next_offset));
      end
      if (u.pc != entries[idx].start + XLEN'(u.offset)) begin
        fail(u, $sformatf("pc is not block start %016h plus offset", entries[idx].start));
      end

      // A BTB entry has slots for two conditional branches only, so the
      // instruction before a third one must end the block. We report it on
      // that earlier micro-op.
      conds_before = $countones(entries[idx].conds);
      if (cond && have_last && (last_idx == idx) && (conds_before >= BTB_SLOTS)) begin
        fail(last_uop, {
             "last possible instruction of the block without end_of_block",
             " (a third conditional branch follows)"
             });
      end

      entries[idx].count++;
      entries[idx].slots[u.offset[BLOCK_OFFSET_W-2:1]] = 1'b1;
      entries[idx].conds[u.offset[BLOCK_OFFSET_W-2:1]] = cond;
      entries[idx].next_offset = int'(u.offset) + size;
      if (entries[idx].count > BLOCK_MAX_INSTS) begin
        fail(u, "more than 8 instructions in the block");
      end
      if (!u.end_of_block && ((entries[idx].count == BLOCK_MAX_INSTS) ||
                              (entries[idx].next_offset >= BLOCK_WINDOW_BYTES))) begin
        fail(u, "last possible instruction of the block without end_of_block");
      end

      // Prediction fields
      if (u.pred_taken && !u.end_of_block) begin
        fail(u, "pred_taken without end_of_block");
      end
      if (!u.pred_taken && (u.pred_next_pc != u.pc + XLEN'(size))) begin
        fail(u, $sformatf("pred_next_pc %016h is not pc plus %0d", u.pred_next_pc, size));
      end

      if (u.end_of_block) begin
        entries[idx].closed = 1'b1;
        expect_pc_valid = 1'b1;
        expect_pc = u.pred_next_pc;
      end else begin
        expect_pc_valid = 1'b0;
      end
      have_last = 1'b1;
      last_idx  = idx;
      last_uop  = u;
    endfunction

    function void squash(int ftq_idx, int offset);
      int idx;
      longint unsigned point;
      idx = ftq_idx % FTQ_DEPTH;
      if (!entries[idx].live) begin
        violations++;
        pending.push_back($sformatf(
                          "fetch block: squash names entry %0d, which holds no micro-op", idx));
        return;
      end
      point = entries[idx].seq;

      // Younger entries go
      foreach (entries[i]) begin
        if (entries[i].live && (entries[i].seq > point)) begin
          entries[i].live = 1'b0;
        end
      end

      // The named entry is dropped at offset 0, otherwise cut
      if (offset == 0) begin
        entries[idx].live = 1'b0;
        expect_idx = idx;
      end else begin
        entries[idx].closed = 1'b1;
        entries[idx].cut_offset = offset;
        if (offset < BLOCK_WINDOW_BYTES) begin
          entries[idx].slots &= BLOCK_HALFWORDS'((1 << (offset / 2)) - 1);
          entries[idx].conds &= BLOCK_HALFWORDS'((1 << (offset / 2)) - 1);
        end
        entries[idx].count = $countones(entries[idx].slots);
        if (entries[idx].next_offset > offset) begin
          entries[idx].next_offset = offset;
        end
        expect_idx = (idx + 1) % FTQ_DEPTH;
      end
      expect_idx_valid = 1'b1;
      expect_pc_valid = 1'b0;
      have_last = 1'b0;
    endfunction

    function string error();
      string text;
      text = "";
      foreach (pending[i]) begin
        if (i != 0) begin
          text = {text, "\n"};
        end
        text = {text, pending[i]};
      end
      pending.delete();
      return text;
    endfunction
  endclass

endpackage
