// APB requester: register traffic, error-injection campaigns and the RAS bank model
module lth_tb_apb
  import lth_pkg::*;
  import lth_tb_pkg::*;
(
    input logic clk,
    input logic rst_n,

    output logic apb_psel,
    output logic apb_penable,
    output logic apb_pwrite,
    output logic [APB_ADDR_W-1:0] apb_paddr,
    output logic [APB_DATA_W-1:0] apb_pwdata,
    output logic [APB_STRB_W-1:0] apb_pstrb,
    input logic [APB_DATA_W-1:0] apb_prdata,
    input logic apb_pready,
    input logic apb_pslverr,
    input logic ras_irq,

    // Start an access in the first cycle after reset
    input logic first_cycle_access
);

  // Access phase bound, counting the cycles the synchronized reset holds it
  localparam int unsigned ACCESS_BOUND = 6;

  // Register map
  localparam logic [11:0] IRQ_STATUS = 12'h000;
  localparam logic [11:0] IRQ_ENABLE = 12'h004;
  localparam logic [11:0] INJECT = 12'h008;
  localparam logic [11:0] POISON_COUNT = 12'h00C;
  localparam logic [11:0] DROP_COUNT = 12'h010;
  localparam logic [11:0] ERR_RECORD = 12'h100;
  localparam logic [11:0] CE_COUNT = 12'h200;
  localparam int unsigned CLASSES = ARRAY_CLASSES;
  localparam int unsigned POISON_BIT = 12;
  localparam logic [31:0] IRQ_BITS = 32'h0000_1FFF;
  localparam logic [31:0] INJECT_FIELDS = 32'h03FF_00F1;
  localparam logic [31:0] RECORD_FIELDS = 32'hC001_FFFF;
  localparam logic [31:0] RECORD_CLEAR = 32'hC000_0000;
  localparam logic [31:0] CE_MAX = 32'h0000_FFFF;
  localparam logic [31:0] EVENT_MAX = 32'hFFFF_FFFF;
  localparam int unsigned ITLB_WORD_BITS = 99;
  localparam int unsigned FTQ_ADDR_WORD_BITS = 110;
  localparam int unsigned FTQ_START_BITS = 48;

  // Campaign bounds, in cycles: how long an armed injection may wait for its
  // word to be written, how often INJECT is polled meanwhile, and how long a
  // recovery sample may wait for its micro-op
  localparam int unsigned ARM_WAIT = 3000;
  localparam int unsigned POLL_GAP = 16;
  localparam int unsigned SAMPLE_GIVE_UP = 1000;
  // Injections are armed this many times as often inside an idle window.
  // The handler runs again for every error reported after its status
  // clear, and a class whose errors repeat on every read keeps it busy
  // through most of a short window.
  localparam int unsigned IDLE_INJECT_FACTOR = 10;
  // A counter read must include events older than this many cycles
  localparam int unsigned EVENT_SETTLE = 6;

  typedef enum int {
    DO_PLAIN,
    DO_ARM,
    DO_POLL,
    DO_CANCEL,
    DO_RECORD,
    DO_RECORD_CLEAR,
    DO_COUNT,
    DO_IRQ_CLEAR,
    DO_EXPECT,
    DO_FINAL
  } purpose_e;

  typedef struct {
    bit write;
    logic [11:0] addr;
    logic [31:0] data;
    logic [3:0] strb;
    purpose_e purpose;
    logic [31:0] expect_value;
  } apb_op_t;

  // Correct-path micro-op taken by rename while a recovery is timed
  typedef struct packed {
    bit [63:0] pc;
    bit [FTQ_IDX_W-1:0] ftq_idx;
    bit [BLOCK_OFFSET_W-1:0] offset;
    bit [LINE_ADDR_W-1:0] line;
    bit line_ok;
    longint unsigned cycle;
  } taken_t;

  // Settings
  int unsigned access_permille;
  int unsigned inject_permille;
  int unsigned inject_after;
  int unsigned inject_count;
  int unsigned backdoor_permille;
  lth_array_e inject_class;
  string label;
  // Class of the injection armed last, which another testbench part may arm
  string armed_label;
  int unsigned inject_bits;
  int unsigned recovery_limit;
  bit campaign;
  bit measured_class;
  bit checks;

  function automatic string class_label(lth_array_e array);
    case (array)
      ARRAY_IC_TAG: return "ic_tag";
      ARRAY_IC_DATA: return "ic_data";
      ARRAY_UC_TAG: return "uc_tag";
      ARRAY_UC_DATA: return "uc_data";
      ARRAY_ITLB: return "itlb";
      ARRAY_FTQ: return "ftq";
      ARRAY_UQ: return "uq";
      ARRAY_BTB: return "btb";
      ARRAY_UBTB: return "ubtb";
      ARRAY_TAGE: return "tage";
      ARRAY_ITTAGE: return "ittage";
      default: return "rstack";
    endcase
  endfunction

  // Stored word widths that the documents give; the other classes draw
  // from the first 48 bits, which every one of their words has
  function automatic int unsigned class_word_bits(lth_array_e array);
    case (array)
      ARRAY_ITLB: return ITLB_WORD_BITS;
      ARRAY_BTB: return 104;
      ARRAY_UC_TAG: return 62;
      ARRAY_UC_DATA: return 928;
      ARRAY_FTQ: return 616;
      ARRAY_IC_TAG: return 65;
      ARRAY_IC_DATA: return 512;
      ARRAY_UQ: return 120;
      default: return 48;
    endcase
  endfunction

  // Recovery is timed for the classes that refetch; a predictor error only
  // costs a misprediction
  function automatic bit class_refetches(lth_array_e array);
    return array inside {ARRAY_IC_TAG, ARRAY_IC_DATA, ARRAY_UC_TAG, ARRAY_UC_DATA, ARRAY_ITLB,
                         ARRAY_FTQ, ARRAY_UQ};
  endfunction

  initial begin
    string name;
    access_permille = arg_int("apb_permille", 5);
    inject_class = ARRAY_ITLB;
    if ($value$plusargs("inject_class=%s", name)) begin
      bit found;
      found = 1'b0;
      for (int k = 0; k < CLASSES; k++) begin
        if (class_label(lth_array_e'(k)) == name) begin
          inject_class = lth_array_e'(k);
          found = 1'b1;
        end
      end
      if (!found) tb_error($sformatf("APB: unknown +inject_class=%s", name));
    end
    label = class_label(inject_class);
    inject_permille = arg_int("apb_inject_permille", arg_int("apb_itlb_inject_permille", 0));
    backdoor_permille = arg_int("backdoor_permille", arg_int("itlb_backdoor_permille", 0));
    inject_after = arg_int("apb_inject_after", 0);
    inject_count = arg_int("apb_inject_count", 0);
    inject_bits = arg_int("inject_bits", class_word_bits(inject_class));
    recovery_limit = arg_int("l2_latency", 20) + 60;
    uc_recovery_limit = recovery_limit;
    checks = arg_int("apb_checks", 0) != 0;
    final_drop_check = arg_int("final_drop_count", 0) != 0;
    // The register checks use backdoor flips only as a source of reports
    campaign = !checks &&
        (inject_permille != 0 || backdoor_permille != 0 || arg_int("ftq_queued_flips", 0) != 0 ||
         arg_int("ftq_move_flips", 0) != 0);
    measured_class = class_refetches(inject_class);
  end

  // What the testbench knows of the registers: enables are plain RW, and a
  // counter only grows between writes
  logic [31:0] enable_value;
  logic [31:0] poison_floor;
  logic [31:0] drop_floor;
  logic [31:0] ce_floor[CLASSES];
  bit inject_armed;
  longint unsigned armed_at;
  longint unsigned polled_at;
  bit cancel_queued;

  bit reset_seen_high;
  bit first_access;
  bit reset_reads_queued;
  int unsigned wait_cycles;
  int unsigned accesses;
  int unsigned injections_armed;
  int unsigned injections_done;
  int unsigned injections_cancelled;
  int unsigned backdoor_flips;
  int unsigned detections;
  bit p2_override_q;
  logic [31:0] campaign_count;
  int unsigned reports_seen;

  apb_op_t ops[$];
  apb_op_t current;
  bit current_directed;

  // Class name in cover points: itlb, uc_tag, uc_data and so on
  function automatic string class_tag(int unsigned k);
    string name;
    lth_array_e array;
    array = lth_array_e'(k);
    name  = array.name();
    return name.substr(6, name.len() - 1).tolower();
  endfunction

  function automatic int reg_of(logic [11:0] addr);
    int word;
    word = int'(addr[11:2]);
    if (word <= 4) return word;
    if (word >= 'h40 && word < 'h40 + CLASSES) return 16 + word - 'h40;
    if (word >= 'h80 && word < 'h80 + CLASSES) return 32 + word - 'h80;
    return -1;
  endfunction

  function automatic logic [11:0] record_addr(lth_array_e array);
    return ERR_RECORD + 12'(int'(array) * 4);
  endfunction

  function automatic logic [11:0] count_addr(lth_array_e array);
    return CE_COUNT + 12'(int'(array) * 4);
  endfunction

  // The checks aim most accesses at the registers the predictors' reports
  // update, so that writes meet reports
  function automatic logic [11:0] checks_addr();
    int pick;
    pick = $urandom_range(99);
    if (pick < 20) return IRQ_STATUS;
    if (pick < 40) return record_addr(inject_class);
    if (pick < 55) return ERR_RECORD + 12'($urandom_range(CLASSES - 1, ARRAY_BTB) * 4);
    if (pick < 75) return count_addr(inject_class);
    if (pick < 85) return CE_COUNT + 12'($urandom_range(CLASSES - 1, ARRAY_BTB) * 4);
    if (pick < 95) return ($urandom_range(1) == 1) ? POISON_COUNT : DROP_COUNT;
    return random_addr();
  endfunction

  function automatic logic [11:0] random_addr();
    int pick;
    pick = $urandom_range(99);
    if (pick < 30) return 12'($urandom_range(4) * 4);
    if (pick < 50) return ERR_RECORD + 12'($urandom_range(CLASSES - 1) * 4);
    if (pick < 70) return CE_COUNT + 12'($urandom_range(CLASSES - 1) * 4);
    return 12'($urandom_range(1023) * 4);
  endfunction

  function automatic void forget_registers();
    enable_value = '0;
    poison_floor = '0;
    drop_floor   = '0;
    foreach (ce_floor[k]) ce_floor[k] = '0;
    inject_armed  = 0;
    cancel_queued = 0;
  endfunction

  function automatic void queue_op(bit write, logic [11:0] addr, logic [31:0] data,
                                   purpose_e purpose, logic [31:0] expect_value = '0);
    apb_op_t op;
    op.write = write;
    op.addr = addr;
    op.data = data;
    op.strb = write ? 4'hf : 4'h0;
    op.purpose = purpose;
    op.expect_value = expect_value;
    ops.push_back(op);
  endfunction

  // Exact model of the bank in the register checks: IRQ_STATUS, the records
  // and the corrected-error counters follow the reports that reach the bank
  // and the APB writes, the write applying first
  logic [31:0] model_status;
  logic [31:0] model_record[CLASSES];
  logic [31:0] model_count[CLASSES];
  bit model_irq;
  bit model_valid;

  function automatic void model_write(logic [11:0] addr, logic [31:0] data, logic [3:0] strb);
    logic [31:0] mask;
    int r;
    mask = {{8{strb[3]}}, {8{strb[2]}}, {8{strb[1]}}, {8{strb[0]}}};
    r = reg_of(addr);
    if (r == 0) model_status &= ~(data & mask & IRQ_BITS);
    if (r >= 16 && r < 16 + CLASSES) begin
      if (data[31] && strb[3]) model_record[r-16] &= 32'h4000_0000;
      if (data[30] && strb[3]) model_record[r-16][30] = 1'b0;
    end
    if (r >= 32 && r < 32 + CLASSES) begin
      model_count[r-32] = ((model_count[r-32] & ~mask) | (data & mask)) & CE_MAX;
    end
  endfunction

  function automatic void model_report(int k, lth_err_report_t report);
    model_status[k] = 1'b1;
    if (model_record[k][31]) model_record[k][30] = 1'b1;
    else model_record[k] = {1'b1, model_record[k][30], 13'd0, report.corrected, report.location};
    if (report.corrected && model_count[k] != CE_MAX) model_count[k]++;
  endfunction

  // Poisoned fills and dropped updates, for the window check of their counters
  longint unsigned poison_first[$];
  longint unsigned poison_last[$];
  longint unsigned drop_cycles[$];
  bit [L2_BEATS-1:0] beat_poison[MSHR_COUNT];
  bit poison_base_known;
  bit drop_base_known;
  logic [31:0] poison_base;
  longint unsigned poison_base_at;
  logic [31:0] drop_base;
  longint unsigned drop_base_at;

  function automatic logic [31:0] saturate_add(logic [31:0] base, longint unsigned count);
    longint unsigned sum;
    sum = longint'(base) + count;
    return (sum > longint'(EVENT_MAX)) ? EVENT_MAX : 32'(sum);
  endfunction

  function automatic void check_event_counter(string name, logic [31:0] data, logic [31:0] base,
                                              longint unsigned base_at, longint unsigned firsts[$],
                                              longint unsigned lasts[$]);
    longint unsigned settled;
    longint unsigned started;
    logic [31:0] low;
    logic [31:0] high;
    settled = 0;
    started = 0;
    // An event close to the write may land before or after it
    foreach (firsts[i]) begin
      if (firsts[i] + EVENT_SETTLE >= base_at && firsts[i] <= tb_cycle) started++;
      if (lasts[i] > base_at && lasts[i] + EVENT_SETTLE < tb_cycle) settled++;
    end
    low  = saturate_add(base, settled);
    high = saturate_add(base, started);
    if (data < low || data > high) begin
      tb_error($sformatf("APB: %s reads %h, between %h and %h expected", name, data, low, high));
    end
    if (data == EVENT_MAX) cover_hit($sformatf("%s_saturated", name));
  endfunction

  // DROP_COUNT read once the run is over, against the dropped updates since
  // its last full write. Random accesses then only read it.
  bit final_drop_check;
  bit final_drop_done;
  logic [31:0] final_drop_count;
  int unsigned final_drops_seen;

  function automatic void read_drop_count();
    final_drop_done = 1'b0;
    queue_op(1'b0, DROP_COUNT, '0, DO_FINAL);
  endfunction

  function automatic void final_drop_read(logic [31:0] data);
    final_drop_count = data;
    final_drops_seen = 0;
    foreach (drop_cycles[i]) if (drop_cycles[i] > drop_base_at) final_drops_seen++;
`ifndef LTH_TB_PORTS_ONLY
    if (!checks && drop_base_known)
      check_event_counter("drop_count", data, drop_base, drop_base_at, drop_cycles, drop_cycles);
`endif
    final_drop_done = 1'b1;
  endfunction

  // Read value against the register map, and the exact model in the checks
  function automatic void check_read(logic [11:0] addr, logic [31:0] data);
    int r;
    r = reg_of(addr);
    if (checks && model_valid) begin
      if (r == 0 && data[ARRAY_CLASSES-1:0] != model_status[ARRAY_CLASSES-1:0]) begin
        tb_error($sformatf("APB: IRQ_STATUS reads %h, model %h", data, model_status));
      end
      if (r >= 16 && r < 16 + CLASSES && data != model_record[r-16]) begin
        tb_error($sformatf(
                 "APB: ERR_RECORD[%0d] reads %h, model %h", r - 16, data, model_record[r-16]));
      end
      if (r >= 32 && r < 32 + CLASSES && data != model_count[r-32]) begin
        tb_error($sformatf("APB: CE_COUNT[%0d] reads %h, model %h", r - 32, data, model_count[r-32]
                 ));
      end
      if (r >= 16 && r < 16 + CLASSES && data[30]) cover_hit("record_overflow_seen");
      if (r >= 32 && r < 32 + CLASSES && data == CE_MAX) cover_hit("ce_count_saturated");
    end
    case (r)
      0: if ((data & ~IRQ_BITS) != 0) tb_error($sformatf("APB: IRQ_STATUS reads %h", data));
      1:
      if (data != enable_value) begin
        tb_error($sformatf("APB: IRQ_ENABLE reads %h, %h was written", data, enable_value));
      end
      2: begin
        if ((data & ~INJECT_FIELDS) != 0) tb_error($sformatf("APB: INJECT reads %h", data));
        if (data[0] && !inject_armed) tb_error("APB: INJECT armed without a write");
        if (!data[0] && inject_armed) begin
          inject_armed = 0;
          if (!cancel_queued) begin
            injections_done++;
            tb_info($sformatf("%s injection done", armed_label));
            cover_hit($sformatf("apb_%s_inject_done", armed_label));
          end
        end
      end
      3: begin
        if (data < poison_floor && poison_base_known) begin
          tb_error($sformatf("APB: POISON_COUNT fell to %h", data));
        end
        poison_floor = data;
        if (checks && poison_base_known)
          check_event_counter("poison_count", data, poison_base, poison_base_at, poison_first,
                              poison_last);
      end
      4: begin
        if (data < drop_floor && drop_base_known) begin
          tb_error($sformatf("APB: DROP_COUNT fell to %h", data));
        end
        drop_floor = data;
        if (checks && drop_base_known)
          check_event_counter("drop_count", data, drop_base, drop_base_at, drop_cycles,
                              drop_cycles);
      end
      default: begin
        if (r >= 16 && r < 16 + CLASSES) begin
          if ((data & ~RECORD_FIELDS) != 0) begin
            tb_error($sformatf("APB: ERR_RECORD[%0d] reads %h", r - 16, data));
          end
          if (data[31])
            cover_hit($sformatf("apb_%s_error_recorded", class_label(lth_array_e'(r - 16))));
        end else if (r >= 32 && r < 32 + CLASSES) begin
          if ((data & ~CE_MAX) != 0 || data < ce_floor[r-32]) begin
            tb_error($sformatf("APB: CE_COUNT[%0d] reads %h", r - 32, data));
          end
          ce_floor[r-32] = data;
        end
      end
    endcase
  endfunction

  // Effect of a write on what the testbench knows
  function automatic void note_write(logic [11:0] addr, logic [31:0] data, logic [3:0] strb);
    logic [31:0] mask;
    int r;
    mask = {{8{strb[3]}}, {8{strb[2]}}, {8{strb[1]}}, {8{strb[0]}}};
    r = reg_of(addr);
    case (r)
      1: enable_value = ((enable_value & ~mask) | (data & mask)) & IRQ_BITS;
      2: begin
        if (inject_armed && strb[0] && !data[0]) cancel_queued = 1'b1;
        if (!inject_armed && strb[0] && data[0] && int'(data[7:4]) < CLASSES) begin
          inject_armed = 1;
          cancel_queued = 0;
          armed_at = tb_cycle;
          polled_at = tb_cycle;
          injections_armed++;
          armed_label = class_label(lth_array_e'(data[7:4]));
          tb_info($sformatf("%s injection armed at bit %0d", armed_label, data[25:16]));
          cover_hit($sformatf("apb_%s_inject_armed", armed_label));
        end
      end
      // A partial write keeps bytes that may have grown since the last
      // read, so only a full write gives the counter check a new base
      3: begin
        poison_floor = (poison_floor & ~mask) | (data & mask);
        poison_base_known = strb == 4'hf;
        poison_base = poison_floor;
        poison_base_at = tb_cycle;
      end
      4: begin
        drop_floor = (drop_floor & ~mask) | (data & mask);
        drop_base_known = strb == 4'hf;
        drop_base = drop_floor;
        drop_base_at = tb_cycle;
      end
      default: if (r >= 32 && r < 32 + CLASSES) ce_floor[r-32] = (data & mask) & CE_MAX;
    endcase
  endfunction

  // Idle windows of the back end hold rename, so a recovery timed across
  // one says nothing about the front end
  function automatic bit idle_now();
    return tb_cycle < lth_tb_top.u_backend.idle_until;
  endfunction

  // The record is written up to two cycles after the read that found the
  // error, so the read counts as on a wrong path when the back end was
  // waiting to correct one in any of the last four cycles
  bit [3:0] wrong_path_history;

  always @(posedge clk) begin
    wrong_path_history <= {
      wrong_path_history[2:0], lth_tb_top.u_backend.pend_valid || lth_tb_top.u_backend.driving
    };
  end

  function automatic bit wrong_path_now();
    return wrong_path_history != 0;
  endfunction

  function automatic void note_injection_point();
    cover_hit($sformatf("%s_inject_%s", label, idle_now() ? "idle" : "busy"));
  endfunction

  // Every flip goes to a word that holds no earlier flip, so each error is a
  // single-bit one. Queue slots and FTQ rows are rewritten within a few
  // hundred cycles, the arrays' words may stay for the whole run.
  localparam longint unsigned REWRITE_CYCLES = 300;
  longint unsigned flipped_at[string];

  function automatic bit word_clean(string key, bit rewritten_soon);
    if (!flipped_at.exists(key)) return 1'b1;
    return rewritten_soon && tb_cycle > flipped_at[key] + REWRITE_CYCLES;
  endfunction

  // Trace steps ahead of the back end that can still be in the front end
  localparam int unsigned LOOKAHEAD_STEPS = 160;

`ifndef LTH_TB_PORTS_ONLY
  // I-cache tag word or half line of a valid way, the row being the set.
  // With +ic_flip_ahead_pct that share of flips goes to a set that the
  // correct path fetches 40 to 160 steps ahead of the back end, because
  // on a small program most random sets hold lines that it has left.
  localparam int unsigned FLIP_AHEAD_MIN = 40;
  int unsigned ic_flip_ahead_pct;

  initial ic_flip_ahead_pct = arg_int("ic_flip_ahead_pct", 0);

  function automatic bit icache_flip(bit tag);
    int set;
    int way;
    int half;
    int bit_index;
    bit found;
    found = 1'b0;
    if (chance(ic_flip_ahead_pct)) begin
      for (int attempt = 0; attempt < 32 && !found; attempt++) begin
        int unsigned step;
        step = backend_cursor + $urandom_range(LOOKAHEAD_STEPS - 1, FLIP_AHEAD_MIN);
        if (step >= trace_steps.size()) break;
        set = int'(trace_steps[step].pc[13:6]);
        way = $urandom_range(3);
        found = lth_tb_top.u_dut.u_icache.u_arrays.valid_q[set][way] &&
            word_clean($sformatf("%0d.%0d", set, way), 1'b0);
      end
    end
    for (int attempt = 0; attempt < 32 && !found; attempt++) begin
      set = $urandom_range(255);
      way = $urandom_range(3);
      found = lth_tb_top.u_dut.u_icache.u_arrays.valid_q[set][way] &&
          word_clean($sformatf("%0d.%0d", set, way), 1'b0);
    end
    if (!found) return 1'b0;
    flipped_at[$sformatf("%0d.%0d", set, way)] = tb_cycle;
    half = $urandom_range(1);
    bit_index = tag ? $urandom_range(64) : $urandom_range(255);
    case ({
      tag, 2'(way), 1'(half)
    })
      4'b0_00_0:
      lth_tb_top.u_dut.u_icache.u_arrays.g_way[0].g_half[0].u_data_ram.backdoor_flip(set,
                                                                                     bit_index);
      4'b0_00_1:
      lth_tb_top.u_dut.u_icache.u_arrays.g_way[0].g_half[1].u_data_ram.backdoor_flip(set,
                                                                                     bit_index);
      4'b0_01_0:
      lth_tb_top.u_dut.u_icache.u_arrays.g_way[1].g_half[0].u_data_ram.backdoor_flip(set,
                                                                                     bit_index);
      4'b0_01_1:
      lth_tb_top.u_dut.u_icache.u_arrays.g_way[1].g_half[1].u_data_ram.backdoor_flip(set,
                                                                                     bit_index);
      4'b0_10_0:
      lth_tb_top.u_dut.u_icache.u_arrays.g_way[2].g_half[0].u_data_ram.backdoor_flip(set,
                                                                                     bit_index);
      4'b0_10_1:
      lth_tb_top.u_dut.u_icache.u_arrays.g_way[2].g_half[1].u_data_ram.backdoor_flip(set,
                                                                                     bit_index);
      4'b0_11_0:
      lth_tb_top.u_dut.u_icache.u_arrays.g_way[3].g_half[0].u_data_ram.backdoor_flip(set,
                                                                                     bit_index);
      4'b0_11_1:
      lth_tb_top.u_dut.u_icache.u_arrays.g_way[3].g_half[1].u_data_ram.backdoor_flip(set,
                                                                                     bit_index);
      4'b1_00_0, 4'b1_00_1:
      lth_tb_top.u_dut.u_icache.u_arrays.g_way[0].u_tag_ram.backdoor_flip(set, bit_index);
      4'b1_01_0, 4'b1_01_1:
      lth_tb_top.u_dut.u_icache.u_arrays.g_way[1].u_tag_ram.backdoor_flip(set, bit_index);
      4'b1_10_0, 4'b1_10_1:
      lth_tb_top.u_dut.u_icache.u_arrays.g_way[2].u_tag_ram.backdoor_flip(set, bit_index);
      4'b1_11_0, 4'b1_11_1:
      lth_tb_top.u_dut.u_icache.u_arrays.g_way[3].u_tag_ram.backdoor_flip(set, bit_index);
      default: ;
    endcase
    tb_info($sformatf(
            "I-cache set %0d way %0d %s bit %0d flipped",
            set,
            way,
            tag ? "tag" : $sformatf(
                "data half %0d", half
            ),
            bit_index
            ));
    return 1'b1;
  endfunction

  // A queued micro-op that will be read from its bank again: slots at 14
  // or more from the head always are
  localparam int unsigned UQ_REREAD_DISTANCE = 14;
  localparam int unsigned UQ_WORD_BITS = 120;

  function automatic bit queue_flip();
    int occupancy;
    occupancy = int'(7'(lth_tb_top.u_dut.u_uop_queue.tail_q - lth_tb_top.u_dut.u_uop_queue.head_q));
    if (occupancy <= UQ_REREAD_DISTANCE) return 1'b0;
    return queue_slot_flip($urandom_range(occupancy - 1, UQ_REREAD_DISTANCE));
  endfunction

  // The queue slot this many places behind the head
  function automatic bit queue_slot_flip(int distance);
    int slot;
    int bit_index;
    slot = (int'(lth_tb_top.u_dut.u_uop_queue.head_q) + distance) % 64;
    if (!word_clean($sformatf("%0d", slot), 1'b1)) return 1'b0;
    flipped_at[$sformatf("%0d", slot)] = tb_cycle;
    bit_index = $urandom_range(UQ_WORD_BITS - 1);
    case (slot % 8)
      0: lth_tb_top.u_dut.u_uop_queue.g_bank[0].u_bank.backdoor_flip(slot / 8, bit_index);
      1: lth_tb_top.u_dut.u_uop_queue.g_bank[1].u_bank.backdoor_flip(slot / 8, bit_index);
      2: lth_tb_top.u_dut.u_uop_queue.g_bank[2].u_bank.backdoor_flip(slot / 8, bit_index);
      3: lth_tb_top.u_dut.u_uop_queue.g_bank[3].u_bank.backdoor_flip(slot / 8, bit_index);
      4: lth_tb_top.u_dut.u_uop_queue.g_bank[4].u_bank.backdoor_flip(slot / 8, bit_index);
      5: lth_tb_top.u_dut.u_uop_queue.g_bank[5].u_bank.backdoor_flip(slot / 8, bit_index);
      6: lth_tb_top.u_dut.u_uop_queue.g_bank[6].u_bank.backdoor_flip(slot / 8, bit_index);
      7: lth_tb_top.u_dut.u_uop_queue.g_bank[7].u_bank.backdoor_flip(slot / 8, bit_index);
      default: ;
    endcase
    tb_info($sformatf("queue slot %0d bit %0d flipped", slot, bit_index));
    return 1'b1;
  endfunction

  // A TAGE or indirect predictor row; every RAM has at least 256 rows a
  // bank, and an unused row fails parity too when it is looked up
  function automatic bit predictor_flip(bit indirect);
    int table_index;
    int bank;
    int part;
    int row;
    int bit_index;
    table_index = indirect ? 7 : $urandom_range(6);
    bank = $urandom_range(1);
    part = $urandom_range(1);
    row = $urandom_range(255);
    if (!word_clean($sformatf("t%0d.%0d.%0d.%0d", table_index, bank, part, row), 1'b0)) return 1'b0;
    flipped_at[$sformatf("t%0d.%0d.%0d.%0d", table_index, bank, part, row)] = tb_cycle;
    bit_index = $urandom_range(table_index == 7 ? 58 : (table_index == 0 ? 4 : 17));
    case ({
      3'(table_index), 1'(bank), 1'(part)
    })
      {
        3'd0, 1'd0, 1'd0
      } :
      lth_tb_top.u_dut.u_bpu.u_tage.u_bimodal.g_bank[0].g_part[0].u_ram.backdoor_flip(row,
                                                                                      bit_index);
      {
        3'd0, 1'd0, 1'd1
      } :
      lth_tb_top.u_dut.u_bpu.u_tage.u_bimodal.g_bank[0].g_part[1].u_ram.backdoor_flip(row,
                                                                                      bit_index);
      {
        3'd0, 1'd1, 1'd0
      } :
      lth_tb_top.u_dut.u_bpu.u_tage.u_bimodal.g_bank[1].g_part[0].u_ram.backdoor_flip(row,
                                                                                      bit_index);
      {
        3'd0, 1'd1, 1'd1
      } :
      lth_tb_top.u_dut.u_bpu.u_tage.u_bimodal.g_bank[1].g_part[1].u_ram.backdoor_flip(row,
                                                                                      bit_index);
      {
        3'd1, 1'd0, 1'd0
      }, {
        3'd1, 1'd0, 1'd1
      } :
      lth_tb_top.u_dut.u_bpu.u_tage.g_table[0].u_table.g_bank[0].g_part[0].u_ram.backdoor_flip(
          row, bit_index);
      {
        3'd1, 1'd1, 1'd0
      }, {
        3'd1, 1'd1, 1'd1
      } :
      lth_tb_top.u_dut.u_bpu.u_tage.g_table[0].u_table.g_bank[1].g_part[0].u_ram.backdoor_flip(
          row, bit_index);
      {
        3'd2, 1'd0, 1'd0
      }, {
        3'd2, 1'd0, 1'd1
      } :
      lth_tb_top.u_dut.u_bpu.u_tage.g_table[1].u_table.g_bank[0].g_part[0].u_ram.backdoor_flip(
          row, bit_index);
      {
        3'd2, 1'd1, 1'd0
      }, {
        3'd2, 1'd1, 1'd1
      } :
      lth_tb_top.u_dut.u_bpu.u_tage.g_table[1].u_table.g_bank[1].g_part[0].u_ram.backdoor_flip(
          row, bit_index);
      {
        3'd3, 1'd0, 1'd0
      }, {
        3'd3, 1'd0, 1'd1
      } :
      lth_tb_top.u_dut.u_bpu.u_tage.g_table[2].u_table.g_bank[0].g_part[0].u_ram.backdoor_flip(
          row, bit_index);
      {
        3'd3, 1'd1, 1'd0
      }, {
        3'd3, 1'd1, 1'd1
      } :
      lth_tb_top.u_dut.u_bpu.u_tage.g_table[2].u_table.g_bank[1].g_part[0].u_ram.backdoor_flip(
          row, bit_index);
      {
        3'd4, 1'd0, 1'd0
      }, {
        3'd4, 1'd0, 1'd1
      } :
      lth_tb_top.u_dut.u_bpu.u_tage.g_table[3].u_table.g_bank[0].g_part[0].u_ram.backdoor_flip(
          row, bit_index);
      {
        3'd4, 1'd1, 1'd0
      }, {
        3'd4, 1'd1, 1'd1
      } :
      lth_tb_top.u_dut.u_bpu.u_tage.g_table[3].u_table.g_bank[1].g_part[0].u_ram.backdoor_flip(
          row, bit_index);
      {
        3'd5, 1'd0, 1'd0
      }, {
        3'd5, 1'd0, 1'd1
      } :
      lth_tb_top.u_dut.u_bpu.u_tage.g_table[4].u_table.g_bank[0].g_part[0].u_ram.backdoor_flip(
          row, bit_index);
      {
        3'd5, 1'd1, 1'd0
      }, {
        3'd5, 1'd1, 1'd1
      } :
      lth_tb_top.u_dut.u_bpu.u_tage.g_table[4].u_table.g_bank[1].g_part[0].u_ram.backdoor_flip(
          row, bit_index);
      {
        3'd6, 1'd0, 1'd0
      }, {
        3'd6, 1'd0, 1'd1
      } :
      lth_tb_top.u_dut.u_bpu.u_tage.g_table[5].u_table.g_bank[0].g_part[0].u_ram.backdoor_flip(
          row, bit_index);
      {
        3'd6, 1'd1, 1'd0
      }, {
        3'd6, 1'd1, 1'd1
      } :
      lth_tb_top.u_dut.u_bpu.u_tage.g_table[5].u_table.g_bank[1].g_part[0].u_ram.backdoor_flip(
          row, bit_index);
      {
        3'd7, 1'd0, 1'd0
      }, {
        3'd7, 1'd0, 1'd1
      } :
      lth_tb_top.u_dut.u_bpu.u_ittage.u_table.g_bank[0].g_part[0].u_ram.backdoor_flip(row,
                                                                                      bit_index);
      {
        3'd7, 1'd1, 1'd0
      }, {
        3'd7, 1'd1, 1'd1
      } :
      lth_tb_top.u_dut.u_bpu.u_ittage.u_table.g_bank[1].g_part[0].u_ram.backdoor_flip(row,
                                                                                      bit_index);
      default: ;
    endcase
    tb_info(
        $sformatf(
        "predictor table %0d bank %0d row %0d bit %0d flipped", table_index, bank, row, bit_index));
    return 1'b1;
  endfunction
  // A BTB word of either level; level-1 RAMs hold 256 rows a bank and way
  function automatic bit btb_flip();
    int level;
    int bank;
    int way;
    int row;
    int bit_index;
    level = $urandom_range(1);
    bank  = $urandom_range(1);
    way   = $urandom_range(level == 0 ? 3 : 5);
    row   = $urandom_range(255);
    if (!word_clean($sformatf("b%0d.%0d.%0d.%0d", level, bank, way, row), 1'b0)) return 1'b0;
    flipped_at[$sformatf("b%0d.%0d.%0d.%0d", level, bank, way, row)] = tb_cycle;
    bit_index = $urandom_range(103);
    case ({
      1'(level), 1'(bank), 3'(way)
    })
      {
        1'd0, 1'd0, 3'd0
      } :
      lth_tb_top.u_dut.u_bpu.u_btb.g_bank[0].g_l1[0].u_ram.backdoor_flip(row, bit_index);
      {
        1'd0, 1'd0, 3'd1
      } :
      lth_tb_top.u_dut.u_bpu.u_btb.g_bank[0].g_l1[1].u_ram.backdoor_flip(row, bit_index);
      {
        1'd0, 1'd0, 3'd2
      } :
      lth_tb_top.u_dut.u_bpu.u_btb.g_bank[0].g_l1[2].u_ram.backdoor_flip(row, bit_index);
      {
        1'd0, 1'd0, 3'd3
      } :
      lth_tb_top.u_dut.u_bpu.u_btb.g_bank[0].g_l1[3].u_ram.backdoor_flip(row, bit_index);
      {
        1'd1, 1'd0, 3'd0
      } :
      lth_tb_top.u_dut.u_bpu.u_btb.g_bank[0].g_l2[0].u_ram.backdoor_flip(row, bit_index);
      {
        1'd1, 1'd0, 3'd1
      } :
      lth_tb_top.u_dut.u_bpu.u_btb.g_bank[0].g_l2[1].u_ram.backdoor_flip(row, bit_index);
      {
        1'd1, 1'd0, 3'd2
      } :
      lth_tb_top.u_dut.u_bpu.u_btb.g_bank[0].g_l2[2].u_ram.backdoor_flip(row, bit_index);
      {
        1'd1, 1'd0, 3'd3
      } :
      lth_tb_top.u_dut.u_bpu.u_btb.g_bank[0].g_l2[3].u_ram.backdoor_flip(row, bit_index);
      {
        1'd1, 1'd0, 3'd4
      } :
      lth_tb_top.u_dut.u_bpu.u_btb.g_bank[0].g_l2[4].u_ram.backdoor_flip(row, bit_index);
      {
        1'd1, 1'd0, 3'd5
      } :
      lth_tb_top.u_dut.u_bpu.u_btb.g_bank[0].g_l2[5].u_ram.backdoor_flip(row, bit_index);
      {
        1'd0, 1'd1, 3'd0
      } :
      lth_tb_top.u_dut.u_bpu.u_btb.g_bank[1].g_l1[0].u_ram.backdoor_flip(row, bit_index);
      {
        1'd0, 1'd1, 3'd1
      } :
      lth_tb_top.u_dut.u_bpu.u_btb.g_bank[1].g_l1[1].u_ram.backdoor_flip(row, bit_index);
      {
        1'd0, 1'd1, 3'd2
      } :
      lth_tb_top.u_dut.u_bpu.u_btb.g_bank[1].g_l1[2].u_ram.backdoor_flip(row, bit_index);
      {
        1'd0, 1'd1, 3'd3
      } :
      lth_tb_top.u_dut.u_bpu.u_btb.g_bank[1].g_l1[3].u_ram.backdoor_flip(row, bit_index);
      {
        1'd1, 1'd1, 3'd0
      } :
      lth_tb_top.u_dut.u_bpu.u_btb.g_bank[1].g_l2[0].u_ram.backdoor_flip(row, bit_index);
      {
        1'd1, 1'd1, 3'd1
      } :
      lth_tb_top.u_dut.u_bpu.u_btb.g_bank[1].g_l2[1].u_ram.backdoor_flip(row, bit_index);
      {
        1'd1, 1'd1, 3'd2
      } :
      lth_tb_top.u_dut.u_bpu.u_btb.g_bank[1].g_l2[2].u_ram.backdoor_flip(row, bit_index);
      {
        1'd1, 1'd1, 3'd3
      } :
      lth_tb_top.u_dut.u_bpu.u_btb.g_bank[1].g_l2[3].u_ram.backdoor_flip(row, bit_index);
      {
        1'd1, 1'd1, 3'd4
      } :
      lth_tb_top.u_dut.u_bpu.u_btb.g_bank[1].g_l2[4].u_ram.backdoor_flip(row, bit_index);
      {
        1'd1, 1'd1, 3'd5
      } :
      lth_tb_top.u_dut.u_bpu.u_btb.g_bank[1].g_l2[5].u_ram.backdoor_flip(row, bit_index);
      default: ;
    endcase
    tb_info($sformatf(
            "BTB level %0d bank %0d way %0d row %0d bit %0d flipped",
            level + 1,
            bank,
            way,
            row,
            bit_index
            ));
    return 1'b1;
  endfunction

  // A valid micro-op cache line's tag word or data row
  function automatic bit uop_cache_flip(bit tag);
    lth_uop_cache_pkg::lth_uc_line_view_t view;
    int set;
    int way;
    bit found;
    found = 1'b0;
    for (int attempt = 0; attempt < 32 && !found; attempt++) begin
      set   = $urandom_range(63);
      way   = $urandom_range(7);
      view  = lth_tb_top.u_dut.u_uop_cache.backdoor_read_line(set, way);
      found = view.valid && word_clean($sformatf("%0d.%0d", set, way), 1'b0);
    end
    if (!found) return 1'b0;
    flipped_at[$sformatf("%0d.%0d", set, way)] = tb_cycle;
    // The sweep's lookup check must not judge a lookup that read the set
    // before this flip
    uc_flip_cycle[set] = tb_cycle;
    if (tag) lth_tb_top.u_dut.u_uop_cache.backdoor_flip_tag(set, way, $urandom_range(61));
    else lth_tb_top.u_dut.u_uop_cache.backdoor_flip_data(set, way, $urandom_range(927));
    tb_info($sformatf("micro-op cache set %0d way %0d %s flipped", set, way, tag ? "tag " : "data"
            ));
    return 1'b1;
  endfunction
  // Backdoor: one stored bit of the class flipped in place
  bit backdoor_missing_reported;

  function automatic bit backdoor_flip();
    int candidates[$];
    int entry;
    int bit_index;
    case (inject_class)
      ARRAY_ITLB: begin
        for (int e = 0; e < ITLB_ENTRIES; e++) begin
          if (lth_tb_top.u_dut.u_itlb.entry_valid_q[e] &&
              !lth_tb_top.u_dut.u_itlb.itlb_entry_parity_error[e]) begin
            candidates.push_back(e);
          end
        end
        if (candidates.size() == 0) return 1'b0;
        entry = candidates[$urandom_range(candidates.size()-1)];
        bit_index = $urandom_range(ITLB_WORD_BITS - 1);
        lth_tb_top.u_dut.u_itlb.entry_word_q[entry] =
            lth_tb_top.u_dut.u_itlb.entry_word_q[entry] ^ (ITLB_WORD_BITS'(1) << bit_index);
        tb_info($sformatf("ITLB entry %0d bit %0d flipped", entry, bit_index));
        return 1'b1;
      end
      ARRAY_IC_TAG: return icache_flip(1'b1);
      ARRAY_IC_DATA: return icache_flip(1'b0);
      ARRAY_UQ: return queue_flip();
      ARRAY_TAGE: return predictor_flip(1'b0);
      ARRAY_ITTAGE: return predictor_flip(1'b1);
      ARRAY_BTB: return btb_flip();
      ARRAY_UC_TAG: return uop_cache_flip(1'b1);
      ARRAY_UC_DATA: return uop_cache_flip(1'b0);
      ARRAY_FTQ: begin
        // The address word of a live block, or of any row; a free row is
        // rewritten at its next allocation
        entry = $urandom_range(FTQ_DEPTH - 1);
        if (chance(50) && lth_tb_top.u_backend.blocks.size() != 0) begin
          entry = int'(lth_tb_top.u_backend.blocks[
                       $urandom_range(lth_tb_top.u_backend.blocks.size()-1)].idx);
        end
        bit_index = $urandom_range(FTQ_ADDR_WORD_BITS - 1);
        if (!word_clean($sformatf("f%0d", entry), 1'b1)) return 1'b0;
        flipped_at[$sformatf("f%0d", entry)] = tb_cycle;
        lth_tb_top.u_dut.u_ftq.backdoor_flip(entry, bit_index);
        tb_info($sformatf("FTQ entry %0d address bit %0d flipped", entry, bit_index));
        return 1'b1;
      end
      default: begin
        if (!backdoor_missing_reported) begin
          tb_error($sformatf("APB: no backdoor path to the %s arrays is documented", label));
          backdoor_missing_reported = 1'b1;
        end
        return 1'b0;
      end
    endcase
  endfunction

  always @(negedge clk) begin
    if (rst_n && reset_seen_high && backdoor_permille != 0 && !recovery_open && !irq_handling &&
        chance_permille(
            backdoor_permille
        )) begin
      if (backdoor_flip()) begin
        backdoor_flips++;
        note_injection_point();
        cover_hit($sformatf("%s_backdoor_flip", label));
      end
    end
  end
`endif

  // FTQ start address flipped after the fetch read: while rename holds the
  // queue full, the entry two blocks behind the one at the rename port has
  // been fetched and its micro-ops wait in the queue
  localparam int unsigned QUEUE_FILL_WAIT = 40;
  bit s3_mode;
  bit s3_pending;
  bit [FTQ_IDX_W-1:0] s3_entry;
  longint unsigned s3_window;
  longint unsigned s3_at;
  localparam int unsigned S3_WAIT = 2000;

  int unsigned s3_distance;

  initial begin
    s3_mode = arg_int("ftq_queued_flips", 0) != 0;
    s3_distance = arg_int("ftq_queued_distance", 2);
  end

`ifndef LTH_TB_PORTS_ONLY
  always @(negedge clk) begin
    if (rst_n && s3_mode && (!s3_pending || tb_cycle > s3_at + S3_WAIT) && !recovery_open &&
        !irq_handling &&
        lth_tb_top.u_backend.idle_until != s3_window &&
        lth_tb_top.u_backend.idle_until > tb_cycle + 20 &&
        lth_tb_top.u_backend.idle_until + QUEUE_FILL_WAIT <
            tb_cycle + lth_tb_top.u_backend.idle_cycles &&
        lth_tb_top.ifu_rename_valid[0]) begin
      int bit_index;
      s3_window = lth_tb_top.u_backend.idle_until;
      s3_entry  = lth_tb_top.ifu_rename_uop[0].ftq_idx + FTQ_IDX_W'(s3_distance);
      bit_index = $urandom_range(FTQ_START_BITS - 1, 1);
      // The last flip's entry is often two blocks behind rename again in the
      // next window, reported but with its lanes not yet dequeued. We skip
      // such a window, because a second flip in that row would be a double
      // error that parity cannot see.
      if (word_clean($sformatf("f%0d", s3_entry), 1'b1)) begin
        flipped_at[$sformatf("f%0d", s3_entry)] = tb_cycle;
        lth_tb_top.u_dut.u_ftq.backdoor_flip(int'(s3_entry), bit_index);
        s3_pending = 1'b1;
        s3_at = tb_cycle;
        backdoor_flips++;
        tb_info($sformatf(
                "FTQ entry %0d start bit %0d flipped while its block waits in the queue",
                s3_entry,
                bit_index
                ));
        cover_hit("ftq_start_flipped_while_queued");
      end
    end
  end
`endif

  // FTQ start address flipped in the cycle that fetch moves back into its
  // entry, so the move reads a failing start. +ftq_move_flips picks the
  // entries: 1 those no longer among the last 8 blocks handed to fetch, 2
  // the oldest held entry, whose predecessor was released, 3 the first block
  // after a redirect, which the block before it did not name, and 4 any
  // entry. The last 8 fetches and each entry's link are followed at the FTQ
  // ports.
  //
  // The programs seldom move fetch back into such an entry, so modes 1 to 3
  // set the move up. A micro-op cache refetch comes within a few fetches of
  // its lookup, so mode 1 uses a queue parity restart instead: a queue slot
  // a few places behind the head is flipped while rename idles, and the
  // restart comes once rename takes the queue up to it. Modes 2 and 3 hold
  // an entry's first micro-op from commit, refetch at it from the back end,
  // so that the same FTQ entry is given to the block again, and flip the
  // data of the micro-op cache line its lookup hits, so that the cache
  // refetches it. Mode 3 first refetches inside a block, so that the next
  // block starts where the block before it did not point, and mode 2 waits
  // until every older entry is released.
  localparam int unsigned MOVE_RECENT_FETCHES = 8;
  localparam int unsigned MOVE_FLIP_GAP = 200;
  int unsigned move_mode;
  bit move_directed;
  bit move_pending;
  bit [FTQ_IDX_W-1:0] move_entry;
  longint unsigned move_at;
  lth_ftq_ptr_t recent_fetch[$];
  int unsigned moves_seen[string];
  logic [VA_W-1:0] entry_next_va[FTQ_DEPTH];
  bit entry_linked[FTQ_DEPTH];
  int unsigned setups[string];

  initial begin
    move_mode = arg_int("ftq_move_flips", 0);
    move_directed = move_mode inside {1, 2, 3} && arg_int("ftq_move_setup", 1) != 0;
  end

`ifndef LTH_TB_PORTS_ONLY
  typedef enum int {
    SETUP_IDLE,
    SETUP_SPLIT,
    SETUP_HOLD,
    SETUP_WAIT,
    SETUP_LOOKUP,
    SETUP_MOVE
  } setup_e;

  localparam int unsigned SETUP_SPLIT_WAIT = 60;
  localparam int unsigned SETUP_HOLD_WAIT = 200;
  localparam int unsigned SETUP_WAIT_LIMIT = 300;
  localparam int unsigned SETUP_LOOKUP_WAIT = 40;
  localparam int unsigned SETUP_MOVE_WAIT = 40;
  localparam int unsigned SETUP_GAP = 20;
  setup_e setup_state = SETUP_IDLE;
  longint unsigned setup_since;
  lth_ftq_ptr_t setup_ptr;
  longint unsigned setup_window;

  function automatic void setup_enter(setup_e next);
    setup_state = next;
    setup_since = tb_cycle;
  endfunction

  function automatic void setup_abandon(string why);
    setups[why]++;
    start_hold_request = 1'b0;
    start_refetch_request = 1'b0;
    setup_enter(SETUP_IDLE);
  endfunction

  // A valid micro-op cache line starts at this address in the fetch context
  function automatic bit uc_line_starts(bit [63:0] pc);
    int unsigned set;
    lth_ctx_t ctx;
    set = pc[LINE_OFFSET_W+lth_uop_cache_pkg::UC_SET_W-1:LINE_OFFSET_W];
    ctx = lth_tb_top.u_dut.u_uop_cache.recovery_uc_ctx;
    for (int unsigned way = 0; way < UC_WAYS; way++) begin
      lth_uop_cache_pkg::lth_uc_line_view_t view;
      view = lth_tb_top.u_dut.u_uop_cache.backdoor_read_line(set, way);
      if (view.valid && view.tag_parity_ok && view.data_parity_ok &&
          view.start_va == pc[VA_W-1:0] && view.priv == ctx.priv &&
          view.mode == ctx_mode(ctx) && view.asid == ctx.asid)
        return 1'b1;
    end
    return 1'b0;
  endfunction

  function automatic bit setup_free();
    return tb_cycle > move_at + MOVE_FLIP_GAP && !move_pending && !recovery_open && !irq_handling &&
        !directed_refetch_request && !lth_tb_top.u_backend.pend_valid &&
        !lth_tb_top.u_backend.driving;
  endfunction

  // An allocation, with the link the block before it gave
  function automatic void setup_alloc(lth_ftq_ptr_t ptr, bit linked);
    if (setup_state == SETUP_SPLIT && !directed_refetch_request &&
        tb_cycle > directed_refetch_taken_at) begin
      if (linked) begin
        setup_abandon("split named");
      end else begin
        setup_ptr = ptr;
        start_hold_idx = ptr.idx;
        start_hold_request = 1'b1;
        setup_enter(SETUP_HOLD);
      end
    end else if (setup_state == SETUP_IDLE && move_mode == 2 && setup_free() &&
               tb_cycle > setup_since + SETUP_GAP) begin
      setup_ptr = ptr;
      start_hold_idx = ptr.idx;
      start_hold_request = 1'b1;
      setup_enter(SETUP_HOLD);
    end
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      recent_fetch.delete();
      setup_enter(SETUP_IDLE);
      start_hold_request = 1'b0;
      start_refetch_request = 1'b0;
    end else if (move_mode != 0) begin
      if (lth_tb_top.u_dut.u_ftq.ftq_icache_req_valid_f0 &&
          lth_tb_top.u_dut.u_ftq.icache_ftq_req_ready_f0) begin
        recent_fetch.push_front(lth_tb_top.u_dut.u_ftq.ftq_icache_req_f0.ptr);
        if (recent_fetch.size() > MOVE_RECENT_FETCHES) void'(recent_fetch.pop_back());
      end
      // A cut's new prediction is seen by an allocation in its own cycle
      if (lth_tb_top.u_dut.u_ftq.recovery_ftq_cut_valid &&
          lth_tb_top.u_dut.u_ftq.recovery_ftq_cut_pred_valid) begin
        entry_next_va[lth_tb_top.u_dut.u_ftq.recovery_ftq_cut_pos.ptr.idx] =
            lth_tb_top.u_dut.u_ftq.recovery_ftq_cut_pred.next_va;
      end
      if (lth_tb_top.u_dut.u_ftq.fag_ftq_alloc_valid_p0) begin
        lth_ftq_ptr_t ptr;
        bit [FTQ_IDX_W-1:0] prev;
        ptr = lth_tb_top.u_dut.u_ftq.ftq_fag_alloc_ptr;
        prev = ptr.idx - 1'b1;
        entry_linked[ptr.idx] =
            entry_next_va[prev] == lth_tb_top.u_dut.u_ftq.fag_ftq_alloc_p0.start_va;
        entry_next_va[ptr.idx] = lth_tb_top.u_dut.u_ftq.fag_ftq_alloc_p0.pred.next_va;
        if (move_directed) setup_alloc(ptr, entry_linked[ptr.idx]);
      end

      if (move_directed) begin
        case (setup_state)
          SETUP_IDLE: begin
            if (move_mode == 3 && setup_free() && tb_cycle > setup_since + SETUP_GAP &&
                lth_tb_top.u_backend.rob.size() != 0) begin
              directed_refetch_request = 1'b1;
              directed_refetch_not_before = tb_cycle;
              setup_enter(SETUP_SPLIT);
            end
          end
          SETUP_SPLIT: begin
            if (tb_cycle > setup_since + SETUP_SPLIT_WAIT) begin
              directed_refetch_request = 1'b0;
              setup_abandon("split not taken");
            end
          end
          SETUP_HOLD: begin
            if (start_held) setup_enter(SETUP_WAIT);
            else if (tb_cycle > setup_since + SETUP_HOLD_WAIT)
              setup_abandon("first micro-op not seen");
          end
          // The back end drops the hold once the micro-op is squashed
          SETUP_WAIT: begin
            if (!start_held) begin
              setup_abandon("held micro-op squashed");
            end else if (uc_line_starts(start_held_pc) && !recovery_open && !irq_handling &&
                         (move_mode != 2 || lth_tb_top.u_dut.u_ftq.release_q ==
                                                {setup_ptr.wrap, setup_ptr.idx})) begin
              start_refetch_request = 1'b1;
              setup_enter(SETUP_LOOKUP);
            end else if (tb_cycle > setup_since + SETUP_WAIT_LIMIT) begin
              setup_abandon(uc_line_starts(start_held_pc) ? "older entries held" : "no line built");
            end
          end
          SETUP_LOOKUP: begin
            if (tb_cycle > setup_since + SETUP_LOOKUP_WAIT) setup_abandon("no lookup");
          end
          SETUP_MOVE: begin
            if (move_pending) begin
              setups["flipped"]++;
              setup_enter(SETUP_IDLE);
            end else if (tb_cycle > setup_since + SETUP_MOVE_WAIT) begin
              setup_abandon("no move");
            end
          end
          default: ;
        endcase
      end
    end
  end

  // The lookup of the refetched block: a line it will hit gets a data flip
  always @(negedge clk) begin
    if (rst_n && move_directed && setup_state == SETUP_LOOKUP &&
        lth_tb_top.u_dut.u_uop_cache.ftq_uc_req_valid_u0 &&
        lth_tb_top.u_dut.u_uop_cache.uc_ftq_req_ready_u0 &&
        lth_tb_top.u_dut.u_uop_cache.ftq_uc_req_u0.ptr == setup_ptr) begin
      int way;
      int unsigned set;
      lth_fetch_req_t req;
      req = lth_tb_top.u_dut.u_uop_cache.ftq_uc_req_u0;
      set = req.start_va[LINE_OFFSET_W+lth_uop_cache_pkg::UC_SET_W-1:LINE_OFFSET_W];
      way = lth_tb_top.u_uc_parity.hitting_way(req,
                                               lth_tb_top.u_dut.u_uop_cache.ftq_uc_req_guess_u0,
                                               lth_tb_top.u_dut.u_uop_cache.recovery_uc_ctx);
      if (way < 0) begin
        setup_abandon("lookup misses");
      end else begin
        uc_flip_cycle[set] = tb_cycle;
        lth_tb_top.u_dut.u_uop_cache.backdoor_flip_data(set, way, $urandom_range(927));
        tb_info($sformatf("micro-op cache set %0d way %0d data flipped for the lookup of entry %0d",
                          set, way, setup_ptr.idx));
        setup_enter(SETUP_MOVE);
      end
    end
  end

  // Mode 1: one queue slot a window, once rename has let the queue fill
  always @(negedge clk) begin
    if (rst_n && move_directed && move_mode == 1 && setup_free() &&
        lth_tb_top.u_backend.idle_until != setup_window &&
        lth_tb_top.u_backend.idle_until > tb_cycle + 20 &&
        lth_tb_top.u_backend.idle_until + QUEUE_FILL_WAIT <
            tb_cycle + lth_tb_top.u_backend.idle_cycles) begin
      setup_window = lth_tb_top.u_backend.idle_until;
      if (int'(7'(lth_tb_top.u_dut.u_uop_queue.tail_q - lth_tb_top.u_dut.u_uop_queue.head_q)) >
          UQ_REREAD_DISTANCE + 2 &&
          queue_slot_flip(UQ_REREAD_DISTANCE + $urandom_range(2))) begin
        setups["queue slot flipped"]++;
      end
    end
  end

  function automatic bit move_entry_recent(lth_ftq_ptr_t ptr);
    foreach (recent_fetch[f]) if (recent_fetch[f] == ptr) return 1'b1;
    return 1'b0;
  endfunction

  function automatic bit move_entry_picked(lth_ftq_ptr_t ptr);
    bit recent;
    recent = move_entry_recent(ptr);
    case (move_mode)
      1: return !recent;
      2: return lth_tb_top.u_dut.u_ftq.release_q == {ptr.wrap, ptr.idx};
      3: return !entry_linked[ptr.idx];
      4: return 1'b1;
      default: return 1'b0;
    endcase
  endfunction

  // A queue restart brings the queue's PC along, which the move takes only
  // when the copy fails too. Only mode 1 flips at such a move.
  always @(negedge clk) begin
    if (rst_n && move_mode != 0 && (!move_pending || tb_cycle > move_at + S3_WAIT) &&
        tb_cycle > move_at + MOVE_FLIP_GAP && !recovery_open && !irq_handling &&
        lth_tb_top.u_dut.u_ftq.u_continue.move_back) begin
      lth_ftq_ptr_t ptr;
      int bit_index;
      bit queue_move;
      string kind;
      queue_move = lth_tb_top.u_dut.u_ftq.recovery_ftq_rewind_valid &&
          lth_tb_top.u_dut.u_ftq.recovery_ftq_queue_start_valid;
      kind = queue_move ? "queue restart" :
          lth_tb_top.u_dut.u_ftq.recovery_ftq_rewind_valid ? "refetch" : "extension";
      ptr = lth_tb_top.u_dut.u_ftq.recovery_ftq_rewind_valid ?
          lth_tb_top.u_dut.u_ftq.recovery_ftq_rewind_pos.ptr :
          lth_tb_top.u_dut.u_ftq.recovery_ftq_cut_pos.ptr;
      bit_index = $urandom_range(FTQ_START_BITS - 1, 1);
      moves_seen[kind]++;
      if (!move_entry_recent(ptr)) moves_seen[{kind, " old"}]++;
      if (lth_tb_top.u_dut.u_ftq.release_q == {ptr.wrap, ptr.idx})
        moves_seen[{kind, " released"}]++;
      if (!entry_linked[ptr.idx]) moves_seen[{kind, " first"}]++;
      if ((!queue_move || move_mode == 1) && move_entry_picked(ptr) &&
          word_clean($sformatf("f%0d", ptr.idx), 1'b1) &&
          !lth_tb_top.u_dut.u_ftq.u_continue.stored_start_fail) begin
        move_entry = ptr.idx;
        flipped_at[$sformatf("f%0d", move_entry)] = tb_cycle;
        lth_tb_top.u_dut.u_ftq.backdoor_flip(int'(move_entry), bit_index);
        move_pending = 1'b1;
        move_at = tb_cycle;
        backdoor_flips++;
        tb_info($sformatf("FTQ entry %0d start bit %0d flipped as fetch moves back into it (%s)",
                          move_entry, bit_index, kind));
        cover_hit("ftq_start_flipped_at_move");
        if (!move_entry_recent(ptr)) cover_hit("ftq_move_flip_beyond_recent");
        cover_hit(queue_move ? "ftq_move_flip_queue_restart" :
                  lth_tb_top.u_dut.u_ftq.recovery_ftq_rewind_valid ? "ftq_move_flip_refetch" :
                  "ftq_move_flip_extension");
      end
    end
  end

`endif

  // How often the program gave each kind of move, to tell a mode that finds
  // no entry from one that never flips
  function automatic string move_summary();
    string line;
    line = "";
    foreach (moves_seen[kind]) line = $sformatf("%s, %s %0d", line, kind, moves_seen[kind]);
    foreach (setups[why]) line = $sformatf("%s, set up: %s %0d", line, why, setups[why]);
    return line == "" ? "none" : line.substr(2, line.len() - 1);
  endfunction

  // Correct-path lanes as the back end will judge them at the coming edge
  bit correct_path_q;
  always @(negedge clk)
    correct_path_q = !(lth_tb_top.u_backend.pend_valid ||
      lth_tb_top.u_backend.driving || lth_tb_top.u_backend.ending);

  // Recovery time: from the detection, the cycle before the class's report
  // reaches the register bank, to the first micro-op of the refetched
  // instruction taken by rename. Which micro-op that is depends on the
  // class: one of the page walked again (ITLB), one of a line requested
  // again from the L2 (I-cache), the first one of the failing lookup's FTQ
  // entry at its start (micro-op cache), or simply the next one (FTQ and
  // queue, which deliver again from the failing point). A back-end
  // redirect or an idle window in between drops the sample.
  bit recovery_open;
  logic [ERR_LOCATION_W-1:0] recovery_location;
  longint unsigned recovery_start;
  taken_t recovery_taken[$];
  bit [FTQ_IDX_W+BLOCK_OFFSET_W-1:0] offered_at_detection[$];
  int unsigned recovery_samples;
  int unsigned recovery_dropped;
  int unsigned recovery_max;
  longint unsigned recovery_sum;
  longint unsigned l2_request_at[bit [LINE_ADDR_W-1:0]];
  longint unsigned l2_fill_at[bit [LINE_ADDR_W-1:0]];
  bit [LINE_ADDR_W-1:0] mshr_line[MSHR_COUNT];
  bit [VPN_W-1:0] walk_vpn;
  bit walk_seen;
  bit walk_answered;
  longint unsigned walk_answer_at;
  bit last_walk_valid;
  longint unsigned last_walk_at;
  bit [VPN_W-1:0] last_walk_vpn;
  bit redirect_in_detection;

  // Micro-op cache lookups as its u0 port and decision outputs show them.
  // The lookup in u1 is the latest one accepted, and the block in u2 the
  // one in u1 at the latest hit decision.
  typedef struct packed {
    bit valid;
    bit [63:0] pc;
    lth_fetch_pos_t pos;
  } uc_block_t;

  uc_block_t uc_u1_block;
  uc_block_t uc_u2_block;
  uc_block_t uc_u1_history[2];
  uc_block_t uc_u2_history[2];
  bit uc_squash_history[2];
  lth_fetch_pos_t uc_squash_pos_history[2];
  uc_block_t recovery_block;

  // The read that found each I-cache error, kept by location until the
  // error is reported. Only a fetch that rename goes on to take needs the
  // line again. A prefetch or invalidation probe, a fetch that a squash
  // removes and a block that the micro-op cache delivers instead refetch
  // nothing the back end waits for, so no sample is timed for them. A squash
  // often restarts fetch inside the same line, so a squashed fetch counts as
  // needed when a fetch reads its line again within a few cycles.
  typedef enum int unsigned {
    FOUND_BY_FETCH,
    FOUND_BY_PREFETCH,
    FOUND_BY_PROBE
  } found_by_e;

  typedef struct packed {
    found_by_e source;
    lth_fetch_pos_t pos;
    logic [VA_W-LINE_OFFSET_W-1:0] line_va;
    bit squashed;
    longint unsigned squash_cycle;
    bit read_again;
    bit uc_taken;
  } found_read_t;

  localparam int unsigned UC_TAKE_CYCLES = 4;
  localparam int unsigned READ_AGAIN_WAIT = 8;

  found_read_t last_read;
  bit last_read_valid;
  found_read_t error_found[bit [ERR_LOCATION_W-1:0]];
  found_read_t recovery_found;
  bit recovery_found_known;
  bit [UC_TAKE_CYCLES-1:0] uc_take_valid_history;
  lth_ftq_ptr_t uc_take_ptr_history[UC_TAKE_CYCLES];
  int unsigned unneeded_errors;
  int unsigned unneeded_by[string];

  // FTQ entries as rename and commit show them. An error in an entry whose
  // micro-ops have all been delivered refetches nothing, so it has no
  // recovery time. The update read of a committed entry comes within a few
  // cycles of its commit, after which the index may hold a new block.
  localparam int unsigned UPDATE_READ_WAIT = 6;

  typedef struct packed {
    bit live;
    bit delivered;
    bit committed;
    longint unsigned committed_at;
  } ftq_seen_t;

  ftq_seen_t ftq_seen[FTQ_DEPTH];
  bit [FTQ_IDX_W-1:0] ftq_rename_order[$];
  int unsigned ftq_no_refetch_errors;
  int unsigned ftq_meta_errors;

  function automatic void ftq_forget(bit [FTQ_IDX_W-1:0] idx);
    foreach (ftq_rename_order[i]) begin
      if (ftq_rename_order[i] == idx) begin
        ftq_rename_order.delete(i);
        break;
      end
    end
    ftq_seen[idx] = '0;
  endfunction

  // Takes of the cycle first, then a back-end redirect, which removes the
  // younger blocks and cuts its own one (dropped at offset 0), then a commit
  function automatic void ftq_track();
    bit [FTQ_IDX_W-1:0] idx;
    if (lth_tb_top.rename_ifu_ready) begin
      for (int lane = 0; lane < RENAME_WIDTH; lane++) begin
        if (lth_tb_top.ifu_rename_valid[lane]) begin
          idx = lth_tb_top.ifu_rename_uop[lane].ftq_idx;
          if (ftq_rename_order.size() == 0 || ftq_rename_order[$] != idx || ftq_seen[idx].delivered) begin
            ftq_forget(idx);
            ftq_rename_order.push_back(idx);
            ftq_seen[idx].live = 1'b1;
          end
          if (lth_tb_top.ifu_rename_uop[lane].end_of_block) ftq_seen[idx].delivered = 1'b1;
        end
      end
    end
    if (lth_tb_top.be_ifu_redirect_valid && lth_tb_top.ifu_be_redirect_ready) begin
      lth_redirect_t redirect;
      int position;
      redirect = lth_tb_top.be_ifu_redirect;
      position = -1;
      foreach (ftq_rename_order[i]) if (ftq_rename_order[i] == redirect.ftq_idx) position = i;
      if (position >= 0) begin
        while (ftq_rename_order.size() > position + 1) ftq_forget(ftq_rename_order[$]);
        if (redirect.offset == 0 && redirect.cause inside {CAUSE_EXCEPTION, CAUSE_REFETCH}) begin
          ftq_forget(redirect.ftq_idx);
        end else begin
          ftq_seen[redirect.ftq_idx].delivered = 1'b1;
        end
      end
    end
    if (lth_tb_top.be_ifu_commit_valid && lth_tb_top.ifu_be_commit_ready) begin
      idx = lth_tb_top.be_ifu_commit_ftq_idx;
      ftq_seen[idx].committed = 1'b1;
      ftq_seen[idx].committed_at = tb_cycle;
    end
  endfunction

  // An end-of-block micro-op offered when the report comes was fetched
  // before the error, like every micro-op offered then
  function automatic bit ftq_all_delivered(bit [FTQ_IDX_W-1:0] idx);
    for (int lane = 0; lane < RENAME_WIDTH; lane++) begin
      if (lth_tb_top.ifu_rename_valid[lane] && lth_tb_top.ifu_rename_uop[lane].end_of_block &&
          lth_tb_top.ifu_rename_uop[lane].ftq_idx == idx)
        return 1'b1;
    end
    return ftq_seen[idx].live && ftq_seen[idx].delivered &&
        (!ftq_seen[idx].committed || tb_cycle - ftq_seen[idx].committed_at <= UPDATE_READ_WAIT);
  endfunction

  function automatic bit recovery_match(taken_t uop);
    // Micro-ops offered at rename when the error was reported were fetched
    // before it
    foreach (offered_at_detection[i]) begin
      if (offered_at_detection[i] == {uop.ftq_idx, uop.offset}) return 1'b0;
    end
    case (inject_class)
      ARRAY_ITLB:
      return walk_answered && uop.cycle > walk_answer_at &&
          uop.pc[VA_W-1:PAGE_OFFSET_W] == walk_vpn;
      ARRAY_IC_TAG, ARRAY_IC_DATA:
      return uop.pc[13:6] == recovery_location[9:2] && uop.line_ok && l2_request_at.exists(
          uop.line
      ) && l2_request_at[uop.line] >= recovery_start && l2_fill_at.exists(
          uop.line
      ) && l2_fill_at[uop.line] > l2_request_at[uop.line] && uop.cycle > l2_fill_at[uop.line];
      ARRAY_UC_TAG, ARRAY_UC_DATA:
      return uop.ftq_idx == recovery_block.pos.ptr.idx && uop.pc == recovery_block.pc;
      ARRAY_FTQ:
      return uop.ftq_idx == recovery_location[FTQ_IDX_W-1:0] ||
          uop.ftq_idx == recovery_location[FTQ_IDX_W-1:0] + 1'b1;
      default: return 1'b1;
    endcase
  endfunction

  // An error in a way that the read did not hit refetches nothing. The
  // refetch of a hit way leaves within this many cycles even with every
  // MSHR busy.
  localparam int unsigned REFETCH_WAIT = 60;

  function automatic bit ic_class();
    return inject_class inside {ARRAY_IC_TAG, ARRAY_IC_DATA};
  endfunction

  function automatic bit uc_class();
    return inject_class inside {ARRAY_UC_TAG, ARRAY_UC_DATA};
  endfunction

  // A line of the reported set was requested since the detection; the set
  // bits above the page offset may differ between virtual and physical
  function automatic bit set_requested();
    foreach (l2_request_at[line]) begin
      if (line[5:0] == recovery_location[7:2] && l2_request_at[line] >= recovery_start) return 1'b1;
    end
    return 1'b0;
  endfunction

  function automatic bit set_ahead(logic [ERR_LOCATION_W-1:0] location);
    int unsigned last;
    last = backend_cursor + LOOKAHEAD_STEPS;
    if (last > trace_steps.size()) last = trace_steps.size();
    for (int unsigned index = backend_cursor; index < last; index++) begin
      case (inject_class)
        ARRAY_IC_TAG, ARRAY_IC_DATA: if (trace_steps[index].pc[13:6] == location[9:2]) return 1'b1;
        ARRAY_UC_TAG, ARRAY_UC_DATA: if (trace_steps[index].pc == recovery_block.pc) return 1'b1;
        default: return 1'b1;
      endcase
    end
    return 1'b0;
  endfunction

  function automatic void recovery_close(taken_t uop);
    int unsigned took;
    took = int'(uop.cycle - recovery_start);
    tb_info($sformatf("%s recovery took %0d cycles (pc %h)", label, took, uop.pc));
    recovery_open = 1'b0;
    recovery_samples++;
    recovery_sum += took;
    if (took > recovery_max) recovery_max = took;
    if (took > recovery_limit) begin
      tb_error($sformatf("%s recovery took %0d cycles, limit %0d", label, took, recovery_limit));
    end
  endfunction

  function automatic void recovery_drop(string reason);
    if (recovery_open) begin
      recovery_open = 1'b0;
      recovery_dropped++;
      tb_info($sformatf("%s recovery sample dropped: %s", label, reason));
    end
  endfunction

  function automatic uc_block_t uc_block_of(lth_fetch_req_t req, lth_ctx_t ctx);
    uc_block_t block;
    block.valid = 1'b1;
    block.pc = va_extend(req.start_va, ctx_mode(ctx)) + 64'(req.begin_offset);
    block.pos = '{ptr: req.ptr, offset: req.begin_offset};
    return block;
  endfunction

  function automatic string unneeded_reason(found_read_t found);
    case (found.source)
      FOUND_BY_PREFETCH: return "found by a prefetch tag probe";
      FOUND_BY_PROBE: return "found by an invalidation probe";
      default: begin
        if (found.squashed && !found.read_again && tb_cycle > found.squash_cycle + READ_AGAIN_WAIT)
          return "found by a fetch that a squash removed";
        if (found.uc_taken) return "found by a fetch of a block the micro-op cache delivered";
        return "";
      end
    endcase
  endfunction

  function automatic void count_unneeded(string reason);
    unneeded_errors++;
    if (!unneeded_by.exists(reason)) unneeded_by[reason] = 0;
    unneeded_by[reason]++;
    tb_info($sformatf("%s error needs no refetch: %s", label, reason));
  endfunction

  function automatic string unneeded_summary();
    string summary;
    summary = $sformatf("%0d", unneeded_errors);
    foreach (unneeded_by[reason]) summary = {summary, $sformatf(", %0d %s", unneeded_by[reason], reason)};
    return summary;
  endfunction

`ifndef LTH_TB_PORTS_ONLY
  function automatic found_read_t found_update(found_read_t found, bit take_valid,
                                               lth_ftq_ptr_t take_ptr, bit squash_valid,
                                               lth_fetch_pos_t squash_pos);
    if (found.source == FOUND_BY_FETCH) begin
      if (squash_valid && pos_squashed(found.pos, squash_pos) && !found.squashed) begin
        found.squashed = 1'b1;
        found.squash_cycle = tb_cycle;
      end
      if (found.squashed && lth_tb_top.u_dut.u_icache.arrays_lookup_grant_f0 &&
          lth_tb_top.u_dut.u_icache.queue_lookup_access_f0.line_va == found.line_va) begin
        found.read_again = 1'b1;
      end
      if (take_valid && take_ptr == found.pos.ptr && !found.squashed) found.uc_taken = 1'b1;
    end
    return found;
  endfunction

  // Parity checks a read in the cycle after it, so a failing way belongs to
  // the read of the cycle before. A squash in the read cycle is left out,
  // because the fetch read then is already the first block after it. A
  // micro-op cache take can come a few cycles ahead of the I-cache read of
  // the same block.
  function automatic void track_error_reads();
    bit take_valid;
    lth_ftq_ptr_t take_ptr;
    bit squash_valid;
    lth_fetch_pos_t squash_pos;
    logic [IC_WAYS-1:0] fail;
    take_valid = lth_tb_top.u_dut.u_uop_cache.uc_icache_take_valid_u1;
    take_ptr = lth_tb_top.u_dut.u_uop_cache.uc_icache_take_ptr_u1;
    squash_valid = lth_tb_top.u_dut.recovery_all_squash_valid;
    squash_pos = lth_tb_top.u_dut.recovery_all_squash.pos;

    // A squash frees the pointers of the takes it removes for new blocks
    for (int i = 0; i < UC_TAKE_CYCLES; i++) begin
      if (squash_valid && pos_squashed('{ptr: uc_take_ptr_history[i], offset: '0}, squash_pos)) begin
        uc_take_valid_history[i] = 1'b0;
      end
    end
    uc_take_valid_history = {uc_take_valid_history[UC_TAKE_CYCLES-2:0], take_valid};
    for (int i = UC_TAKE_CYCLES - 1; i > 0; i--) uc_take_ptr_history[i] = uc_take_ptr_history[i-1];
    uc_take_ptr_history[0] = take_ptr;

    foreach (error_found[location]) begin
      error_found[location] = found_update(error_found[location], take_valid, take_ptr,
                                           squash_valid, squash_pos);
    end
    if (recovery_found_known) begin
      recovery_found = found_update(recovery_found, take_valid, take_ptr, squash_valid,
                                    squash_pos);
    end

    fail = inject_class == ARRAY_IC_TAG ? lth_tb_top.u_dut.u_icache.u_parity.tag_fail :
        lth_tb_top.u_dut.u_icache.u_parity.data_fail;
    if (fail != '0 && last_read_valid) begin
      found_read_t found;
      found = last_read;
      for (int i = 0; i < UC_TAKE_CYCLES; i++) begin
        found = found_update(found, uc_take_valid_history[i], uc_take_ptr_history[i], 1'b0,
                             '0);
      end
      found = found_update(found, 1'b0, '0, squash_valid, squash_pos);
      for (int w = 0; w < IC_WAYS; w++) begin
        if (fail[w]) begin
          error_found[ERR_LOCATION_W'({lth_tb_top.u_dut.u_icache.u_parity.check_set_q, IC_WAY_W'(w)})]
              = found;
        end
      end
    end

    last_read_valid = lth_tb_top.u_dut.u_icache.all_arrays_read_valid;
    last_read = '0;
    if (lth_tb_top.u_dut.u_icache.arrays_probe_read_grant) begin
      last_read.source = FOUND_BY_PROBE;
    end else if (lth_tb_top.u_dut.u_icache.arrays_lookup_grant_f0) begin
      last_read.source = FOUND_BY_FETCH;
      last_read.pos = '{
          ptr: lth_tb_top.u_dut.u_icache.queue_lookup_access_f0.ptr,
          offset: lth_tb_top.u_dut.u_icache.queue_lookup_access_f0.first_offset
      };
      last_read.line_va = lth_tb_top.u_dut.u_icache.queue_lookup_access_f0.line_va;
    end else begin
      last_read.source = FOUND_BY_PREFETCH;
    end
  endfunction

  // A report names the detection of the cycle before. A later error of the
  // class starts the sample again, because its refetch is the one that ends
  // it. A back-end redirect in the detection cycle or the one after squashes
  // the failing block, so only the ITLB and I-cache samples, which end on
  // the page or line fetched again, are taken then.
  function automatic void recovery_report(lth_err_report_t report);
    if (recovery_open) recovery_drop("another error before the recovery ended");
    recovery_found_known = 1'b0;
    if (ic_class()) begin
      if (error_found.exists(report.location)) begin
        recovery_found_known = 1'b1;
        recovery_found = error_found[report.location];
        error_found.delete(report.location);
      end else begin
        tb_error($sformatf("%s report at location %0d names no failing read", label,
                           report.location));
      end
    end
    if (!campaign || !measured_class || idle_now()) return;
    if (recovery_found_known && unneeded_reason(recovery_found) != "") begin
      count_unneeded(unneeded_reason(recovery_found));
      return;
    end
    if (inject_class == ARRAY_FTQ && report.location[9]) ftq_meta_errors++;
    if (inject_class == ARRAY_FTQ && !report.location[9] && ftq_all_delivered(
            report.location[FTQ_IDX_W-1:0]
        )) begin
      ftq_no_refetch_errors++;
      tb_info($sformatf(
              "ftq error in entry %0d, whose micro-ops were all delivered, refetches nothing",
              report.location[FTQ_IDX_W-1:0]
              ));
      return;
    end
    if ((redirect_in_detection || lth_tb_top.be_ifu_redirect_valid) &&
        !(ic_class() || inject_class == ARRAY_ITLB)) begin
      return;
    end
    recovery_open = 1'b1;
    recovery_location = report.location;
    recovery_start = tb_cycle - 1;
    recovery_taken.delete();
    walk_seen = 1'b0;
    walk_answered = 1'b0;
    offered_at_detection.delete();
    for (int lane = 0; lane < RENAME_WIDTH; lane++) begin
      if (lth_tb_top.ifu_rename_valid[lane]) begin
        offered_at_detection.push_back(
            {lth_tb_top.ifu_rename_uop[lane].ftq_idx, lth_tb_top.ifu_rename_uop[lane].offset});
      end
    end
    // The walk of the failing page is requested from the cycle after the
    // detection on, since a walk taken in the detection cycle was started
    // by an older miss
    if (last_walk_valid && last_walk_at > recovery_start) begin
      walk_seen = 1'b1;
      walk_vpn  = last_walk_vpn;
    end
    // A tag error is found as its lookup leaves u1, a data error as its
    // block leaves u2, both in the detection cycle. A squash of the block
    // then removes it, so nothing is refetched.
    if (uc_class()) begin
      recovery_block = inject_class == ARRAY_UC_TAG ? uc_u1_history[1] : uc_u2_history[1];
      if (uc_squash_history[1] && pos_squashed(recovery_block.pos, uc_squash_pos_history[1])) begin
        recovery_drop("failing micro-op cache block squashed");
      end else if (!recovery_block.valid || int'(report.location) / UC_WAYS !=
                   int'(recovery_block.pc[LINE_OFFSET_W+lth_uop_cache_pkg::UC_SET_W-1:LINE_OFFSET_W])) begin
        tb_error($sformatf(
                 "%s report at location %0d names no set of a lookup in the stage",
                 label,
                 report.location
                 ));
        recovery_drop("failing micro-op cache block unknown");
      end
    end
    // Checkpoint and metadata errors of the FTQ refetch nothing
    if (inject_class == ARRAY_FTQ && report.location[9])
      recovery_drop("FTQ checkpoint or metadata error");
    // A failing block that the correct path does not reach soon was read
    // for a block that a squash inside the front end removed, so nothing is
    // refetched
    if (recovery_open && !set_ahead(report.location))
      recovery_drop("refetched block not on the correct path ahead");
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      recovery_open = 1'b0;
      l2_request_at.delete();
      l2_fill_at.delete();
      walk_seen = 1'b0;
      walk_answered = 1'b0;
      last_walk_valid = 1'b0;
      redirect_in_detection = 1'b0;
      last_read_valid = 1'b0;
      error_found.delete();
      recovery_found_known = 1'b0;
      uc_take_valid_history = '0;
      uc_u1_block = '0;
      uc_u2_block = '0;
      uc_u1_history = '{default: '0};
      uc_u2_history = '{default: '0};
      uc_squash_history = '{default: 1'b0};
      uc_squash_pos_history = '{default: '0};
      ftq_rename_order.delete();
      foreach (ftq_seen[i]) ftq_seen[i] = '0;
    end else begin
      // Lookup stages as they were in this cycle [0] and the one before [1]
      uc_u1_history[1] = uc_u1_history[0];
      uc_u2_history[1] = uc_u2_history[0];
      uc_u1_history[0] = uc_u1_block;
      uc_u2_history[0] = uc_u2_block;
      uc_squash_history[1] = uc_squash_history[0];
      uc_squash_history[0] = lth_tb_top.u_dut.u_uop_cache.recovery_uc_squash_valid;
      uc_squash_pos_history[1] = uc_squash_pos_history[0];
      uc_squash_pos_history[0] = lth_tb_top.u_dut.u_uop_cache.recovery_uc_squash.pos;

      if (ic_class()) track_error_reads();
      ftq_track();
      if (lth_tb_top.u_dut.all_ras_err_valid[inject_class]) begin
        recovery_report(lth_tb_top.u_dut.all_ras_err[inject_class]);
      end
      redirect_in_detection = lth_tb_top.be_ifu_redirect_valid;

      if (lth_tb_top.u_dut.u_uop_cache.uc_icache_take_valid_u1) uc_u2_block = uc_u1_block;
      if (lth_tb_top.u_dut.u_uop_cache.ftq_uc_req_valid_u0 &&
          lth_tb_top.u_dut.u_uop_cache.uc_ftq_req_ready_u0) begin
        uc_u1_block = uc_block_of(lth_tb_top.u_dut.u_uop_cache.ftq_uc_req_u0,
                                  lth_tb_top.u_dut.u_uop_cache.recovery_uc_ctx);
      end

      if (lth_tb_top.ifu_l2_req_valid && lth_tb_top.l2_ifu_req_ready) begin
        l2_request_at[lth_tb_top.ifu_l2_req.line_addr] = tb_cycle;
        mshr_line[lth_tb_top.ifu_l2_req.mshr] = lth_tb_top.ifu_l2_req.line_addr;
      end
      if (lth_tb_top.l2_ifu_resp_valid && lth_tb_top.l2_ifu_resp.beat == 1'b1) begin
        l2_fill_at[mshr_line[lth_tb_top.l2_ifu_resp.mshr]] = tb_cycle;
      end
      if (recovery_open && walk_seen && !walk_answered && lth_tb_top.l2tlb_ifu_resp_valid) begin
        walk_answered  = 1'b1;
        walk_answer_at = tb_cycle;
      end
      if (lth_tb_top.ifu_l2tlb_req_valid && lth_tb_top.l2tlb_ifu_req_ready) begin
        last_walk_valid = 1'b1;
        last_walk_at = tb_cycle;
        last_walk_vpn = lth_tb_top.ifu_l2tlb_req.vpn;
        if (recovery_open && !walk_seen) begin
          walk_seen = 1'b1;
          walk_vpn  = lth_tb_top.ifu_l2tlb_req.vpn;
        end
      end
      if (recovery_open && correct_path_q && lth_tb_top.rename_ifu_ready) begin
        for (int lane = 0; lane < RENAME_WIDTH; lane++) begin
          if (lth_tb_top.ifu_rename_valid[lane]) begin
            taken_t uop;
            bit [PA_W-1:0] paddr;
            bit ok;
            uop.pc = lth_tb_top.ifu_rename_uop[lane].pc;
            uop.ftq_idx = lth_tb_top.ifu_rename_uop[lane].ftq_idx;
            uop.offset = lth_tb_top.ifu_rename_uop[lane].offset;
            paddr = fetch_paddr(uop.pc, step_ctx(backend_cursor), ok);
            uop.line = paddr[PA_W-1:LINE_OFFSET_W];
            uop.line_ok = ok;
            uop.cycle = tb_cycle;
            recovery_taken.push_back(uop);
          end
        end
      end
      if (recovery_open) begin
        if (lth_tb_top.be_ifu_redirect_valid && tb_cycle > recovery_start + 1)
          recovery_drop("back-end redirect");
        else if (idle_now()) recovery_drop("idle window");
        // An injection armed before the detection flips the next word the
        // class writes, which can be the refill of the recovery itself
        else if (lth_tb_top.u_dut.all_ras_inject_done[inject_class] && tb_cycle > recovery_start)
          recovery_drop("injection done during the recovery");
        else if (tb_cycle - recovery_start > SAMPLE_GIVE_UP)
          recovery_drop("no micro-op of the refetched instruction");
        else if (recovery_found_known && unneeded_reason(recovery_found) != "") begin
          recovery_open = 1'b0;
          count_unneeded(unneeded_reason(recovery_found));
        end else if (ic_class() && tb_cycle > recovery_start + REFETCH_WAIT && !set_requested())
          recovery_drop("no refetch of the reported set");
      end
      while (recovery_open && recovery_taken.size() != 0) begin
        if (recovery_match(recovery_taken[0])) recovery_close(recovery_taken[0]);
        void'(recovery_taken.pop_front());
      end
    end
  end
`endif

  // Detection: ras_irq rises when the class's record is written. The
  // handler clears the status bit first, then reads the record and the
  // counter and clears the record bits it read. An error reported after the
  // status clear then raises ras_irq again, even when it only overflowed the
  // record it met. In the register checks the first records are left set
  // so that later reports overflow them.
  bit irq_handling;
  bit irq_was_high;
  bit expect_irq_low;

  function automatic void detection();
    detections++;
    tb_info($sformatf("%s error recorded (ras_irq)", label));
    cover_hit($sformatf("%s_parity_error", label));
    if (wrong_path_now()) cover_hit($sformatf("%s_error_on_wrong_path", label));
    else cover_hit($sformatf("%s_error_on_correct_path", label));
    irq_handling = 1'b1;
    queue_op(1'b1, IRQ_STATUS, 32'h1 << inject_class, DO_IRQ_CLEAR);
    queue_op(1'b0, record_addr(inject_class), '0, DO_RECORD);
    queue_op(1'b0, count_addr(inject_class), '0, DO_COUNT);
  endfunction

  // Half the FTQ injections go to the address word, the only one whose
  // errors refetch
  function automatic int unsigned inject_bit();
    if (inject_class == ARRAY_FTQ && chance(50)) return $urandom_range(FTQ_ADDR_WORD_BITS - 1);
    return $urandom_range(inject_bits - 1);
  endfunction


  // Directed access finished
  function automatic void directed_done(apb_op_t op, logic [31:0] data);
    case (op.purpose)
      DO_RECORD: begin
        // An error reported between the status clear and this read is
        // already in the record, so the interrupt it raises again can find
        // the record empty. The bank model says what the record holds.
        if (model_valid && data != model_record[inject_class]) begin
          tb_error($sformatf(
                   "APB: ERR_RECORD[%0d] reads %h, model %h",
                   inject_class,
                   data,
                   model_record[inject_class]
                   ));
        end else if (!data[31]) begin
          cover_hit("ras_irq_with_record_read_before");
        end else if (!data[16]) begin
          tb_error($sformatf("APB: ERR_RECORD[%0d] reads %h, not corrected", inject_class, data));
        end
        if (data[30]) cover_hit($sformatf("%s_record_overflow", label));
        tb_info($sformatf("%s record %h", label, data));
        queue_op(1'b1, record_addr(inject_class), data & RECORD_CLEAR, DO_RECORD_CLEAR);
        if (inject_class == ARRAY_FTQ && s3_pending && data[FTQ_IDX_W-1:0] == s3_entry &&
            data[9:8] == 2'd0) begin
          s3_pending = 1'b0;
          cover_hit("ftq_queued_start_error_reported");
        end
        if (inject_class == ARRAY_FTQ && move_pending && data[FTQ_IDX_W-1:0] == move_entry &&
            data[9:8] == 2'd0) begin
          move_pending = 1'b0;
          cover_hit("ftq_move_start_error_reported");
        end
      end
      DO_COUNT: begin
        // The counter may already hold the error, counted at the previous
        // read, so it is compared with the bank model
        if (model_valid && data != model_count[inject_class]) begin
          tb_error(
              $sformatf(
              "APB: CE_COUNT[%0d] reads %h, model %h", inject_class, data, model_count[inject_class]
              ));
        end else if (!model_valid && data < campaign_count) begin
          tb_error($sformatf(
                   "APB: CE_COUNT[%0d] fell from %h to %h", inject_class, campaign_count, data));
        end
        campaign_count = data;
      end
      DO_EXPECT: begin
        if (data != op.expect_value) begin
          tb_error($sformatf("APB: %h reads %h, %h expected", op.addr, data, op.expect_value));
        end
      end
      DO_FINAL: final_drop_read(data);
      DO_CANCEL: begin
        injections_cancelled++;
        cover_hit($sformatf("%s_inject_cancelled", label));
      end
      default: ;
    endcase
  endfunction

  function automatic void start_access(apb_op_t op, bit directed);
    wait_cycles = 0;
    current = op;
    current_directed = directed;
    apb_psel <= 1'b1;
    apb_penable <= 1'b0;
    apb_pwrite <= op.write;
    apb_paddr <= op.addr;
    apb_pwdata <= op.data;
    apb_pstrb <= op.strb;
  endfunction

  // Random access that leaves the campaign's registers alone: no injection
  // is armed or cancelled, and in a campaign or the checks the interrupt
  // registers and the class's record and counter are only read
  function automatic apb_op_t random_op();
    apb_op_t op;
    int r;
    op.addr = checks ? checks_addr() : random_addr();
    op.write = ($urandom_range(1) == 1);
    op.data = $urandom;
    op.purpose = DO_PLAIN;
    op.expect_value = '0;
    r = reg_of(op.addr);
    if (r == 2) begin
      op.data[0] = 1'b0;
      if (inject_armed) op.write = 0;
    end
    if (campaign && r >= 0 && r <= 1) op.write = 0;
    if (final_drop_check && r == 4) op.write = 0;
    if (campaign && (r == 16 + int'(inject_class) || r == 32 + int'(inject_class))) op.write = 0;
    // The checks keep the poison interrupt off, since poisoned fills reach
    // the bank at a cycle the ports do not show, and often write counters
    // close to their maximum. POISON_COUNT and DROP_COUNT are written 1 to 3
    // below the top, because a run has only a few dozen of their events and
    // a real one must take the counter there.
    if (checks && r == 1) op.data[POISON_BIT] = 1'b0;
    if (checks && r >= 32 && chance(50)) op.data = 32'hFFFF_FFF0 | 32'($urandom_range(15));
    if (checks && (r == 3 || r == 4)) op.data = EVENT_MAX - 32'($urandom_range(3, 1));
    op.strb = op.write ? APB_STRB_W'($urandom) : '0;
    if (checks && op.write && (r == 3 || r == 4) && chance(75)) op.strb = '1;
    return op;
  endfunction

  // Register checks: every register reads zero after each reset, then the
  // counters are preset near their maximum so that real events saturate them
  function automatic void queue_reset_reads();
    queue_op(1'b0, IRQ_STATUS, '0, DO_EXPECT, '0);
    queue_op(1'b0, IRQ_ENABLE, '0, DO_EXPECT, '0);
    queue_op(1'b0, INJECT, '0, DO_EXPECT, '0);
    queue_op(1'b0, POISON_COUNT, '0, DO_EXPECT, '0);
    queue_op(1'b0, DROP_COUNT, '0, DO_EXPECT, '0);
    for (int k = 0; k < CLASSES; k++) begin
      queue_op(1'b0, record_addr(lth_array_e'(k)), '0, DO_EXPECT, '0);
      queue_op(1'b0, count_addr(lth_array_e'(k)), '0, DO_EXPECT, '0);
    end
    queue_op(1'b1, POISON_COUNT, EVENT_MAX - 32'd2, DO_PLAIN);
    queue_op(1'b1, DROP_COUNT, EVENT_MAX - 32'd2, DO_PLAIN);
    for (int k = ARRAY_ITLB; k < CLASSES; k++) begin
      queue_op(1'b1, count_addr(lth_array_e'(k)), CE_MAX - 32'd3, DO_PLAIN);
    end
    queue_op(1'b1, IRQ_ENABLE, 32'h0000_0F90, DO_PLAIN);
  endfunction

  // Write and hardware update of one register in one cycle
  function automatic void note_collision(logic [11:0] addr, logic [31:0] data,
                                         logic [ARRAY_CLASSES-1:0] reports);
    int r;
    r = reg_of(addr);
    if (r == 0 && (data[ARRAY_CLASSES-1:0] & reports) != 0)
      cover_hit("write_meets_report_irq_status");
    if (r >= 16 && r < 16 + CLASSES && reports[r-16]) begin
      if (data[31]) cover_hit("write_meets_report_record_valid");
      else cover_hit("write_meets_report_record");
    end
    if (r >= 32 && r < 32 + CLASSES && reports[r-32]) cover_hit("write_meets_report_ce_count");
  endfunction

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reset_seen_high = 1'b0;
      first_access = 1'b0;
      wait_cycles = 0;
      forget_registers();
      ops.delete();
      campaign_count = '0;
      flipped_at.delete();
      current_directed = 1'b0;
      irq_handling = 1'b0;
      irq_was_high = 1'b0;
      expect_irq_low = 1'b0;
      reset_reads_queued = 1'b0;
      s3_pending = 1'b0;
      move_pending = 1'b0;
      model_status = '0;
      foreach (model_record[k]) model_record[k] = '0;
      foreach (model_count[k]) model_count[k] = '0;
      model_irq   = 1'b0;
      model_valid = 1'b1;
      poison_first.delete();
      poison_last.delete();
      drop_cycles.delete();
      poison_base = '0;
      poison_base_known = 1'b1;
      drop_base_known = 1'b1;
      poison_base_at = 0;
      drop_base = '0;
      drop_base_at = 0;
      foreach (beat_poison[m]) beat_poison[m] = '0;
      apb_psel <= 1'b0;
      apb_penable <= 1'b0;
      apb_pwrite <= 1'b0;
      apb_paddr <= '0;
      apb_pwdata <= '0;
      apb_pstrb <= '0;
    end else begin
      bit write_done;
      logic [ARRAY_CLASSES-1:0] reports;
`ifndef LTH_TB_PORTS_ONLY
      reports = lth_tb_top.u_dut.all_ras_err_valid;
`else
      reports = '0;
`endif
      write_done = 1'b0;

      if (ras_irq && enable_value == 0) tb_error("APB: ras_irq high with every source disabled");

      // Interrupt against the model, which changed at the previous edge
      if (checks && model_valid && ras_irq != model_irq) begin
        tb_error($sformatf(
                 "APB: ras_irq %0b, model %0b (status %h enable %h)",
                 ras_irq,
                 model_irq,
                 model_status,
                 enable_value
                 ));
      end

      // Poisoned fills and dropped updates as they happen
      if (lth_tb_top.l2_ifu_resp_valid && lth_tb_top.ifu_l2_resp_ready) begin
        int m;
        m = int'(lth_tb_top.l2_ifu_resp.mshr);
        if (lth_tb_top.l2_ifu_resp.poison && beat_poison[m] == 0) poison_first.push_back(tb_cycle);
        beat_poison[m][lth_tb_top.l2_ifu_resp.beat] |= lth_tb_top.l2_ifu_resp.poison;
        if (lth_tb_top.l2_ifu_resp.beat == 1'b1) begin
          if (beat_poison[m] != 0) poison_last.push_back(tb_cycle);
          beat_poison[m] = '0;
        end
      end
`ifndef LTH_TB_PORTS_ONLY
      if (lth_tb_top.u_dut.u_bpu.bpu_ras_update_drop) drop_cycles.push_back(tb_cycle);

      // A queue error is reported the cycle after its dequeue check, which
      // may be the cycle of a p2 override
      if (reports[ARRAY_UQ] && p2_override_q) cover_hit("uq_error_meets_p2_override");
      p2_override_q = lth_tb_top.u_dut.fag_recovery_override_valid &&
          !lth_tb_top.u_dut.fag_pred_override_p3;
`endif

      // The cycle after the handler's record clear, ras_irq is up only for a
      // report since its status clear, which the handler then takes as a new
      // error
      if (expect_irq_low) begin
        expect_irq_low = 1'b0;
        if (!ras_irq) begin
          cover_hit("ras_irq_cleared");
          irq_handling = 1'b0;
        end else begin
          cover_hit("ras_irq_kept_by_report");
          detection();
        end
      end else if (campaign && ras_irq && !irq_was_high && !irq_handling) begin
        cover_hit("ras_irq_raised");
        detection();
      end
      irq_was_high = ras_irq;

      if (apb_psel && apb_penable) begin
        // Access phase
        if (apb_pready) begin
          accesses++;
          if (first_access) cover_hit("first_cycle_apb_done");
          if (apb_pslverr != (reg_of(apb_paddr) < 0)) begin
            tb_error($sformatf("APB: access to %h ended with PSLVERR %0b", apb_paddr, apb_pslverr));
          end
          if (apb_pwrite) begin
            if (!apb_pslverr) begin
              note_write(apb_paddr, apb_pwdata, apb_pstrb);
              model_write(apb_paddr, apb_pwdata, apb_pstrb);
              note_collision(apb_paddr, apb_pwdata, reports);
              write_done = 1'b1;
            end
          end else if (apb_pslverr) begin
            if (apb_prdata != 0) tb_error("APB: read of an unmapped offset not zero");
          end else begin
            check_read(apb_paddr, apb_prdata);
          end
          if (current_directed) begin
            directed_done(current, apb_prdata);
            if (current.purpose == DO_RECORD_CLEAR) expect_irq_low = 1'b1;
          end
          current_directed = 1'b0;
          apb_psel <= 1'b0;
          apb_penable <= 1'b0;
          first_access = 1'b0;
        end else begin
          wait_cycles++;
          if (first_access && wait_cycles > 3) begin
            tb_error(
                "APB: access started in the first cycle after reset not ready within 3 cycles");
            first_access = 1'b0;
          end
          if (wait_cycles > ACCESS_BOUND) begin
            tb_error($sformatf(
                     "APB: access to %h not complete after %0d cycles", apb_paddr, ACCESS_BOUND));
            apb_psel <= 1'b0;
            apb_penable <= 1'b0;
            current_directed = 1'b0;
          end
        end
      end else if (apb_psel) begin
        // Setup phase
        apb_penable <= 1'b1;
      end else if (first_cycle_access && !reset_seen_high) begin
        apb_op_t op;
        first_access = 1'b1;
        op = random_op();
        // The checks read every register back as zero after reset
        if (checks) begin
          op.write = 1'b0;
          op.strb  = '0;
        end
        start_access(op, 1'b0);
      end else if (ops.size() != 0) begin
        start_access(ops.pop_front(), 1'b1);
      end else if (apb_inject_cancel) begin
        // Requests of the micro-op cache parity test
        apb_inject_cancel = 1'b0;
        if (inject_armed) begin
          cancel_queued = 1'b1;
          queue_op(1'b1, INJECT, '0, DO_CANCEL);
        end
      end else if (apb_inject_request && !inject_armed) begin
        apb_inject_request = 1'b0;
        queue_op(1'b1, INJECT, {6'd0, 10'(apb_inject_bit), 8'd0, 4'(apb_inject_array), 4'd1}, DO_ARM);
      end else if (inject_armed && !cancel_queued && tb_cycle - armed_at > ARM_WAIT) begin
        // The class wrote no word for a long time, or never says done
        cancel_queued = 1'b1;
        queue_op(1'b1, INJECT, '0, DO_CANCEL);
      end else if (inject_armed && tb_cycle - polled_at > POLL_GAP) begin
        polled_at = tb_cycle;
        queue_op(1'b0, INJECT, '0, DO_POLL);
      end else if (inject_permille != 0 && !inject_armed && !recovery_open && !irq_handling &&
                   tb_cycle >= inject_after &&
                   (inject_count == 0 || injections_armed < inject_count) && chance_permille(
              idle_now() ? IDLE_INJECT_FACTOR * inject_permille : inject_permille
          )) begin
        // One error at a time: no new injection while one is handled or timed
        note_injection_point();
        queue_op(1'b1, INJECT, {6'd0, 10'(inject_bit()), 8'd0, 4'(inject_class), 4'd1}, DO_ARM);
      end else if (chance_permille(access_permille)) begin
        start_access(random_op(), 1'b0);
      end

      // Register checks: reset reads first, and the class's interrupt on
      if (reset_seen_high && !reset_reads_queued && (checks || campaign)) begin
        reset_reads_queued = 1'b1;
        if (checks) queue_reset_reads();
        if (campaign) queue_op(1'b1, IRQ_ENABLE, 32'h1 << inject_class, DO_PLAIN);
      end

      // Model update: the reports of this cycle land on top of the write
`ifndef LTH_TB_PORTS_ONLY
      for (int k = 0; k < CLASSES; k++) begin
        if (reports[k]) begin
          model_report(k, lth_tb_top.u_dut.all_ras_err[k]);
          reports_seen++;
        end
      end
`endif
      model_irq = (model_status & enable_value & ~(32'h1 << POISON_BIT)) != 0;
      if (enable_value[POISON_BIT]) model_valid = 1'b0;
      reset_seen_high = 1'b1;
    end
  end

endmodule
