// One CAM search port of the ITLB with the fetch permission check
//
// Every valid entry is compared against the VPN and the context in parallel.
// Two entries can match the same VPN only when the page tables were changed
// without an SFENCE.VMA, so we take the lowest-numbered match instead of
// OR-ing the two translations together. An entry that fails parity never
// matches, and its stored tag matching the lookup is reported instead.
module lth_itlb_lookup
  import lth_pkg::*;
  import lth_itlb_pkg::*;
#(
    parameter int unsigned ENTRIES = ITLB_ENTRIES
) (
    input logic [ENTRIES-1:0] entry_valid,
    input logic [ENTRIES-1:0] entry_error,
    input lth_itlb_word_t [ENTRIES-1:0] entry_word,
    input lth_ctx_t ctx,
    input logic [VPN_W-1:0] vpn,
    output logic [ENTRIES-1:0] match_onehot,
    output logic [ENTRIES-1:0] error_vec,
    output logic match,
    output logic allowed,
    output lth_exc_e fault,
    output logic [PPN_W-1:0] ppn
);

  lth_satp_mode_e mode;
  logic machine;
  logic [ENTRIES-1:0] match_vec;
  logic [ENTRIES-1:0] usable_vec;
  lth_itlb_entry_t selected;

  assign mode = ctx_mode(ctx);
  assign machine = (ctx.priv == PRIV_M);

  // Tag compare
  always_comb begin
    for (int i = 0; i < ENTRIES; i++) begin
      logic space_match;
      if (mode == SATP_BARE) begin
        space_match = (entry_word[i].entry.machine == machine);
      end else begin
        space_match = entry_word[i].entry.global_map || (entry_word[i].entry.asid == ctx.asid);
      end
      match_vec[i] = entry_valid[i] && (entry_word[i].entry.mode == mode) && space_match &&
          page_contains(entry_word[i].entry.vpn, entry_word[i].entry.page_size, vpn);
    end
  end

  // Lowest good match wins
  assign usable_vec = match_vec & ~entry_error;
  assign error_vec = match_vec & entry_error;
  assign match_onehot = usable_vec & ~(usable_vec - 1'b1);
  assign match = |usable_vec;

  always_comb begin
    selected = '0;
    for (int i = 0; i < ENTRIES; i++) begin
      if (match_onehot[i]) begin
        selected = selected | entry_word[i].entry;
      end
    end
  end

  // Fetch permission
  always_comb begin
    allowed = selected.perm_x;
    if (mode != SATP_BARE) begin
      if (ctx.priv == PRIV_U) begin
        allowed = allowed && selected.perm_u;
      end else begin
        allowed = allowed && !selected.perm_u;
      end
    end
  end

  assign fault = (mode == SATP_BARE) ? EXC_ACCESS_FAULT : EXC_PAGE_FAULT;
  assign ppn   = page_ppn(selected.ppn, selected.page_size, vpn);

endmodule
