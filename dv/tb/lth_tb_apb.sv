// APB requester: random reads and writes of the register bank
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

  int unsigned access_permille;
  bit expect_error;

  initial begin
    access_permille = arg_int("apb_permille", 5);
    // The register bank is not built yet: every access ends in an error
    expect_error = arg_int("apb_expect_slverr", 1) != 0;
  end

  bit reset_seen_high;
  bit first_access;
  int unsigned wait_cycles;
  int unsigned accesses;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reset_seen_high = 1'b0;
      first_access = 1'b0;
      wait_cycles = 0;
      apb_psel <= 1'b0;
      apb_penable <= 1'b0;
      apb_pwrite <= 1'b0;
      apb_paddr <= '0;
      apb_pwdata <= '0;
      apb_pstrb <= '0;
    end else begin
      if (ras_irq) tb_error("APB: ras_irq raised while the register bank is absent");

      if (apb_psel && apb_penable) begin
        // Access phase
        if (apb_pready) begin
          accesses++;
          if (first_access) cover_hit("first_cycle_apb_done");
          if (expect_error && !apb_pslverr)
            tb_error($sformatf("APB: access to %h ended without PSLVERR", apb_paddr));
          if (expect_error && !apb_pwrite && apb_prdata != 0)
            tb_error("APB: read of an absent register not zero");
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
      end else if ((first_cycle_access && !reset_seen_high) || chance_permille(
              access_permille
          )) begin
        first_access = first_cycle_access && !reset_seen_high;
        wait_cycles  = 0;
        apb_psel <= 1'b1;
        apb_penable <= 1'b0;
        apb_pwrite <= $urandom % 2;
        apb_paddr <= APB_ADDR_W'(($urandom % 64) * 4);
        apb_pwdata <= $urandom;
        apb_pstrb <= APB_STRB_W'($urandom);
      end
      reset_seen_high = 1'b1;
    end
  end

endmodule
