// Testbench for lth_ras_regs with a register model of the documented map

// Loop indices and decoded address fields are wider than the parts used
/* verilator lint_off UNUSEDSIGNAL */
module tb_lth_ras_regs;
  import lth_pkg::*;

  localparam int unsigned CLASSES = 12;
  localparam int unsigned WATCHDOG_CYCLES = 20;
  localparam int unsigned MAX_ERRORS = 10;

  // Register map
  localparam logic [11:0] IRQ_STATUS = 12'h000;
  localparam logic [11:0] IRQ_ENABLE = 12'h004;
  localparam logic [11:0] INJECT = 12'h008;
  localparam logic [11:0] POISON_COUNT = 12'h00C;
  localparam logic [11:0] DROP_COUNT = 12'h010;
  localparam logic [11:0] ERR_RECORD = 12'h100;
  localparam logic [11:0] CE_COUNT = 12'h200;
  localparam logic [31:0] IRQ_BITS = 32'h0000_1FFF;
  localparam logic [31:0] CE_MAX = 32'h0000_FFFF;
  localparam logic [31:0] EVENT_MAX = 32'hFFFF_FFFF;

  typedef enum int {
    COV_RESET_VALUES,
    COV_FIRST_CYCLE_ACCESS,
    COV_UNMAPPED_READ,
    COV_UNMAPPED_WRITE,
    COV_UNALIGNED,
    COV_PARTIAL_STROBE,
    COV_RECORD_LOADED,
    COV_RECORD_OVERFLOW,
    COV_CE_SATURATED,
    COV_POISON_SATURATED,
    COV_DROP_SATURATED,
    COV_IRQ_RAISED,
    COV_IRQ_CLEARED,
    COV_INJECT_ARMED,
    COV_INJECT_DONE,
    COV_INJECT_CANCELLED,
    COV_INJECT_BAD_CLASS,
    COV_INJECT_WRITE_WHILE_ARMED,
    COV_MEET_STATUS,
    COV_MEET_RECORD_VALID,
    COV_MEET_RECORD_OVERFLOW,
    COV_MEET_COUNTER,
    COV_MEET_INJECT,
    COV_RESET_IN_TRAFFIC,
    COV_COUNT
  } cov_e;

  typedef struct {
    bit write;
    logic [11:0] addr;
    logic [31:0] data;
    logic [3:0] strb;
    // Hardware update of the same register in the access cycle
    bit meet;
    // Setup phase in the first cycle after reset
    bit first;
  } apb_op_t;

  logic clk;
  logic rst_n;
  logic apb_psel;
  logic apb_penable;
  logic apb_pwrite;
  logic [APB_ADDR_W-1:0] apb_paddr;
  logic [APB_DATA_W-1:0] apb_pwdata;
  logic [APB_STRB_W-1:0] apb_pstrb;
  logic [APB_DATA_W-1:0] apb_prdata;
  logic apb_pready;
  logic apb_pslverr;
  logic ras_irq;
  logic [CLASSES-1:0] err_valid;
  lth_err_report_t [CLASSES-1:0] err;
  logic [CLASSES-1:0] inject_done;
  logic poison_fill;
  logic update_drop;
  lth_inject_t inject;

  lth_ras_regs u_dut (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .apb_psel              (apb_psel),
      .apb_penable           (apb_penable),
      .apb_pwrite            (apb_pwrite),
      .apb_paddr             (apb_paddr),
      .apb_pwdata            (apb_pwdata),
      .apb_pstrb             (apb_pstrb),
      .apb_prdata            (apb_prdata),
      .apb_pready            (apb_pready),
      .apb_pslverr           (apb_pslverr),
      .ras_irq               (ras_irq),
      .all_ras_err_valid     (err_valid),
      .all_ras_err           (err),
      .all_ras_inject_done   (inject_done),
      .icache_ras_poison_fill(poison_fill),
      .bpu_ras_update_drop   (update_drop),
      .ras_all_inject        (inject)
  );

  initial clk = 1'b0;
  always #5 clk = ~clk;

  // ---------------------------------------------------------------------------
  // Register model
  // ---------------------------------------------------------------------------

  logic [31:0] m_status;
  logic [31:0] m_enable;
  bit m_arm;
  logic [3:0] m_array;
  logic [9:0] m_bit;
  logic [31:0] m_poison;
  logic [31:0] m_drop;
  bit m_valid[CLASSES];
  bit m_overflow[CLASSES];
  bit m_corrected[CLASSES];
  logic [15:0] m_location[CLASSES];
  logic [31:0] m_ce[CLASSES];
  bit m_ready;

  function automatic void model_reset();
    m_status = '0;
    m_enable = '0;
    m_arm = 0;
    m_array = '0;
    m_bit = '0;
    m_poison = '0;
    m_drop = '0;
    foreach (m_valid[k]) begin
      m_valid[k] = 0;
      m_overflow[k] = 0;
      m_corrected[k] = 0;
      m_location[k] = '0;
      m_ce[k] = '0;
    end
    m_ready = 0;
  endfunction

  // Register an offset names: 0 to 4 control, 16 + k record, 32 + k counter
  function automatic int reg_of(logic [11:0] addr);
    int word;
    word = int'(addr[11:2]);
    if (word <= 4) return word;
    if (word >= 'h40 && word < 'h40 + CLASSES) return 16 + word - 'h40;
    if (word >= 'h80 && word < 'h80 + CLASSES) return 32 + word - 'h80;
    return -1;
  endfunction

  function automatic logic [31:0] lane_mask(logic [3:0] strb);
    return {{8{strb[3]}}, {8{strb[2]}}, {8{strb[1]}}, {8{strb[0]}}};
  endfunction

  function automatic logic [31:0] merged(logic [31:0] old_value, logic [31:0] data,
                                         logic [3:0] strb);
    return (old_value & ~lane_mask(strb)) | (data & lane_mask(strb));
  endfunction

  function automatic logic [31:0] model_read(logic [11:0] addr);
    int r;
    r = reg_of(addr);
    case (r)
      0: return m_status;
      1: return m_enable;
      2: return {6'd0, m_bit, 8'd0, m_array, 3'd0, m_arm};
      3: return m_poison;
      4: return m_drop;
      default: begin
        if (r >= 16 && r < 16 + CLASSES) begin
          return {m_valid[r-16], m_overflow[r-16], 13'd0, m_corrected[r-16], m_location[r-16]};
        end
        if (r >= 32 && r < 32 + CLASSES) return m_ce[r-32];
        return '0;
      end
    endcase
  endfunction

  function automatic void model_write(logic [11:0] addr, logic [31:0] data, logic [3:0] strb);
    int r;
    logic [31:0] ones;
    ones = data & lane_mask(strb);
    r = reg_of(addr);
    case (r)
      0: m_status = m_status & ~ones;
      1: m_enable = merged(m_enable, data, strb) & IRQ_BITS;
      2: begin
        if (m_arm) begin
          if (strb[0] && !data[0]) m_arm = 0;
        end else begin
          logic [31:0] value;
          value   = merged(model_read(INJECT), data, strb);
          m_array = value[7:4];
          m_bit   = value[25:16];
          m_arm   = value[0] && (int'(m_array) < CLASSES);
        end
      end
      3: m_poison = merged(m_poison, data, strb);
      4: m_drop = merged(m_drop, data, strb);
      default: begin
        if (r >= 16 && r < 16 + CLASSES) begin
          if (ones[31]) begin
            m_valid[r-16] = 0;
            m_corrected[r-16] = 0;
            m_location[r-16] = '0;
          end
          if (ones[30]) m_overflow[r-16] = 0;
        end else if (r >= 32 && r < 32 + CLASSES) begin
          m_ce[r-32] = merged(m_ce[r-32], data, strb) & CE_MAX;
        end
      end
    endcase
  endfunction

  function automatic logic [31:0] saturating_increment(logic [31:0] value, logic [31:0] limit);
    return (value == limit) ? value : value + 1;
  endfunction

  // Hardware updates of one cycle, after the cycle's APB write
  function automatic void model_hardware(bit armed_before);
    for (int k = 0; k < CLASSES; k++) begin
      if (err_valid[k]) begin
        m_status[k] = 1;
        if (m_valid[k]) begin
          m_overflow[k] = 1;
          cov[COV_RECORD_OVERFLOW]++;
        end else begin
          m_valid[k] = 1;
          m_corrected[k] = err[k].corrected;
          m_location[k] = err[k].location;
          cov[COV_RECORD_LOADED]++;
        end
        if (err[k].corrected) begin
          if (m_ce[k] == CE_MAX) cov[COV_CE_SATURATED]++;
          m_ce[k] = saturating_increment(m_ce[k], CE_MAX);
        end
      end
    end
    if (poison_fill) begin
      m_status[12] = 1;
      if (m_poison == EVENT_MAX) cov[COV_POISON_SATURATED]++;
      m_poison = saturating_increment(m_poison, EVENT_MAX);
    end
    if (update_drop) begin
      if (m_drop == EVENT_MAX) cov[COV_DROP_SATURATED]++;
      m_drop = saturating_increment(m_drop, EVENT_MAX);
    end
    if (armed_before && int'(m_array) < CLASSES && inject_done[m_array]) begin
      m_arm = 0;
      cov[COV_INJECT_DONE]++;
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Checks and statistics
  // ---------------------------------------------------------------------------

  int cov[COV_COUNT];
  int errors;
  int cycle;

  function automatic void fail(string what);
    errors++;
    $display("ERROR cycle %0d: %s", cycle, what);
    if (errors >= MAX_ERRORS) $fatal(1, "too many errors");
  endfunction

  // ---------------------------------------------------------------------------
  // APB requester and hardware event sources
  // ---------------------------------------------------------------------------

  apb_op_t queue[$];
  apb_op_t current;
  typedef enum int {
    BUS_IDLE,
    BUS_SETUP,
    BUS_ACCESS
  } bus_e;
  bus_e bus;
  int   bus_wait;
  int   idle_gap;
  bit   first_cycle;

  // Event rates in parts per thousand
  int   report_permille;
  int   poison_permille;
  int   drop_permille;
  int   done_permille;

  function automatic apb_op_t op(bit write, logic [11:0] addr, logic [31:0] data = '0,
                                 logic [3:0] strb = 4'hf, bit meet = 0);
    apb_op_t o;
    o.write = write;
    o.addr  = addr;
    o.data  = data;
    o.strb  = write ? strb : 4'h0;
    o.meet  = meet;
    o.first = 0;
    return o;
  endfunction

  function automatic logic [11:0] random_addr();
    int pick;
    pick = $urandom_range(99);
    if (pick < 30) return 12'($urandom_range(4) * 4);
    if (pick < 60) return ERR_RECORD + 12'($urandom_range(CLASSES - 1) * 4);
    if (pick < 85) return CE_COUNT + 12'($urandom_range(CLASSES - 1) * 4);
    return 12'($urandom_range(1023) * 4 + (($urandom_range(9) == 0) ? $urandom_range(3) : 0));
  endfunction

  function automatic logic [31:0] random_data(logic [11:0] addr);
    int r;
    r = reg_of(addr);
    if (r == 2) begin
      return {6'd0, 10'($urandom), 8'd0, 4'($urandom_range(13)), 3'd0, 1'($urandom_range(1))};
    end
    if ((r >= 16 && r < 16 + CLASSES) || r == 0) begin
      return ($urandom_range(1) == 1) ? 32'hFFFF_FFFF : $urandom;
    end
    if (r >= 32 && $urandom_range(3) == 0) return CE_MAX - $urandom_range(2);
    if ((r == 3 || r == 4) && $urandom_range(3) == 0) return EVENT_MAX - $urandom_range(2);
    return $urandom;
  endfunction

  function automatic apb_op_t random_op();
    logic [11:0] addr;
    bit write;
    logic [3:0] strb;
    addr  = random_addr();
    write = ($urandom_range(1) == 1);
    strb  = ($urandom_range(3) == 0) ? 4'($urandom) : 4'hf;
    return op(write, addr, random_data(addr), strb, $urandom_range(5) == 0);
  endfunction

  task automatic drive_idle();
    apb_psel = 0;
    apb_penable = 0;
    apb_pwrite = 0;
    apb_paddr = '0;
    apb_pwdata = '0;
    apb_pstrb = '0;
    err_valid = '0;
    err = '0;
    inject_done = '0;
    poison_fill = 0;
    update_drop = 0;
  endtask

  // Hardware update that meets the access in this cycle
  task automatic drive_meeting();
    int r;
    r = reg_of(current.addr);
    if (!current.write) return;
    case (r)
      0: begin
        for (int k = 0; k < CLASSES; k++) begin
          if (current.data[k] && current.strb[k/8]) begin
            err_valid[k] = 1;
            cov[COV_MEET_STATUS]++;
            break;
          end
        end
      end
      2: begin
        if (m_arm) begin
          inject_done[m_array] = 1;
          cov[COV_MEET_INJECT]++;
        end
      end
      3: begin
        poison_fill = 1;
        cov[COV_MEET_COUNTER]++;
      end
      4: begin
        update_drop = 1;
        cov[COV_MEET_COUNTER]++;
      end
      default: begin
        if (r >= 16 && r < 16 + CLASSES) begin
          err_valid[r-16] = 1;
          if (current.data[31] && current.strb[3]) cov[COV_MEET_RECORD_VALID]++;
          else if (current.data[30] && current.strb[3] && m_valid[r-16]) begin
            cov[COV_MEET_RECORD_OVERFLOW]++;
          end
        end else if (r >= 32 && r < 32 + CLASSES) begin
          err_valid[r-32] = 1;
          err[r-32].corrected = 1;
          cov[COV_MEET_COUNTER]++;
        end
      end
    endcase
  endtask

  // Inputs of one cycle, driven after the falling edge
  task automatic drive_cycle();
    drive_idle();

    // Unit reports, at most one a class and cycle
    for (int k = 0; k < CLASSES; k++) begin
      if ($urandom_range(999) < report_permille) begin
        err_valid[k] = 1;
        err[k].array = lth_array_e'(k);
        err[k].location = 16'($urandom);
        err[k].corrected = ($urandom_range(3) != 0);
      end else begin
        err[k].array = lth_array_e'(k);
      end
    end
    poison_fill = ($urandom_range(999) < poison_permille);
    update_drop = ($urandom_range(999) < drop_permille);

    // The armed unit finishes its injection at some point
    if (inject.arm && $urandom_range(999) < done_permille) begin
      inject_done[inject.array] = 1;
    end

    // Bus
    case (bus)
      BUS_IDLE: begin
        if (idle_gap > 0) begin
          idle_gap--;
        end else if (queue.size() != 0) begin
          current = queue.pop_front();
          current.first = first_cycle;
          bus = BUS_SETUP;
        end
      end
      BUS_SETUP: bus = BUS_ACCESS;
      default:   ;
    endcase
    if (bus != BUS_IDLE) begin
      apb_psel = 1;
      apb_penable = (bus == BUS_ACCESS);
      apb_pwrite = current.write;
      apb_paddr = current.addr;
      apb_pwdata = current.data;
      apb_pstrb = current.strb;
      if (bus == BUS_ACCESS && current.meet && m_ready) drive_meeting();
    end
  endtask

  // Outputs of one cycle against the model, before the rising edge
  task automatic check_cycle();
    bit access_phase;
    logic [31:0] expected;
    bit mapped;

    access_phase = apb_psel && apb_penable;
    if (apb_pready !== (access_phase && m_ready)) begin
      fail($sformatf("pready %b, expected %b", apb_pready, access_phase && m_ready));
    end
    if (access_phase && m_ready) begin
      mapped = reg_of(current.addr) >= 0;
      if (apb_pslverr !== !mapped) begin
        fail($sformatf("pslverr %b at %h", apb_pslverr, current.addr));
      end
      if (!current.write) begin
        expected = model_read(current.addr);
        if (apb_prdata !== expected) begin
          fail($sformatf("read %h gave %h, expected %h", current.addr, apb_prdata, expected));
        end
      end
      if (!mapped) cov[current.write?COV_UNMAPPED_WRITE : COV_UNMAPPED_READ]++;
      if (mapped && current.addr[1:0] != 0) cov[COV_UNALIGNED]++;
      if (mapped && current.write && current.strb != 4'hf && current.strb != 0) begin
        cov[COV_PARTIAL_STROBE]++;
      end
      if (current.first) cov[COV_FIRST_CYCLE_ACCESS]++;
    end else if (apb_pslverr !== 1'b0) begin
      fail("pslverr outside a completing access");
    end

    if (ras_irq !== (|(m_status & m_enable))) begin
      fail($sformatf("ras_irq %b, status %h enable %h", ras_irq, m_status, m_enable));
    end
    if (inject.arm !== m_arm) begin
      fail($sformatf("inject arm %b, expected %b", inject.arm, m_arm));
    end else if (m_arm && (inject.array !== lth_array_e'(m_array) || inject.bit_index !== m_bit))
    begin
      fail($sformatf("inject %p, expected class %0d bit %0d", inject, m_array, m_bit));
    end
  endtask

  // One rising edge of the model
  task automatic model_step();
    bit armed_before;
    bit irq_before;
    irq_before   = |(m_status & m_enable);
    armed_before = m_arm;
    if (apb_psel && apb_penable && m_ready) begin
      if (current.write) begin
        if (reg_of(current.addr) == 2) begin
          if (m_arm) cov[COV_INJECT_WRITE_WHILE_ARMED]++;
          if (m_arm && current.strb[0] && !current.data[0]) cov[COV_INJECT_CANCELLED]++;
          if (!m_arm && current.strb[0] && current.data[0] && int'(current.data[7:4]) >= CLASSES) begin
            cov[COV_INJECT_BAD_CLASS]++;
          end
        end
        model_write(current.addr, current.data, current.strb);
        if (!armed_before && m_arm) cov[COV_INJECT_ARMED]++;
      end
      bus = BUS_IDLE;
      bus_wait = 0;
      idle_gap = $urandom_range(2);
    end else if (apb_psel && apb_penable) begin
      bus_wait++;
      if (bus_wait > WATCHDOG_CYCLES) $fatal(1, "APB access to %h never completed", current.addr);
    end
    model_hardware(armed_before);
    if (!irq_before && (|(m_status & m_enable))) cov[COV_IRQ_RAISED]++;
    if (irq_before && !(|(m_status & m_enable))) cov[COV_IRQ_CLEARED]++;
    m_ready = 1;
    first_cycle = 0;
  endtask

  task automatic run_cycle();
    @(negedge clk);
    drive_cycle();
    #1;
    check_cycle();
    @(posedge clk);
    model_step();
    cycle++;
  endtask

  // Runs until the queue is empty and the bus idle
  task automatic drain();
    int guard;
    guard = 0;
    while (queue.size() != 0 || bus != BUS_IDLE) begin
      run_cycle();
      guard++;
      if (guard > 100000) $fatal(1, "APB queue never drained");
    end
  endtask

  task automatic apply_reset(int cycles, bit first_access);
    @(negedge clk);
    rst_n = 0;
    drive_idle();
    model_reset();
    queue.delete();
    bus = BUS_IDLE;
    bus_wait = 0;
    idle_gap = 0;
    repeat (cycles) begin
      #1;
      if (apb_pready !== 1'b0 || apb_pslverr !== 1'b0 || ras_irq !== 1'b0 || inject.arm !== 1'b0)
      begin
        fail("pready, pslverr, ras_irq or arm high in reset");
      end
      @(negedge clk);
    end
    rst_n = 1;
    first_cycle = first_access;
    if (first_access) begin
      queue.push_back(op(0, IRQ_STATUS));
      drive_cycle();
      #1;
      check_cycle();
      @(posedge clk);
      model_step();
      cycle++;
    end
  endtask

  // Every mapped register's value right after reset
  task automatic check_reset_values();
    for (int a = 0; a < 5; a++) queue.push_back(op(0, 12'(a * 4)));
    for (int k = 0; k < CLASSES; k++) begin
      queue.push_back(op(0, ERR_RECORD + 12'(k * 4)));
      queue.push_back(op(0, CE_COUNT + 12'(k * 4)));
    end
    drain();
    cov[COV_RESET_VALUES]++;
  endtask

  // All ones then all zeros to every mapped register, read back each time
  task automatic check_read_write();
    logic [11:0] mapped_addr[$];
    for (int a = 0; a < 5; a++) mapped_addr.push_back(12'(a * 4));
    for (int k = 0; k < CLASSES; k++) begin
      mapped_addr.push_back(ERR_RECORD + 12'(k * 4));
      mapped_addr.push_back(CE_COUNT + 12'(k * 4));
    end
    foreach (mapped_addr[i]) begin
      queue.push_back(op(1, mapped_addr[i], 32'hFFFF_FFFF));
      queue.push_back(op(0, mapped_addr[i]));
      queue.push_back(op(1, mapped_addr[i], 32'h0000_0000));
      queue.push_back(op(0, mapped_addr[i]));
      queue.push_back(op(1, mapped_addr[i], 32'hA5A5_5A5A, 4'($urandom_range(14, 1))));
      queue.push_back(op(0, mapped_addr[i]));
    end
    drain();
  endtask

  // Every unmapped word, read and written, and the map unchanged after it
  task automatic check_unmapped();
    for (int word = 0; word < 1024; word++) begin
      if (reg_of(12'(word * 4)) >= 0) continue;
      queue.push_back(op(1, 12'(word * 4), 32'hFFFF_FFFF));
      queue.push_back(op(0, 12'(word * 4)));
    end
    drain();
    check_reset_values();
  endtask

  // Saturation, overflow, interrupts and injection, then the same with
  // hardware updates meeting the writes
  task automatic check_directed();
    int k;
    k = $urandom_range(CLASSES - 1);
    report_permille = 0;
    poison_permille = 0;
    drop_permille = 0;
    done_permille = 0;

    queue.push_back(op(1, IRQ_ENABLE, IRQ_BITS));
    queue.push_back(op(1, CE_COUNT + 12'(k * 4), CE_MAX - 1));
    queue.push_back(op(1, POISON_COUNT, EVENT_MAX - 1));
    queue.push_back(op(1, DROP_COUNT, EVENT_MAX - 1));
    drain();
    report_permille = 300;
    poison_permille = 300;
    drop_permille   = 300;
    repeat (40) run_cycle();
    report_permille = 0;
    poison_permille = 0;
    drop_permille   = 0;
    for (int c = 0; c < CLASSES; c++) queue.push_back(op(0, ERR_RECORD + 12'(c * 4)));
    queue.push_back(op(0, CE_COUNT + 12'(k * 4)));
    queue.push_back(op(0, POISON_COUNT));
    queue.push_back(op(0, DROP_COUNT));
    queue.push_back(op(0, IRQ_STATUS));
    queue.push_back(op(1, IRQ_STATUS, IRQ_BITS));
    queue.push_back(op(0, IRQ_STATUS));
    drain();

    // Injection: arm, a write while armed, completion, a cancel, a bad class
    queue.push_back(op(1, INJECT, {6'd0, 10'd77, 8'd0, 4'(k), 4'd1}));
    queue.push_back(op(1, INJECT, {6'd0, 10'd5, 8'd0, 4'd3, 4'd1}));
    queue.push_back(op(0, INJECT));
    drain();
    done_permille = 1000;
    run_cycle();
    done_permille = 0;
    queue.push_back(op(0, INJECT));
    queue.push_back(op(1, INJECT, {6'd0, 10'd9, 8'd0, 4'd4, 4'd1}));
    queue.push_back(op(1, INJECT, 32'h0));
    queue.push_back(op(0, INJECT));
    queue.push_back(op(1, INJECT, {6'd0, 10'd9, 8'd0, 4'd13, 4'd1}));
    queue.push_back(op(0, INJECT));
    drain();

    // Meetings of a write and a hardware update
    queue.push_back(op(1, IRQ_STATUS, 32'h0000_0001 << k, 4'hf, 1));
    queue.push_back(op(1, ERR_RECORD + 12'(k * 4), 32'h8000_0000, 4'hf, 1));
    queue.push_back(op(1, ERR_RECORD + 12'(k * 4), 32'h4000_0000, 4'hf, 1));
    queue.push_back(op(0, ERR_RECORD + 12'(k * 4)));
    queue.push_back(op(1, CE_COUNT + 12'(k * 4), 32'h0, 4'hf, 1));
    queue.push_back(op(1, POISON_COUNT, 32'h0, 4'hf, 1));
    queue.push_back(op(1, DROP_COUNT, 32'h0, 4'hf, 1));
    queue.push_back(op(1, INJECT, {6'd0, 10'd1, 8'd0, 4'(k), 4'd1}));
    queue.push_back(op(1, INJECT, 32'h0000_0001, 4'hf, 1));
    for (int a = 0; a < 5; a++) queue.push_back(op(0, 12'(a * 4)));
    queue.push_back(op(0, CE_COUNT + 12'(k * 4)));
    drain();
  endtask

  int unsigned seed;
  int unsigned cycles;

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("cycles=%d", cycles)) cycles = 40000;
    void'($urandom(seed));
    $display("tb_lth_ras_regs: seed %0d, %0d cycles", seed, cycles);

    errors = 0;
    cycle  = 0;
    foreach (cov[i]) cov[i] = 0;
    report_permille = 0;
    poison_permille = 0;
    drop_permille = 0;
    done_permille = 0;
    first_cycle = 0;
    drive_idle();
    // A real falling edge, so the asynchronous reset acts before the first clock
    rst_n = 1;
    #1 rst_n = 0;
    apply_reset(3, 1);

    check_reset_values();
    check_read_write();
    check_unmapped();
    check_directed();

    // Random traffic, with a reset in the middle of it now and then
    while (cycle < int'(cycles)) begin
      if (queue.size() < 2) queue.push_back(random_op());
      report_permille = (cycle % 4000 < 2000) ? 20 : 200;
      poison_permille = 30;
      drop_permille   = 30;
      done_permille   = 50;
      if (cycle % 9000 == 8999) begin
        cov[COV_RESET_IN_TRAFFIC]++;
        apply_reset($urandom_range(4, 1), 1);
        check_reset_values();
      end else begin
        run_cycle();
      end
    end
    drain();

    for (int i = 0; i < COV_COUNT; i++) begin
      cov_e item;
      item = cov_e'(i);
      $display("  %-30s %0d", item.name(), cov[i]);
      if (cov[i] == 0) fail($sformatf("scenario %s never happened", item.name()));
    end
    if (errors != 0) $fatal(1, "FAIL: %0d errors", errors);
    $display("PASS: tb_lth_ras_regs seed %0d, %0d cycles", seed, cycle);
    $finish;
  end

  // Overall time limit
  initial begin
    #(64'd10 * 64'd1000000);
    $fatal(1, "testbench time limit reached");
  end

endmodule
