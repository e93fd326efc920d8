// RAS register bank behind the APB port
//
// Each array class has an error record, loaded by its first report and
// flagged as overflowed by later ones, and a saturating corrected-error
// counter. Two more counters take the poisoned-fill and dropped-update pulses.
// In every register an APB write applies first and the cycle's hardware
// update applies to its result, so no event is lost to a clear.
module lth_ras_regs
  import lth_pkg::*;
  import lth_ras_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic apb_psel,
    input logic apb_penable,
    input logic apb_pwrite,
    // Registers are word-aligned and address bits 1:0 are ignored
    /* verilator lint_off UNUSEDSIGNAL */
    input logic [APB_ADDR_W-1:0] apb_paddr,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic [APB_DATA_W-1:0] apb_pwdata,
    input logic [APB_STRB_W-1:0] apb_pstrb,
    output logic [APB_DATA_W-1:0] apb_prdata,
    output logic apb_pready,
    output logic apb_pslverr,
    output logic ras_irq,

    input logic [ARRAY_CLASSES-1:0] all_ras_err_valid,
    input lth_err_report_t [ARRAY_CLASSES-1:0] all_ras_err,
    input logic [ARRAY_CLASSES-1:0] all_ras_inject_done,
    input logic icache_ras_poison_fill,
    input logic bpu_ras_update_drop,

    output lth_inject_t ras_all_inject
);

  localparam int unsigned CLASS_W = $clog2(ARRAY_CLASSES);
  localparam logic [RAS_CE_COUNT_W-1:0] CE_COUNT_MAX = '1;
  localparam logic [RAS_EVENT_COUNT_W-1:0] EVENT_COUNT_MAX = '1;

  // Bus state
  logic bank_ready_q;
  logic access;
  logic write;
  logic [RAS_GROUP_W-1:0] group;
  logic [RAS_INDEX_W-1:0] index;
  logic [APB_DATA_W-1:0] write_mask;
  logic [APB_DATA_W-1:0] write_ones;
  logic mapped;
  logic [APB_DATA_W-1:0] read_data;

  // Write strobes per register
  logic write_status;
  logic write_enable;
  logic write_inject;
  logic write_poison_count;
  logic write_drop_count;
  logic [ARRAY_CLASSES-1:0] write_record;
  logic [ARRAY_CLASSES-1:0] write_ce_count;

  // Registers
  logic [RAS_IRQ_W-1:0] irq_status_q;
  logic [RAS_IRQ_W-1:0] irq_status_d;
  logic [RAS_IRQ_W-1:0] irq_enable_q;
  logic [RAS_IRQ_W-1:0] irq_enable_d;
  logic ras_irq_q;
  logic inject_arm_q;
  logic inject_arm_d;
  logic [RAS_INJECT_ARRAY_W-1:0] inject_array_q;
  logic [RAS_INJECT_ARRAY_W-1:0] inject_array_d;
  logic [RAS_INJECT_BIT_W-1:0] inject_bit_q;
  logic [RAS_INJECT_BIT_W-1:0] inject_bit_d;
  logic inject_complete;
  logic [APB_DATA_W-1:0] inject_value;
  logic [APB_DATA_W-1:0] inject_written;
  logic [RAS_EVENT_COUNT_W-1:0] poison_count_q;
  logic [RAS_EVENT_COUNT_W-1:0] poison_count_d;
  logic [RAS_EVENT_COUNT_W-1:0] drop_count_q;
  logic [RAS_EVENT_COUNT_W-1:0] drop_count_d;
  lth_ras_record_t [ARRAY_CLASSES-1:0] record_q;
  lth_ras_record_t [ARRAY_CLASSES-1:0] record_d;
  logic [ARRAY_CLASSES-1:0][RAS_CE_COUNT_W-1:0] ce_count_q;
  logic [ARRAY_CLASSES-1:0][RAS_CE_COUNT_W-1:0] ce_count_d;

  // Ready rises one cycle after reset ends, so no access completes in reset
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bank_ready_q <= 1'b0;
    end else begin
      bank_ready_q <= 1'b1;
    end
  end

  // Address decode
  assign access = bank_ready_q && apb_psel && apb_penable;
  assign group  = apb_paddr[APB_ADDR_W-1-:RAS_GROUP_W];
  assign index  = apb_paddr[2+:RAS_INDEX_W];

  always_comb begin
    unique case (group)
      RAS_GROUP_CONTROL: mapped = (index <= RAS_DROP_COUNT);
      RAS_GROUP_RECORD, RAS_GROUP_CE_COUNT: mapped = (32'(index) < ARRAY_CLASSES);
      default: mapped = 1'b0;
    endcase
  end

  assign write = access && apb_pwrite && mapped;

  always_comb begin
    for (int b = 0; b < APB_STRB_W; b++) begin
      write_mask[8*b+:8] = {8{apb_pstrb[b]}};
    end
  end

  assign write_ones = apb_pwdata & write_mask;

  assign write_status = write && (group == RAS_GROUP_CONTROL) && (index == RAS_IRQ_STATUS);
  assign write_enable = write && (group == RAS_GROUP_CONTROL) && (index == RAS_IRQ_ENABLE);
  assign write_inject = write && (group == RAS_GROUP_CONTROL) && (index == RAS_INJECT);
  assign write_poison_count = write && (group == RAS_GROUP_CONTROL) && (index == RAS_POISON_COUNT);
  assign write_drop_count = write && (group == RAS_GROUP_CONTROL) && (index == RAS_DROP_COUNT);

  always_comb begin
    for (int k = 0; k < ARRAY_CLASSES; k++) begin
      write_record[k]   = write && (group == RAS_GROUP_RECORD) && (32'(index) == k);
      write_ce_count[k] = write && (group == RAS_GROUP_CE_COUNT) && (32'(index) == k);
    end
  end

  // Merge of the written bytes into a register's old value
  function automatic logic [APB_DATA_W-1:0] merge(
      logic [APB_DATA_W-1:0] old_value, logic [APB_DATA_W-1:0] data, logic [APB_DATA_W-1:0] mask);
    return (old_value & ~mask) | (data & mask);
  endfunction

  // Interrupt status and enable
  always_comb begin
    irq_status_d = irq_status_q;
    if (write_status) begin
      irq_status_d = irq_status_q & ~write_ones[RAS_IRQ_W-1:0];
    end
    irq_status_d[ARRAY_CLASSES-1:0]  = irq_status_d[ARRAY_CLASSES-1:0] | all_ras_err_valid;
    irq_status_d[RAS_IRQ_POISON_BIT] = irq_status_d[RAS_IRQ_POISON_BIT] || icache_ras_poison_fill;
  end

  assign irq_enable_d = write_enable ? RAS_IRQ_W'(merge(
      APB_DATA_W'(irq_enable_q), apb_pwdata, write_mask
  )) : irq_enable_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      irq_status_q <= '0;
      irq_enable_q <= '0;
      ras_irq_q <= 1'b0;
    end else begin
      irq_status_q <= irq_status_d;
      if (write_enable) begin
        irq_enable_q <= irq_enable_d;
      end
      ras_irq_q <= |(irq_status_d & irq_enable_d);
    end
  end

  assign ras_irq = ras_irq_q;

  // Injection control. While armed, a write can only cancel, so a unit
  // always sees arm fall before the next arming.
  always_comb begin
    inject_value = '0;
    inject_value[RAS_INJECT_ARM_BIT] = inject_arm_q;
    inject_value[RAS_INJECT_ARRAY_LSB+:RAS_INJECT_ARRAY_W] = inject_array_q;
    inject_value[RAS_INJECT_BIT_LSB+:RAS_INJECT_BIT_W] = inject_bit_q;
  end

  assign inject_written = merge(inject_value, apb_pwdata, write_mask);

  always_comb begin
    inject_arm_d   = inject_arm_q;
    inject_array_d = inject_array_q;
    inject_bit_d   = inject_bit_q;
    if (write_inject) begin
      if (inject_arm_q) begin
        if (apb_pstrb[0] && !apb_pwdata[RAS_INJECT_ARM_BIT]) begin
          inject_arm_d = 1'b0;
        end
      end else begin
        inject_array_d = inject_written[RAS_INJECT_ARRAY_LSB+:RAS_INJECT_ARRAY_W];
        inject_bit_d = inject_written[RAS_INJECT_BIT_LSB+:RAS_INJECT_BIT_W];
        inject_arm_d = inject_written[RAS_INJECT_ARM_BIT] && (32'(inject_array_d) < ARRAY_CLASSES);
      end
    end
    if (inject_complete) begin
      inject_arm_d = 1'b0;
    end
  end

  assign inject_complete = inject_arm_q && (32'(inject_array_q) < ARRAY_CLASSES) &&
      all_ras_inject_done[inject_array_q[CLASS_W-1:0]];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      inject_arm_q   <= 1'b0;
      inject_array_q <= '0;
      inject_bit_q   <= '0;
    end else if (write_inject || inject_complete) begin
      inject_arm_q   <= inject_arm_d;
      inject_array_q <= inject_array_d;
      inject_bit_q   <= inject_bit_d;
    end
  end

  always_comb begin
    ras_all_inject.arm = inject_arm_q;
    ras_all_inject.array = lth_array_e'(inject_array_q);
    ras_all_inject.bit_index = inject_bit_q;
  end

  // Event counters
  function automatic logic [RAS_EVENT_COUNT_W-1:0] event_count_next(
      logic [RAS_EVENT_COUNT_W-1:0] count, logic written, logic event_pulse);
    logic [RAS_EVENT_COUNT_W-1:0] base;
    base = written ? merge(count, apb_pwdata, write_mask) : count;
    if (event_pulse && (base != EVENT_COUNT_MAX)) begin
      base = base + 1'b1;
    end
    return base;
  endfunction

  assign poison_count_d = event_count_next(
      poison_count_q, write_poison_count, icache_ras_poison_fill
  );
  assign drop_count_d = event_count_next(drop_count_q, write_drop_count, bpu_ras_update_drop);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      poison_count_q <= '0;
      drop_count_q   <= '0;
    end else begin
      if (write_poison_count || icache_ras_poison_fill) begin
        poison_count_q <= poison_count_d;
      end
      if (write_drop_count || bpu_ras_update_drop) begin
        drop_count_q <= drop_count_d;
      end
    end
  end

  // Error records and corrected-error counters
  always_comb begin
    for (int k = 0; k < ARRAY_CLASSES; k++) begin
      logic [RAS_CE_COUNT_W-1:0] count;

      record_d[k] = record_q[k];
      if (write_record[k]) begin
        if (write_ones[RAS_RECORD_VALID_BIT]) begin
          record_d[k].valid = 1'b0;
          record_d[k].corrected = 1'b0;
          record_d[k].location = '0;
        end
        if (write_ones[RAS_RECORD_OVERFLOW_BIT]) begin
          record_d[k].overflow = 1'b0;
        end
      end
      if (all_ras_err_valid[k]) begin
        if (record_d[k].valid) begin
          record_d[k].overflow = 1'b1;
        end else begin
          record_d[k].valid = 1'b1;
          record_d[k].corrected = all_ras_err[k].corrected;
          record_d[k].location = all_ras_err[k].location;
        end
      end

      count = write_ce_count[k] ? RAS_CE_COUNT_W
          '(merge(APB_DATA_W'(ce_count_q[k]), apb_pwdata, write_mask)) : ce_count_q[k];
      if (all_ras_err_valid[k] && all_ras_err[k].corrected && (count != CE_COUNT_MAX)) begin
        count = count + 1'b1;
      end
      ce_count_d[k] = count;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      record_q   <= '0;
      ce_count_q <= '0;
    end else begin
      for (int k = 0; k < ARRAY_CLASSES; k++) begin
        if (write_record[k] || all_ras_err_valid[k]) begin
          record_q[k] <= record_d[k];
        end
        if (write_ce_count[k] || all_ras_err_valid[k]) begin
          ce_count_q[k] <= ce_count_d[k];
        end
      end
    end
  end

  // Read data
  always_comb begin
    read_data = '0;
    unique case (group)
      RAS_GROUP_CONTROL: begin
        unique case (index)
          RAS_IRQ_STATUS: read_data = APB_DATA_W'(irq_status_q);
          RAS_IRQ_ENABLE: read_data = APB_DATA_W'(irq_enable_q);
          RAS_INJECT: read_data = inject_value;
          RAS_POISON_COUNT: read_data = poison_count_q;
          RAS_DROP_COUNT: read_data = drop_count_q;
          default: read_data = '0;
        endcase
      end
      RAS_GROUP_RECORD: begin
        for (int k = 0; k < ARRAY_CLASSES; k++) begin
          if (32'(index) == k) begin
            read_data[RAS_RECORD_VALID_BIT] = record_q[k].valid;
            read_data[RAS_RECORD_OVERFLOW_BIT] = record_q[k].overflow;
            read_data[RAS_RECORD_CORRECTED_BIT] = record_q[k].corrected;
            read_data[ERR_LOCATION_W-1:0] = record_q[k].location;
          end
        end
      end
      RAS_GROUP_CE_COUNT: begin
        for (int k = 0; k < ARRAY_CLASSES; k++) begin
          if (32'(index) == k) begin
            read_data = APB_DATA_W'(ce_count_q[k]);
          end
        end
      end
      default: read_data = '0;
    endcase
  end

  assign apb_pready  = access;
  assign apb_pslverr = access && !mapped;
  assign apb_prdata  = (access && !apb_pwrite && mapped) ? read_data : '0;

endmodule
