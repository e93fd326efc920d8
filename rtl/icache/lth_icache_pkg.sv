// Internal types and helpers of the L1 instruction cache
package lth_icache_pkg;
  import lth_pkg::*;

  // Accepted blocks waiting for or in the lookup pipeline
  localparam int unsigned IC_BQ_DEPTH = 4;
  localparam int unsigned IC_BQ_IDX_W = $clog2(IC_BQ_DEPTH);
  localparam int unsigned IC_BQ_PTR_W = IC_BQ_IDX_W + 1;

  // Line accesses held between the way select and predecode
  localparam int unsigned IC_OUT_DEPTH = 2;

  // Array words
  localparam int unsigned IC_HALF_BITS = L2_BEAT_BITS;
  localparam int unsigned IC_HALVES = L2_BEATS;
  localparam int unsigned IC_TAG_WORD_W = 64;
  localparam int unsigned IC_SPARE_W = IC_TAG_WORD_W - IC_TAG_W - IC_DATA_PARITY_W;
  localparam int unsigned IC_PARITY_GRAIN = LINE_BITS / IC_DATA_PARITY_W;
  localparam int unsigned IC_PLRU_W = IC_WAYS - 1;
  localparam int unsigned IC_ALIASES = 1 << (IC_SET_W + LINE_OFFSET_W - PAGE_OFFSET_W);
  localparam int unsigned IC_ALIAS_W = $clog2(IC_ALIASES);

  // The demand miss always finds this MSHR unless a demand fill holds it
  localparam int unsigned IC_DEMAND_MSHR = 0;

  // Cycles after a squash in which the redirect's accesses may hold a fill
  // or probe read back: both line accesses and one replay
  localparam int unsigned IC_FIRST_HOLDS = 3;
  localparam int unsigned IC_FIRST_HOLD_W = $clog2(IC_FIRST_HOLDS + 1);

  // Cycles an invalidation probe's reads give way before they go first
  localparam int unsigned IC_PROBE_WAIT_CYCLES = 14;
  localparam int unsigned IC_PROBE_WAIT_W = $clog2(IC_PROBE_WAIT_CYCLES + 1);

  typedef logic [VA_W-LINE_OFFSET_W-1:0] lth_icache_line_va_t;
  typedef logic [LINE_ADDR_W-1:0] lth_icache_line_pa_t;
  typedef logic [IC_BQ_PTR_W-1:0] lth_icache_bq_ptr_t;

  typedef struct packed {
    logic [IC_TAG_W-1:0] tag;
    logic [IC_DATA_PARITY_W-1:0] data_parity;
    logic [IC_SPARE_W-1:0] spare;
  } lth_icache_tag_word_t;

  // One line access of a block, as issued at f0
  typedef struct packed {
    lth_ftq_ptr_t ptr;
    logic [VA_W-1:0] start_va;
    lth_block_pred_t pred;
    lth_icache_line_va_t line_va;
    logic [BLOCK_OFFSET_W-1:0] first_offset;
    logic [BLOCK_OFFSET_W-1:0] last_offset;
    logic last_access;
    lth_exc_e addr_exc;
    logic [IC_HALVES-1:0] half_read;
    lth_icache_bq_ptr_t slot;
    logic second;
  } lth_icache_access_t;

  typedef enum logic [2:0] {
    MSHR_FREE,
    MSHR_REQUEST,
    MSHR_SENT,
    MSHR_HALF,
    MSHR_FULL
  } lth_icache_mshr_e;

  typedef enum logic [2:0] {
    F2_LOOKUP,
    F2_TRANSLATE,
    F2_ALLOCATE,
    F2_FILL,
    F2_FILLED
  } lth_icache_f2_e;

  // Field extractors take whole addresses
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic [IC_SET_W-1:0] line_set(lth_icache_line_va_t line_va);
    return line_va[IC_SET_W-1:0];
  endfunction

  function automatic logic [VPN_W-1:0] line_vpn(lth_icache_line_va_t line_va);
    return line_va[VA_W-LINE_OFFSET_W-1:PAGE_OFFSET_W-LINE_OFFSET_W];
  endfunction

  function automatic logic [IC_TAG_W-1:0] line_tag(lth_icache_line_pa_t line_pa);
    return line_pa[LINE_ADDR_W-1:PAGE_OFFSET_W-LINE_OFFSET_W];
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // Tree pseudo-LRU: bit 0 picks the pair, bits 1 and 2 the way in it
  function automatic logic [IC_PLRU_W-1:0] plru_touch(logic [IC_PLRU_W-1:0] state,
                                                      logic [IC_WAY_W-1:0] way);
    logic [IC_PLRU_W-1:0] next;
    next = state;
    next[0] = ~way[1];
    if (way[1]) begin
      next[2] = ~way[0];
    end else begin
      next[1] = ~way[0];
    end
    return next;
  endfunction

  function automatic logic [IC_WAY_W-1:0] plru_victim(logic [IC_PLRU_W-1:0] state);
    return {state[0], state[0] ? state[2] : state[1]};
  endfunction

  // One even-parity bit per 32 bits of the line
  function automatic logic [IC_DATA_PARITY_W-1:0] line_parity(logic [LINE_BITS-1:0] line);
    logic [IC_DATA_PARITY_W-1:0] parity;
    for (int g = 0; g < IC_DATA_PARITY_W; g++) begin
      parity[g] = ^line[g*IC_PARITY_GRAIN+:IC_PARITY_GRAIN];
    end
    return parity;
  endfunction

endpackage
