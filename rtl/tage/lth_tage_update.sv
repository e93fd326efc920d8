// Commit-time TAGE writes, worked out from the update and its metadata alone
//
// The lookup already chose every row an update may touch, so the arrays are
// written in the cycle the update is taken and never read for it. The rules
// live in the package, so that the predictor top can skip updates that
// change nothing with exactly the same logic.
module lth_tage_update
  import lth_pkg::*;
  import lth_tage_pkg::*;
(
    input logic update_valid,
    input lth_tage_update_t update,

    output logic write_bank,
    output logic [TAGE_TABLES-1:0] table_write,
    output logic [TAGE_TABLES-1:0][TAGE_ROW_W-1:0] table_row,
    output lth_tage_row_t [TAGE_TABLES-1:0] table_data,
    output logic bim_write,
    output logic [BIM_INDEX_W-1:0] bim_row,
    output lth_bim_row_t bim_data
);

  lth_tage_writes_t writes;

  assign writes = tage_update_writes(update);
  assign write_bank = update.start_va[PRED_BANK_BIT];
  assign bim_row = bim_index(update.start_va);

  assign bim_write = update_valid && writes.bim_write;
  assign bim_data = writes.bim_data;
  assign table_write = update_valid ? writes.table_write : '0;
  assign table_row = writes.table_row;
  assign table_data = writes.table_data;

endmodule
