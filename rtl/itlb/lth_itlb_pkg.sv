// ITLB entry layout and page-size helpers
package lth_itlb_pkg;
  import lth_pkg::*;

  typedef struct packed {
    logic [VPN_W-1:0] vpn;
    lth_page_size_e page_size;
    lth_satp_mode_e mode;
    logic [ASID_W-1:0] asid;
    logic global_map;
    logic machine;
    logic [PPN_W-1:0] ppn;
    logic perm_x;
    logic perm_u;
  } lth_itlb_entry_t;

  // Stored word: entry plus one even-parity bit
  typedef struct packed {
    lth_itlb_entry_t entry;
    logic parity;
  } lth_itlb_word_t;

  localparam int unsigned ITLB_WORD_W = $bits(lth_itlb_word_t);

  // Low VPN bits covered by the page offset of a page of this size
  function automatic logic [VPN_W-1:0] page_vpn_mask(lth_page_size_e size);
    logic [VPN_W-1:0] mask;
    mask = '1;
    if (size != PAGE_4K) begin
      mask[VPN_LEVEL_W-1:0] = '0;
    end
    if ((size == PAGE_1G) || (size == PAGE_512G)) begin
      mask[2*VPN_LEVEL_W-1:VPN_LEVEL_W] = '0;
    end
    if (size == PAGE_512G) begin
      mask[3*VPN_LEVEL_W-1:2*VPN_LEVEL_W] = '0;
    end
    return mask;
  endfunction

  function automatic logic page_contains(logic [VPN_W-1:0] page_vpn, lth_page_size_e size,
                                         logic [VPN_W-1:0] vpn);
    return ((page_vpn ^ vpn) & page_vpn_mask(size)) == '0;
  endfunction

  // 4 KiB-granular PPN of VPN inside a page of this size
  function automatic logic [PPN_W-1:0] page_ppn(logic [PPN_W-1:0] page_ppn_base,
                                                lth_page_size_e size, logic [VPN_W-1:0] vpn);
    logic [VPN_W-1:0] mask;
    mask = page_vpn_mask(size);
    return (page_ppn_base & mask) | (vpn & ~mask);
  endfunction

endpackage
