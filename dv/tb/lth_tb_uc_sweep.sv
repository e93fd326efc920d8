// Micro-op cache content sweep and port monitor
module lth_tb_uc_sweep
  import lth_pkg::*;
  import lth_tb_pkg::*;
  import lth_uop_cache_pkg::*;
  import lth_ref_model_pkg::*;
(
    input logic clk,
    input logic rst_n
);

  int unsigned period;
  int unsigned flip_permille;
  longint unsigned sweeps = 0;
  longint unsigned lines_checked = 0;
  longint unsigned lines_skipped = 0;
  longint unsigned uc_lookups = 0;
  longint unsigned uc_hits = 0;
  longint unsigned uc_blocks_written = 0;
  longint unsigned last_ack_swept = 0;

  initial begin
    period = arg_int("uc_sweep_period", 64);
    flip_permille = arg_int("uc_flip_permille", 0);
    for (int i = 0; i < FTQ_DEPTH; i++) uc_block_written_cycle[i] = 0;
  end

  // A line whose memory changed is left alone until its invalidation has
  // been acknowledged, because the cache may keep it until then
  function automatic bit settled(bit [LINE_ADDR_W-1:0] line);
    if (!line_written_at.exists(line)) return 1'b1;
    return line_acked_at.exists(line) && (line_acked_at[line] > line_written_at[line]);
  endfunction

  // Physical address of a fetch under the translation the front end was
  // given, which may be older than the tables when no SFENCE.VMA followed
  function automatic bit [PA_W-1:0] built_paddr(bit [63:0] vaddr, lth_ctx_t ctx, output bit ok);
    bit [SATP_MODE_W+ASID_W+VPN_W-1:0] key;
    key = {ctx_mode(ctx), ctx.asid, vaddr[VA_W-1:PAGE_OFFSET_W]};
    if (ctx_mode(ctx) != SATP_BARE && walk_page.exists(key)) begin
      ok = 1'b1;
      return walk_page[key] | PA_W'(vaddr[PAGE_OFFSET_W-1:0]);
    end
    return fetch_paddr(vaddr, ctx, ok);
  endfunction

  function automatic bit [15:0] built_half(bit [63:0] vaddr, lth_ctx_t ctx, output bit ok);
    bit [PA_W-1:0] paddr;
    paddr = built_paddr(vaddr, ctx, ok);
    return {mem_read_byte(paddr + 1), mem_read_byte(paddr)};
  endfunction

  function automatic void check_line(int unsigned set, int unsigned way, lth_uc_line_view_t view);
    lth_ctx_t ctx;
    bit [63:0] start;
    int unsigned next_offset;
    string where;

    ctx = '{priv: view.priv, mode: view.mode, asid: view.asid};
    start = va_extend(view.start_va, ctx_mode(ctx));
    where = $sformatf("micro-op cache set %0d way %0d (start %h, priv %0d mode %0d asid %h)", set,
                      way, start, ctx.priv, ctx.mode, ctx.asid);

    if (int'(view.start_va[LINE_OFFSET_W+UC_SET_W-1:LINE_OFFSET_W]) != set) begin
      tb_error($sformatf("%s: start address indexes another set", where));
    end

    // Lines the parity check will drop, and lines whose bytes are being replaced
    if (!view.tag_parity_ok || !view.data_parity_ok) return;
    for (int k = 0; k < UC_SLOTS; k++) begin
      bit [PA_W-1:0] paddr;
      bit ok;
      if (!view.slot[k].valid) break;
      for (int half = 0; half < 2; half++) begin
        paddr = built_paddr(start + 64'(view.slot[k].offset) + 64'(2 * half), ctx, ok);
        if (!ok || !settled(paddr[PA_W-1:LINE_OFFSET_W])) begin
          lines_skipped++;
          return;
        end
      end
    end

    next_offset = 0;
    for (int k = 0; k < UC_SLOTS; k++) begin
      bit [31:0] raw;
      bit rvc;
      bit ok;
      lth_decoded_t dec;
      lth_exc_e exc;
      if (!view.slot[k].valid) begin
        for (int rest = k + 1; rest < UC_SLOTS; rest++) begin
          if (view.slot[rest].valid) tb_error($sformatf("%s: slot %0d valid after an empty one", where, rest));
        end
        break;
      end
      if (int'(view.slot[k].offset) != next_offset) begin
        tb_error($sformatf("%s: slot %0d at offset %0d, the previous instruction ends at %0d", where, k,
                           view.slot[k].offset, next_offset));
        return;
      end
      raw[15:0] = built_half(start + 64'(view.slot[k].offset), ctx, ok);
      rvc = raw[1:0] != 2'b11;
      raw[31:16] = rvc ? 16'h0 : built_half(start + 64'(view.slot[k].offset) + 64'd2, ctx, ok);
      ref_decode(raw, rvc, dec, exc);
      if ((view.slot[k].rvc != rvc) || (view.slot[k].raw != raw) || (view.slot[k].dec != dec) ||
          (view.slot[k].exc != exc)) begin
        tb_error($sformatf("%s: slot %0d holds %h (rvc %0b, op %0d, exc %0d), memory has %h (rvc %0b, op %0d, exc %0d)",
                           where, k, view.slot[k].raw, view.slot[k].rvc, view.slot[k].dec.op,
                           view.slot[k].exc, raw, rvc, dec.op, exc));
        return;
      end
      next_offset += rvc ? 2 : 4;
    end
    if (next_offset == 0) tb_error($sformatf("%s: valid line without a micro-op", where));
    if (int'(view.covered_end) != next_offset) begin
      tb_error($sformatf("%s: covered end %0d, its instructions end at %0d", where, view.covered_end,
                         next_offset));
    end
    lines_checked++;
    cover_hit("uc_line_swept");
  endfunction

  function automatic void sweep();
    sweeps++;
    for (int unsigned set = 0; set < UC_SETS; set++) begin
      for (int unsigned way = 0; way < UC_WAYS; way++) begin
        lth_uc_line_view_t view;
        view = lth_tb_top.u_dut.u_uop_cache.backdoor_read_line(set, way);
        if (view.valid) check_line(set, way, view);
      end
    end
  endfunction

  // Single-bit errors in stored lines, as a soft error would leave them
  function automatic void flip_random_line();
    int unsigned set;
    int unsigned way;
    lth_uc_line_view_t view;
    set = random_range(0, UC_SETS - 1);
    way = random_range(0, UC_WAYS - 1);
    view = lth_tb_top.u_dut.u_uop_cache.backdoor_read_line(set, way);
    if (!view.valid || !view.tag_parity_ok || !view.data_parity_ok) return;
    if (chance(50)) lth_tb_top.u_dut.u_uop_cache.backdoor_flip_tag(set, way, random_range(0, UC_TAG_STORED_W - 1));
    else lth_tb_top.u_dut.u_uop_cache.backdoor_flip_data(set, way, random_range(0, UC_ROW_STORED_W - 1));
    cover_hit("uc_parity_flip");
  endfunction

  // Blocks the micro-op cache writes into the queue, for the latency samples
  always @(posedge clk) begin
    if (rst_n) begin
      if (lth_tb_top.u_dut.u_uop_cache.ftq_uc_req_valid_u0 && lth_tb_top.u_dut.u_uop_cache.uc_ftq_req_ready_u0) begin
        uc_lookups++;
      end
      if (lth_tb_top.u_dut.u_uop_cache.uc_icache_take_valid_u1) begin
        uc_hits++;
        cover_hit("uc_hit");
      end
      if (lth_tb_top.u_dut.u_uop_cache.uq_uc_ready_u2 && lth_tb_top.u_dut.u_uop_cache.uc_uq_valid_u2[0] &&
          !(lth_tb_top.u_dut.u_uop_cache.recovery_uc_squash_valid &&
            pos_squashed(lth_tb_top.u_dut.u_uop_cache.uc_uq_entry_u2[0].pos,
                         lth_tb_top.u_dut.u_uop_cache.recovery_uc_squash.pos))) begin
        uc_block_written_cycle[lth_tb_top.u_dut.u_uop_cache.uc_uq_entry_u2[0].pos.ptr.idx] = tb_cycle;
        uc_blocks_written++;
      end
    end
  end

  // Between edges, so stores made at an edge are already in memory. A sweep
  // also follows every acknowledge, when the purged lines must be gone.
  always @(negedge clk) begin
    bit acked;
    acked = latest_ack_at > last_ack_swept;
    if (rst_n && (flip_permille != 0) && chance_permille(flip_permille)) flip_random_line();
    if (rst_n && (((period != 0) && ((tb_cycle % period) == 0)) || acked)) begin
      sweep();
      if (acked) cover_hit("uc_swept_after_ack");
    end
    if (acked) last_ack_swept = latest_ack_at;
  end

  final begin
    $display("STATS micro-op cache: %0d lookups, %0d hits, %0d blocks written to the queue", uc_lookups,
             uc_hits, uc_blocks_written);
    $display("STATS micro-op cache sweep: %0d sweeps, %0d lines checked, %0d left while their memory changed",
             sweeps, lines_checked, lines_skipped);
  end

endmodule
