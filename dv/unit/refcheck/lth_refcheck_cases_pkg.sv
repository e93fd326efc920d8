// Directed decode cases and the fetch-block checker self-test
package lth_refcheck_cases_pkg;

  import lth_pkg::*;
  import lth_ref_model_pkg::*;

  // Every directed encoding, replayed later through the RTL decoder
  typedef struct {
    logic [31:0] raw;
    bit rvc;
  } directed_word_t;

  // Static methods keep each case a call rather than an inlined copy of the model
  class refcheck_cases;

    static directed_word_t directed_words[$];
    static int unsigned directed_checked = 0;
    static int unsigned directed_failed = 0;

    // Register spec: "-" none, "xN" integer, "fN" FP, "uN" immediate in the rs1 field
    static function void parse_reg(string spec, output logic valid, output logic fp,
                                   output logic [4:0] index);
      valid = 1'b0;
      fp = 1'b0;
      index = '0;
      if (spec == "-") begin
        return;
      end
      index = 5'(spec.substr(1, spec.len() - 1).atoi());
      valid = (spec[0] != "u");
      fp = (spec[0] == "f");
    endfunction

    static function void check(string name, logic [31:0] raw, bit rvc, lth_exc_e want_exc,
                               lth_op_e op, string rd, string rs1, string rs2, string rs3,
                               logic [31:0] imm, logic [2:0] rm);
      lth_decoded_t want;
      lth_decoded_t seen;
      lth_exc_e seen_exc;
      logic rs3_fp;
      want = '0;
      if (want_exc == EXC_NONE) begin
        want.op = op;
        parse_reg(rd, want.rd_valid, want.rd_fp, want.rd);
        parse_reg(rs1, want.rs1_valid, want.rs1_fp, want.rs1);
        parse_reg(rs2, want.rs2_valid, want.rs2_fp, want.rs2);
        parse_reg(rs3, want.rs3_valid, rs3_fp, want.rs3);
        want.imm = imm;
        want.rm  = rm;
      end
      ref_decode(raw, rvc, seen, seen_exc);
      directed_checked++;
      directed_words.push_back('{raw, rvc});
      if ((seen != want) || (seen_exc != want_exc)) begin
        directed_failed++;
        $display("MISMATCH directed %s %s: expected %s, seen %s", name, ref_encoding_string(
                 raw, rvc), ref_dec_string(want, want_exc), ref_dec_string(seen, seen_exc));
      end
    endfunction

    static function void dcase(string name, logic [31:0] word, lth_op_e op, string rd, string rs1,
                               string rs2, string rs3, logic [31:0] imm, logic [2:0] rm);
      check(name, word, 1'b0, EXC_NONE, op, rd, rs1, rs2, rs3, imm, rm);
    endfunction

    static function void ccase(string name, logic [15:0] half, lth_op_e op, string rd, string rs1,
                               string rs2, string rs3, logic [31:0] imm, logic [2:0] rm);
      check(name, {16'd0, half}, 1'b1, EXC_NONE, op, rd, rs1, rs2, rs3, imm, rm);
    endfunction

    static function void icase(string name, logic [31:0] word);
      check(name, word, 1'b0, EXC_ILLEGAL, OP_NONE, "-", "-", "-", "-", '0, '0);
    endfunction

    static function void iccase(string name, logic [15:0] half);
      check(name, {16'd0, half}, 1'b1, EXC_ILLEGAL, OP_NONE, "-", "-", "-", "-", '0, '0);
    endfunction

    // RV64I, Zifencei, Zicsr and the privileged instructions
    static function void cases_base();
      dcase("lui x5, 0x12345", 32'h123452b7, OP_LUI, "x5", "-", "-", "-", 32'h12345000, 0);
      dcase("lui x0, 0xfffff", 32'hfffff037, OP_LUI, "-", "-", "-", "-", 32'hfffff000, 0);
      dcase("auipc x31, 0x80000", 32'h80000f97, OP_AUIPC, "x31", "-", "-", "-", 32'h80000000, 0);
      dcase("jal x1, .+2048", 32'h001000ef, OP_JAL, "x1", "-", "-", "-", 32'h00000800, 0);
      dcase("jal x0, .-4", 32'hffdff06f, OP_JAL, "-", "-", "-", "-", 32'hfffffffc, 0);
      dcase("jal x2, .-1048576", 32'h8000016f, OP_JAL, "x2", "-", "-", "-", 32'hfff00000, 0);
      dcase("jalr x1, -16(x10)", 32'hff0500e7, OP_JALR, "x1", "x10", "-", "-", 32'hfffffff0, 0);
      dcase("jalr x0, 0(x1)", 32'h00008067, OP_JALR, "-", "x1", "-", "-", 32'h0, 0);
      dcase("beq x1, x2, .+16", 32'h00208863, OP_BEQ, "-", "x1", "x2", "-", 32'h10, 0);
      dcase("bne x3, x4, .-4096", 32'h80419063, OP_BNE, "-", "x3", "x4", "-", 32'hfffff000, 0);
      dcase("blt x5, x6, .+4094", 32'h7e62cfe3, OP_BLT, "-", "x5", "x6", "-", 32'h00000ffe, 0);
      dcase("bge x7, x8, .-2", 32'hfe83dfe3, OP_BGE, "-", "x7", "x8", "-", 32'hfffffffe, 0);
      dcase("bltu x9, x10, .+2048", 32'h00a4e0e3, OP_BLTU, "-", "x9", "x10", "-", 32'h800, 0);
      dcase("bgeu x0, x31, .+8", 32'h01f07463, OP_BGEU, "-", "x0", "x31", "-", 32'h8, 0);
      dcase("lb x1, -1(x2)", 32'hfff10083, OP_LB, "x1", "x2", "-", "-", 32'hffffffff, 0);
      dcase("lh x3, 2047(x4)", 32'h7ff21183, OP_LH, "x3", "x4", "-", "-", 32'h7ff, 0);
      dcase("lw x5, -2048(x6)", 32'h80032283, OP_LW, "x5", "x6", "-", "-", 32'hfffff800, 0);
      dcase("ld x7, 8(x8)", 32'h00843383, OP_LD, "x7", "x8", "-", "-", 32'h8, 0);
      dcase("lbu x9, 1(x10)", 32'h00154483, OP_LBU, "x9", "x10", "-", "-", 32'h1, 0);
      dcase("lhu x11, 2(x12)", 32'h00265583, OP_LHU, "x11", "x12", "-", "-", 32'h2, 0);
      dcase("lwu x13, 4(x14)", 32'h00476683, OP_LWU, "x13", "x14", "-", "-", 32'h4, 0);
      dcase("lw x0, 0(x1)", 32'h0000a003, OP_LW, "-", "x1", "-", "-", 32'h0, 0);
      dcase("sb x1, -1(x2)", 32'hfe110fa3, OP_SB, "-", "x2", "x1", "-", 32'hffffffff, 0);
      dcase("sh x3, 2047(x4)", 32'h7e321fa3, OP_SH, "-", "x4", "x3", "-", 32'h7ff, 0);
      dcase("sw x5, -2048(x6)", 32'h80532023, OP_SW, "-", "x6", "x5", "-", 32'hfffff800, 0);
      dcase("sd x7, 16(x0)", 32'h00703823, OP_SD, "-", "x0", "x7", "-", 32'h10, 0);
      dcase("addi x1, x2, -2048", 32'h80010093, OP_ADDI, "x1", "x2", "-", "-", 32'hfffff800, 0);
      dcase("addi x0, x0, 0", 32'h00000013, OP_ADDI, "-", "x0", "-", "-", 32'h0, 0);
      dcase("slti x3, x4, 5", 32'h00522193, OP_SLTI, "x3", "x4", "-", "-", 32'h5, 0);
      dcase("sltiu x5, x6, -1", 32'hfff33293, OP_SLTIU, "x5", "x6", "-", "-", 32'hffffffff, 0);
      dcase("xori x7, x8, 2047", 32'h7ff44393, OP_XORI, "x7", "x8", "-", "-", 32'h7ff, 0);
      dcase("ori x9, x10, -256", 32'hf0056493, OP_ORI, "x9", "x10", "-", "-", 32'hffffff00, 0);
      dcase("andi x11, x12, 255", 32'h0ff67593, OP_ANDI, "x11", "x12", "-", "-", 32'hff, 0);
      dcase("slli x1, x2, 63", 32'h03f11093, OP_SLLI, "x1", "x2", "-", "-", 32'd63, 0);
      dcase("srli x3, x4, 32", 32'h02025193, OP_SRLI, "x3", "x4", "-", "-", 32'd32, 0);
      dcase("srai x5, x6, 1", 32'h40135293, OP_SRAI, "x5", "x6", "-", "-", 32'd1, 0);
      dcase("srai x7, x8, 63", 32'h43f45393, OP_SRAI, "x7", "x8", "-", "-", 32'd63, 0);
      dcase("add x1, x2, x3", 32'h003100b3, OP_ADD, "x1", "x2", "x3", "-", 32'h0, 0);
      dcase("sub x4, x5, x6", 32'h40628233, OP_SUB, "x4", "x5", "x6", "-", 32'h0, 0);
      dcase("sll x7, x8, x9", 32'h009413b3, OP_SLL, "x7", "x8", "x9", "-", 32'h0, 0);
      dcase("slt x10, x11, x12", 32'h00c5a533, OP_SLT, "x10", "x11", "x12", "-", 32'h0, 0);
      dcase("sltu x13, x0, x14", 32'h00e036b3, OP_SLTU, "x13", "x0", "x14", "-", 32'h0, 0);
      dcase("xor x15, x16, x17", 32'h011847b3, OP_XOR, "x15", "x16", "x17", "-", 32'h0, 0);
      dcase("srl x18, x19, x20", 32'h0149d933, OP_SRL, "x18", "x19", "x20", "-", 32'h0, 0);
      dcase("sra x21, x22, x23", 32'h417b5ab3, OP_SRA, "x21", "x22", "x23", "-", 32'h0, 0);
      dcase("or x24, x25, x26", 32'h01acec33, OP_OR, "x24", "x25", "x26", "-", 32'h0, 0);
      dcase("and x0, x27, x28", 32'h01cdf033, OP_AND, "-", "x27", "x28", "-", 32'h0, 0);
      dcase("addiw x1, x2, -1", 32'hfff1009b, OP_ADDIW, "x1", "x2", "-", "-", 32'hffffffff, 0);
      dcase("slliw x3, x4, 31", 32'h01f2119b, OP_SLLIW, "x3", "x4", "-", "-", 32'd31, 0);
      dcase("srliw x5, x6, 0", 32'h0003529b, OP_SRLIW, "x5", "x6", "-", "-", 32'd0, 0);
      dcase("sraiw x7, x8, 17", 32'h4114539b, OP_SRAIW, "x7", "x8", "-", "-", 32'd17, 0);
      dcase("addw x9, x10, x11", 32'h00b504bb, OP_ADDW, "x9", "x10", "x11", "-", 32'h0, 0);
      dcase("subw x12, x13, x14", 32'h40e6863b, OP_SUBW, "x12", "x13", "x14", "-", 32'h0, 0);
      dcase("sllw x15, x16, x17", 32'h011817bb, OP_SLLW, "x15", "x16", "x17", "-", 32'h0, 0);
      dcase("srlw x18, x19, x20", 32'h0149d93b, OP_SRLW, "x18", "x19", "x20", "-", 32'h0, 0);
      dcase("sraw x21, x22, x23", 32'h417b5abb, OP_SRAW, "x21", "x22", "x23", "-", 32'h0, 0);

      // Fences keep inst[31:20] and ignore rd, rs1 and fm
      dcase("fence", 32'h0ff0000f, OP_FENCE, "-", "-", "-", "-", 32'h0ff, 0);
      dcase("fence r, w", 32'h0210000f, OP_FENCE, "-", "-", "-", "-", 32'h021, 0);
      dcase("fence.tso", 32'h8330000f, OP_FENCE, "-", "-", "-", "-", 32'h833, 0);
      dcase("pause", 32'h0100000f, OP_FENCE, "-", "-", "-", "-", 32'h010, 0);
      dcase("fence.i", 32'h0000100f, OP_FENCE_I, "-", "-", "-", "-", 32'h0, 0);
      dcase("fence, rd=x1 rs1=x1", 32'h0ff0808f, OP_FENCE, "-", "-", "-", "-", 32'h0ff, 0);
      dcase("fence, fm=1111", 32'hf330000f, OP_FENCE, "-", "-", "-", "-", 32'hf33, 0);
      dcase("fence.i, imm=0xabc rd=x1 rs1=x1", 32'habc0908f, OP_FENCE_I, "-", "-", "-", "-",
            32'habc, 0);

      // System
      dcase("ecall", 32'h00000073, OP_ECALL, "-", "-", "-", "-", 32'h0, 0);
      dcase("ebreak", 32'h00100073, OP_EBREAK, "-", "-", "-", "-", 32'h0, 0);
      dcase("mret", 32'h30200073, OP_MRET, "-", "-", "-", "-", 32'h0, 0);
      dcase("sret", 32'h10200073, OP_SRET, "-", "-", "-", "-", 32'h0, 0);
      dcase("wfi", 32'h10500073, OP_WFI, "-", "-", "-", "-", 32'h0, 0);
      dcase("sfence.vma x10, x11", 32'h12b50073, OP_SFENCE_VMA, "-", "x10", "x11", "-", 32'h0, 0);
      dcase("sfence.vma", 32'h12000073, OP_SFENCE_VMA, "-", "x0", "x0", "-", 32'h0, 0);

      // CSR: the immediate forms carry uimm in rs1 with rs1_valid clear
      dcase("csrrw x1, 0x300, x2", 32'h300110f3, OP_CSRRW, "x1", "x2", "-", "-", 32'h300, 0);
      dcase("csrrs x3, 0xfff, x0", 32'hfff021f3, OP_CSRRS, "x3", "x0", "-", "-", 32'hfff, 0);
      dcase("csrrc x0, 0x7c0, x4", 32'h7c023073, OP_CSRRC, "-", "x4", "-", "-", 32'h7c0, 0);
      dcase("csrrwi x5, 0x001, 31", 32'h001fd2f3, OP_CSRRWI, "x5", "u31", "-", "-", 32'h001, 0);
      dcase("csrrsi x6, 0xc00, 0", 32'hc0006373, OP_CSRRSI, "x6", "u0", "-", "-", 32'hc00, 0);
      dcase("csrrci x0, 0x340, 5", 32'h3402f073, OP_CSRRCI, "-", "u5", "-", "-", 32'h340, 0);

      // Illegal integer and system encodings
      icase("all zero", 32'h00000000);
      icase("all ones", 32'hffffffff);
      icase("48-bit prefix", 32'h0000001f);
      icase("64-bit prefix", 32'h0000003f);
      icase("custom-0", 32'h0000000b);
      icase("OP-V", 32'h00000057);
      icase("slli x1, x2, 0 with inst[26] set", 32'h04011093);
      icase("srai x1, x2, 0 with inst[26] set", 32'h44015093);
      icase("slliw x1, x2, 0 with shamt[5] set", 32'h0201109b);
      icase("srliw x1, x2, 0 with shamt[5] set", 32'h0201509b);
      icase("sraiw x1, x2, 0 with shamt[5] set", 32'h4201509b);
      icase("add x1, x2, x3 with funct7 0x02", 32'h043100b3);
      icase("OP-32 funct7 0x01 funct3 1", 32'h023110bb);
      icase("load funct3 7", 32'h00017083);
      icase("store funct3 4", 32'h00314023);
      icase("branch funct3 2", 32'h00002063);
      icase("jalr funct3 1", 32'h000010e7);
      icase("MISC-MEM funct3 2", 32'h0000200f);
      icase("ecall rd=x1", 32'h000000f3);
      icase("ecall rs1=x1", 32'h00008073);
      icase("ebreak rd=x1", 32'h001000f3);
      icase("mret rs1=x1", 32'h30208073);
      icase("sret rd=x1", 32'h102000f3);
      icase("wfi rs1=x1", 32'h10508073);
      icase("uret", 32'h00200073);
      icase("sfence.vma rd=x1", 32'h120000f3);
      icase("hfence.vvma", 32'h22000073);
      icase("SYSTEM funct3 4", 32'h00004073);
    endfunction

    // M and A
    static function void cases_ma();
      dcase("mul x1, x2, x3", 32'h023100b3, OP_MUL, "x1", "x2", "x3", "-", 0, 0);
      dcase("mulh x4, x5, x6", 32'h02629233, OP_MULH, "x4", "x5", "x6", "-", 0, 0);
      dcase("mulhsu x7, x8, x9", 32'h029423b3, OP_MULHSU, "x7", "x8", "x9", "-", 0, 0);
      dcase("mulhu x10, x11, x12", 32'h02c5b533, OP_MULHU, "x10", "x11", "x12", "-", 0, 0);
      dcase("div x13, x14, x15", 32'h02f746b3, OP_DIV, "x13", "x14", "x15", "-", 0, 0);
      dcase("divu x16, x17, x18", 32'h0328d833, OP_DIVU, "x16", "x17", "x18", "-", 0, 0);
      dcase("rem x19, x20, x21", 32'h035a69b3, OP_REM, "x19", "x20", "x21", "-", 0, 0);
      dcase("remu x22, x23, x24", 32'h038bfb33, OP_REMU, "x22", "x23", "x24", "-", 0, 0);
      dcase("mulw x25, x26, x27", 32'h03bd0cbb, OP_MULW, "x25", "x26", "x27", "-", 0, 0);
      dcase("divw x28, x29, x30", 32'h03eece3b, OP_DIVW, "x28", "x29", "x30", "-", 0, 0);
      dcase("divuw x31, x1, x2", 32'h0220dfbb, OP_DIVUW, "x31", "x1", "x2", "-", 0, 0);
      dcase("remw x3, x4, x5", 32'h025261bb, OP_REMW, "x3", "x4", "x5", "-", 0, 0);
      dcase("remuw x0, x6, x7", 32'h0273703b, OP_REMUW, "-", "x6", "x7", "-", 0, 0);

      // Atomics: imm is {aq, rl}, LR reads rs1 only
      dcase("lr.w x1, (x2)", 32'h100120af, OP_LR_W, "x1", "x2", "-", "-", 0, 0);
      dcase("lr.w.aqrl x3, (x4)", 32'h160221af, OP_LR_W, "x3", "x4", "-", "-", 3, 0);
      dcase("sc.w x5, x6, (x7)", 32'h1863a2af, OP_SC_W, "x5", "x7", "x6", "-", 0, 0);
      dcase("sc.w.rl x8, x9, (x10)", 32'h1a95242f, OP_SC_W, "x8", "x10", "x9", "-", 1, 0);
      dcase("amoswap.w.aq x1, x2, (x3)", 32'h0c21a0af, OP_AMOSWAP_W, "x1", "x3", "x2", "-", 2, 0);
      dcase("amoadd.w x4, x5, (x6)", 32'h0053222f, OP_AMOADD_W, "x4", "x6", "x5", "-", 0, 0);
      dcase("amoxor.w x7, x8, (x9)", 32'h2084a3af, OP_AMOXOR_W, "x7", "x9", "x8", "-", 0, 0);
      dcase("amoand.w x10, x11, (x12)", 32'h60b6252f, OP_AMOAND_W, "x10", "x12", "x11", "-", 0, 0);
      dcase("amoor.w x13, x14, (x15)", 32'h40e7a6af, OP_AMOOR_W, "x13", "x15", "x14", "-", 0, 0);
      dcase("amomin.w x16, x17, (x18)", 32'h8119282f, OP_AMOMIN_W, "x16", "x18", "x17", "-", 0, 0);
      dcase("amomax.w x19, x20, (x21)", 32'ha14aa9af, OP_AMOMAX_W, "x19", "x21", "x20", "-", 0, 0);
      dcase("amominu.w x22, x23, (x24)", 32'hc17c2b2f, OP_AMOMINU_W, "x22", "x24", "x23", "-", 0,
            0);
      dcase("amomaxu.w.aqrl x0, x25, (x26)", 32'he79d202f, OP_AMOMAXU_W, "-", "x26", "x25", "-", 3,
            0);
      dcase("lr.d.aq x1, (x2)", 32'h140130af, OP_LR_D, "x1", "x2", "-", "-", 2, 0);
      dcase("sc.d x3, x4, (x5)", 32'h1842b1af, OP_SC_D, "x3", "x5", "x4", "-", 0, 0);
      dcase("amoswap.d x6, x7, (x8)", 32'h0874332f, OP_AMOSWAP_D, "x6", "x8", "x7", "-", 0, 0);
      dcase("amoadd.d.rl x9, x10, (x11)", 32'h02a5b4af, OP_AMOADD_D, "x9", "x11", "x10", "-", 1, 0);
      dcase("amoxor.d x12, x13, (x14)", 32'h20d7362f, OP_AMOXOR_D, "x12", "x14", "x13", "-", 0, 0);
      dcase("amoand.d x15, x16, (x17)", 32'h6108b7af, OP_AMOAND_D, "x15", "x17", "x16", "-", 0, 0);
      dcase("amoor.d x18, x19, (x20)", 32'h413a392f, OP_AMOOR_D, "x18", "x20", "x19", "-", 0, 0);
      dcase("amomin.d x21, x22, (x23)", 32'h816bbaaf, OP_AMOMIN_D, "x21", "x23", "x22", "-", 0, 0);
      dcase("amomax.d x24, x25, (x26)", 32'ha19d3c2f, OP_AMOMAX_D, "x24", "x26", "x25", "-", 0, 0);
      dcase("amominu.d x27, x28, (x29)", 32'hc1cebdaf, OP_AMOMINU_D, "x27", "x29", "x28", "-", 0,
            0);
      dcase("amomaxu.d x30, x31, (x1)", 32'he1f0bf2f, OP_AMOMAXU_D, "x30", "x1", "x31", "-", 0, 0);

      icase("lr.w x1, (x2) with rs2=x3", 32'h103120af);
      icase("lr.d x1, (x2) with rs2=x1", 32'h101130af);
      icase("amoadd funct3 0", 32'h003100af);
      icase("AMO funct5 00101", 32'h283120af);
    endfunction

    // F and D
    static function void cases_fp();
      dcase("flw f1, -4(x2)", 32'hffc12087, OP_FLW, "f1", "x2", "-", "-", 32'hfffffffc, 0);
      dcase("flw f0, 0(x0)", 32'h00002007, OP_FLW, "f0", "x0", "-", "-", 32'h0, 0);
      dcase("fsw f3, 8(x4)", 32'h00322427, OP_FSW, "-", "x4", "f3", "-", 32'h8, 0);
      dcase("fmadd.s f1, f2, f3, f4, rne", 32'h203100c3, OP_FMADD_S, "f1", "f2", "f3", "f4", 0, 0);
      dcase("fmsub.s f5, f6, f7, f8, rtz", 32'h407312c7, OP_FMSUB_S, "f5", "f6", "f7", "f8", 0, 1);
      dcase("fnmsub.s f9, f10, f11, f12, rdn", 32'h60b524cb, OP_FNMSUB_S, "f9", "f10", "f11", "f12",
            0, 2);
      dcase("fnmadd.s f13, f14, f15, f31, rup", 32'hf8f736cf, OP_FNMADD_S, "f13", "f14", "f15",
            "f31", 0, 3);
      dcase("fadd.s f1, f2, f3, rmm", 32'h003140d3, OP_FADD_S, "f1", "f2", "f3", "-", 0, 4);
      dcase("fsub.s f4, f5, f6, dyn", 32'h0862f253, OP_FSUB_S, "f4", "f5", "f6", "-", 0, 7);
      dcase("fmul.s f7, f8, f9, rne", 32'h109403d3, OP_FMUL_S, "f7", "f8", "f9", "-", 0, 0);
      dcase("fdiv.s f10, f11, f12, rtz", 32'h18c59553, OP_FDIV_S, "f10", "f11", "f12", "-", 0, 1);
      dcase("fsqrt.s f13, f14, rdn", 32'h580726d3, OP_FSQRT_S, "f13", "f14", "-", "-", 0, 2);
      dcase("fsgnj.s f1, f2, f3", 32'h203100d3, OP_FSGNJ_S, "f1", "f2", "f3", "-", 0, 0);
      dcase("fsgnjn.s f4, f5, f6", 32'h20629253, OP_FSGNJN_S, "f4", "f5", "f6", "-", 0, 0);
      dcase("fsgnjx.s f7, f8, f9", 32'h209423d3, OP_FSGNJX_S, "f7", "f8", "f9", "-", 0, 0);
      dcase("fmin.s f10, f11, f12", 32'h28c58553, OP_FMIN_S, "f10", "f11", "f12", "-", 0, 0);
      dcase("fmax.s f13, f14, f15", 32'h28f716d3, OP_FMAX_S, "f13", "f14", "f15", "-", 0, 0);
      dcase("fcvt.w.s x1, f2, rtz", 32'hc00110d3, OP_FCVT_W_S, "x1", "f2", "-", "-", 0, 1);
      dcase("fcvt.wu.s x0, f3", 32'hc011f053, OP_FCVT_WU_S, "-", "f3", "-", "-", 0, 7);
      dcase("fmv.x.w x4, f5", 32'he0028253, OP_FMV_X_W, "x4", "f5", "-", "-", 0, 0);
      dcase("feq.s x6, f7, f8", 32'ha083a353, OP_FEQ_S, "x6", "f7", "f8", "-", 0, 0);
      dcase("flt.s x9, f10, f11", 32'ha0b514d3, OP_FLT_S, "x9", "f10", "f11", "-", 0, 0);
      dcase("fle.s x12, f13, f14", 32'ha0e68653, OP_FLE_S, "x12", "f13", "f14", "-", 0, 0);
      dcase("fclass.s x15, f16", 32'he00817d3, OP_FCLASS_S, "x15", "f16", "-", "-", 0, 0);
      dcase("fcvt.s.w f1, x2, rne", 32'hd00100d3, OP_FCVT_S_W, "f1", "x2", "-", "-", 0, 0);
      dcase("fcvt.s.wu f3, x4, rup", 32'hd01231d3, OP_FCVT_S_WU, "f3", "x4", "-", "-", 0, 3);
      dcase("fmv.w.x f5, x0", 32'hf00002d3, OP_FMV_W_X, "f5", "x0", "-", "-", 0, 0);
      dcase("fcvt.l.s x7, f8, rmm", 32'hc02443d3, OP_FCVT_L_S, "x7", "f8", "-", "-", 0, 4);
      dcase("fcvt.lu.s x9, f10, dyn", 32'hc03574d3, OP_FCVT_LU_S, "x9", "f10", "-", "-", 0, 7);
      dcase("fcvt.s.l f11, x12, rtz", 32'hd02615d3, OP_FCVT_S_L, "f11", "x12", "-", "-", 0, 1);
      dcase("fcvt.s.lu f13, x14, rdn", 32'hd03726d3, OP_FCVT_S_LU, "f13", "x14", "-", "-", 0, 2);

      dcase("fld f1, 2040(x2)", 32'h7f813087, OP_FLD, "f1", "x2", "-", "-", 32'h7f8, 0);
      dcase("fsd f3, -8(x4)", 32'hfe323c27, OP_FSD, "-", "x4", "f3", "-", 32'hfffffff8, 0);
      dcase("fmadd.d f1, f2, f3, f4, dyn", 32'h223170c3, OP_FMADD_D, "f1", "f2", "f3", "f4", 0, 7);
      dcase("fmsub.d f5, f6, f7, f8, rne", 32'h427302c7, OP_FMSUB_D, "f5", "f6", "f7", "f8", 0, 0);
      dcase("fnmsub.d f9, f10, f11, f12, rmm", 32'h62b544cb, OP_FNMSUB_D, "f9", "f10", "f11", "f12",
            0, 4);
      dcase("fnmadd.d f0, f14, f15, f16, rtz", 32'h82f7104f, OP_FNMADD_D, "f0", "f14", "f15", "f16",
            0, 1);
      dcase("fadd.d f1, f2, f3, rne", 32'h023100d3, OP_FADD_D, "f1", "f2", "f3", "-", 0, 0);
      dcase("fsub.d f4, f5, f6, rup", 32'h0a62b253, OP_FSUB_D, "f4", "f5", "f6", "-", 0, 3);
      dcase("fmul.d f7, f8, f9, dyn", 32'h129473d3, OP_FMUL_D, "f7", "f8", "f9", "-", 0, 7);
      dcase("fdiv.d f10, f11, f12, rdn", 32'h1ac5a553, OP_FDIV_D, "f10", "f11", "f12", "-", 0, 2);
      dcase("fsqrt.d f13, f14, rmm", 32'h5a0746d3, OP_FSQRT_D, "f13", "f14", "-", "-", 0, 4);
      dcase("fsgnj.d f1, f2, f3", 32'h223100d3, OP_FSGNJ_D, "f1", "f2", "f3", "-", 0, 0);
      dcase("fsgnjn.d f4, f5, f6", 32'h22629253, OP_FSGNJN_D, "f4", "f5", "f6", "-", 0, 0);
      dcase("fsgnjx.d f7, f8, f9", 32'h229423d3, OP_FSGNJX_D, "f7", "f8", "f9", "-", 0, 0);
      dcase("fmin.d f10, f11, f12", 32'h2ac58553, OP_FMIN_D, "f10", "f11", "f12", "-", 0, 0);
      dcase("fmax.d f13, f14, f15", 32'h2af716d3, OP_FMAX_D, "f13", "f14", "f15", "-", 0, 0);
      dcase("fcvt.s.d f1, f2, rtz", 32'h401110d3, OP_FCVT_S_D, "f1", "f2", "-", "-", 0, 1);
      dcase("fcvt.d.s f3, f4", 32'h420201d3, OP_FCVT_D_S, "f3", "f4", "-", "-", 0, 0);
      dcase("feq.d x5, f6, f7", 32'ha27322d3, OP_FEQ_D, "x5", "f6", "f7", "-", 0, 0);
      dcase("flt.d x8, f9, f10", 32'ha2a49453, OP_FLT_D, "x8", "f9", "f10", "-", 0, 0);
      dcase("fle.d x0, f11, f12", 32'ha2c58053, OP_FLE_D, "-", "f11", "f12", "-", 0, 0);
      dcase("fclass.d x13, f14", 32'he20716d3, OP_FCLASS_D, "x13", "f14", "-", "-", 0, 0);
      dcase("fcvt.w.d x1, f2, rne", 32'hc20100d3, OP_FCVT_W_D, "x1", "f2", "-", "-", 0, 0);
      dcase("fcvt.wu.d x3, f4, rup", 32'hc21231d3, OP_FCVT_WU_D, "x3", "f4", "-", "-", 0, 3);
      dcase("fcvt.d.w f5, x6", 32'hd20302d3, OP_FCVT_D_W, "f5", "x6", "-", "-", 0, 0);
      dcase("fcvt.d.wu f7, x8", 32'hd21403d3, OP_FCVT_D_WU, "f7", "x8", "-", "-", 0, 0);
      dcase("fcvt.l.d x9, f10, rtz", 32'hc22514d3, OP_FCVT_L_D, "x9", "f10", "-", "-", 0, 1);
      dcase("fcvt.lu.d x11, f12, rdn", 32'hc23625d3, OP_FCVT_LU_D, "x11", "f12", "-", "-", 0, 2);
      dcase("fmv.x.d x13, f14", 32'he20706d3, OP_FMV_X_D, "x13", "f14", "-", "-", 0, 0);
      dcase("fcvt.d.l f15, x16, rmm", 32'hd22847d3, OP_FCVT_D_L, "f15", "x16", "-", "-", 0, 4);
      dcase("fcvt.d.lu f17, x18, dyn", 32'hd23978d3, OP_FCVT_D_LU, "f17", "x18", "-", "-", 0, 7);
      dcase("fmv.d.x f19, x20", 32'hf20a09d3, OP_FMV_D_X, "f19", "x20", "-", "-", 0, 0);

      // Rounding mode 7 is legal at decode, 5 and 6 are not
      dcase("fadd.s f1, f2, f3 rm=7", 32'h003170d3, OP_FADD_S, "f1", "f2", "f3", "-", 0, 7);
      icase("fadd.s f1, f2, f3 rm=5", 32'h003150d3);
      icase("fadd.s f1, f2, f3 rm=6", 32'h003160d3);
      icase("fmadd.d f1, f2, f3, f4 rm=6", 32'h223160c3);
      icase("fcvt.w.s x1, f2 rm=5", 32'hc00150d3);
      icase("fsqrt.d f1, f2 rm=5", 32'h5a0150d3);

      // Fixed rs2 and funct3 fields
      dcase("fsqrt.s f1, f2 rs2=0", 32'h580100d3, OP_FSQRT_S, "f1", "f2", "-", "-", 0, 0);
      icase("fsqrt.s f1, f2 rs2=1", 32'h581100d3);
      icase("fcvt.w.s x1, f2 rs2=4", 32'hc04100d3);
      icase("fcvt.s.d with rs2=0", 32'h400100d3);
      icase("fcvt.d.s with rs2=1", 32'h421100d3);
      icase("fcvt.s.q", 32'h403100d3);
      icase("fmv.x.w funct3 2", 32'he00120d3);
      icase("fmv.x.w rs2=1", 32'he01100d3);
      icase("fclass.s rs2=1", 32'he01110d3);
      icase("fmv.w.x rs2=2", 32'hf02000d3);
      icase("fsgnj.s funct3 3", 32'h203130d3);
      icase("fmin.s funct3 2", 32'h283120d3);
      icase("feq.s funct3 3", 32'ha03130d3);

      // Half and quad formats are not covered
      icase("fmadd.h", 32'h243100c3);
      icase("fmadd.q", 32'h263100c3);
      icase("fadd.h", 32'h043100d3);
      icase("fadd.q", 32'h063100d3);
      icase("flh", 32'h00011087);
      icase("flq", 32'h00014087);
    endfunction

    // RV64C, expanded and decoded
    static function void cases_rvc();
      ccase("c.addi4spn x8, x2, 4", 16'h0040, OP_ADDI, "x8", "x2", "-", "-", 32'd4, 0);
      ccase("c.addi4spn x15, x2, 1020", 16'h1ffc, OP_ADDI, "x15", "x2", "-", "-", 32'd1020, 0);
      ccase("c.fld f8, 8(x9)", 16'h2480, OP_FLD, "f8", "x9", "-", "-", 32'd8, 0);
      ccase("c.lw x10, 124(x11)", 16'h5de8, OP_LW, "x10", "x11", "-", "-", 32'd124, 0);
      ccase("c.ld x12, 248(x13)", 16'h7ef0, OP_LD, "x12", "x13", "-", "-", 32'd248, 0);
      ccase("c.fsd f14, 0(x15)", 16'ha398, OP_FSD, "-", "x15", "f14", "-", 32'd0, 0);
      ccase("c.sw x8, 64(x9)", 16'hc0a0, OP_SW, "-", "x9", "x8", "-", 32'd64, 0);
      ccase("c.sd x10, 8(x11)", 16'he588, OP_SD, "-", "x11", "x10", "-", 32'd8, 0);
      ccase("c.nop", 16'h0001, OP_ADDI, "-", "x0", "-", "-", 32'd0, 0);
      ccase("c.addi x1, -32", 16'h1081, OP_ADDI, "x1", "x1", "-", "-", 32'hffffffe0, 0);
      ccase("c.addiw x2, 31", 16'h217d, OP_ADDIW, "x2", "x2", "-", "-", 32'd31, 0);
      ccase("c.addiw x3, 0", 16'h2181, OP_ADDIW, "x3", "x3", "-", "-", 32'd0, 0);
      ccase("c.li x4, -1", 16'h527d, OP_ADDI, "x4", "x0", "-", "-", 32'hffffffff, 0);
      ccase("c.addi16sp x2, -512", 16'h7101, OP_ADDI, "x2", "x2", "-", "-", 32'hfffffe00, 0);
      ccase("c.addi16sp x2, 496", 16'h617d, OP_ADDI, "x2", "x2", "-", "-", 32'd496, 0);
      ccase("c.lui x5, 0x1f", 16'h62fd, OP_LUI, "x5", "-", "-", "-", 32'h0001f000, 0);
      ccase("c.lui x6, 0xfffe0", 16'h7301, OP_LUI, "x6", "-", "-", "-", 32'hfffe0000, 0);
      ccase("c.srli x8, 1", 16'h8005, OP_SRLI, "x8", "x8", "-", "-", 32'd1, 0);
      ccase("c.srli x9, 63", 16'h90fd, OP_SRLI, "x9", "x9", "-", "-", 32'd63, 0);
      ccase("c.srai x10, 32", 16'h9501, OP_SRAI, "x10", "x10", "-", "-", 32'd32, 0);
      ccase("c.andi x11, -1", 16'h99fd, OP_ANDI, "x11", "x11", "-", "-", 32'hffffffff, 0);
      ccase("c.sub x8, x9", 16'h8c05, OP_SUB, "x8", "x8", "x9", "-", 0, 0);
      ccase("c.xor x10, x11", 16'h8d2d, OP_XOR, "x10", "x10", "x11", "-", 0, 0);
      ccase("c.or x12, x13", 16'h8e55, OP_OR, "x12", "x12", "x13", "-", 0, 0);
      ccase("c.and x14, x15", 16'h8f7d, OP_AND, "x14", "x14", "x15", "-", 0, 0);
      ccase("c.subw x8, x15", 16'h9c1d, OP_SUBW, "x8", "x8", "x15", "-", 0, 0);
      ccase("c.addw x9, x14", 16'h9cb9, OP_ADDW, "x9", "x9", "x14", "-", 0, 0);
      ccase("c.j .+2046", 16'haffd, OP_JAL, "-", "-", "-", "-", 32'h7fe, 0);
      ccase("c.j .-2048", 16'hb001, OP_JAL, "-", "-", "-", "-", 32'hfffff800, 0);
      ccase("c.beqz x8, .+254", 16'hcc7d, OP_BEQ, "-", "x8", "x0", "-", 32'd254, 0);
      ccase("c.bnez x15, .-256", 16'hf381, OP_BNE, "-", "x15", "x0", "-", 32'hffffff00, 0);
      ccase("c.slli x1, 63", 16'h10fe, OP_SLLI, "x1", "x1", "-", "-", 32'd63, 0);
      ccase("c.fldsp f0, 504(x2)", 16'h307e, OP_FLD, "f0", "x2", "-", "-", 32'd504, 0);
      ccase("c.lwsp x1, 252(x2)", 16'h50fe, OP_LW, "x1", "x2", "-", "-", 32'd252, 0);
      ccase("c.ldsp x31, 0(x2)", 16'h6f82, OP_LD, "x31", "x2", "-", "-", 32'd0, 0);
      ccase("c.jr x1", 16'h8082, OP_JALR, "-", "x1", "-", "-", 32'd0, 0);
      ccase("c.mv x10, x11", 16'h852e, OP_ADD, "x10", "x0", "x11", "-", 0, 0);
      ccase("c.ebreak", 16'h9002, OP_EBREAK, "-", "-", "-", "-", 0, 0);
      ccase("c.jalr x5", 16'h9282, OP_JALR, "x1", "x5", "-", "-", 32'd0, 0);
      ccase("c.add x6, x7", 16'h931e, OP_ADD, "x6", "x6", "x7", "-", 0, 0);
      ccase("c.fsdsp f31, 504(x2)", 16'hbffe, OP_FSD, "-", "x2", "f31", "-", 32'd504, 0);
      ccase("c.swsp x0, 0(x2)", 16'hc002, OP_SW, "-", "x2", "x0", "-", 32'd0, 0);
      ccase("c.sdsp x9, 8(x2)", 16'he426, OP_SD, "-", "x2", "x9", "-", 32'd8, 0);

      // HINTs decode as their expansion
      ccase("c.addi x0, 1 (hint)", 16'h0005, OP_ADDI, "-", "x0", "-", "-", 32'd1, 0);
      ccase("c.addi x5, 0 (hint)", 16'h0281, OP_ADDI, "x5", "x5", "-", "-", 32'd0, 0);
      ccase("c.li x0, 5 (hint)", 16'h4015, OP_ADDI, "-", "x0", "-", "-", 32'd5, 0);
      ccase("c.lui x0, 1 (hint)", 16'h6005, OP_LUI, "-", "-", "-", "-", 32'h1000, 0);
      ccase("c.mv x0, x5 (hint)", 16'h8016, OP_ADD, "-", "x0", "x5", "-", 0, 0);
      ccase("c.add x0, x5 (hint)", 16'h9016, OP_ADD, "-", "x0", "x5", "-", 0, 0);
      ccase("c.slli x0, 1 (hint)", 16'h0006, OP_SLLI, "-", "x0", "-", "-", 32'd1, 0);
      ccase("c.slli x5, 0 (hint)", 16'h0282, OP_SLLI, "x5", "x5", "-", "-", 32'd0, 0);
      ccase("c.srli x8, 0 (hint)", 16'h8001, OP_SRLI, "x8", "x8", "-", "-", 32'd0, 0);
      ccase("c.srai x8, 0 (hint)", 16'h8401, OP_SRAI, "x8", "x8", "-", "-", 32'd0, 0);

      // Reserved encodings
      iccase("all-zero halfword", 16'h0000);
      iccase("c.addi4spn zero immediate, rd=x9", 16'h0004);
      iccase("quadrant 0 funct3 100", 16'h8000);
      iccase("quadrant 0 funct3 100, other bits set", 16'h9ffc);
      iccase("c.addiw rd=x0", 16'h2005);
      iccase("c.addi16sp zero immediate", 16'h6101);
      iccase("c.lui x5 zero immediate", 16'h6281);
      iccase("c.lui x0 zero immediate", 16'h6001);
      iccase("c.lwsp rd=x0", 16'h4002);
      iccase("c.ldsp rd=x0", 16'h6002);
      iccase("c.jr rs1=x0", 16'h8002);
      iccase("quadrant 1 funct6 100111 funct2 10", 16'h9c41);
      iccase("quadrant 1 funct6 100111 funct2 11", 16'h9c61);
    endfunction

    static function int run_directed();
      directed_checked = 0;
      directed_failed  = 0;
      directed_words.delete();
      cases_base();
      cases_ma();
      cases_fp();
      cases_rvc();
      $display("directed decode: %0d cases, %0d failed", directed_checked, directed_failed);
      return int'(directed_failed);
    endfunction

    // Fetch-block checker self-test
    static function lth_uop_t uop(logic [63:0] start, int idx, int offset, bit rvc,
                                  bit end_of_block, bit taken, logic [63:0] target);
      lth_uop_t u;
      u = '0;
      u.pc = start + 64'(offset);
      u.ftq_idx = FTQ_IDX_W'(idx);
      u.offset = BLOCK_OFFSET_W'(offset);
      u.rvc = rvc;
      u.end_of_block = end_of_block;
      u.pred_taken = taken;
      u.pred_next_pc = taken ? target : u.pc + (rvc ? 64'd2 : 64'd4);
      return u;
    endfunction

    static function int expect_clean(ref_block_checker blocks, string name);
      string text;
      text = blocks.error();
      if (text != "") begin
        $display("MISMATCH block checker, legal stream %s flagged:\n%s", name, text);
        return 1;
      end
      return 0;
    endfunction

    static function int expect_flag(ref_block_checker blocks, string name, string needle);
      string text;
      text = blocks.error();
      for (int i = 0; i + needle.len() <= text.len(); i++) begin
        if (text.substr(i, i + needle.len() - 1) == needle) begin
          return 0;
        end
      end
      $display("MISMATCH block checker, %s: expected a violation containing \"%s\", seen \"%s\"",
               name, needle, text);
      return 1;
    endfunction

    static function int run_block_selftest();
      ref_block_checker blocks;
      int failed;
      int streams;
      int idx;
      logic [63:0] pc;
      failed  = 0;
      streams = 0;

      // Legal stream
      blocks  = new();
      for (int i = 0; i < 8; i++) begin
        blocks.push(uop(64'h8000_0010, 3, 2 * i, 1'b1, i == 7, 1'b0, '0));
      end
      blocks.push(uop(64'h8000_0020, 4, 0, 1'b0, 1'b0, 1'b0, '0));
      blocks.push(uop(64'h8000_0020, 4, 4, 1'b0, 1'b0, 1'b0, '0));
      blocks.push(uop(64'h8000_0020, 4, 8, 1'b0, 1'b1, 1'b1, 64'h8000_0040));
      for (int i = 0; i < 8; i++) begin
        blocks.push(uop(64'h8000_0040, 5, 4 * i, 1'b0, i == 7, 1'b0, '0));
      end
      streams++;
      failed += expect_clean(blocks, "full blocks");

      // Mispredict cuts entry 6 after offset 4
      blocks.push(uop(64'h8000_0060, 6, 0, 1'b0, 1'b0, 1'b0, '0));
      blocks.push(uop(64'h8000_0060, 6, 4, 1'b0, 1'b0, 1'b0, '0));
      blocks.push(uop(64'h8000_0060, 6, 8, 1'b0, 1'b0, 1'b0, '0));
      blocks.squash(6, 8);
      blocks.push(uop(64'h9000_0000, 7, 0, 1'b1, 1'b1, 1'b0, '0));

      // Exception on the first instruction drops entry 8, which is reused
      blocks.push(uop(64'h9000_0002, 8, 0, 1'b0, 1'b0, 1'b0, '0));
      blocks.squash(8, 0);
      blocks.push(uop(64'ha000_0000, 8, 0, 1'b0, 1'b0, 1'b0, '0));
      blocks.push(uop(64'ha000_0000, 8, 4, 1'b0, 1'b1, 1'b0, '0));
      blocks.push(uop(64'ha000_0008, 9, 0, 1'b0, 1'b1, 1'b0, '0));

      // Refetch at offset 4 of entry 10, resumed in the same entry
      blocks.push(uop(64'ha000_000c, 10, 0, 1'b0, 1'b0, 1'b0, '0));
      blocks.push(uop(64'ha000_000c, 10, 4, 1'b0, 1'b0, 1'b0, '0));
      blocks.squash(10, 4);
      blocks.push(uop(64'ha000_000c, 10, 4, 1'b0, 1'b0, 1'b0, '0));
      blocks.push(uop(64'ha000_000c, 10, 8, 1'b0, 1'b1, 1'b0, '0));
      streams++;
      failed += expect_clean(blocks, "squashes");

      // Eight-instruction blocks with a compressed one inside, through an index wrap
      pc  = 64'ha000_0018;
      idx = 11;
      for (int i = 0; i < 40; i++) begin
        blocks.push(uop(pc, idx, 0, 1'b0, 1'b0, 1'b0, '0));
        blocks.push(uop(pc, idx, 4, 1'b0, 1'b0, 1'b0, '0));
        blocks.push(uop(pc, idx, 8, 1'b1, 1'b0, 1'b0, '0));
        blocks.push(uop(pc, idx, 10, 1'b0, 1'b0, 1'b0, '0));
        blocks.push(uop(pc, idx, 14, 1'b0, 1'b0, 1'b0, '0));
        blocks.push(uop(pc, idx, 18, 1'b0, 1'b0, 1'b0, '0));
        blocks.push(uop(pc, idx, 22, 1'b0, 1'b0, 1'b0, '0));
        blocks.push(uop(pc, idx, 26, 1'b0, 1'b1, 1'b0, '0));
        pc += 64'd30;
        idx = (idx + 1) % FTQ_DEPTH;
      end
      streams++;
      failed += expect_clean(blocks, "index wrap");

      // Two conditional branches, then a third one opens the next block
      blocks = new();
      for (int i = 0; i < 3; i++) begin
        lth_uop_t u;
        u = uop(64'h2000, 1, 4 * i, 1'b0, i == 2, 1'b0, '0);
        u.dec.op = (i == 1) ? OP_ADDI : OP_BNE;
        blocks.push(u);
      end
      for (int i = 0; i < 2; i++) begin
        lth_uop_t u;
        u = uop(64'h200c, 2, 4 * i, 1'b0, i == 1, 1'b0, '0);
        u.dec.op = OP_BLT;
        blocks.push(u);
      end
      streams++;
      failed += expect_clean(blocks, "two conditional branches a block");

      // Violations, each on a fresh checker
      blocks = new();
      for (int i = 0; i < 9; i++) begin
        blocks.push(uop(64'h1000, 0, 2 * i, 1'b1, i == 8, 1'b0, '0));
      end
      streams++;
      failed += expect_flag(blocks, "nine instructions", "more than 8");

      blocks = new();
      blocks.push(uop(64'h1000, 0, 0, 1'b1, 1'b0, 1'b0, '0));
      blocks.push(uop(64'h1000, 0, 3, 1'b0, 1'b1, 1'b0, '0));
      streams++;
      failed += expect_flag(blocks, "odd offset", "odd");

      blocks = new();
      blocks.push(uop(64'h1000, 0, 0, 1'b0, 1'b0, 1'b0, '0));
      blocks.push(uop(64'h1000, 0, 6, 1'b0, 1'b1, 1'b0, '0));
      streams++;
      failed += expect_flag(blocks, "gap", "not contiguous");

      blocks = new();
      blocks.push(uop(64'h1000, 0, 4, 1'b0, 1'b1, 1'b0, '0));
      streams++;
      failed += expect_flag(blocks, "fresh entry at offset 4", "not at offset 0");

      blocks = new();
      blocks.push(uop(64'h1000, 1, 0, 1'b0, 1'b0, 1'b0, '0));
      blocks.push(uop(64'h1004, 2, 0, 1'b0, 1'b1, 1'b0, '0));
      streams++;
      failed += expect_flag(blocks, "missing end_of_block", "without end_of_block");

      blocks = new();
      blocks.push(uop(64'h1000, 1, 0, 1'b0, 1'b0, 1'b1, 64'h2000));
      streams++;
      failed += expect_flag(blocks, "pred_taken mid-block", "pred_taken without");

      blocks = new();
      blocks.push(uop(64'h1000, 1, 0, 1'b0, 1'b0, 1'b0, '0));
      begin
        lth_uop_t u;
        u = uop(64'h1000, 1, 4, 1'b0, 1'b1, 1'b0, '0);
        u.pred_next_pc = 64'h1010;
        blocks.push(u);
      end
      streams++;
      failed += expect_flag(blocks, "fall-through pred_next_pc", "is not pc plus");

      blocks = new();
      blocks.push(uop(64'h1000, 1, 0, 1'b0, 1'b0, 1'b0, '0));
      blocks.push(uop(64'h1002, 1, 4, 1'b0, 1'b1, 1'b0, '0));
      streams++;
      failed += expect_flag(blocks, "pc off block start", "block start");

      blocks = new();
      blocks.push(uop(64'h1000, 1, 0, 1'b0, 1'b1, 1'b0, '0));
      blocks.push(uop(64'h1004, 3, 0, 1'b0, 1'b1, 1'b0, '0));
      streams++;
      failed += expect_flag(blocks, "skipped entry", "expected entry 2");

      blocks = new();
      blocks.push(uop(64'h1000, 1, 0, 1'b0, 1'b1, 1'b0, '0));
      blocks.push(uop(64'h1008, 2, 0, 1'b0, 1'b1, 1'b0, '0));
      streams++;
      failed += expect_flag(blocks, "next block off prediction", "previous block predicted");

      blocks = new();
      blocks.push(uop(64'h1000, 1, 32, 1'b0, 1'b1, 1'b0, '0));
      streams++;
      failed += expect_flag(blocks, "offset 32", "outside");

      blocks = new();
      for (int i = 0; i < 8; i++) begin
        blocks.push(uop(64'h1000, 1, 4 * i, 1'b0, 1'b0, 1'b0, '0));
      end
      streams++;
      failed += expect_flag(blocks, "eighth instruction without end_of_block", "last possible");

      blocks = new();
      for (int i = 0; i < 4; i++) begin
        lth_uop_t u;
        u = uop(64'h1000, 1, 4 * i, 1'b0, i == 3, 1'b0, '0);
        u.dec.op = (i == 1) ? OP_ADDI : OP_BEQ;
        blocks.push(u);
      end
      streams++;
      failed += expect_flag(blocks, "third conditional branch", "a third conditional branch");

      blocks = new();
      blocks.push(uop(64'h1000, 1, 0, 1'b0, 1'b1, 1'b0, '0));
      blocks.squash(5, 0);
      streams++;
      failed += expect_flag(blocks, "squash of an unknown entry", "holds no micro-op");

      blocks = new();
      blocks.push(uop(64'h1000, 1, 0, 1'b0, 1'b0, 1'b0, '0));
      blocks.push(uop(64'h1000, 1, 4, 1'b0, 1'b0, 1'b0, '0));
      blocks.squash(1, 4);
      blocks.push(uop(64'h1000, 1, 8, 1'b0, 1'b1, 1'b0, '0));
      streams++;
      failed += expect_flag(blocks, "resume past the cut", "not at offset 0");

      blocks = new();
      blocks.allow_resume = 1'b0;
      blocks.push(uop(64'h1000, 1, 0, 1'b0, 1'b0, 1'b0, '0));
      blocks.squash(1, 4);
      blocks.push(uop(64'h1000, 1, 4, 1'b0, 1'b1, 1'b0, '0));
      streams++;
      failed += expect_flag(blocks, "resume with allow_resume clear", "not at offset 0");

      $display("block checker self-test: %0d streams, %0d failed", streams, failed);
      return failed;
    endfunction
  endclass

  function automatic int run_directed();
    return refcheck_cases::run_directed();
  endfunction

  function automatic int run_block_selftest();
    return refcheck_cases::run_block_selftest();
  endfunction

endpackage
