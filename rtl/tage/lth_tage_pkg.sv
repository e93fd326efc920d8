// Row layouts, hashes and the answer rule shared by TAGE and ITTAGE
package lth_tage_pkg;
  import lth_pkg::*;

  // TAGE and ITTAGE each use their own share of these
  /* verilator lint_off UNUSEDPARAM */

  // Geometry
  localparam int unsigned TAGE_ROWS = TAGE_TABLE_ENTRIES / PRED_BANKS;
  localparam int unsigned TAGE_ROW_W = $clog2(TAGE_ROWS);
  localparam int unsigned TAGE_TAG_W = TAGE_FOLD_TAG_W;
  localparam int unsigned TAGE_CTR_W = 3;
  localparam int unsigned TAGE_TABLE_W = $clog2(TAGE_TABLES + 1);
  localparam int unsigned BIM_ROWS = TAGE_BASE_ENTRIES / PRED_BANKS;
  localparam int unsigned BIM_INDEX_W = $clog2(BIM_ROWS);
  localparam int unsigned BIM_CTR_W = 2;

  // History length of each tagged table, table 1 first
  localparam int unsigned TAGE_HIST_LEN[TAGE_TABLES] = '{8, 14, 25, 44, 78, 138};

  // ITTAGE takes the folded history of table 4
  localparam int unsigned ITTAGE_HIST_TABLE = 3;
  localparam int unsigned ITTAGE_ROWS = ITTAGE_ENTRIES / PRED_BANKS;
  localparam int unsigned ITTAGE_ROW_W = $clog2(ITTAGE_ROWS);
  localparam int unsigned ITTAGE_TAG_W = TAGE_FOLD_TAG_W;

  // Counter values
  localparam logic [TAGE_CTR_W-1:0] CTR_WEAK_TAKEN = 3'd4;
  localparam logic [TAGE_CTR_W-1:0] CTR_WEAK_NOT_TAKEN = 3'd3;
  localparam logic [BIM_CTR_W-1:0] BIM_WEAK_NOT_TAKEN = 2'b01;

  typedef struct packed {
    logic valid;
    logic [TAGE_TAG_W-1:0] tag;
    logic [BTB_SLOTS-1:0][TAGE_CTR_W-1:0] ctr;
    logic u;
  } lth_tage_row_t;

  typedef logic [BTB_SLOTS-1:0][BIM_CTR_W-1:0] lth_bim_row_t;

  // Where an update writes is settled at the lookup, so the metadata carries
  // the rows and tags themselves and the update needs no history
  typedef struct packed {
    logic [TAGE_TABLE_W-1:0] table_id;
    logic allocate;
    logic [TAGE_ROW_W-1:0] row;
    lth_tage_row_t image;
  } lth_tage_victim_t;

  typedef struct packed {
    logic [TAGE_TABLE_W-1:0] table_id;
    logic [TAGE_ROW_W-1:0]   row;
  } lth_tage_perr_t;

  localparam int unsigned TAGE_META_USED_W = TAGE_TABLE_W + TAGE_ROW_W + $bits(
      lth_tage_row_t
  ) + BTB_SLOTS + $bits(
      lth_tage_victim_t
  ) + $bits(
      lth_tage_perr_t
  ) + $bits(
      lth_bim_row_t
  ) + 1;

  // Metadata carried from the answer to the update, low fields first
  typedef struct packed {
    logic [TAGE_META_W-TAGE_META_USED_W-1:0] zero;
    logic bim_perr;
    lth_bim_row_t bim;
    lth_tage_perr_t perr;
    lth_tage_victim_t victim;
    logic [BTB_SLOTS-1:0] alternate_taken;
    lth_tage_row_t provider_row;
    logic [TAGE_ROW_W-1:0] provider_index;
    logic [TAGE_TABLE_W-1:0] provider;
  } lth_tage_meta_t;

  typedef struct packed {
    logic valid;
    logic [ITTAGE_TAG_W-1:0] tag;
    logic [VA_W-1:0] target;
  } lth_ittage_row_t;

  typedef struct packed {
    logic [ITTAGE_META_W-ITTAGE_TAG_W-ITTAGE_ROW_W-3:0] zero;
    logic [ITTAGE_TAG_W-1:0] tag;
    logic [ITTAGE_ROW_W-1:0] row;
    logic perr;
    logic hit;
  } lth_ittage_meta_t;

  /* verilator lint_on UNUSEDPARAM */

  // The hashes take slices of the PC, and the answer rule reads no tag
  /* verilator lint_off UNUSEDSIGNAL */

  // Table row: two PC slices and the index fold, its top bit folded once more
  function automatic logic [TAGE_ROW_W-1:0] tage_row(logic [VA_W-1:0] pc,
                                                     logic [TAGE_FOLD_IDX_W-1:0] fold);
    return pc[14:6] ^ pc[23:15] ^ fold[8:0] ^ {fold[9], 8'b0};
  endfunction

  function automatic logic [TAGE_TAG_W-1:0] tage_tag(logic [VA_W-1:0] pc,
                                                     logic [TAGE_FOLD_TAG_W-1:0] fold);
    return pc[32:24] ^ fold ^ {pc[4:1], 5'b0};
  endfunction

  function automatic logic [BIM_INDEX_W-1:0] bim_index(logic [VA_W-1:0] pc);
    return pc[16:6] ^ {7'b0, pc[4:1]};
  endfunction

  function automatic logic [ITTAGE_ROW_W-1:0] ittage_row(logic [VA_W-1:0] pc,
                                                         logic [TAGE_FOLD_IDX_W-1:0] fold);
    return pc[13:6] ^ pc[21:14] ^ fold[7:0] ^ {fold[9:8], 6'b0};
  endfunction

  function automatic logic [ITTAGE_TAG_W-1:0] ittage_tag(logic [VA_W-1:0] pc,
                                                         logic [TAGE_FOLD_TAG_W-1:0] fold);
    return pc[30:22] ^ fold ^ {pc[4:1], 5'b0};
  endfunction

  function automatic logic ctr_weak(logic [TAGE_CTR_W-1:0] ctr);
    return (ctr == CTR_WEAK_TAKEN) || (ctr == CTR_WEAK_NOT_TAKEN);
  endfunction

  function automatic logic [TAGE_CTR_W-1:0] ctr_step(logic [TAGE_CTR_W-1:0] ctr, logic taken);
    if (taken) begin
      return (ctr == '1) ? ctr : ctr + 1'b1;
    end
    return (ctr == '0) ? ctr : ctr - 1'b1;
  endfunction

  function automatic logic [BIM_CTR_W-1:0] bim_step(logic [BIM_CTR_W-1:0] ctr, logic taken);
    if (taken) begin
      return (ctr == '1) ? ctr : ctr + 1'b1;
    end
    return (ctr == '0) ? ctr : ctr - 1'b1;
  endfunction

  function automatic logic provider_direction(lth_tage_row_t provider_row, logic provided,
                                              logic [BIM_CTR_W-1:0] bim, int unsigned slot);
    return provided ? provider_row.ctr[slot][TAGE_CTR_W-1] : bim[BIM_CTR_W-1];
  endfunction

  // A weak provider that has not yet been useful defers to the alternate
  function automatic logic final_direction(lth_tage_row_t provider_row, logic provided,
                                           logic [BIM_CTR_W-1:0] bim, logic alternate_taken,
                                           int unsigned slot);
    if (provided && ctr_weak(provider_row.ctr[slot]) && !provider_row.u) begin
      return alternate_taken;
    end
    return provider_direction(provider_row, provided, bim, slot);
  endfunction

  // Writes of one commit-time update, from the update and its metadata alone
  typedef struct packed {
    logic bim_write;
    lth_bim_row_t bim_data;
    logic [TAGE_TABLES-1:0] table_write;
    logic [TAGE_TABLES-1:0][TAGE_ROW_W-1:0] table_row;
    lth_tage_row_t [TAGE_TABLES-1:0] table_data;
  } lth_tage_writes_t;

  function automatic lth_tage_writes_t tage_update_writes(lth_tage_update_t update);
    lth_tage_writes_t writes;
    lth_tage_meta_t meta;
    logic provided;
    logic provider_taken;
    logic [BTB_SLOTS-1:0] differs;
    logic [BTB_SLOTS-1:0] provider_right;
    lth_tage_row_t provider_next;
    logic provider_changed;
    logic mispredicted;
    lth_tage_row_t victim_next;

    meta = lth_tage_meta_t'(update.meta);
    provided = (meta.provider != '0);
    mispredicted = ((update.br_valid & update.mispredict) != '0);

    // Bimodal base, trained only while it provides
    writes.bim_data = meta.bim;
    for (int unsigned s = 0; s < BTB_SLOTS; s++) begin
      if (update.br_valid[s] && !provided) begin
        writes.bim_data[s] = bim_step(meta.bim[s], update.taken[s]);
      end
    end
    writes.bim_write = (!provided && (writes.bim_data != meta.bim)) || meta.bim_perr;

    // Provider counters and usefulness
    provider_next = meta.provider_row;
    for (int unsigned s = 0; s < BTB_SLOTS; s++) begin
      provider_taken = provider_direction(meta.provider_row, provided, meta.bim[s], s);
      differs[s] = update.br_valid[s] && (provider_taken != meta.alternate_taken[s]);
      provider_right[s] = differs[s] && (provider_taken == update.taken[s]);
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

    // New row, or the old one without its usefulness
    victim_next = meta.victim.image;
    victim_next.u = 1'b0;
    if (meta.victim.allocate) begin
      victim_next.valid = 1'b1;
      for (int unsigned s = 0; s < BTB_SLOTS; s++) begin
        victim_next.ctr[s] = (update.br_valid[s] && update.taken[s]) ? CTR_WEAK_TAKEN :
            CTR_WEAK_NOT_TAKEN;
      end
    end

    // One write a table at most
    for (int unsigned k = 0; k < TAGE_TABLES; k++) begin
      writes.table_write[k] = 1'b0;
      writes.table_row[k]   = '0;
      writes.table_data[k]  = '0;
      if (mispredicted && (meta.victim.table_id == TAGE_TABLE_W'(k + 1))) begin
        writes.table_write[k] = 1'b1;
        writes.table_row[k]   = meta.victim.row;
        writes.table_data[k]  = victim_next;
      end else if (meta.perr.table_id == TAGE_TABLE_W'(k + 1)) begin
        writes.table_write[k] = 1'b1;
        writes.table_row[k]   = meta.perr.row;
      end else if (provider_changed && (meta.provider == TAGE_TABLE_W'(k + 1))) begin
        writes.table_write[k] = 1'b1;
        writes.table_row[k]   = meta.provider_index;
        writes.table_data[k]  = provider_next;
      end
    end
    return writes;
  endfunction

  // An update that writes nothing need not be queued
  function automatic logic tage_update_changes(lth_tage_update_t update);
    lth_tage_writes_t writes;
    writes = tage_update_writes(update);
    return writes.bim_write || (writes.table_write != '0);
  endfunction

  function automatic logic ittage_update_changes(lth_ittage_update_t update);
    lth_ittage_meta_t meta;
    meta = lth_ittage_meta_t'(update.meta);
    return update.mispredict || meta.perr;
  endfunction

  /* verilator lint_on UNUSEDSIGNAL */

endpackage
