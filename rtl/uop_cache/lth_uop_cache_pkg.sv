// Micro-op cache line formats and helpers
package lth_uop_cache_pkg;
  import lth_pkg::*;

  /* verilator lint_off UNUSEDPARAM */

  // Geometry
  localparam int unsigned UC_SET_W = $clog2(UC_SETS);
  localparam int unsigned UC_WAY_W = $clog2(UC_WAYS);
  localparam int unsigned UC_ROWS = UC_SETS * UC_WAYS;
  localparam int unsigned UC_ROW_ADDR_W = $clog2(UC_ROWS);
  localparam int unsigned UC_SLOTS = BLOCK_MAX_INSTS;
  localparam int unsigned UC_SLOT_IDX_W = $clog2(UC_SLOTS);
  localparam int unsigned UC_COUNT_W = $clog2(UC_SLOTS + 1);
  localparam int unsigned UC_PLRU_W = UC_WAYS - 1;

  // I-cache purge ports: an eviction and an invalidation can meet in a cycle
  localparam int unsigned UC_PURGES = 2;

  // Build slots
  localparam int unsigned UC_BUILDS = 4;
  localparam int unsigned UC_BUILD_W = $clog2(UC_BUILDS);

  // Cycles a completed build waits for the data port before lookups are held
  localparam int unsigned UC_WRITE_WAIT = 4;
  localparam int unsigned UC_WRITE_WAIT_W = $clog2(UC_WRITE_WAIT + 1);

  // A line with a conditional branch ending at or before this byte offset
  // is not taken by a guess lookup
  localparam int unsigned UC_GUESS_BRANCH_END = 4;

  // Start-address bits kept in the tag
  localparam int unsigned UC_VA_HIGH_W = VA_W - PAGE_OFFSET_W;
  localparam int unsigned UC_VA_LOW_W = LINE_OFFSET_W - 1;
  localparam int unsigned UC_SET_HIGH_W = IC_SET_W - UC_SET_W;

  /* verilator lint_on UNUSEDPARAM */

  typedef struct packed {
    logic [UC_VA_HIGH_W-1:0] va_high;
    logic [UC_VA_LOW_W-1:0] va_low;
    lth_priv_e priv;
    logic [1:0] mode;
    logic [ASID_W-1:0] asid;
  } lth_uc_tag_t;

  typedef struct packed {
    logic valid;
    logic [BLOCK_OFFSET_W-1:0] offset;
    logic rvc;
    logic [INST_W-1:0] raw;
    lth_decoded_t dec;
    lth_exc_e exc;
    lth_br_type_e br_type;
  } lth_uc_slot_t;

  /* verilator lint_off UNUSEDPARAM */
  localparam int unsigned UC_TAG_W = $bits(lth_uc_tag_t);
  localparam int unsigned UC_TAG_STORED_W = UC_TAG_W + 1;
  localparam int unsigned UC_SLOT_W = $bits(lth_uc_slot_t);
  localparam int unsigned UC_ROW_W = UC_SLOTS * UC_SLOT_W;
  localparam int unsigned UC_ROW_STORED_W = UC_ROW_W + UC_SLOTS;
  /* verilator lint_on UNUSEDPARAM */

  // I-cache line a UC line was built from
  typedef struct packed {
    logic [UC_SET_HIGH_W-1:0] set_high;
    logic [IC_WAY_W-1:0] way;
  } lth_uc_start_key_t;

  typedef struct packed {
    logic valid;
    logic [IC_WAY_W-1:0] way;
  } lth_uc_spill_key_t;

  // Line as the testbench backdoor shows it
  typedef struct packed {
    logic valid;
    logic [VA_W-1:0] start_va;
    lth_priv_e priv;
    lth_satp_mode_e mode;
    logic [ASID_W-1:0] asid;
    logic [BLOCK_OFFSET_W-1:0] covered_end;
    lth_uc_start_key_t start_key;
    lth_uc_spill_key_t spill_key;
    logic tag_parity_ok;
    logic data_parity_ok;
    lth_uc_slot_t [UC_SLOTS-1:0] slot;
  } lth_uc_line_view_t;

  function automatic logic [1:0] uc_mode_code(lth_satp_mode_e mode);
    case (mode)
      SATP_SV39: return 2'd1;
      SATP_SV48: return 2'd2;
      default:   return 2'd0;
    endcase
  endfunction

  function automatic lth_satp_mode_e uc_mode_of(logic [1:0] code);
    case (code)
      2'd1: return SATP_SV39;
      2'd2: return SATP_SV48;
      default: return SATP_BARE;
    endcase
  endfunction

  // Tag of a block start in a context; the set bits and bit 0 are not kept
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic lth_uc_tag_t uc_tag_of(logic [VA_W-1:0] start_va, lth_ctx_t ctx);
    lth_uc_tag_t tag;
    tag.va_high = start_va[VA_W-1:PAGE_OFFSET_W];
    tag.va_low = start_va[LINE_OFFSET_W-1:1];
    tag.priv = ctx.priv;
    tag.mode = uc_mode_code(ctx_mode(ctx));
    tag.asid = ctx.asid;
    return tag;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic [UC_SET_W-1:0] uc_set_of(logic [VA_W-1:0] start_va);
    return start_va[LINE_OFFSET_W+:UC_SET_W];
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // Tree pseudo-LRU. Node 0 splits ways 0-3 from 4-7, nodes 1 and 2 split
  // those halves, nodes 3 to 6 split the pairs. A clear bit points low.
  function automatic logic [UC_WAY_W-1:0] uc_plru_victim(logic [UC_PLRU_W-1:0] tree);
    logic [UC_WAY_W-1:0] way;
    way[2] = tree[0];
    way[1] = way[2] ? tree[2] : tree[1];
    way[0] = tree[3+{way[2], way[1]}];
    return way;
  endfunction

  function automatic logic [UC_PLRU_W-1:0] uc_plru_touch(logic [UC_PLRU_W-1:0] tree,
                                                         logic [UC_WAY_W-1:0] way);
    logic [UC_PLRU_W-1:0] next;
    next = tree;
    next[0] = !way[2];
    next[1+way[2]] = !way[1];
    next[3+{way[2], way[1]}] = !way[0];
    return next;
  endfunction

endpackage
