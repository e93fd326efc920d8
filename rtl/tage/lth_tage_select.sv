// TAGE p1 stage: tag compare, longest-match select and the update plan
//
// The longest hitting table provides and the next one down is the
// alternate. Because the lookup's history is two blocks behind the block's
// checkpoint, we also settle here which rows a later update of this block
// may write (provider, allocation or usefulness victim, a failing row) and
// hand their rows and tags on in the metadata.
module lth_tage_select
  import lth_pkg::*;
  import lth_tage_pkg::*;
(
    input logic read_p1,
    input logic [TAGE_TABLES-1:0][TAGE_ROW_W-1:0] index_p1,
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

  logic [TAGE_TABLES-1:0] hit;
  logic [TAGE_TABLES-1:0] above_provider;
  logic [TAGE_TABLES-1:0] free;
  logic [TAGE_TABLES-1:0] first_free;
  logic [TAGE_TABLES-1:0] next_table;
  logic [TAGE_TABLES-1:0] first_perr;
  logic [TAGE_TABLE_W-1:0] provider;
  logic [TAGE_TABLE_W-1:0] alternate;
  lth_tage_row_t provider_row;
  lth_tage_row_t alternate_row;
  lth_bim_row_t bim;

  assign bim = bim_perr_p1 ? {BTB_SLOTS{BIM_WEAK_NOT_TAKEN}} : bim_p1;

  // Tag match
  for (genvar k = 0; k < TAGE_TABLES; k++) begin : g_hit
    assign hit[k] = read_p1 && row_p1[k].valid && (row_p1[k].tag == tag_p1[k]) && !row_perr_p1[k];
  end

  // Longest match and the alternate
  always_comb begin
    provider = '0;
    alternate = '0;
    provider_row = '0;
    alternate_row = '0;
    for (int unsigned k = 0; k < TAGE_TABLES; k++) begin
      if (hit[k]) begin
        alternate = provider;
        alternate_row = provider_row;
        provider = TAGE_TABLE_W'(k + 1);
        provider_row = row_p1[k];
      end
    end
  end

  // Allocation candidates above the provider
  for (genvar k = 0; k < TAGE_TABLES; k++) begin : g_free
    assign above_provider[k] = (provider < TAGE_TABLE_W'(k + 1));
    assign free[k] = above_provider[k] && (!row_p1[k].u || row_perr_p1[k]);
    assign next_table[k] = (provider == TAGE_TABLE_W'(k));
  end

  assign first_free = free & ~(free - 1'b1);
  assign first_perr = row_perr_p1 & ~(row_perr_p1 - 1'b1);

  // Metadata
  always_comb begin
    meta_p1 = '0;
    meta_p1.provider = provider;
    meta_p1.provider_row = provider_row;
    meta_p1.bim = bim;
    meta_p1.bim_perr = bim_perr_p1;
    for (int unsigned s = 0; s < BTB_SLOTS; s++) begin
      meta_p1.alternate_taken[s] = provider_direction(alternate_row, alternate != '0, bim[s], s);
      taken_p1[s] =
          final_direction(provider_row, provider != '0, bim[s], meta_p1.alternate_taken[s], s);
    end

    for (int unsigned k = 0; k < TAGE_TABLES; k++) begin
      if (provider == TAGE_TABLE_W'(k + 1)) begin
        meta_p1.provider_index = index_p1[k];
      end

      // A free table is allocated, otherwise the next one up loses its u
      if (first_free[k]) begin
        meta_p1.victim.table_id = TAGE_TABLE_W'(k + 1);
        meta_p1.victim.allocate = 1'b1;
        meta_p1.victim.row = index_p1[k];
        meta_p1.victim.image.tag = tag_p1[k];
      end else if ((free == '0) && next_table[k]) begin
        meta_p1.victim.table_id = TAGE_TABLE_W'(k + 1);
        meta_p1.victim.row = index_p1[k];
        meta_p1.victim.image = row_p1[k];
      end

      if (first_perr[k]) begin
        meta_p1.perr.table_id = TAGE_TABLE_W'(k + 1);
        meta_p1.perr.row = index_p1[k];
      end
    end

    if (!read_p1) begin
      meta_p1  = '0;
      taken_p1 = '0;
    end
  end

  // First failing array: bimodal, then table 1 upward
  assign err_valid_p1 = read_p1 && (bim_perr_p1 || (row_perr_p1 != '0));
  assign err_component_p1 = bim_perr_p1 ? '0 : meta_p1.perr.table_id;

endmodule
