// Commit-time TAGE writes, worked out from the update and its metadata alone
//
// The lookup already chose every row an update may touch, so the arrays are
// written in the cycle the update is taken and never read for it. The
// provider's counters and usefulness move toward the outcome, a mispredict
// allocates the chosen free row or clears the usefulness of the next table
// up, and a row that failed parity at the lookup is cleaned.
module lth_tage_update
  import lth_pkg::*;
  import lth_tage_pkg::*;
(
    input logic update_valid,
    // The history, the keep flag and the mispredict flags of slots without a
    // branch play no part
    /* verilator lint_off UNUSEDSIGNAL */
    input lth_tage_update_t update,
    /* verilator lint_on UNUSEDSIGNAL */

    output logic write_bank,
    output logic [TAGE_TABLES-1:0] table_write,
    output logic [TAGE_TABLES-1:0][TAGE_ROW_W-1:0] table_row,
    output lth_tage_row_t [TAGE_TABLES-1:0] table_data,
    output logic bim_write,
    output logic [BIM_INDEX_W-1:0] bim_row,
    output lth_bim_row_t bim_data
);

  // The spare top bits of the metadata are zero
  /* verilator lint_off UNUSEDSIGNAL */
  lth_tage_meta_t meta;
  /* verilator lint_on UNUSEDSIGNAL */
  logic provided;
  logic [BTB_SLOTS-1:0] provider_taken;
  logic [BTB_SLOTS-1:0] differs;
  logic [BTB_SLOTS-1:0] provider_right;
  lth_tage_row_t provider_next;
  logic provider_changed;
  logic mispredicted;
  lth_tage_row_t victim_next;
  lth_bim_row_t bim_next;

  assign meta = lth_tage_meta_t'(update.meta);
  assign provided = (meta.provider != '0);
  assign write_bank = update.start_va[PRED_BANK_BIT];
  assign bim_row = bim_index(update.start_va);
  assign mispredicted = ((update.br_valid & update.mispredict) != '0);

  // Bimodal base, trained only while it provides
  always_comb begin
    bim_next = meta.bim;
    for (int unsigned s = 0; s < BTB_SLOTS; s++) begin
      if (update.br_valid[s] && !provided) begin
        bim_next[s] = bim_step(meta.bim[s], update.taken[s]);
      end
    end
  end

  assign bim_write = update_valid && ((!provided && (bim_next != meta.bim)) || meta.bim_perr);
  assign bim_data  = bim_next;

  // Provider counters and usefulness
  always_comb begin
    provider_next = meta.provider_row;
    for (int unsigned s = 0; s < BTB_SLOTS; s++) begin
      provider_taken[s] = provider_direction(meta.provider_row, provided, meta.bim[s], s);
      differs[s] = update.br_valid[s] && (provider_taken[s] != meta.alternate_taken[s]);
      provider_right[s] = differs[s] && (provider_taken[s] == update.taken[s]);
      if (update.br_valid[s]) begin
        provider_next.ctr[s] = ctr_step(meta.provider_row.ctr[s], update.taken[s]);
      end
    end
    if (provider_right != '0) begin
      provider_next.u = 1'b1;
    end else if (differs != '0) begin
      provider_next.u = 1'b0;
    end
    provider_changed = provided && (provider_next != meta.provider_row);
  end

  // New row, or the old one without its usefulness
  always_comb begin
    victim_next   = meta.victim.image;
    victim_next.u = 1'b0;
    if (meta.victim.allocate) begin
      victim_next.valid = 1'b1;
      for (int unsigned s = 0; s < BTB_SLOTS; s++) begin
        victim_next.ctr[s] = (update.br_valid[s] && update.taken[s]) ? CTR_WEAK_TAKEN :
            CTR_WEAK_NOT_TAKEN;
      end
    end
  end

  // One write a table at most
  always_comb begin
    for (int unsigned k = 0; k < TAGE_TABLES; k++) begin
      table_write[k] = 1'b0;
      table_row[k]   = '0;
      table_data[k]  = '0;
      if (mispredicted && (meta.victim.table_id == TAGE_TABLE_W'(k + 1))) begin
        table_write[k] = 1'b1;
        table_row[k]   = meta.victim.row;
        table_data[k]  = victim_next;
      end else if (meta.perr.table_id == TAGE_TABLE_W'(k + 1)) begin
        table_write[k] = 1'b1;
        table_row[k]   = meta.perr.row;
      end else if (provider_changed && (meta.provider == TAGE_TABLE_W'(k + 1))) begin
        table_write[k] = 1'b1;
        table_row[k]   = meta.provider_index;
        table_data[k]  = provider_next;
      end
      table_write[k] = table_write[k] && update_valid;
    end
  end

endmodule
