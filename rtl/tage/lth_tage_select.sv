// TAGE p1 stage: tag compare, longest-match select and the answer's metadata
module lth_tage_select
  import lth_pkg::*;
  import lth_tage_pkg::*;
(
    input logic read_p1,
    input logic [TAGE_TABLES-1:0][TAGE_TAG_W-1:0] tag_p1,
    input lth_tage_row_t [TAGE_TABLES-1:0] row_p1,
    input logic [TAGE_TABLES-1:0] row_perr_p1,
    input lth_bim_row_t bim_p1,
    input logic bim_perr_p1,

    output logic [BTB_SLOTS-1:0] taken_p1,
    output lth_tage_meta_t meta_p1,
    output logic err_valid_p1,
    output logic [TAGE_TABLE_W-1:0] err_component_p1
);

  // Only the directions leave this stage, the update finds the rest again
  /* verilator lint_off UNUSEDSIGNAL */
  lth_tage_choice_t choice;
  /* verilator lint_on UNUSEDSIGNAL */

  // Metadata as read, with a failing bimodal row read as weakly not taken
  always_comb begin
    meta_p1 = '0;
    if (read_p1) begin
      meta_p1.row = row_p1;
      meta_p1.perr = row_perr_p1;
      meta_p1.bim_perr = bim_perr_p1;
      meta_p1.bim = bim_perr_p1 ? {BTB_SLOTS{BIM_WEAK_NOT_TAKEN}} : bim_p1;
      for (int unsigned k = 0; k < TAGE_TABLES; k++) begin
        meta_p1.hit[k] = row_p1[k].valid && (row_p1[k].tag == tag_p1[k]) && !row_perr_p1[k];
      end
    end
  end

  assign choice   = tage_choose(meta_p1);
  assign taken_p1 = read_p1 ? choice.taken : '0;

  // First failing array: bimodal, then table 1 upward
  always_comb begin
    err_valid_p1 = read_p1 && (bim_perr_p1 || (row_perr_p1 != '0));
    err_component_p1 = '0;
    if (!bim_perr_p1) begin
      for (int k = TAGE_TABLES - 1; k >= 0; k--) begin
        if (row_perr_p1[k]) begin
          err_component_p1 = TAGE_TABLE_W'(k + 1);
        end
      end
    end
  end

endmodule
