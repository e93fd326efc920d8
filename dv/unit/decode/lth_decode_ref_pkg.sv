// Table-driven reference decoder and RV64C expander for the decode tests
package lth_decode_ref_pkg;
  import lth_pkg::*;

  // Register role of one operand slot
  typedef enum {
    REG_NONE,
    REG_INT,
    REG_FP,
    REG_UIMM
  } ref_reg_e;

  typedef enum {
    IMM_ZERO,
    IMM_I,
    IMM_S,
    IMM_B,
    IMM_U,
    IMM_J,
    IMM_SHAMT6,
    IMM_SHAMT5,
    IMM_HI12,
    IMM_AQRL
  } ref_imm_e;

  typedef enum {
    SHAPE_NOTHING,
    SHAPE_RRR,
    SHAPE_RRI,
    SHAPE_STORE,
    SHAPE_BRANCH,
    SHAPE_UPPER,
    SHAPE_JUMP,
    SHAPE_SHIFT6,
    SHAPE_SHIFT5,
    SHAPE_CSR_REG,
    SHAPE_CSR_UIMM,
    SHAPE_FENCE,
    SHAPE_SFENCE,
    SHAPE_LOAD_RESERVED,
    SHAPE_ATOMIC,
    SHAPE_FLOAD,
    SHAPE_FSTORE,
    SHAPE_FFF,
    SHAPE_FFFF,
    SHAPE_FF,
    SHAPE_XF,
    SHAPE_XFF,
    SHAPE_FX
  } ref_shape_e;

  typedef struct {
    ref_reg_e rd;
    ref_reg_e rs1;
    ref_reg_e rs2;
    bit rs3;
    ref_imm_e imm;
  } ref_roles_t;

  typedef struct {
    string name;
    bit [31:0] mask;
    bit [31:0] match;
    lth_op_e op;
    ref_shape_e shape;
    bit has_rm;
  } ref_row_t;

  ref_row_t rows[$];
  int rows_by_opcode[128][$];

  // Roles of each shape, read as rd, rs1, rs2, rs3, immediate
  function automatic ref_roles_t roles_of(ref_shape_e shape);
    case (shape)
      SHAPE_RRR: return '{REG_INT, REG_INT, REG_INT, 0, IMM_ZERO};
      SHAPE_RRI: return '{REG_INT, REG_INT, REG_NONE, 0, IMM_I};
      SHAPE_STORE: return '{REG_NONE, REG_INT, REG_INT, 0, IMM_S};
      SHAPE_BRANCH: return '{REG_NONE, REG_INT, REG_INT, 0, IMM_B};
      SHAPE_UPPER: return '{REG_INT, REG_NONE, REG_NONE, 0, IMM_U};
      SHAPE_JUMP: return '{REG_INT, REG_NONE, REG_NONE, 0, IMM_J};
      SHAPE_SHIFT6: return '{REG_INT, REG_INT, REG_NONE, 0, IMM_SHAMT6};
      SHAPE_SHIFT5: return '{REG_INT, REG_INT, REG_NONE, 0, IMM_SHAMT5};
      SHAPE_CSR_REG: return '{REG_INT, REG_INT, REG_NONE, 0, IMM_HI12};
      SHAPE_CSR_UIMM: return '{REG_INT, REG_UIMM, REG_NONE, 0, IMM_HI12};
      SHAPE_FENCE: return '{REG_NONE, REG_NONE, REG_NONE, 0, IMM_HI12};
      SHAPE_SFENCE: return '{REG_NONE, REG_INT, REG_INT, 0, IMM_ZERO};
      SHAPE_LOAD_RESERVED: return '{REG_INT, REG_INT, REG_NONE, 0, IMM_AQRL};
      SHAPE_ATOMIC: return '{REG_INT, REG_INT, REG_INT, 0, IMM_AQRL};
      SHAPE_FLOAD: return '{REG_FP, REG_INT, REG_NONE, 0, IMM_I};
      SHAPE_FSTORE: return '{REG_NONE, REG_INT, REG_FP, 0, IMM_S};
      SHAPE_FFF: return '{REG_FP, REG_FP, REG_FP, 0, IMM_ZERO};
      SHAPE_FFFF: return '{REG_FP, REG_FP, REG_FP, 1, IMM_ZERO};
      SHAPE_FF: return '{REG_FP, REG_FP, REG_NONE, 0, IMM_ZERO};
      SHAPE_XF: return '{REG_INT, REG_FP, REG_NONE, 0, IMM_ZERO};
      SHAPE_XFF: return '{REG_INT, REG_FP, REG_FP, 0, IMM_ZERO};
      SHAPE_FX: return '{REG_FP, REG_INT, REG_NONE, 0, IMM_ZERO};
      default: return '{REG_NONE, REG_NONE, REG_NONE, 0, IMM_ZERO};
    endcase
  endfunction

  // One row per mnemonic. A pattern lists bits 31 down to 0 as 0, 1 or '-'
  // (don't care), and spaces only group the fields.
  function automatic void add(string name, string pattern, lth_op_e op, ref_shape_e shape,
                              bit has_rm = 0);
    ref_row_t row;
    int bit_index;
    row.name = name;
    row.mask = '0;
    row.match = '0;
    row.op = op;
    row.shape = shape;
    row.has_rm = has_rm;
    bit_index = 31;
    for (int i = 0; i < pattern.len(); i++) begin
      byte c;
      c = pattern.getc(i);
      if (c == "0" || c == "1") begin
        row.mask[bit_index]  = 1'b1;
        row.match[bit_index] = (c == "1");
        bit_index--;
      end else if (c == "-") begin
        bit_index--;
      end
    end
    if (bit_index != -1) begin
      $fatal(1, "reference pattern for %s has %0d bits", name, 31 - bit_index);
    end
    rows_by_opcode[row.match[6:0]].push_back(rows.size());
    rows.push_back(row);
  endfunction

  function automatic void build_table();
    rows.delete();
    foreach (rows_by_opcode[i]) rows_by_opcode[i].delete();

    // RV64I
    add("lui", "-------------------- ----- 0110111", OP_LUI, SHAPE_UPPER);
    add("auipc", "-------------------- ----- 0010111", OP_AUIPC, SHAPE_UPPER);
    add("jal", "-------------------- ----- 1101111", OP_JAL, SHAPE_JUMP);
    add("jalr", "------------ ----- 000 ----- 1100111", OP_JALR, SHAPE_RRI);
    add("beq", "------- ----- ----- 000 ----- 1100011", OP_BEQ, SHAPE_BRANCH);
    add("bne", "------- ----- ----- 001 ----- 1100011", OP_BNE, SHAPE_BRANCH);
    add("blt", "------- ----- ----- 100 ----- 1100011", OP_BLT, SHAPE_BRANCH);
    add("bge", "------- ----- ----- 101 ----- 1100011", OP_BGE, SHAPE_BRANCH);
    add("bltu", "------- ----- ----- 110 ----- 1100011", OP_BLTU, SHAPE_BRANCH);
    add("bgeu", "------- ----- ----- 111 ----- 1100011", OP_BGEU, SHAPE_BRANCH);
    add("lb", "------------ ----- 000 ----- 0000011", OP_LB, SHAPE_RRI);
    add("lh", "------------ ----- 001 ----- 0000011", OP_LH, SHAPE_RRI);
    add("lw", "------------ ----- 010 ----- 0000011", OP_LW, SHAPE_RRI);
    add("ld", "------------ ----- 011 ----- 0000011", OP_LD, SHAPE_RRI);
    add("lbu", "------------ ----- 100 ----- 0000011", OP_LBU, SHAPE_RRI);
    add("lhu", "------------ ----- 101 ----- 0000011", OP_LHU, SHAPE_RRI);
    add("lwu", "------------ ----- 110 ----- 0000011", OP_LWU, SHAPE_RRI);
    add("sb", "------- ----- ----- 000 ----- 0100011", OP_SB, SHAPE_STORE);
    add("sh", "------- ----- ----- 001 ----- 0100011", OP_SH, SHAPE_STORE);
    add("sw", "------- ----- ----- 010 ----- 0100011", OP_SW, SHAPE_STORE);
    add("sd", "------- ----- ----- 011 ----- 0100011", OP_SD, SHAPE_STORE);
    add("addi", "------------ ----- 000 ----- 0010011", OP_ADDI, SHAPE_RRI);
    add("slti", "------------ ----- 010 ----- 0010011", OP_SLTI, SHAPE_RRI);
    add("sltiu", "------------ ----- 011 ----- 0010011", OP_SLTIU, SHAPE_RRI);
    add("xori", "------------ ----- 100 ----- 0010011", OP_XORI, SHAPE_RRI);
    add("ori", "------------ ----- 110 ----- 0010011", OP_ORI, SHAPE_RRI);
    add("andi", "------------ ----- 111 ----- 0010011", OP_ANDI, SHAPE_RRI);
    add("slli", "000000 ------ ----- 001 ----- 0010011", OP_SLLI, SHAPE_SHIFT6);
    add("srli", "000000 ------ ----- 101 ----- 0010011", OP_SRLI, SHAPE_SHIFT6);
    add("srai", "010000 ------ ----- 101 ----- 0010011", OP_SRAI, SHAPE_SHIFT6);
    add("add", "0000000 ----- ----- 000 ----- 0110011", OP_ADD, SHAPE_RRR);
    add("sub", "0100000 ----- ----- 000 ----- 0110011", OP_SUB, SHAPE_RRR);
    add("sll", "0000000 ----- ----- 001 ----- 0110011", OP_SLL, SHAPE_RRR);
    add("slt", "0000000 ----- ----- 010 ----- 0110011", OP_SLT, SHAPE_RRR);
    add("sltu", "0000000 ----- ----- 011 ----- 0110011", OP_SLTU, SHAPE_RRR);
    add("xor", "0000000 ----- ----- 100 ----- 0110011", OP_XOR, SHAPE_RRR);
    add("srl", "0000000 ----- ----- 101 ----- 0110011", OP_SRL, SHAPE_RRR);
    add("sra", "0100000 ----- ----- 101 ----- 0110011", OP_SRA, SHAPE_RRR);
    add("or", "0000000 ----- ----- 110 ----- 0110011", OP_OR, SHAPE_RRR);
    add("and", "0000000 ----- ----- 111 ----- 0110011", OP_AND, SHAPE_RRR);
    add("addiw", "------------ ----- 000 ----- 0011011", OP_ADDIW, SHAPE_RRI);
    add("slliw", "0000000 ----- ----- 001 ----- 0011011", OP_SLLIW, SHAPE_SHIFT5);
    add("srliw", "0000000 ----- ----- 101 ----- 0011011", OP_SRLIW, SHAPE_SHIFT5);
    add("sraiw", "0100000 ----- ----- 101 ----- 0011011", OP_SRAIW, SHAPE_SHIFT5);
    add("addw", "0000000 ----- ----- 000 ----- 0111011", OP_ADDW, SHAPE_RRR);
    add("subw", "0100000 ----- ----- 000 ----- 0111011", OP_SUBW, SHAPE_RRR);
    add("sllw", "0000000 ----- ----- 001 ----- 0111011", OP_SLLW, SHAPE_RRR);
    add("srlw", "0000000 ----- ----- 101 ----- 0111011", OP_SRLW, SHAPE_RRR);
    add("sraw", "0100000 ----- ----- 101 ----- 0111011", OP_SRAW, SHAPE_RRR);
    add("fence", "------------ ----- 000 ----- 0001111", OP_FENCE, SHAPE_FENCE);
    add("ecall", "000000000000 00000 000 00000 1110011", OP_ECALL, SHAPE_NOTHING);
    add("ebreak", "000000000001 00000 000 00000 1110011", OP_EBREAK, SHAPE_NOTHING);

    // Zifencei, Zicsr
    add("fence.i", "------------ ----- 001 ----- 0001111", OP_FENCE_I, SHAPE_FENCE);
    add("csrrw", "------------ ----- 001 ----- 1110011", OP_CSRRW, SHAPE_CSR_REG);
    add("csrrs", "------------ ----- 010 ----- 1110011", OP_CSRRS, SHAPE_CSR_REG);
    add("csrrc", "------------ ----- 011 ----- 1110011", OP_CSRRC, SHAPE_CSR_REG);
    add("csrrwi", "------------ ----- 101 ----- 1110011", OP_CSRRWI, SHAPE_CSR_UIMM);
    add("csrrsi", "------------ ----- 110 ----- 1110011", OP_CSRRSI, SHAPE_CSR_UIMM);
    add("csrrci", "------------ ----- 111 ----- 1110011", OP_CSRRCI, SHAPE_CSR_UIMM);

    // Privileged
    add("mret", "001100000010 00000 000 00000 1110011", OP_MRET, SHAPE_NOTHING);
    add("sret", "000100000010 00000 000 00000 1110011", OP_SRET, SHAPE_NOTHING);
    add("wfi", "000100000101 00000 000 00000 1110011", OP_WFI, SHAPE_NOTHING);
    add("sfence.vma", "0001001 ----- ----- 000 00000 1110011", OP_SFENCE_VMA, SHAPE_SFENCE);

    // M
    add("mul", "0000001 ----- ----- 000 ----- 0110011", OP_MUL, SHAPE_RRR);
    add("mulh", "0000001 ----- ----- 001 ----- 0110011", OP_MULH, SHAPE_RRR);
    add("mulhsu", "0000001 ----- ----- 010 ----- 0110011", OP_MULHSU, SHAPE_RRR);
    add("mulhu", "0000001 ----- ----- 011 ----- 0110011", OP_MULHU, SHAPE_RRR);
    add("div", "0000001 ----- ----- 100 ----- 0110011", OP_DIV, SHAPE_RRR);
    add("divu", "0000001 ----- ----- 101 ----- 0110011", OP_DIVU, SHAPE_RRR);
    add("rem", "0000001 ----- ----- 110 ----- 0110011", OP_REM, SHAPE_RRR);
    add("remu", "0000001 ----- ----- 111 ----- 0110011", OP_REMU, SHAPE_RRR);
    add("mulw", "0000001 ----- ----- 000 ----- 0111011", OP_MULW, SHAPE_RRR);
    add("divw", "0000001 ----- ----- 100 ----- 0111011", OP_DIVW, SHAPE_RRR);
    add("divuw", "0000001 ----- ----- 101 ----- 0111011", OP_DIVUW, SHAPE_RRR);
    add("remw", "0000001 ----- ----- 110 ----- 0111011", OP_REMW, SHAPE_RRR);
    add("remuw", "0000001 ----- ----- 111 ----- 0111011", OP_REMUW, SHAPE_RRR);

    // A, word then doubleword
    add("lr.w", "00010 -- 00000 ----- 010 ----- 0101111", OP_LR_W, SHAPE_LOAD_RESERVED);
    add("sc.w", "00011 -- ----- ----- 010 ----- 0101111", OP_SC_W, SHAPE_ATOMIC);
    add("amoswap.w", "00001 -- ----- ----- 010 ----- 0101111", OP_AMOSWAP_W, SHAPE_ATOMIC);
    add("amoadd.w", "00000 -- ----- ----- 010 ----- 0101111", OP_AMOADD_W, SHAPE_ATOMIC);
    add("amoxor.w", "00100 -- ----- ----- 010 ----- 0101111", OP_AMOXOR_W, SHAPE_ATOMIC);
    add("amoand.w", "01100 -- ----- ----- 010 ----- 0101111", OP_AMOAND_W, SHAPE_ATOMIC);
    add("amoor.w", "01000 -- ----- ----- 010 ----- 0101111", OP_AMOOR_W, SHAPE_ATOMIC);
    add("amomin.w", "10000 -- ----- ----- 010 ----- 0101111", OP_AMOMIN_W, SHAPE_ATOMIC);
    add("amomax.w", "10100 -- ----- ----- 010 ----- 0101111", OP_AMOMAX_W, SHAPE_ATOMIC);
    add("amominu.w", "11000 -- ----- ----- 010 ----- 0101111", OP_AMOMINU_W, SHAPE_ATOMIC);
    add("amomaxu.w", "11100 -- ----- ----- 010 ----- 0101111", OP_AMOMAXU_W, SHAPE_ATOMIC);
    add("lr.d", "00010 -- 00000 ----- 011 ----- 0101111", OP_LR_D, SHAPE_LOAD_RESERVED);
    add("sc.d", "00011 -- ----- ----- 011 ----- 0101111", OP_SC_D, SHAPE_ATOMIC);
    add("amoswap.d", "00001 -- ----- ----- 011 ----- 0101111", OP_AMOSWAP_D, SHAPE_ATOMIC);
    add("amoadd.d", "00000 -- ----- ----- 011 ----- 0101111", OP_AMOADD_D, SHAPE_ATOMIC);
    add("amoxor.d", "00100 -- ----- ----- 011 ----- 0101111", OP_AMOXOR_D, SHAPE_ATOMIC);
    add("amoand.d", "01100 -- ----- ----- 011 ----- 0101111", OP_AMOAND_D, SHAPE_ATOMIC);
    add("amoor.d", "01000 -- ----- ----- 011 ----- 0101111", OP_AMOOR_D, SHAPE_ATOMIC);
    add("amomin.d", "10000 -- ----- ----- 011 ----- 0101111", OP_AMOMIN_D, SHAPE_ATOMIC);
    add("amomax.d", "10100 -- ----- ----- 011 ----- 0101111", OP_AMOMAX_D, SHAPE_ATOMIC);
    add("amominu.d", "11000 -- ----- ----- 011 ----- 0101111", OP_AMOMINU_D, SHAPE_ATOMIC);
    add("amomaxu.d", "11100 -- ----- ----- 011 ----- 0101111", OP_AMOMAXU_D, SHAPE_ATOMIC);

    // F: funct5, fmt, rs2, rs1, rm/funct3, rd, opcode
    add("flw", "------------ ----- 010 ----- 0000111", OP_FLW, SHAPE_FLOAD);
    add("fsw", "------- ----- ----- 010 ----- 0100111", OP_FSW, SHAPE_FSTORE);
    add("fmadd.s", "----- 00 ----- ----- --- ----- 1000011", OP_FMADD_S, SHAPE_FFFF, 1);
    add("fmsub.s", "----- 00 ----- ----- --- ----- 1000111", OP_FMSUB_S, SHAPE_FFFF, 1);
    add("fnmsub.s", "----- 00 ----- ----- --- ----- 1001011", OP_FNMSUB_S, SHAPE_FFFF, 1);
    add("fnmadd.s", "----- 00 ----- ----- --- ----- 1001111", OP_FNMADD_S, SHAPE_FFFF, 1);
    add("fadd.s", "00000 00 ----- ----- --- ----- 1010011", OP_FADD_S, SHAPE_FFF, 1);
    add("fsub.s", "00001 00 ----- ----- --- ----- 1010011", OP_FSUB_S, SHAPE_FFF, 1);
    add("fmul.s", "00010 00 ----- ----- --- ----- 1010011", OP_FMUL_S, SHAPE_FFF, 1);
    add("fdiv.s", "00011 00 ----- ----- --- ----- 1010011", OP_FDIV_S, SHAPE_FFF, 1);
    add("fsqrt.s", "01011 00 00000 ----- --- ----- 1010011", OP_FSQRT_S, SHAPE_FF, 1);
    add("fsgnj.s", "00100 00 ----- ----- 000 ----- 1010011", OP_FSGNJ_S, SHAPE_FFF);
    add("fsgnjn.s", "00100 00 ----- ----- 001 ----- 1010011", OP_FSGNJN_S, SHAPE_FFF);
    add("fsgnjx.s", "00100 00 ----- ----- 010 ----- 1010011", OP_FSGNJX_S, SHAPE_FFF);
    add("fmin.s", "00101 00 ----- ----- 000 ----- 1010011", OP_FMIN_S, SHAPE_FFF);
    add("fmax.s", "00101 00 ----- ----- 001 ----- 1010011", OP_FMAX_S, SHAPE_FFF);
    add("fcvt.w.s", "11000 00 00000 ----- --- ----- 1010011", OP_FCVT_W_S, SHAPE_XF, 1);
    add("fcvt.wu.s", "11000 00 00001 ----- --- ----- 1010011", OP_FCVT_WU_S, SHAPE_XF, 1);
    add("fcvt.l.s", "11000 00 00010 ----- --- ----- 1010011", OP_FCVT_L_S, SHAPE_XF, 1);
    add("fcvt.lu.s", "11000 00 00011 ----- --- ----- 1010011", OP_FCVT_LU_S, SHAPE_XF, 1);
    add("fmv.x.w", "11100 00 00000 ----- 000 ----- 1010011", OP_FMV_X_W, SHAPE_XF);
    add("fclass.s", "11100 00 00000 ----- 001 ----- 1010011", OP_FCLASS_S, SHAPE_XF);
    add("feq.s", "10100 00 ----- ----- 010 ----- 1010011", OP_FEQ_S, SHAPE_XFF);
    add("flt.s", "10100 00 ----- ----- 001 ----- 1010011", OP_FLT_S, SHAPE_XFF);
    add("fle.s", "10100 00 ----- ----- 000 ----- 1010011", OP_FLE_S, SHAPE_XFF);
    add("fcvt.s.w", "11010 00 00000 ----- --- ----- 1010011", OP_FCVT_S_W, SHAPE_FX, 1);
    add("fcvt.s.wu", "11010 00 00001 ----- --- ----- 1010011", OP_FCVT_S_WU, SHAPE_FX, 1);
    add("fcvt.s.l", "11010 00 00010 ----- --- ----- 1010011", OP_FCVT_S_L, SHAPE_FX, 1);
    add("fcvt.s.lu", "11010 00 00011 ----- --- ----- 1010011", OP_FCVT_S_LU, SHAPE_FX, 1);
    add("fmv.w.x", "11110 00 00000 ----- 000 ----- 1010011", OP_FMV_W_X, SHAPE_FX);

    // D
    add("fld", "------------ ----- 011 ----- 0000111", OP_FLD, SHAPE_FLOAD);
    add("fsd", "------- ----- ----- 011 ----- 0100111", OP_FSD, SHAPE_FSTORE);
    add("fmadd.d", "----- 01 ----- ----- --- ----- 1000011", OP_FMADD_D, SHAPE_FFFF, 1);
    add("fmsub.d", "----- 01 ----- ----- --- ----- 1000111", OP_FMSUB_D, SHAPE_FFFF, 1);
    add("fnmsub.d", "----- 01 ----- ----- --- ----- 1001011", OP_FNMSUB_D, SHAPE_FFFF, 1);
    add("fnmadd.d", "----- 01 ----- ----- --- ----- 1001111", OP_FNMADD_D, SHAPE_FFFF, 1);
    add("fadd.d", "00000 01 ----- ----- --- ----- 1010011", OP_FADD_D, SHAPE_FFF, 1);
    add("fsub.d", "00001 01 ----- ----- --- ----- 1010011", OP_FSUB_D, SHAPE_FFF, 1);
    add("fmul.d", "00010 01 ----- ----- --- ----- 1010011", OP_FMUL_D, SHAPE_FFF, 1);
    add("fdiv.d", "00011 01 ----- ----- --- ----- 1010011", OP_FDIV_D, SHAPE_FFF, 1);
    add("fsqrt.d", "01011 01 00000 ----- --- ----- 1010011", OP_FSQRT_D, SHAPE_FF, 1);
    add("fsgnj.d", "00100 01 ----- ----- 000 ----- 1010011", OP_FSGNJ_D, SHAPE_FFF);
    add("fsgnjn.d", "00100 01 ----- ----- 001 ----- 1010011", OP_FSGNJN_D, SHAPE_FFF);
    add("fsgnjx.d", "00100 01 ----- ----- 010 ----- 1010011", OP_FSGNJX_D, SHAPE_FFF);
    add("fmin.d", "00101 01 ----- ----- 000 ----- 1010011", OP_FMIN_D, SHAPE_FFF);
    add("fmax.d", "00101 01 ----- ----- 001 ----- 1010011", OP_FMAX_D, SHAPE_FFF);
    add("fcvt.s.d", "01000 00 00001 ----- --- ----- 1010011", OP_FCVT_S_D, SHAPE_FF, 1);
    add("fcvt.d.s", "01000 01 00000 ----- --- ----- 1010011", OP_FCVT_D_S, SHAPE_FF, 1);
    add("feq.d", "10100 01 ----- ----- 010 ----- 1010011", OP_FEQ_D, SHAPE_XFF);
    add("flt.d", "10100 01 ----- ----- 001 ----- 1010011", OP_FLT_D, SHAPE_XFF);
    add("fle.d", "10100 01 ----- ----- 000 ----- 1010011", OP_FLE_D, SHAPE_XFF);
    add("fclass.d", "11100 01 00000 ----- 001 ----- 1010011", OP_FCLASS_D, SHAPE_XF);
    add("fcvt.w.d", "11000 01 00000 ----- --- ----- 1010011", OP_FCVT_W_D, SHAPE_XF, 1);
    add("fcvt.wu.d", "11000 01 00001 ----- --- ----- 1010011", OP_FCVT_WU_D, SHAPE_XF, 1);
    add("fcvt.d.w", "11010 01 00000 ----- --- ----- 1010011", OP_FCVT_D_W, SHAPE_FX, 1);
    add("fcvt.d.wu", "11010 01 00001 ----- --- ----- 1010011", OP_FCVT_D_WU, SHAPE_FX, 1);
    add("fcvt.l.d", "11000 01 00010 ----- --- ----- 1010011", OP_FCVT_L_D, SHAPE_XF, 1);
    add("fcvt.lu.d", "11000 01 00011 ----- --- ----- 1010011", OP_FCVT_LU_D, SHAPE_XF, 1);
    add("fmv.x.d", "11100 01 00000 ----- 000 ----- 1010011", OP_FMV_X_D, SHAPE_XF);
    add("fcvt.d.l", "11010 01 00010 ----- --- ----- 1010011", OP_FCVT_D_L, SHAPE_FX, 1);
    add("fcvt.d.lu", "11010 01 00011 ----- --- ----- 1010011", OP_FCVT_D_LU, SHAPE_FX, 1);
    add("fmv.d.x", "11110 01 00000 ----- 000 ----- 1010011", OP_FMV_D_X, SHAPE_FX);
  endfunction

  // Index of the row that matches WORD, -1 for none; two matches is a table bug
  function automatic int find_row(bit [31:0] word);
    int found;
    found = -1;
    foreach (rows_by_opcode[word[6:0]][k]) begin
      int r;
      r = rows_by_opcode[word[6:0]][k];
      if ((word & rows[r].mask) == rows[r].match) begin
        if (found >= 0) begin
          $fatal(1, "reference rows %s and %s both match %08h", rows[found].name, rows[r].name,
                 word);
        end
        found = r;
      end
    end
    return found;
  endfunction

  function automatic bit [31:0] immediate(ref_imm_e kind, bit [31:0] w);
    case (kind)
      IMM_I: return {{20{w[31]}}, w[31:20]};
      IMM_S: return {{20{w[31]}}, w[31:25], w[11:7]};
      IMM_B: return {{19{w[31]}}, w[31], w[7], w[30:25], w[11:8], 1'b0};
      IMM_U: return {w[31:12], 12'h000};
      IMM_J: return {{11{w[31]}}, w[31], w[19:12], w[20], w[30:21], 1'b0};
      IMM_SHAMT6: return 32'(w[25:20]);
      IMM_SHAMT5: return 32'(w[24:20]);
      IMM_HI12: return 32'(w[31:20]);
      IMM_AQRL: return 32'(w[26:25]);
      default: return 32'h0;
    endcase
  endfunction

  // Decoded body of a 32-bit word; legal says whether it decodes at all
  function automatic lth_decoded_t decode_word(bit [31:0] word, output bit legal);
    lth_decoded_t d;
    ref_roles_t roles;
    int r;
    d = '0;
    legal = 0;
    r = find_row(word);
    if (r < 0) return d;
    if (rows[r].has_rm && (word[14:12] == 3'd5 || word[14:12] == 3'd6)) return d;
    legal = 1;
    roles = roles_of(rows[r].shape);
    d.op  = rows[r].op;

    if (roles.rd == REG_FP || (roles.rd == REG_INT && word[11:7] != 0)) begin
      d.rd_valid = 1;
      d.rd_fp = (roles.rd == REG_FP);
      d.rd = word[11:7];
    end

    if (roles.rs1 == REG_UIMM) begin
      d.rs1 = word[19:15];
    end else if (roles.rs1 != REG_NONE) begin
      d.rs1_valid = 1;
      d.rs1_fp = (roles.rs1 == REG_FP);
      d.rs1 = word[19:15];
    end

    if (roles.rs2 != REG_NONE) begin
      d.rs2_valid = 1;
      d.rs2_fp = (roles.rs2 == REG_FP);
      d.rs2 = word[24:20];
    end

    if (roles.rs3) begin
      d.rs3_valid = 1;
      d.rs3 = word[31:27];
    end

    d.imm = immediate(roles.imm, word);
    if (rows[r].has_rm) d.rm = word[14:12];
    return d;
  endfunction

  // Expected queue entry for one instruction handed to decode
  function automatic lth_uq_entry_t expect_entry(lth_fetch_inst_t fi);
    lth_uq_entry_t e;
    bit legal;
    e.pos = fi.pos;
    e.rvc = fi.rvc;
    e.raw = fi.raw;
    e.end_of_block = fi.end_of_block;
    e.exc_second_half = fi.exc_second_half;
    e.dec = '0;
    e.exc = fi.exc;
    if (fi.exc == EXC_NONE) begin
      e.dec = decode_word(fi.expanded, legal);
      if (!legal) e.exc = EXC_ILLEGAL;
    end
    return e;
  endfunction

  // A random word that matches row R, with a random operand part
  function automatic bit [31:0] random_of_row(int r);
    return ($urandom() & ~rows[r].mask) | rows[r].match;
  endfunction

  // 32-bit encoders used by the expander
  function automatic bit [31:0] enc_r(bit [6:0] f7, bit [4:0] rs2, bit [4:0] rs1, bit [2:0] f3,
                                      bit [4:0] rd, bit [6:0] opc);
    return {f7, rs2, rs1, f3, rd, opc};
  endfunction

  function automatic bit [31:0] enc_i(bit [11:0] imm, bit [4:0] rs1, bit [2:0] f3, bit [4:0] rd,
                                      bit [6:0] opc);
    return {imm, rs1, f3, rd, opc};
  endfunction

  function automatic bit [31:0] enc_s(bit [11:0] imm, bit [4:0] rs2, bit [4:0] rs1, bit [2:0] f3,
                                      bit [6:0] opc);
    return {imm[11:5], rs2, rs1, f3, imm[4:0], opc};
  endfunction

  function automatic bit [31:0] enc_b(bit [12:0] imm, bit [4:0] rs2, bit [4:0] rs1, bit [2:0] f3);
    return {imm[12], imm[10:5], rs2, rs1, f3, imm[4:1], imm[11], 7'b1100011};
  endfunction

  function automatic bit [31:0] enc_j(bit [20:0] imm, bit [4:0] rd);
    return {imm[20], imm[10:1], imm[11], imm[19:12], rd, 7'b1101111};
  endfunction

  // RV64C expansion; reserved encodings set illegal. Call only with h[1:0] != 3.
  function automatic bit [31:0] expand_rvc(bit [15:0] h, output bit illegal);
    bit [ 4:0] rd;
    bit [ 4:0] rs2;
    bit [ 4:0] rdp;
    bit [ 4:0] rs1p;
    bit [ 4:0] rs2p;
    bit [11:0] imm6;
    bit [ 5:0] shamt;
    bit [ 2:0] f3;
    rd = h[11:7];
    rs2 = h[6:2];
    rdp = {2'b01, h[4:2]};
    rs1p = {2'b01, h[9:7]};
    rs2p = {2'b01, h[4:2]};
    imm6 = {{6{h[12]}}, h[12], h[6:2]};
    shamt = {h[12], h[6:2]};
    f3 = h[15:13];
    illegal = 0;

    case (h[1:0])
      2'b00: begin
        case (f3)
          3'd0: begin
            bit [9:0] nzuimm;
            nzuimm  = {h[10:7], h[12:11], h[5], h[6], 2'b00};
            illegal = (nzuimm == 0);
            return enc_i({2'b00, nzuimm}, 5'd2, 3'b000, rdp, 7'b0010011);
          end
          3'd1: return enc_i({4'b0, h[6:5], h[12:10], 3'b000}, rs1p, 3'b011, rdp, 7'b0000111);
          3'd2: return enc_i({5'b0, h[5], h[12:10], h[6], 2'b00}, rs1p, 3'b010, rdp, 7'b0000011);
          3'd3: return enc_i({4'b0, h[6:5], h[12:10], 3'b000}, rs1p, 3'b011, rdp, 7'b0000011);
          3'd5: return enc_s({4'b0, h[6:5], h[12:10], 3'b000}, rs2p, rs1p, 3'b011, 7'b0100111);
          3'd6: return enc_s({5'b0, h[5], h[12:10], h[6], 2'b00}, rs2p, rs1p, 3'b010, 7'b0100011);
          3'd7: return enc_s({4'b0, h[6:5], h[12:10], 3'b000}, rs2p, rs1p, 3'b011, 7'b0100011);
          default: begin
            illegal = 1;
            return 0;
          end
        endcase
      end

      2'b01: begin
        case (f3)
          3'd0: return enc_i(imm6, rd, 3'b000, rd, 7'b0010011);
          3'd1: begin
            illegal = (rd == 0);
            return enc_i(imm6, rd, 3'b000, rd, 7'b0011011);
          end
          3'd2: return enc_i(imm6, 5'd0, 3'b000, rd, 7'b0010011);
          3'd3: begin
            if (rd == 5'd2) begin
              bit [11:0] nzimm;
              nzimm   = {{3{h[12]}}, h[4:3], h[5], h[2], h[6], 4'b0000};
              illegal = ({h[12], h[6:2]} == 0);
              return enc_i(nzimm, 5'd2, 3'b000, 5'd2, 7'b0010011);
            end
            illegal = ({h[12], h[6:2]} == 0);
            return {{14{h[12]}}, h[12], h[6:2], rd, 7'b0110111};
          end
          3'd4: begin
            bit [4:0] r;
            r = rs1p;
            case (h[11:10])
              2'b00: return enc_r({6'b000000, shamt[5]}, shamt[4:0], r, 3'b101, r, 7'b0010011);
              2'b01: return enc_r({6'b010000, shamt[5]}, shamt[4:0], r, 3'b101, r, 7'b0010011);
              2'b10: return enc_i(imm6, r, 3'b111, r, 7'b0010011);
              default: begin
                case ({
                  h[12], h[6:5]
                })
                  3'b000: return enc_r(7'b0100000, rs2p, r, 3'b000, r, 7'b0110011);
                  3'b001: return enc_r(7'b0000000, rs2p, r, 3'b100, r, 7'b0110011);
                  3'b010: return enc_r(7'b0000000, rs2p, r, 3'b110, r, 7'b0110011);
                  3'b011: return enc_r(7'b0000000, rs2p, r, 3'b111, r, 7'b0110011);
                  3'b100: return enc_r(7'b0100000, rs2p, r, 3'b000, r, 7'b0111011);
                  3'b101: return enc_r(7'b0000000, rs2p, r, 3'b000, r, 7'b0111011);
                  default: begin
                    illegal = 1;
                    return 0;
                  end
                endcase
              end
            endcase
          end
          3'd5:
          return enc_j({{10{h[12]}}, h[8], h[10:9], h[6], h[7], h[2], h[11], h[5:3], 1'b0}, 5'd0);
          3'd6:
          return enc_b({{5{h[12]}}, h[6:5], h[2], h[11:10], h[4:3], 1'b0}, 5'd0, rs1p, 3'b000);
          default:
          return enc_b({{5{h[12]}}, h[6:5], h[2], h[11:10], h[4:3], 1'b0}, 5'd0, rs1p, 3'b001);
        endcase
      end

      default: begin
        case (f3)
          3'd0: return enc_r({6'b000000, shamt[5]}, shamt[4:0], rd, 3'b001, rd, 7'b0010011);
          3'd1: return enc_i({3'b0, h[4:2], h[12], h[6:5], 3'b000}, 5'd2, 3'b011, rd, 7'b0000111);
          3'd2: begin
            illegal = (rd == 0);
            return enc_i({4'b0, h[3:2], h[12], h[6:4], 2'b00}, 5'd2, 3'b010, rd, 7'b0000011);
          end
          3'd3: begin
            illegal = (rd == 0);
            return enc_i({3'b0, h[4:2], h[12], h[6:5], 3'b000}, 5'd2, 3'b011, rd, 7'b0000011);
          end
          3'd4: begin
            if (h[12] == 0) begin
              if (rs2 == 0) begin
                illegal = (rd == 0);
                return enc_i(12'd0, rd, 3'b000, 5'd0, 7'b1100111);
              end
              return enc_r(7'b0000000, rs2, 5'd0, 3'b000, rd, 7'b0110011);
            end
            if (rs2 == 0) begin
              if (rd == 0) return 32'h0010_0073;
              return enc_i(12'd0, rd, 3'b000, 5'd1, 7'b1100111);
            end
            return enc_r(7'b0000000, rs2, rd, 3'b000, rd, 7'b0110011);
          end
          3'd5: return enc_s({3'b0, h[9:7], h[12:10], 3'b000}, rs2, 5'd2, 3'b011, 7'b0100111);
          3'd6: return enc_s({4'b0, h[8:7], h[12:9], 2'b00}, rs2, 5'd2, 3'b010, 7'b0100011);
          default: return enc_s({3'b0, h[9:7], h[12:10], 3'b000}, rs2, 5'd2, 3'b011, 7'b0100011);
        endcase
      end
    endcase
  endfunction

endpackage
