// Reference model for the predecode testbench: program memory, the RV64C
// expansion and the fetch block rule, written from the ISA manual and the
// unit contract without reference to the RTL
package lth_predecode_ref_pkg;
  import lth_pkg::*;

  //--------------------------------------------------------------------------
  // Program memory: a fixed pattern of halfwords repeated over the address
  // space, so every address has a defined instruction stream

  localparam int unsigned MEM_HALFWORDS = 16384;

  bit [15:0] mem_half[MEM_HALFWORDS];

  function automatic bit [15:0] mem_read(logic [VA_W-1:0] va);
    return mem_half[int'((va>>1)%VA_W'(MEM_HALFWORDS))];
  endfunction

  //--------------------------------------------------------------------------
  // Base encodings

  function automatic bit [31:0] enc_r(bit [6:0] funct7, int rs2, int rs1, bit [2:0] funct3, int rd,
                                      bit [6:0] opcode);
    return {funct7, 5'(rs2), 5'(rs1), funct3, 5'(rd), opcode};
  endfunction

  function automatic bit [31:0] enc_i(int imm, int rs1, bit [2:0] funct3, int rd, bit [6:0] opcode);
    bit [11:0] v;
    v = 12'(imm);
    return {v, 5'(rs1), funct3, 5'(rd), opcode};
  endfunction

  function automatic bit [31:0] enc_s(int imm, int rs2, int rs1, bit [2:0] funct3,
                                      bit [6:0] opcode);
    bit [11:0] v;
    v = 12'(imm);
    return {v[11:5], 5'(rs2), 5'(rs1), funct3, v[4:0], opcode};
  endfunction

  function automatic bit [31:0] enc_b(int imm, int rs2, int rs1, bit [2:0] funct3,
                                      bit [6:0] opcode);
    bit [12:0] v;
    v = 13'(imm);
    return {v[12], v[10:5], 5'(rs2), 5'(rs1), funct3, v[4:1], v[11], opcode};
  endfunction

  function automatic bit [31:0] enc_u(int imm, int rd, bit [6:0] opcode);
    bit [31:0] v;
    v = 32'(imm);
    return {v[31:12], 5'(rd), opcode};
  endfunction

  function automatic bit [31:0] enc_j(int imm, int rd, bit [6:0] opcode);
    bit [20:0] v;
    v = 21'(imm);
    return {v[20], v[10:1], v[11], v[19:12], 5'(rd), opcode};
  endfunction

  //--------------------------------------------------------------------------
  // RVC immediates, gathered with the bit lists of the C chapter's format
  // figures: map[i] is the immediate bit held by instruction bit (hi - i)

  function automatic int gather(bit [15:0] c, int hi, int map[$]);
    int value;
    value = 0;
    foreach (map[i]) begin
      if (c[hi-i]) value |= (1 << map[i]);
    end
    return value;
  endfunction

  function automatic int sign_extend(int value, int width);
    if ((value & (1 << (width - 1))) != 0) return value - (1 << width);
    return value;
  endfunction

  localparam bit [6:0] OP_LOAD = 7'h03;
  localparam bit [6:0] OP_LOAD_FP = 7'h07;
  localparam bit [6:0] OP_IMM = 7'h13;
  localparam bit [6:0] OP_IMM_32 = 7'h1b;
  localparam bit [6:0] OP_STORE = 7'h23;
  localparam bit [6:0] OP_STORE_FP = 7'h27;
  localparam bit [6:0] OP_REG = 7'h33;
  localparam bit [6:0] OP_LUI_CODE = 7'h37;
  localparam bit [6:0] OP_REG_32 = 7'h3b;
  localparam bit [6:0] OP_BRANCH_CODE = 7'h63;
  localparam bit [6:0] OP_JALR_CODE = 7'h67;
  localparam bit [6:0] OP_JAL_CODE = 7'h6f;
  localparam bit [6:0] OP_SYSTEM = 7'h73;

  // Expansion of one compressed halfword per the RV64C tables
  function automatic bit [31:0] ref_expand(bit [15:0] c, output bit illegal);
    int rd, rs1, rs2, rdp, rs1p, rs2p;
    int imm;
    bit [31:0] word;
    rd = int'(c[11:7]);
    rs1 = rd;
    rs2 = int'(c[6:2]);
    rdp = 8 + int'(c[4:2]);
    rs2p = rdp;
    rs1p = 8 + int'(c[9:7]);
    illegal = 0;
    word = 0;
    case (c[1:0])
      2'b00: begin
        case (c[15:13])
          3'd0: begin  // c.addi4spn
            imm = gather(c, 12, '{5, 4, 9, 8, 7, 6, 2, 3});
            illegal = (imm == 0);
            word = enc_i(imm, 2, 3'd0, rdp, OP_IMM);
          end
          3'd1: begin  // c.fld
            imm  = gather(c, 12, '{5, 4, 3}) | gather(c, 6, '{7, 6});
            word = enc_i(imm, rs1p, 3'd3, rdp, OP_LOAD_FP);
          end
          3'd2: begin  // c.lw
            imm  = gather(c, 12, '{5, 4, 3}) | gather(c, 6, '{2, 6});
            word = enc_i(imm, rs1p, 3'd2, rdp, OP_LOAD);
          end
          3'd3: begin  // c.ld
            imm  = gather(c, 12, '{5, 4, 3}) | gather(c, 6, '{7, 6});
            word = enc_i(imm, rs1p, 3'd3, rdp, OP_LOAD);
          end
          3'd4: illegal = 1;
          3'd5: begin  // c.fsd
            imm  = gather(c, 12, '{5, 4, 3}) | gather(c, 6, '{7, 6});
            word = enc_s(imm, rs2p, rs1p, 3'd3, OP_STORE_FP);
          end
          3'd6: begin  // c.sw
            imm  = gather(c, 12, '{5, 4, 3}) | gather(c, 6, '{2, 6});
            word = enc_s(imm, rs2p, rs1p, 3'd2, OP_STORE);
          end
          default: begin  // c.sd
            imm  = gather(c, 12, '{5, 4, 3}) | gather(c, 6, '{7, 6});
            word = enc_s(imm, rs2p, rs1p, 3'd3, OP_STORE);
          end
        endcase
      end
      2'b01: begin
        imm = sign_extend(gather(c, 12, '{5}) | gather(c, 6, '{4, 3, 2, 1, 0}), 6);
        case (c[15:13])
          3'd0: word = enc_i(imm, rd, 3'd0, rd, OP_IMM);  // c.addi, c.nop
          3'd1: begin  // c.addiw
            illegal = (rd == 0);
            word = enc_i(imm, rd, 3'd0, rd, OP_IMM_32);
          end
          3'd2: word = enc_i(imm, 0, 3'd0, rd, OP_IMM);  // c.li
          3'd3: begin
            if (rd == 2) begin  // c.addi16sp
              imm = sign_extend(gather(c, 12, '{9}) | gather(c, 6, '{4, 6, 8, 7, 5}), 10);
              illegal = (imm == 0);
              word = enc_i(imm, 2, 3'd0, 2, OP_IMM);
            end else begin  // c.lui
              illegal = (imm == 0);
              word = enc_u(imm << 12, rd, OP_LUI_CODE);
            end
          end
          3'd4: begin
            case (c[11:10])
              2'd0:
              word = enc_r(7'(int'(c[12])), int'(c[6:2]), rs1p, 3'd5, rs1p, OP_IMM);  // c.srli
              2'd1:
              word =
                  enc_r(7'h20 | 7'(int'(c[12])), int'(c[6:2]), rs1p, 3'd5, rs1p, OP_IMM);  // c.srai
              2'd2: word = enc_i(imm, rs1p, 3'd7, rs1p, OP_IMM);  // c.andi
              default: begin
                case ({
                  c[12], c[6:5]
                })
                  3'b000:  word = enc_r(7'h20, rs2p, rs1p, 3'd0, rs1p, OP_REG);  // c.sub
                  3'b001:  word = enc_r(7'h00, rs2p, rs1p, 3'd4, rs1p, OP_REG);  // c.xor
                  3'b010:  word = enc_r(7'h00, rs2p, rs1p, 3'd6, rs1p, OP_REG);  // c.or
                  3'b011:  word = enc_r(7'h00, rs2p, rs1p, 3'd7, rs1p, OP_REG);  // c.and
                  3'b100:  word = enc_r(7'h20, rs2p, rs1p, 3'd0, rs1p, OP_REG_32);  // c.subw
                  3'b101:  word = enc_r(7'h00, rs2p, rs1p, 3'd0, rs1p, OP_REG_32);  // c.addw
                  default: illegal = 1;
                endcase
              end
            endcase
          end
          3'd5: begin  // c.j
            imm  = sign_extend(gather(c, 12, '{11, 4, 9, 8, 10, 6, 7, 3, 2, 1, 5}), 12);
            word = enc_j(imm, 0, OP_JAL_CODE);
          end
          default: begin  // c.beqz, c.bnez
            imm  = sign_extend(gather(c, 12, '{8, 4, 3}) | gather(c, 6, '{7, 6, 2, 1, 5}), 9);
            word = enc_b(imm, 0, rs1p, {2'b00, c[13]}, OP_BRANCH_CODE);
          end
        endcase
      end
      2'b10: begin
        case (c[15:13])
          3'd0: word = enc_r(7'(int'(c[12])), int'(c[6:2]), rd, 3'd1, rd, OP_IMM);  // c.slli
          3'd1: begin  // c.fldsp
            imm  = gather(c, 12, '{5}) | gather(c, 6, '{4, 3, 8, 7, 6});
            word = enc_i(imm, 2, 3'd3, rd, OP_LOAD_FP);
          end
          3'd2: begin  // c.lwsp
            imm = gather(c, 12, '{5}) | gather(c, 6, '{4, 3, 2, 7, 6});
            illegal = (rd == 0);
            word = enc_i(imm, 2, 3'd2, rd, OP_LOAD);
          end
          3'd3: begin  // c.ldsp
            imm = gather(c, 12, '{5}) | gather(c, 6, '{4, 3, 8, 7, 6});
            illegal = (rd == 0);
            word = enc_i(imm, 2, 3'd3, rd, OP_LOAD);
          end
          3'd4: begin
            if (!c[12]) begin
              if (rs2 == 0) begin  // c.jr
                illegal = (rs1 == 0);
                word = enc_i(0, rs1, 3'd0, 0, OP_JALR_CODE);
              end else begin  // c.mv
                word = enc_r(7'h00, rs2, 0, 3'd0, rd, OP_REG);
              end
            end else begin
              if ((rs2 == 0) && (rs1 == 0)) begin  // c.ebreak
                word = enc_i(1, 0, 3'd0, 0, OP_SYSTEM);
              end else if (rs2 == 0) begin  // c.jalr
                word = enc_i(0, rs1, 3'd0, 1, OP_JALR_CODE);
              end else begin  // c.add
                word = enc_r(7'h00, rs2, rd, 3'd0, rd, OP_REG);
              end
            end
          end
          3'd5: begin  // c.fsdsp
            imm  = gather(c, 12, '{5, 4, 3, 8, 7, 6});
            word = enc_s(imm, rs2, 2, 3'd3, OP_STORE_FP);
          end
          3'd6: begin  // c.swsp
            imm  = gather(c, 12, '{5, 4, 3, 2, 7, 6});
            word = enc_s(imm, rs2, 2, 3'd2, OP_STORE);
          end
          default: begin  // c.sdsp
            imm  = gather(c, 12, '{5, 4, 3, 8, 7, 6});
            word = enc_s(imm, rs2, 2, 3'd3, OP_STORE);
          end
        endcase
      end
      default: illegal = 1;
    endcase
    return word;
  endfunction

  //--------------------------------------------------------------------------
  // Control transfers, judged on the expanded form

  function automatic bit link_register(int r);
    return (r == 1) || (r == 5);
  endfunction

  function automatic lth_br_type_e ref_br_type(bit [31:0] word);
    int rd, rs1;
    rd  = int'(word[11:7]);
    rs1 = int'(word[19:15]);
    if (word[6:0] == OP_JAL_CODE) return link_register(rd) ? BR_CALL : BR_JAL;
    if ((word[6:0] == OP_JALR_CODE) && (word[14:12] == 0)) begin
      if (link_register(rd)) return BR_CALL_IND;
      if ((rd == 0) && link_register(rs1)) return BR_RET;
      return BR_JALR;
    end
    if ((word[6:0] == OP_BRANCH_CODE) && (word[14:12] != 2) && (word[14:12] != 3)) return BR_COND;
    return BR_NONE;
  endfunction

  function automatic int ref_direct_offset(bit [31:0] word);
    if (word[6:0] == OP_JAL_CODE) begin
      return sign_extend(int'({word[31], word[19:12], word[20], word[30:21], 1'b0}), 21);
    end
    return sign_extend(int'({word[31], word[7], word[30:25], word[11:8], 1'b0}), 13);
  endfunction

  //--------------------------------------------------------------------------
  // One fetch of a block

  typedef struct {
    int first;
    int last;
    lth_exc_e exc;
    bit [L2_BEATS-1:0] poison;
    bit installed;
    bit last_access;
  } access_t;

  // Carried from a fetch that stopped on an extension to its continuation
  typedef struct {
    int count;
    bit [BLOCK_HALFWORDS-1:0] cond_mask;
    int offset;
    bit installed;
  } held_t;

  typedef struct {
    lth_fetch_inst_t inst[$];
    bit fix_valid;
    lth_fetch_fix_t fix;
    int fix_at;
    bit info_valid;
    lth_block_info_t info;
    bit extended;
    held_t held;
    bit faulted;
  } outcome_t;

  function automatic bit beat_poisoned(logic [VA_W-1:0] va, bit [L2_BEATS-1:0] poison);
    return poison[va[5]];
  endfunction

  function automatic int find_access(access_t acc[$], int offset);
    foreach (acc[i]) begin
      if ((offset >= acc[i].first) && (offset < acc[i].last)) return i;
    end
    return -1;
  endfunction

  // Whether the instruction at a block offset is a conditional branch whose
  // first halfword can be fetched
  function automatic bit cond_at(logic [VA_W-1:0] start_va, access_t acc[$], int offset);
    int a;
    bit illegal;
    bit [15:0] low;
    bit [31:0] word;
    a = find_access(acc, offset);
    if ((a < 0) || (acc[a].exc != EXC_NONE) || beat_poisoned(start_va + VA_W'(offset),
                                                              acc[a].poison)) begin
      return 0;
    end
    low = mem_read(start_va + VA_W'(offset));
    if (low[1:0] == 2'b11) begin
      word = {16'h0, low};
    end else begin
      word = ref_expand(low, illegal);
      if (illegal) return 0;
    end
    return ref_br_type(word) == BR_COND;
  endfunction

  // Instructions of a block before an offset, as a queue rewind reports
  // them: how many, and where the conditional branches start
  function automatic held_t ref_prior(logic [VA_W-1:0] start_va, int upto);
    held_t prior;
    int offset;
    bit illegal;
    bit [15:0] low;
    bit [31:0] word;
    prior = '{count: 0, cond_mask: '0, offset: upto, installed: 1'b0};
    offset = 0;
    while (offset < upto) begin
      low = mem_read(start_va + VA_W'(offset));
      if (low[1:0] == 2'b11) begin
        word = {mem_read(start_va + VA_W'(offset + 2)), low};
      end else begin
        word = ref_expand(low, illegal);
        if (illegal) word = 32'h0000_0013;
      end
      if (ref_br_type(word) == BR_COND) prior.cond_mask[offset/2] = 1'b1;
      prior.count++;
      offset += (low[1:0] == 2'b11) ? 4 : 2;
    end
    return prior;
  endfunction

  // Instructions a fetch delivers from begin_offset, or from the held first
  // half of a block extended by the previous fetch. A fetch after a queue
  // rewind counts the instructions the rewind reports before it.
  function automatic outcome_t ref_fetch(lth_ftq_ptr_t ptr, logic [VA_W-1:0] start_va,
                                         lth_block_pred_t pred, access_t acc[$], int begin_offset,
                                         bit continued, held_t held, bit rewound = 0,
                                         held_t prior = '{0, '0, 0, 1'b0});
    outcome_t out;
    int offset, count, size, end_at, a0, a1;
    bit [BLOCK_HALFWORDS-1:0] cond_mask;
    bit installed, wide, last, illegal;
    bit [15:0] low, high;
    bit [31:0] word;
    lth_fetch_inst_t inst;
    lth_br_type_e br;
    lth_block_pred_t corrected;

    out.fix_valid = 0;
    out.info_valid = 0;
    out.extended = 0;
    out.faulted = 0;
    out.fix_at = 0;
    if (continued) begin
      offset = held.offset;
      count = held.count;
      cond_mask = held.cond_mask;
    end else if (rewound) begin
      offset = begin_offset;
      count = prior.count;
      cond_mask = prior.cond_mask;
    end else begin
      offset = begin_offset;
      count = (begin_offset == 0) ? 0 : ((begin_offset / 2 > 7) ? 7 : begin_offset / 2);
      cond_mask = 0;
    end

    forever begin
      inst = '0;
      inst.pos.ptr = ptr;
      inst.pos.offset = BLOCK_OFFSET_W'(offset);

      // First halfword
      if (continued && (offset == held.offset)) begin
        a0 = -1;
        installed = held.installed;
      end else begin
        a0 = find_access(acc, offset);
        if (a0 < 0) begin
          $error("reference: no access holds offset %0d", offset);
          return out;
        end
        installed = acc[a0].installed;
        if (acc[a0].exc != EXC_NONE) begin
          inst.exc = acc[a0].exc;
          inst.end_of_block = 1;
          inst.installed = installed;
          out.inst.push_back(inst);
          out.faulted = 1;
          out.info_valid = 1;
          out.info = '{
              ptr: ptr,
              end_offset: BLOCK_OFFSET_W'(offset + 4),
              cond_mask: cond_mask,
              last_br_type: BR_NONE,
              last_br_offset: BLOCK_OFFSET_W'(offset),
              last_br_target: '0
          };
          return out;
        end
      end
      low  = mem_read(start_va + VA_W'(offset));
      wide = (low[1:0] == 2'b11);
      size = wide ? 4 : 2;
      if ((a0 >= 0) && beat_poisoned(start_va + VA_W'(offset), acc[a0].poison)) begin
        inst.rvc = !wide;
        inst.exc = EXC_ACCESS_FAULT;
        inst.end_of_block = 1;
        inst.installed = installed;
        out.inst.push_back(inst);
        out.faulted = 1;
        out.info_valid = 1;
        out.info = '{
            ptr: ptr,
            end_offset: BLOCK_OFFSET_W'(offset + size),
            cond_mask: cond_mask,
            last_br_type: BR_NONE,
            last_br_offset: BLOCK_OFFSET_W'(offset),
            last_br_target: '0
        };
        return out;
      end

      // Second halfword
      if (wide) begin
        if (offset + 2 >= pred.end_offset) begin
          out.extended = 1;
          out.fix_valid = 1;
          out.fix_at = offset;
          out.fix.ptr = ptr;
          out.fix.old_end_offset = pred.end_offset;
          out.fix.extend = 1;
          out.fix.pred.end_offset = pred.end_offset + 2;
          out.fix.pred.taken = 0;
          out.fix.pred.br_type = BR_NONE;
          out.fix.pred.next_va = start_va + VA_W'(pred.end_offset + 2);
          out.held = '{
              count: count,
              cond_mask: cond_mask,
              offset: offset,
              installed: installed
          };
          return out;
        end
        a1 = find_access(acc, offset + 2);
        if (a1 < 0) begin
          $error("reference: no access holds offset %0d", offset + 2);
          return out;
        end
        installed = installed && acc[a1].installed;
        if ((acc[a1].exc != EXC_NONE) || beat_poisoned(
                start_va + VA_W'(offset + 2), acc[a1].poison
            )) begin
          inst.exc = (acc[a1].exc != EXC_NONE) ? acc[a1].exc : EXC_ACCESS_FAULT;
          inst.exc_second_half = 1;
          inst.end_of_block = 1;
          inst.installed = installed;
          out.inst.push_back(inst);
          out.faulted = 1;
          out.info_valid = 1;
          out.info = '{
              ptr: ptr,
              end_offset: BLOCK_OFFSET_W'(offset + 4),
              cond_mask: cond_mask,
              last_br_type: BR_NONE,
              last_br_offset: BLOCK_OFFSET_W'(offset),
              last_br_target: '0
          };
          return out;
        end
        high = mem_read(start_va + VA_W'(offset + 2));
        inst.raw = {high, low};
        inst.expanded = inst.raw;
        word = inst.raw;
      end else begin
        inst.rvc = 1;
        inst.raw = {16'h0, low};
        word = ref_expand(low, illegal);
        inst.expanded = word;
        if (illegal) begin
          inst.exc = EXC_ILLEGAL;
          word = 32'h0000_0013;
        end
      end
      inst.installed = installed;

      // Fetch block rule
      count++;
      end_at = offset + size;
      br = ref_br_type(word);
      if (br == BR_COND) cond_mask[offset/2] = 1;
      last = (word[6:0] == OP_JAL_CODE) || (count == BLOCK_MAX_INSTS) ||
          (end_at >= BLOCK_WINDOW_BYTES) || (end_at == int'(pred.end_offset));
      // A block holds at most two conditional branches
      if (!last && ($countones(cond_mask) >= 2) && cond_at(start_va, acc, end_at)) begin
        last = 1;
      end
      inst.end_of_block = last;
      out.inst.push_back(inst);
      if (last) begin
        corrected.end_offset = BLOCK_OFFSET_W'(end_at);
        corrected.br_type = br;
        if (word[6:0] == OP_JAL_CODE) begin
          corrected.taken   = 1;
          corrected.next_va = start_va + VA_W'(offset + ref_direct_offset(word));
        end else if (pred.taken && (end_at == int'(pred.end_offset)) &&
                     (br inside {BR_COND, BR_JALR, BR_CALL_IND, BR_RET})) begin
          corrected.taken   = 1;
          corrected.next_va = pred.next_va;
        end else begin
          corrected.taken   = 0;
          corrected.next_va = start_va + VA_W'(end_at);
        end
        if ((corrected.end_offset != pred.end_offset) || (corrected.taken != pred.taken) ||
            (corrected.taken && (corrected.next_va != pred.next_va))) begin
          out.fix_valid = 1;
          out.fix_at = offset;
          out.fix = '{ptr: ptr, old_end_offset: pred.end_offset, pred: corrected, extend: 0};
        end
        out.info_valid = 1;
        out.info.ptr = ptr;
        out.info.end_offset = BLOCK_OFFSET_W'(end_at);
        out.info.cond_mask = cond_mask;
        out.info.last_br_type = br;
        out.info.last_br_offset = BLOCK_OFFSET_W'(offset);
        out.info.last_br_target = (br inside {BR_COND, BR_JAL, BR_CALL}) ?
            start_va + VA_W'(offset + ref_direct_offset(word)) : '0;
        return out;
      end
      offset = end_at;
    end
  endfunction

endpackage
