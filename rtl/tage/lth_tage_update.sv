// Commit-time TAGE writes, worked out from the update and its metadata alone
//
// Every row and value comes from the update's start address, checkpointed
// history and metadata, so the arrays are written in the cycle the update is
// taken and never read for it. The provider's counters and usefulness move
// toward the outcome, a mispredict allocates in the shortest free longer
// table (or clears the candidates' usefulness when none is free), and rows
// that failed parity at the lookup are cleaned.
module lth_tage_update
  import lth_pkg::*;
  import lth_tage_pkg::*;
(
    input logic update_valid,
    // The keep flag and the history pointer do not change the writes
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

  lth_tage_meta_t meta;
  // The final directions were the lookup's business
  /* verilator lint_off UNUSEDSIGNAL */
  lth_tage_choice_t choice;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [TAGE_TABLES-1:0] provider_onehot;
  logic [TAGE_TABLES-1:0] candidate;
  logic [TAGE_TABLES-1:0] free;
  logic [TAGE_TABLES-1:0] allocate;
  logic allocate_wanted;
  logic any_free;
  lth_tage_row_t provider_row;
  lth_tage_row_t provider_next;
  logic provider_changed;
  logic [BTB_SLOTS-1:0] differs;
  logic [BTB_SLOTS-1:0] provider_right;
  lth_bim_row_t bim_next;

  assign meta = lth_tage_meta_t'(update.meta);
  assign choice = tage_choose(meta);
  assign write_bank = update.start_va[PRED_BANK_BIT];

  // Rows and tags from the checkpoint
  for (genvar k = 0; k < TAGE_TABLES; k++) begin : g_index
    assign table_row[k] = tage_row(update.start_va, update.hist.fold_idx[k]);
    assign provider_onehot[k] = (choice.provider == TAGE_TABLE_W'(k + 1));
    assign candidate[k] = (choice.provider < TAGE_TABLE_W'(k + 1));
    assign free[k] = candidate[k] && (!meta.row[k].u || meta.perr[k]);
  end

  assign bim_row = bim_index(update.start_va);

  // Bimodal base, trained only while it provides
  always_comb begin
    bim_next = meta.bim;
    for (int unsigned s = 0; s < BTB_SLOTS; s++) begin
      if (update.br_valid[s] && (choice.provider == '0)) begin
        bim_next[s] = bim_step(meta.bim[s], update.taken[s]);
      end
    end
  end

  assign bim_write = update_valid && (((choice.provider == '0) && (bim_next != meta.bim)) ||
                                      meta.bim_perr);
  assign bim_data = bim_next;

  // Provider counters and usefulness
  always_comb begin
    provider_row = '0;
    for (int unsigned k = 0; k < TAGE_TABLES; k++) begin
      if (provider_onehot[k]) begin
        provider_row = meta.row[k];
      end
    end

    provider_next = provider_row;
    provider_next.valid = 1'b1;
    for (int unsigned s = 0; s < BTB_SLOTS; s++) begin
      differs[s] = update.br_valid[s] && (choice.provider_taken[s] != choice.alternate_taken[s]);
      provider_right[s] = differs[s] && (choice.provider_taken[s] == update.taken[s]);
      if (update.br_valid[s]) begin
        provider_next.ctr[s] = ctr_step(provider_row.ctr[s], update.taken[s]);
      end
    end
    if (provider_right != '0) begin
      provider_next.u = 1'b1;
    end else if (differs != '0) begin
      provider_next.u = 1'b0;
    end
    provider_changed = (provider_next.ctr != provider_row.ctr) ||
        (provider_next.u != provider_row.u);
  end

  // Allocation in the shortest free longer table
  assign allocate_wanted = ((update.br_valid & update.mispredict) != '0) &&
      (choice.provider != TAGE_TABLE_W'(TAGE_TABLES));
  assign any_free = (free != '0);
  assign allocate = allocate_wanted ? (free & ~(free - 1'b1)) : '0;

  // One write a table at most
  always_comb begin
    for (int unsigned k = 0; k < TAGE_TABLES; k++) begin
      table_write[k] = 1'b0;
      table_data[k]  = '0;
      if (allocate[k]) begin
        table_write[k] = 1'b1;
        table_data[k].valid = 1'b1;
        table_data[k].tag = tage_tag(update.start_va, update.hist.fold_tag[k]);
        for (int unsigned s = 0; s < BTB_SLOTS; s++) begin
          table_data[k].ctr[s] = (update.br_valid[s] && update.taken[s]) ? CTR_WEAK_TAKEN :
              CTR_WEAK_NOT_TAKEN;
        end
      end else if (allocate_wanted && !any_free && candidate[k]) begin
        table_write[k]  = 1'b1;
        table_data[k]   = meta.row[k];
        table_data[k].u = 1'b0;
      end else if (meta.perr[k]) begin
        table_write[k] = 1'b1;
      end else if (provider_onehot[k] && provider_changed) begin
        table_write[k] = 1'b1;
        table_data[k]  = provider_next;
      end
      table_write[k] = table_write[k] && update_valid;
    end
  end

endmodule
