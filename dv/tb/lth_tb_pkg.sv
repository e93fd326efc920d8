// Testbench state shared by the models: memory, commit trace, run control
package lth_tb_pkg;
  import lth_pkg::*;

  // Run control and error reporting
  string test_name = "top";
  longint unsigned tb_cycle = 0;
  int unsigned error_count = 0;
  int unsigned error_limit = 5;

  function automatic void tb_error(string message);
    error_count++;
    $display("ERROR @%0d: %s", tb_cycle, message);
  endfunction

  function automatic void tb_info(string message);
    $display("INFO  @%0d: %s", tb_cycle, message);
  endfunction

  // Redirect latency on an I-cache hit: the architecture's budget (one
  // more when the first instruction crosses two lines) and the limit
  localparam int unsigned REDIRECT_BUDGET = 8;
  localparam int unsigned REDIRECT_BUDGET_CROSSING = 9;
  localparam int unsigned REDIRECT_LIMIT_ICACHE_HIT = 9;

  // Redirect latency on a micro-op cache hit
  localparam int unsigned REDIRECT_LIMIT_UC_HIT = 5;

  // Cycle in which the micro-op cache last wrote a block of each FTQ index
  // into the queue, kept by the micro-op cache monitor
  longint unsigned uc_block_written_cycle[FTQ_DEPTH];

  // Micro-ops a cycle that must reach rename on the loop kernels
  localparam real DELIVERY_TARGET_UPC = 5.5;

  // Plusargs
  function automatic int unsigned arg_int(string name, int unsigned default_value);
    int unsigned value;
    if ($value$plusargs({name, "=%d"}, value)) return value;
    return default_value;
  endfunction

  function automatic bit [63:0] arg_hex(string name, bit [63:0] default_value);
    bit [63:0] value;
    if ($value$plusargs({name, "=%h"}, value)) return value;
    return default_value;
  endfunction

  // True with the given chance in percent
  function automatic bit chance(int unsigned percent);
    return ($urandom % 100) < percent;
  endfunction

  // True with the given chance in tenths of a percent
  function automatic bit chance_permille(int unsigned permille);
    return ($urandom % 1000) < permille;
  endfunction

  function automatic int unsigned random_range(int unsigned low, int unsigned high);
    if (high <= low) return low;
    return low + ($urandom % (high - low + 1));
  endfunction

  // Memory

  localparam int unsigned WORD_KEY_W = PA_W - 3;

  bit [63:0] memory_words[bit [WORD_KEY_W-1:0]];
  string memory_path = "";

  function automatic bit [63:0] mem_read_word(bit [PA_W-1:0] paddr);
    bit [WORD_KEY_W-1:0] key;
    key = paddr[PA_W-1:3];
    if (memory_words.exists(key)) return memory_words[key];
    return '0;
  endfunction

  function automatic bit [7:0] mem_read_byte(bit [PA_W-1:0] paddr);
    bit [63:0] word;
    word = mem_read_word(paddr);
    return word[8*paddr[2:0]+:8];
  endfunction

  // Cycle in which a line's memory last changed, the cycle in which the
  // latest acknowledged invalidation of it was taken, and the cycle of the
  // latest acknowledge of any line
  longint unsigned line_written_at[bit [LINE_ADDR_W-1:0]];
  longint unsigned line_acked_at[bit [LINE_ADDR_W-1:0]];
  longint unsigned latest_ack_at = 0;

  function automatic void mem_write_byte(bit [PA_W-1:0] paddr, bit [7:0] data);
    bit [WORD_KEY_W-1:0] key;
    bit [63:0] word;
    line_written_at[paddr[PA_W-1:LINE_OFFSET_W]] = tb_cycle;
    key = paddr[PA_W-1:3];
    word = mem_read_word(paddr);
    word[8*paddr[2:0]+:8] = data;
    memory_words[key] = word;
  endfunction

  function automatic bit [LINE_BITS-1:0] mem_read_line(bit [LINE_ADDR_W-1:0] line_addr);
    bit [LINE_BITS-1:0] line;
    for (int unsigned word = 0; word < LINE_BYTES / 8; word++) begin
      line[64*word+:64] = mem_read_word({line_addr, LINE_OFFSET_W'(8 * word)});
    end
    return line;
  endfunction

  function automatic void mem_load(string path);
    int file;
    string text;
    bit [63:0] paddr;
    bit [63:0] data;
    int unsigned lines;
    memory_words.delete();
    memory_path = path;
    file = $fopen(path, "r");
    if (file == 0) begin
      tb_error($sformatf("cannot open memory image %s", path));
      return;
    end
    lines = 0;
    while ($fgets(
        text, file
    ) > 0) begin
      lines++;
      if (text.len() == 0 || text.getc(0) == "#" || text.getc(0) == "\n") continue;
      if ($sscanf(text, "%h %h", paddr, data) != 2) begin
        tb_error($sformatf("%s:%0d: unparsed line", path, lines));
        continue;
      end
      if (paddr[2:0] != 0 || paddr[63:PA_W] != 0) begin
        tb_error($sformatf("%s:%0d: bad word address %h", path, lines, paddr));
        continue;
      end
      memory_words[paddr[PA_W-1:3]] = data;
    end
    $fclose(file);
  endfunction

  // Commit trace

  typedef enum bit {
    STEP_INST,
    STEP_TRAP
  } step_kind_e;

  // One committed instruction, or one trap taken instead of an instruction
  typedef struct packed {
    step_kind_e kind;
    bit [63:0] pc;
    bit [31:0] insn;
    bit rvc;
    bit [1:0] priv;
    bit [63:0] satp;
    bit [63:0] cause;
    bit [63:0] tval;
    bit [1:0] priv_after;
    bit has_xret;
    bit has_satp;
    bit [63:0] new_satp;
    bit has_sfence;
    bit [63:0] sfence_rs1;
    bit [63:0] sfence_rs2;
    int unsigned store_first;
    int unsigned store_count;
  } step_t;

  typedef struct packed {
    bit [63:0] paddr;
    bit [3:0]  bytes;
    bit [63:0] data;
  } store_t;

  step_t trace_steps[$];
  store_t trace_stores[$];
  int unsigned trace_inst_count = 0;

  function automatic void trace_load(string path);
    int file;
    string text;
    string kind;
    string insn_text;
    bit [63:0] field[4];
    int unsigned lines;
    int count;
    bit [1:0] running_priv;
    bit [63:0] running_satp;
    step_t step;
    store_t store;
    trace_steps.delete();
    trace_stores.delete();
    trace_inst_count = 0;
    running_priv = PRIV_M;
    running_satp = '0;
    file = $fopen(path, "r");
    if (file == 0) begin
      tb_error($sformatf("cannot open trace %s", path));
      return;
    end
    lines = 0;
    while ($fgets(
        text, file
    ) > 0) begin
      lines++;
      if (text.len() == 0 || text.getc(0) == "#" || text.getc(0) == "\n") continue;
      count = $sscanf(text, "%s", kind);
      case (kind)
        "I": begin
          count = $sscanf(text, "I %h %s %h", field[0], insn_text, field[1]);
          if (count != 3 || !(insn_text.len() inside {4, 8})) begin
            tb_error($sformatf("%s:%0d: unparsed I record", path, lines));
            continue;
          end
          step = '0;
          step.kind = STEP_INST;
          step.pc = field[0];
          step.insn = insn_text.atohex();
          step.rvc = insn_text.len() == 4;
          if (step.rvc != (step.insn[1:0] != 2'b11)) begin
            tb_error($sformatf("%s:%0d: instruction size disagrees with its bits", path, lines));
          end
          step.priv = field[1][1:0];
          step.satp = running_satp;
          step.store_first = trace_stores.size();
          running_priv = step.priv;
          trace_steps.push_back(step);
          trace_inst_count++;
        end
        "S": begin
          count = $sscanf(text, "S %h %h %h", field[0], field[1], field[2]);
          if (count != 3 || trace_steps.size() == 0 || trace_steps[$].kind != STEP_INST) begin
            tb_error($sformatf("%s:%0d: unparsed S record", path, lines));
            continue;
          end
          store.paddr = field[0];
          store.bytes = field[1][3:0];
          store.data  = field[2];
          trace_stores.push_back(store);
          trace_steps[$].store_count++;
        end
        "T": begin
          count = $sscanf(text, "T %h %h %h %h", field[0], field[1], field[2], field[3]);
          if (count != 4) begin
            tb_error($sformatf("%s:%0d: unparsed T record", path, lines));
            continue;
          end
          step = '0;
          step.kind = STEP_TRAP;
          step.cause = field[0];
          step.pc = field[1];
          step.tval = field[2];
          step.priv_after = field[3][1:0];
          step.priv = running_priv;
          step.satp = running_satp;
          step.store_first = trace_stores.size();
          running_priv = step.priv_after;
          trace_steps.push_back(step);
        end
        "X": begin
          count = $sscanf(text, "X %h", field[0]);
          if (count != 1 || trace_steps.size() == 0 || trace_steps[$].kind != STEP_INST) begin
            tb_error($sformatf("%s:%0d: unparsed X record", path, lines));
            continue;
          end
          trace_steps[$].has_xret = 1'b1;
          trace_steps[$].priv_after = field[0][1:0];
          running_priv = field[0][1:0];
        end
        "P": begin
          count = $sscanf(text, "P %h", field[0]);
          if (count != 1 || trace_steps.size() == 0 || trace_steps[$].kind != STEP_INST) begin
            tb_error($sformatf("%s:%0d: unparsed P record", path, lines));
            continue;
          end
          trace_steps[$].has_satp = 1'b1;
          trace_steps[$].new_satp = field[0];
          running_satp = field[0];
        end
        "V": begin
          count = $sscanf(text, "V %h %h", field[0], field[1]);
          if (count != 2 || trace_steps.size() == 0 || trace_steps[$].kind != STEP_INST) begin
            tb_error($sformatf("%s:%0d: unparsed V record", path, lines));
            continue;
          end
          trace_steps[$].has_sfence = 1'b1;
          trace_steps[$].sfence_rs1 = field[0];
          trace_steps[$].sfence_rs2 = field[1];
        end
        default: tb_error($sformatf("%s:%0d: unknown record '%s'", path, lines, kind));
      endcase
    end
    $fclose(file);
    if (trace_steps.size() == 0) tb_error($sformatf("trace %s holds no record", path));
    else if (trace_steps[$].kind != STEP_INST) tb_error("trace does not end with an instruction");
    find_previous_uses();
  endfunction

  // Index of the latest earlier step in the same virtual line and address
  // space, or -1; a cheap filter before the exact check of line_used
  int trace_previous_use[$];

  function automatic void find_previous_uses();
    int last_use[bit [127:0]];
    bit [127:0] key;
    trace_previous_use.delete();
    foreach (trace_steps[index]) begin
      key = {trace_steps[index].satp, trace_steps[index].pc[63:LINE_OFFSET_W], LINE_OFFSET_W'(0)};
      trace_previous_use.push_back(last_use.exists(key) ? last_use[key] : -1);
      last_use[key] = index;
    end
  endfunction

  // Context in force at a trace step
  function automatic lth_ctx_t step_ctx(int unsigned index);
    lth_ctx_t ctx;
    ctx.priv = lth_priv_e'(trace_steps[index].priv);
    ctx.mode = lth_satp_mode_e'(trace_steps[index].satp[63:60]);
    ctx.asid = trace_steps[index].satp[59:44];
    return ctx;
  endfunction

  // Architectural state kept by the back-end model at commit

  bit [63:0] arch_satp = '0;
  // Root page table of every address space seen so far, by {mode, asid}
  bit [43:0] root_ppn_of[bit [SATP_MODE_W+ASID_W-1:0]];

  function automatic void arch_reset();
    arch_satp = '0;
    root_ppn_of.delete();
  endfunction

  function automatic void arch_write_satp(bit [63:0] satp);
    arch_satp = satp;
    root_ppn_of[{satp[63:60], satp[59:44]}] = satp[43:0];
  endfunction

  // Physical memory protection rule of the testbench: S and U may not
  // execute in the regions given as +pmp_deny=low-high,low-high (hex, high
  // exclusive), M always may. The L2 TLB answers per 4 KiB page, so a page
  // that holds any denied byte is denied as a whole.

  typedef struct packed {
    bit [PA_W-1:0] low;
    bit [PA_W-1:0] high;
  } region_t;

  region_t pmp_deny_regions[$];

  // Physical ranges given as low-high,low-high (hex, high exclusive)
  function automatic void regions_parse(string text, string plusarg, ref region_t regions[$]);
    string item;
    region_t region;
    bit [63:0] low;
    bit [63:0] high;
    regions.delete();
    item = "";
    for (int i = 0; i <= text.len(); i++) begin
      if (i == text.len() || text[i] == ",") begin
        if (item.len() != 0) begin
          if ($sscanf(item, "%h-%h", low, high) != 2 || high <= low) begin
            tb_error($sformatf("bad +%s region '%s'", plusarg, item));
          end else begin
            region.low  = PA_W'(low);
            region.high = PA_W'(high);
            regions.push_back(region);
          end
        end
        item = "";
      end else begin
        item = {item, text.substr(i, i)};
      end
    end
  endfunction

  function automatic void pmp_parse(string text);
    regions_parse(text, "pmp_deny", pmp_deny_regions);
  endfunction

  function automatic bit pmp_page_denied(bit [PA_W-1:0] page_paddr, lth_priv_e priv);
    bit [PA_W-1:0] page_end;
    if (priv == PRIV_M) return 1'b0;
    page_end = page_paddr + (PA_W'(1) << PAGE_OFFSET_W);
    foreach (pmp_deny_regions[i]) begin
      if (pmp_deny_regions[i].low < page_end && pmp_deny_regions[i].high > page_paddr) return 1'b1;
    end
    return 1'b0;
  endfunction

  // Page walk of the L2 TLB model, also used to find the bytes of a micro-op
  function automatic lth_l2tlb_resp_t page_walk(lth_l2tlb_req_t request,
                                                output bit [PA_W-1:0] page_paddr);
    lth_l2tlb_resp_t response;
    int levels;
    bit [63:0] table_addr;
    bit [63:0] pte;
    bit [8:0] vpn_part;
    bit [43:0] leaf_ppn;
    bit [35:0] page_ppn;
    bit [SATP_MODE_W+ASID_W-1:0] key;
    response   = '0;
    page_paddr = '0;

    // Bare: identity, execute right from PMP
    if (request.mode == SATP_BARE) begin
      response.ppn = request.vpn;
      response.page_size = PAGE_4K;
      page_paddr = {request.vpn, 12'h000};
      response.perm_x = !pmp_page_denied(page_paddr, request.priv);
      response.perm_u = 1'b1;
      return response;
    end

    levels = (request.mode == SATP_SV48) ? 4 : 3;
    if (request.mode == SATP_SV39 && request.vpn[35:26] != {10{request.vpn[26]}}) begin
      response.page_fault = 1'b1;
      return response;
    end
    key = {request.mode, request.asid};
    if (root_ppn_of.exists(key)) begin
      table_addr = {root_ppn_of[key], 12'h000};
    end else begin
      tb_error($sformatf("L2 TLB: no satp seen for mode %0d asid %h", request.mode, request.asid));
      response.page_fault = 1'b1;
      return response;
    end

    // Table levels from the root
    for (int level = levels - 1; level >= 0; level--) begin
      vpn_part = request.vpn[9*level+:9];
      pte = mem_read_word(PA_W'(table_addr + 64'(vpn_part) * 8));
      if (!pte[0] || (!pte[1] && pte[2]) || pte[63:54] != 0) begin
        response.page_fault = 1'b1;
        return response;
      end
      if (pte[1] || pte[3]) begin
        // Leaf
        leaf_ppn = pte[53:10];
        if (level > 0 && (leaf_ppn & ((44'd1 << (9 * level)) - 1)) != 0) begin
          response.page_fault = 1'b1;
          return response;
        end
        if (!pte[6]) begin
          response.page_fault = 1'b1;
          return response;
        end
        page_ppn = leaf_ppn[35:0] | (request.vpn & ((36'd1 << (9 * level)) - 1));
        page_paddr = {page_ppn, 12'h000};
        response.ppn = leaf_ppn[35:0];
        response.page_size = lth_page_size_e'(level);
        response.perm_x = pte[3];
        response.perm_u = pte[4];
        response.global_map = pte[5];
        response.access_fault = (leaf_ppn[43:36] != 0) || pmp_page_denied(page_paddr, request.priv);
        return response;
      end
      if (level == 0) begin
        response.page_fault = 1'b1;
        return response;
      end
      table_addr = {pte[53:10], 12'h000};
    end
    response.page_fault = 1'b1;
    return response;
  endfunction

  // Physical page of every translation the L2 TLB model answered since the
  // last SFENCE.VMA, by {mode, asid, vpn}. A context switch without an
  // SFENCE.VMA may leave lines built under an older mapping valid, so the
  // micro-op cache sweep reads memory through these.
  bit [PA_W-1:0] walk_page[bit [SATP_MODE_W+ASID_W+VPN_W-1:0]];
  // An SFENCE.VMA was taken and the micro-op cache has not been cleared
  // since; the translations are forgotten at that clear, because until
  // then the lines built under them are still valid
  bit sfence_clear_pending = 1'b0;

  // Physical address of a virtual fetch address under a context, with the
  // checks the front end applies; ok is clear when the fetch would fault
  function automatic bit [PA_W-1:0] fetch_paddr(bit [63:0] vaddr, lth_ctx_t ctx, output bit ok);
    lth_l2tlb_req_t request;
    lth_l2tlb_resp_t response;
    bit [PA_W-1:0] page_paddr;
    request.vpn = vaddr[VA_W-1:PAGE_OFFSET_W];
    request.mode = ctx_mode(ctx);
    request.asid = ctx.asid;
    request.priv = ctx.priv;
    response = page_walk(request, page_paddr);
    ok = !response.page_fault && !response.access_fault && response.perm_x;
    if (request.mode != SATP_BARE) begin
      ok = ok && (ctx.priv == PRIV_U ? response.perm_u : !response.perm_u);
    end
    return page_paddr | PA_W'(vaddr[PAGE_OFFSET_W-1:0]);
  endfunction

  // Fetch fault the front end must report for a virtual address under a
  // context, from a walk of the current tables (EXC_NONE when none)
  function automatic lth_exc_e fetch_fault_of(bit [63:0] vaddr, lth_ctx_t ctx);
    lth_l2tlb_req_t request;
    lth_l2tlb_resp_t response;
    bit [PA_W-1:0] page_paddr;
    request.vpn = vaddr[VA_W-1:PAGE_OFFSET_W];
    request.mode = ctx_mode(ctx);
    request.asid = ctx.asid;
    request.priv = ctx.priv;
    response = page_walk(request, page_paddr);
    if (response.page_fault) return EXC_PAGE_FAULT;
    if (response.access_fault) return EXC_ACCESS_FAULT;
    if (request.mode == SATP_BARE) return response.perm_x ? EXC_NONE : EXC_ACCESS_FAULT;
    if (!response.perm_x || (ctx.priv == PRIV_U) != response.perm_u) return EXC_PAGE_FAULT;
    return EXC_NONE;
  endfunction

  // Instruction bits at a virtual address read from memory, zero if unmapped
  function automatic bit [31:0] fetch_raw(bit [63:0] vaddr, lth_ctx_t ctx, output bit ok);
    bit [PA_W-1:0] paddr;
    bit [15:0] low_half;
    bit [15:0] high_half;
    bit ok_high;
    paddr = fetch_paddr(vaddr, ctx, ok);
    low_half = {mem_read_byte(paddr + 1), mem_read_byte(paddr)};
    if (!ok) return '0;
    if (low_half[1:0] != 2'b11) return {16'h0, low_half};
    paddr = fetch_paddr(vaddr + 2, ctx, ok_high);
    high_half = {mem_read_byte(paddr + 1), mem_read_byte(paddr)};
    ok = ok_high;
    return {high_half, low_half};
  endfunction

  // Instruction helpers (an independent reading of the ISA, not the design's)

  function automatic bit is_link(bit [4:0] register);
    return register == 5'd1 || register == 5'd5;
  endfunction

  function automatic lth_br_type_e br_type_of(bit [31:0] raw, bit rvc);
    if (rvc) begin
      case ({
        raw[15:13], raw[1:0]
      })
        5'b101_01: return BR_JAL;
        5'b110_01, 5'b111_01: return BR_COND;
        5'b100_10: begin
          if (raw[6:2] == 0 && raw[11:7] != 0) begin
            if (raw[12]) return BR_CALL_IND;
            return is_link(raw[11:7]) ? BR_RET : BR_JALR;
          end
          return BR_NONE;
        end
        default: return BR_NONE;
      endcase
    end
    case (raw[6:0])
      7'b1100011: return BR_COND;
      7'b1101111: return is_link(raw[11:7]) ? BR_CALL : BR_JAL;
      7'b1100111: begin
        if (is_link(raw[11:7])) return BR_CALL_IND;
        return is_link(raw[19:15]) ? BR_RET : BR_JALR;
      end
      default: return BR_NONE;
    endcase
  endfunction

  // Taken target of a conditional branch or direct jump
  function automatic bit [63:0] direct_target(bit [63:0] pc, bit [31:0] raw, bit rvc);
    bit [63:0] offset;
    if (rvc) begin
      if (raw[15:13] == 3'b101) begin
        offset = {
          {52{raw[12]}}, raw[12], raw[8], raw[10:9], raw[6], raw[7], raw[2], raw[11], raw[5:3], 1'b0
        };
      end else begin
        offset = {{55{raw[12]}}, raw[12], raw[6:5], raw[2], raw[11:10], raw[4:3], 1'b0};
      end
    end else if (raw[6:0] == 7'b1101111) begin
      offset = {{43{raw[31]}}, raw[31], raw[19:12], raw[20], raw[30:21], 1'b0};
    end else begin
      offset = {{51{raw[31]}}, raw[31], raw[7], raw[30:25], raw[11:8], 1'b0};
    end
    return pc + offset;
  endfunction

  function automatic bit is_fence_i(bit [31:0] raw, bit rvc);
    return !rvc && raw[6:0] == 7'b0001111 && raw[14:12] == 3'b001;
  endfunction

  function automatic bit is_sfence_vma(bit [31:0] raw, bit rvc);
    return !rvc && raw[6:0] == 7'b1110011 && raw[14:12] == 3'b000 && raw[31:25] == 7'b0001001;
  endfunction

  // Traffic shared between the models

  // Lines waiting for the L2 model to invalidate them: lines whose memory
  // changed, and lines a directed test wants fetched again
  bit [LINE_ADDR_W-1:0] store_inv_lines[$];

  // Committed stores on their way to the L2, made there a cycle after commit
  typedef struct packed {
    store_t store;
    longint unsigned cycle;
  } committed_store_t;
  committed_store_t committed_stores[$];

  // Cycles from a store's commit to its write at the L2, and whether the L2
  // invalidates the store's lines already at commit, before the write
  int unsigned store_make_delay = 1;
  bit inv_at_commit = 1'b0;
  bit [LINE_ADDR_W-1:0] early_inv_lines[$];

  function automatic void commit_store(store_t store);
    committed_stores.push_back('{store: store, cycle: tb_cycle});
    if (inv_at_commit) begin
      early_inv_lines.push_back(store.paddr[PA_W-1:LINE_OFFSET_W]);
      cover_hit("l2_inv_before_store");
    end
  endfunction

  // Stores committed long enough ago are made at the L2 memory, then
  // their lines are invalidated
  function automatic void make_stores();
    while (committed_stores.size() != 0 && committed_stores[0].cycle + store_make_delay <= tb_cycle) begin
      apply_store(committed_stores.pop_front().store);
    end
  endfunction

  // Beats the L2 model sent poisoned, by line, until a fault explains them
  bit [L2_BEATS-1:0] poisoned_beats[bit [LINE_ADDR_W-1:0]];
  // Beats to poison on the next fill of a line (directed)
  bit [L2_BEATS-1:0] poison_next_fill[bit [LINE_ADDR_W-1:0]];
  // Lines the L2 model has sent a first beat of since reset
  bit l2_filled_once[bit [LINE_ADDR_W-1:0]];

  // I-cache residency as the ports show it: the cycle a clean fill of a line
  // completed without being marked, the cycle its latest invalidation was
  // taken, and the cycle of the latest fence.i redirect
  longint unsigned line_filled_at[bit [LINE_ADDR_W-1:0]];
  longint unsigned line_inv_at[bit [LINE_ADDR_W-1:0]];
  longint unsigned fence_i_at = 0;

  function automatic void residency_reset();
    line_filled_at.delete();
    line_inv_at.delete();
    fence_i_at = 0;
  endfunction

  // The line's latest clean fill completed before the cycle, and nothing
  // has removed it since
  function automatic bit line_resident(bit [LINE_ADDR_W-1:0] line, longint unsigned cycle);
    if (!line_filled_at.exists(line) || line_filled_at[line] >= cycle) return 1'b0;
    if (line_inv_at.exists(line) && line_inv_at[line] >= line_filled_at[line]) return 1'b0;
    return line_filled_at[line] > fence_i_at;
  endfunction

  // Next trace step the back end expects on the correct path
  int unsigned backend_cursor = 0;

  // Code line the L2 model holds garbage in, and an address of it that the
  // back end may send a wrong-path redirect to
  bit xmod_window = 1'b0;
  bit [63:0] xmod_pc = '0;
  lth_ctx_t xmod_ctx = '0;

  // True when the line holds a byte of an instruction in steps [first, last]
  // or a store of steps [first, last]
  function automatic bit line_used(bit [LINE_ADDR_W-1:0] line, int unsigned first,
                                   int unsigned last);
    bit [PA_W-1:0] paddr;
    bit ok;
    for (int unsigned index = first; index <= last && index < trace_steps.size(); index++) begin
      for (int half = 0; half < 2; half++) begin
        paddr = fetch_paddr(trace_steps[index].pc + 64'(2 * half), step_ctx(index), ok);
        if (paddr[PA_W-1:LINE_OFFSET_W] == line) return 1'b1;
      end
      for (int unsigned store = 0; store < trace_steps[index].store_count; store++) begin
        paddr = PA_W'(trace_stores[trace_steps[index].store_first+store].paddr);
        if (paddr[PA_W-1:LINE_OFFSET_W] == line) return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  // Occupancy seen by the directed tests
  int unsigned l2_fills_outstanding = 0;
  bit l2tlb_outstanding = 1'b0;
  // Hold every walk's answer, or only that of the lure page
  bit l2tlb_hold = 1'b0;
  bit l2tlb_hold_lure = 1'b0;
  bit [VPN_W-1:0] l2tlb_lure_vpn = '0;
  // Cycle of the latest walk request of every page
  longint unsigned walk_cycle[bit [VPN_W-1:0]];

  function automatic void apply_store(store_t store);
    bit [LINE_ADDR_W-1:0] first_line;
    bit [LINE_ADDR_W-1:0] last_line;
    for (int unsigned index = 0; index < store.bytes; index++) begin
      mem_write_byte(PA_W'(store.paddr + index), store.data[8*index+:8]);
    end
    first_line = store.paddr[PA_W-1:LINE_OFFSET_W];
    last_line  = PA_W'(store.paddr + store.bytes - 1) >> LINE_OFFSET_W;
    store_inv_lines.push_back(first_line);
    if (last_line != first_line) store_inv_lines.push_back(last_line);
  endfunction

  // True when a byte of the instruction at vaddr came in a poisoned beat;
  // the explaining beats are then forgotten
  function automatic bit poison_explains(bit [63:0] vaddr, bit rvc, lth_ctx_t ctx);
    bit [PA_W-1:0] paddr;
    bit ok;
    bit found;
    found = 1'b0;
    for (int half = 0; half < (rvc ? 1 : 2); half++) begin
      paddr = fetch_paddr(vaddr + 64'(2 * half), ctx, ok);
      if (ok && poisoned_beats.exists(paddr[PA_W-1:LINE_OFFSET_W])) begin
        if (poisoned_beats[paddr[PA_W-1:LINE_OFFSET_W]][paddr[LINE_OFFSET_W-1]]) found = 1'b1;
      end
    end
    if (found) begin
      for (int half = 0; half < (rvc ? 1 : 2); half++) begin
        paddr = fetch_paddr(vaddr + 64'(2 * half), ctx, ok);
        if (ok) begin
          poisoned_beats.delete(paddr[PA_W-1:LINE_OFFSET_W]);
          poison_next_fill.delete(paddr[PA_W-1:LINE_OFFSET_W]);
        end
      end
    end
    return found;
  endfunction

  // Code that another agent rewrites (+rewrite_code), kept as every version
  // of each halfword: its bits, the cycle it was written at the L2, and the
  // cycle in which the first invalidation of its line taken after that write
  // was acknowledged (0 until then). The image's own bits are version 0.

  region_t rewrite_regions[$];

  typedef struct packed {
    bit [15:0] value;
    longint unsigned written_at;
    longint unsigned acked_at;
  } parcel_version_t;

  parcel_version_t parcel_versions[bit [PA_W-2:0]][$];

  function automatic bit rewrite_covers(bit [PA_W-1:0] paddr);
    foreach (rewrite_regions[i]) begin
      if (paddr >= rewrite_regions[i].low && paddr < rewrite_regions[i].high) return 1'b1;
    end
    return 1'b0;
  endfunction

  function automatic void rewrite_parcel(bit [PA_W-1:0] paddr, bit [15:0] value);
    bit [PA_W-2:0] key;
    key = paddr[PA_W-1:1];
    if (!parcel_versions.exists(key)) begin
      parcel_versions[key].push_back('{value: {mem_read_byte(paddr + 1), mem_read_byte(paddr)},
                                       written_at: 0, acked_at: 0});
    end
    parcel_versions[key].push_back('{value: value, written_at: tb_cycle, acked_at: 0});
    mem_write_byte(paddr, value[7:0]);
    mem_write_byte(paddr + 1, value[15:8]);
  endfunction

  // The invalidation of a line taken at taken_at is acknowledged now
  function automatic void rewrite_ack(bit [LINE_ADDR_W-1:0] line, longint unsigned taken_at);
    bit [PA_W-2:0] key;
    if (rewrite_regions.size() == 0) return;
    for (int unsigned half = 0; half < LINE_HALFWORDS; half++) begin
      key = {line, (LINE_OFFSET_W - 1)'(half)};
      if (!parcel_versions.exists(key)) continue;
      foreach (parcel_versions[key][i]) begin
        if (parcel_versions[key][i].written_at != 0 && parcel_versions[key][i].written_at < taken_at
            && parcel_versions[key][i].acked_at == 0)
          parcel_versions[key][i].acked_at = tb_cycle;
      end
    end
  endfunction

  // A fetch that starts after the redirect of redirect_cycle may return a
  // version only if no newer one was acknowledged before that redirect
  function automatic bit rewrite_parcel_allowed(bit [PA_W-1:0] paddr, bit [15:0] value,
                                                longint unsigned redirect_cycle);
    bit [PA_W-2:0] key;
    key = paddr[PA_W-1:1];
    if (!parcel_versions.exists(key)) return value == {mem_read_byte(paddr + 1), mem_read_byte(paddr)};
    for (int i = parcel_versions[key].size() - 1; i >= 0; i--) begin
      if (parcel_versions[key][i].value == value) return 1'b1;
      if (parcel_versions[key][i].acked_at != 0 && parcel_versions[key][i].acked_at < redirect_cycle)
        return 1'b0;
    end
    return 1'b0;
  endfunction

  // Some byte of the instruction lies in rewritten code
  function automatic bit rewrite_covers_inst(bit [63:0] pc, bit rvc, lth_ctx_t ctx);
    bit [PA_W-1:0] paddr;
    bit ok;
    if (rewrite_regions.size() == 0) return 1'b0;
    for (int half = 0; half < (rvc ? 1 : 2); half++) begin
      paddr = fetch_paddr(pc + 64'(2 * half), ctx, ok);
      if (ok && rewrite_covers(paddr)) return 1'b1;
    end
    return 1'b0;
  endfunction

  function automatic bit rewrite_raw_allowed(bit [63:0] pc, bit [31:0] raw, bit rvc, lth_ctx_t ctx,
                                             longint unsigned redirect_cycle);
    bit [PA_W-1:0] paddr;
    bit ok;
    for (int half = 0; half < (rvc ? 1 : 2); half++) begin
      paddr = fetch_paddr(pc + 64'(2 * half), ctx, ok);
      if (!ok || !rewrite_parcel_allowed(paddr, raw[16*half+:16], redirect_cycle)) return 1'b0;
    end
    return 1'b1;
  endfunction

  // Current bits of the instruction, for messages
  function automatic bit [31:0] rewrite_raw_now(bit [63:0] pc, bit rvc, lth_ctx_t ctx);
    bit [PA_W-1:0] paddr;
    bit [31:0] raw;
    bit ok;
    raw = '0;
    for (int half = 0; half < (rvc ? 1 : 2); half++) begin
      paddr = fetch_paddr(pc + 64'(2 * half), ctx, ok);
      raw[16*half+:16] = {mem_read_byte(paddr + 1), mem_read_byte(paddr)};
    end
    return raw;
  endfunction

  // Fetch addresses the front end must refuse: Bare (every M-mode fetch)
  // needs bits 63:48 zero, Sv39 bits 63:38 equal and Sv48 bits 63:47 equal
  function automatic bit fetch_address_legal(bit [63:0] vaddr, lth_ctx_t ctx);
    case (ctx_mode(ctx))
      SATP_SV39: return vaddr[63:38] == '0 || vaddr[63:38] == '1;
      SATP_SV48: return vaddr[63:47] == '0 || vaddr[63:47] == '1;
      default: return vaddr[63:48] == '0;
    endcase
  endfunction

  // Coverage of directed cases, checked by name at the end of a test

  int unsigned cover_count[string];

  function automatic void cover_hit(string name);
    if (cover_count.exists(name)) cover_count[name]++;
    else cover_count[name] = 1;
  endfunction

  function automatic int unsigned cover_get(string name);
    if (cover_count.exists(name)) return cover_count[name];
    return 0;
  endfunction

  // Cycle in which a fill whose halves came from two versions of the line
  // completed, by line
  longint unsigned mixed_fill_at[bit [LINE_ADDR_W-1:0]];

  // Start address of every block the micro-op cache took, with the cycle of
  // its latest hit
  longint unsigned uc_taken_start[bit [VA_W-1:0]];
  longint unsigned uc_last_take_cycle = 0;

  // Cycle of the latest hit of a guess lookup, by start address
  longint unsigned uc_guess_hit_start[bit [VA_W-1:0]];

  // How a micro-op cache line ended. A guess lookup may take only the three
  // ends that no prediction chose: the eighth instruction, the window end
  // and a jal.
  typedef enum bit [2:0] {
    UC_END_NONE,
    UC_END_EIGHTH,
    UC_END_WINDOW,
    UC_END_JAL,
    UC_END_OTHER
  } uc_end_e;

  function automatic string uc_end_name(uc_end_e kind);
    case (kind)
      UC_END_EIGHTH: return "eighth";
      UC_END_WINDOW: return "window";
      UC_END_JAL: return "jal";
      UC_END_OTHER: return "other";
      default: return "none";
    endcase
  endfunction

  // Rewrite of a streaming loop's line by another agent, asked for by the
  // back end and carried out by the L2 model
  typedef enum bit [1:0] {
    XMOD_STREAM_IDLE,
    XMOD_STREAM_REWRITE,
    XMOD_STREAM_RESTORE
  } xmod_stream_e;
  xmod_stream_e xmod_stream_request = XMOD_STREAM_IDLE;
  bit [LINE_ADDR_W-1:0] xmod_stream_line = '0;
  bit [VA_W-1:0] xmod_stream_start = '0;

  // Refetch of the youngest delivered instruction, asked for by a directed
  // test and presented by the back end from the given cycle on
  bit directed_refetch_request = 1'b0;
  longint unsigned directed_refetch_not_before = 0;
  longint unsigned directed_refetch_taken_at = 0;

  // Refetch at the first micro-op of one FTQ entry, asked for by a directed
  // test. The back end keeps that micro-op from commit once rename takes it
  // (start_held), refetches at it when asked, and drops the hold when the
  // request is withdrawn or the micro-op is squashed.
  bit start_hold_request = 1'b0;
  bit [FTQ_IDX_W-1:0] start_hold_idx = '0;
  bit start_refetch_request = 1'b0;
  bit start_held = 1'b0;
  bit [63:0] start_held_pc = '0;

  // Latest backdoor flip of a micro-op cache line in each set. Lookups of
  // the set still in u0 or u1 may have read the tags before the flip, so
  // the decision check leaves them alone. A lookup can wait in u1 across
  // flips of other sets, so one cycle for the whole array is not enough.
  longint unsigned uc_flip_cycle[UC_SETS] = '{default: 0};

  // Injection asked for by a directed test, armed through the register bank
  bit apb_inject_request = 1'b0;
  lth_array_e apb_inject_array = ARRAY_ITLB;
  int unsigned apb_inject_bit = 0;
  bit apb_inject_cancel = 1'b0;

  // Recovery time of a micro-op cache parity error: from the detection
  // cycle to the first correct-path micro-op at the failing line's start
  localparam int unsigned UC_RECOVERY_GIVE_UP = 1000;
  bit uc_recovery_open = 1'b0;
  longint unsigned uc_recovery_start = 0;
  bit [63:0] uc_recovery_pc = '0;
  int unsigned uc_recovery_samples = 0;
  int unsigned uc_recovery_dropped = 0;
  int unsigned uc_recovery_max = 0;
  longint unsigned uc_recovery_sum = 0;
  // One L2 round trip plus 60 cycles, set from +l2_latency by the APB model
  int unsigned uc_recovery_limit = 80;

  // The back end took a correct-path micro-op in this cycle
  function automatic void note_correct_uop(bit [63:0] pc);
    longint unsigned recovery;
    if (!uc_recovery_open || pc != uc_recovery_pc) return;
    uc_recovery_open = 1'b0;
    recovery = tb_cycle - uc_recovery_start;
    uc_recovery_samples++;
    uc_recovery_sum += recovery;
    if (recovery > uc_recovery_max) uc_recovery_max = int'(recovery);
    if (recovery > uc_recovery_limit) begin
      tb_error($sformatf("micro-op cache parity recovery at %h took %0d cycles, limit %0d", pc, recovery,
                         uc_recovery_limit));
    end
  endfunction

  // Figures kept by the port checker
  int unsigned checker_committed_insts = 0;
  // Trace instructions the committed path skipped, less those it ran again
  int checker_skipped_insts = 0;

  // Trace step at which the path after each redirect resumes, in the order
  // the back end presented them, for the port checker. Kept only when the
  // back end sends exceptions into a loop, whose path may resume anywhere
  // in the trace.
  typedef struct packed {
    int unsigned step;
    bit skip;
  } resume_t;
  bit resume_checks = 1'b0;
  resume_t redirect_resumes[$];

endpackage
