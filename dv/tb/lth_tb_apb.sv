// APB requester: random reads and writes of the register bank, ITLB injection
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
  localparam int unsigned CLASSES = 12;
  localparam logic [31:0] IRQ_BITS = 32'h0000_1FFF;
  localparam logic [31:0] INJECT_FIELDS = 32'h03FF_00F1;
  localparam logic [31:0] RECORD_FIELDS = 32'hC001_FFFF;
  localparam logic [31:0] CE_MAX = 32'h0000_FFFF;
  localparam int unsigned ITLB_WORD_BITS = 99;

  int unsigned access_permille;
  int unsigned inject_permille;
  int unsigned backdoor_permille;

  initial begin
    access_permille = arg_int("apb_permille", 5);
    // ITLB injections through INJECT; random writes never arm any other class
    inject_permille = arg_int("apb_itlb_inject_permille", 0);
    backdoor_permille = arg_int("itlb_backdoor_permille", 0);
    irq_mode = inject_permille != 0;
  end

  // What the testbench knows of the registers: enables are plain RW, and a
  // counter only grows between writes
  logic [31:0] enable_value;
  logic [31:0] poison_floor;
  logic [31:0] drop_floor;
  logic [31:0] ce_floor[CLASSES];
  bit inject_armed;
  int unsigned inject_class;

  // Interrupt exercise of the injection tests: the ITLB source is enabled,
  // and each interrupt is cleared by a W1C write of its status bit
  bit irq_mode;
  bit enable_pending;
  bit clear_pending;
  bit expect_irq_low;
  bit error_at_clear;

  bit reset_seen_high;
  bit first_access;
  int unsigned wait_cycles;
  int unsigned accesses;
  int unsigned injections_armed;
  int unsigned injections_done;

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
    inject_armed = 0;
  endfunction

  // Read value against the register map
  function automatic void check_read(logic [11:0] addr, logic [31:0] data);
    int r;
    r = reg_of(addr);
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
          injections_done++;
          cover_hit($sformatf("apb_%s_inject_done", class_tag(inject_class)));
        end
      end
      3: begin
        if (data < poison_floor) tb_error($sformatf("APB: POISON_COUNT fell to %h", data));
        poison_floor = data;
      end
      4: begin
        if (data < drop_floor) tb_error($sformatf("APB: DROP_COUNT fell to %h", data));
        drop_floor = data;
      end
      default: begin
        if (r >= 16 && r < 16 + CLASSES) begin
          if ((data & ~RECORD_FIELDS) != 0) begin
            tb_error($sformatf("APB: ERR_RECORD[%0d] reads %h", r - 16, data));
          end
          if (data[31]) cover_hit($sformatf("apb_%s_error_recorded", class_tag(r - 16)));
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
        if (inject_armed && strb[0] && !data[0]) begin
          inject_armed = 0;
          cover_hit("apb_inject_cancelled");
        end else if (!inject_armed && strb[0] && data[0] && int'(data[7:4]) < CLASSES) begin
          inject_armed = 1;
          inject_class = int'(data[7:4]);
          injections_armed++;
          cover_hit($sformatf("apb_%s_inject_armed", class_tag(inject_class)));
        end
      end
      3: poison_floor = (poison_floor & ~mask) | (data & mask);
      4: drop_floor = (drop_floor & ~mask) | (data & mask);
      default: if (r >= 32 && r < 32 + CLASSES) ce_floor[r-32] = (data & mask) & CE_MAX;
    endcase
  endfunction

  // Backdoor: one bit of a random valid ITLB entry with good parity flipped
  // in place
  always @(negedge clk) begin
    if (rst_n && backdoor_permille != 0 && chance_permille(backdoor_permille)) begin
      int entry;
      int bit_index;
      int candidates[$];
      candidates.delete();
      for (int e = 0; e < ITLB_ENTRIES; e++) begin
        if (lth_tb_top.u_dut.u_itlb.entry_valid_q[e] &&
            !lth_tb_top.u_dut.u_itlb.itlb_entry_parity_error[e]) begin
          candidates.push_back(e);
        end
      end
      entry = (candidates.size() != 0) ? candidates[$urandom_range(candidates.size()-1)] : 0;
      bit_index = $urandom_range(ITLB_WORD_BITS - 1);
      if (candidates.size() != 0) begin
        lth_tb_top.u_dut.u_itlb.entry_word_q[entry] =
            lth_tb_top.u_dut.u_itlb.entry_word_q[entry] ^ (ITLB_WORD_BITS'(1) << bit_index);
        tb_info($sformatf("ITLB entry %0d bit %0d flipped", entry, bit_index));
        cover_hit("itlb_backdoor_flip");
      end
    end
  end

  // Recovery time of an ITLB error: from the lookup that found it to the
  // first micro-op of the re-walked page taken by rename. A back-end
  // redirect in the same cycle or in between moves fetch elsewhere, so it
  // drops the sample.
  bit recovery_open;
  longint unsigned recovery_start;
  logic [VPN_W-1:0] recovery_vpn;
  int unsigned recovery_samples;
  int unsigned recovery_max;
  longint unsigned recovery_sum;

  always @(posedge clk) begin
    if (!rst_n) begin
      recovery_open <= 1'b0;
    end else begin
      if (lth_tb_top.u_dut.u_itlb.error_clear != '0) begin
        recovery_open  <= !lth_tb_top.be_ifu_redirect_valid;
        recovery_start <= tb_cycle;
        recovery_vpn   <= lth_tb_top.u_dut.icache_itlb_vpn_f1;
        cover_hit("itlb_parity_error");
      end else if (recovery_open) begin
        if (lth_tb_top.be_ifu_redirect_valid) begin
          recovery_open <= 1'b0;
        end else if (lth_tb_top.rename_ifu_ready) begin
          bit page_seen;
          page_seen = 0;
          for (int lane = 0; lane < RENAME_WIDTH; lane++) begin
            if (lth_tb_top.ifu_rename_valid[lane] &&
                lth_tb_top.ifu_rename_uop[lane].pc[VA_W-1:PAGE_OFFSET_W] == recovery_vpn) begin
              page_seen = 1;
            end
          end
          if (page_seen) begin
            tb_info(
                $sformatf(
                "ITLB recovery of page %h took %0d cycles", recovery_vpn, tb_cycle - recovery_start
                ));
            recovery_open <= 1'b0;
            recovery_samples++;
            recovery_sum += tb_cycle - recovery_start;
            if (tb_cycle - recovery_start > recovery_max) begin
              recovery_max = int'(tb_cycle - recovery_start);
            end
          end
        end
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reset_seen_high = 1'b0;
      first_access = 1'b0;
      wait_cycles = 0;
      forget_registers();
      enable_pending = irq_mode;
      clear_pending  = 1'b0;
      expect_irq_low = 1'b0;
      apb_psel <= 1'b0;
      apb_penable <= 1'b0;
      apb_pwrite <= 1'b0;
      apb_paddr <= '0;
      apb_pwdata <= '0;
      apb_pstrb <= '0;
    end else begin
      if (ras_irq && enable_value == 0) tb_error("APB: ras_irq high with every source disabled");

      // The cycle after the status clear, only an error reported in the
      // clearing cycle itself may keep the interrupt up
      if (expect_irq_low) begin
        if (!ras_irq) cover_hit("ras_irq_cleared");
        else if (!error_at_clear) tb_error("APB: ras_irq still high after its status was cleared");
        expect_irq_low = 1'b0;
      end
      if (irq_mode && ras_irq && !clear_pending) begin
        clear_pending = 1'b1;
        cover_hit("ras_irq_raised");
      end

      if (apb_psel && apb_penable) begin
        // Access phase
        if (apb_pready) begin
          accesses++;
          if (first_access) cover_hit("first_cycle_apb_done");
          if (apb_pslverr != (reg_of(apb_paddr) < 0)) begin
            tb_error($sformatf("APB: access to %h ended with PSLVERR %0b", apb_paddr, apb_pslverr));
          end
          if (irq_mode && apb_pwrite && reg_of(apb_paddr) == 0) begin
            expect_irq_low = 1'b1;
            error_at_clear = lth_tb_top.u_dut.itlb_ras_err_valid;
          end
          if (apb_pwrite) begin
            if (!apb_pslverr) note_write(apb_paddr, apb_pwdata, apb_pstrb);
          end else if (apb_pslverr) begin
            if (apb_prdata != 0) tb_error("APB: read of an unmapped offset not zero");
          end else begin
            check_read(apb_paddr, apb_prdata);
          end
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
          end
        end
      end else if (apb_psel) begin
        // Setup phase
        apb_penable <= 1'b1;
      end else if (reset_seen_high && enable_pending) begin
        enable_pending = 1'b0;
        wait_cycles = 0;
        apb_psel <= 1'b1;
        apb_penable <= 1'b0;
        apb_pwrite <= 1'b1;
        apb_paddr <= IRQ_ENABLE;
        apb_pwdata <= 32'h1 << ARRAY_ITLB;
        apb_pstrb <= 4'hf;
      end else if (clear_pending) begin
        clear_pending = 1'b0;
        wait_cycles   = 0;
        apb_psel <= 1'b1;
        apb_penable <= 1'b0;
        apb_pwrite <= 1'b1;
        apb_paddr <= IRQ_STATUS;
        apb_pwdata <= 32'h1 << ARRAY_ITLB;
        apb_pstrb <= 4'hf;
      end else if (apb_inject_cancel) begin
        apb_inject_cancel = 1'b0;
        wait_cycles = 0;
        apb_psel <= 1'b1;
        apb_penable <= 1'b0;
        apb_pwrite <= 1'b1;
        apb_paddr <= INJECT;
        apb_pwdata <= '0;
        apb_pstrb <= 4'hf;
      end else if (apb_inject_request && !inject_armed) begin
        apb_inject_request = 1'b0;
        wait_cycles = 0;
        apb_psel <= 1'b1;
        apb_penable <= 1'b0;
        apb_pwrite <= 1'b1;
        apb_paddr <= INJECT;
        apb_pwdata <= {6'd0, 10'(apb_inject_bit), 8'd0, 4'(apb_inject_array), 4'd1};
        apb_pstrb <= 4'hf;
      end else if (!inject_armed && !recovery_open && chance_permille(inject_permille)) begin
        // One error at a time: no new injection while a recovery is timed
        wait_cycles = 0;
        apb_psel <= 1'b1;
        apb_penable <= 1'b0;
        apb_pwrite <= 1'b1;
        apb_paddr <= INJECT;
        apb_pwdata <= {6'd0, 10'($urandom_range(ITLB_WORD_BITS - 1)), 8'd0, 4'(ARRAY_ITLB), 4'd1};
        apb_pstrb <= 4'hf;
      end else if (inject_armed && chance_permille(50)) begin
        wait_cycles = 0;
        apb_psel <= 1'b1;
        apb_penable <= 1'b0;
        apb_pwrite <= 1'b0;
        apb_paddr <= ($urandom_range(1) == 1) ? INJECT : ERR_RECORD + 12'(inject_class * 4);
        apb_pstrb <= '0;
      end else if ((first_cycle_access && !reset_seen_high) || chance_permille(
              access_permille
          )) begin
        logic [11:0] addr;
        logic [31:0] data;
        bit write;
        first_access = first_cycle_access && !reset_seen_high;
        wait_cycles = 0;
        addr = random_addr();
        write = ($urandom_range(1) == 1);
        data = $urandom;
        // Random traffic never arms an injection, nor cancels one, and
        // leaves the interrupt registers to the exercise above
        if (reg_of(addr) == 2) begin
          data[0] = 1'b0;
          if (inject_armed) write = 0;
        end
        if (irq_mode && reg_of(addr) >= 0 && reg_of(addr) <= 1) write = 0;
        apb_psel <= 1'b1;
        apb_penable <= 1'b0;
        apb_pwrite <= write;
        apb_paddr <= addr;
        apb_pwdata <= data;
        apb_pstrb <= write ? APB_STRB_W'($urandom) : '0;
      end
      reset_seen_high = 1'b1;
    end
  end

endmodule
