// Sweeps the micro-op cache and checks every valid line against the decode of memory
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
  longint unsigned lines_checked = 0;
  longint unsigned lines_skipped = 0;
  longint unsigned redirect_cycle = '1;

  initial begin
    period = arg_int("uc_sweep_period", 64);
    flip_permille = arg_int("uc_flip_permille", 0);
  end

  // A line whose memory changed is left alone until its invalidation has been acknowledged
  function automatic bit settled(bit [LINE_ADDR_W-1:0] line);
    // The image is loaded in cycle 0
    if (!line_written_at.exists(line) || (line_written_at[line] == 0)) return 1'b1;
    return line_acked_at.exists(line) && (line_acked_at[line] > line_written_at[line]);
  endfunction

  task automatic check_line(int unsigned set, int unsigned way, lth_uc_line_view_t view);
    lth_ctx_t ctx;
    bit [63:0] start;
    int unsigned next_offset;
    string where;

    ctx = '{priv: view.priv, mode: view.mode, asid: view.asid};
    start = va_extend(view.start_va, ctx_mode(ctx));
    where = $sformatf("micro-op cache set %0d way %0d (start %h)", set, way, start);

    // Leave lines whose bytes are still being replaced, and lines the parity check will drop
    if (!view.tag_parity_ok || !view.data_parity_ok) return;
    for (int k = 0; k < UC_SLOTS; k++) begin
      bit [PA_W-1:0] paddr;
      bit ok;
      if (!view.slot[k].valid) break;
      paddr = fetch_paddr(start + 64'(view.slot[k].offset), ctx, ok);
      if (!ok || !settled(paddr[PA_W-1:LINE_OFFSET_W]) ||
          !settled(PA_W'(paddr + PA_W'(3)) >> LINE_OFFSET_W)) begin
        lines_skipped++;
        return;
      end
    end

    next_offset = 0;
    for (int k = 0; k < UC_SLOTS; k++) begin
      bit [31:0] raw;
      bit rvc;
      bit ok;
      lth_decoded_t dec;
      lth_exc_e exc;
      if (!view.slot[k].valid) break;
      if (int'(view.slot[k].offset) != next_offset) begin
        tb_error($sformatf("%s: slot %0d at offset %0d, the previous instruction ends at %0d", where, k,
                           view.slot[k].offset, next_offset));
        return;
      end
      raw = fetch_raw(start + 64'(view.slot[k].offset), ctx, ok);
      rvc = raw[1:0] != 2'b11;
      ref_decode(raw, rvc, dec, exc);
      if ((view.slot[k].rvc != rvc) || (view.slot[k].raw != raw) || (view.slot[k].dec != dec) ||
          (view.slot[k].exc != exc)) begin
        tb_error($sformatf("%s: slot %0d holds %h (rvc %0b, op %0d), memory has %h (rvc %0b, op %0d)", where, k,
                           view.slot[k].raw, view.slot[k].rvc, view.slot[k].dec.op, raw, rvc, dec.op));
        return;
      end
      next_offset += rvc ? 2 : 4;
    end
    if (int'(view.covered_end) != next_offset) begin
      tb_error($sformatf("%s: covered end %0d, its instructions end at %0d", where, view.covered_end,
                         next_offset));
    end
    lines_checked++;
    cover_hit("uc_line_swept");
  endtask

  // Single-bit errors in stored lines, as a soft error would leave them
  task automatic flip_random_line();
    int unsigned set;
    int unsigned way;
    lth_uc_line_view_t view;
    set = random_range(0, UC_SETS - 1);
    way = random_range(0, UC_WAYS - 1);
    view = lth_tb_top.u_dut.u_uop_cache.backdoor_read_line(set, way);
    if (!view.valid || !view.tag_parity_ok || !view.data_parity_ok) return;
    if (chance(50)) lth_tb_top.u_dut.u_uop_cache.backdoor_flip_tag(set, way, random_range(0, 61));
    else lth_tb_top.u_dut.u_uop_cache.backdoor_flip_data(set, way, random_range(0, 927));
    cover_hit("uc_parity_flip");
  endtask

  // A parity report names the detection of the cycle before, which is the
  // cycle a redirect taken in that same cycle must still be combined with
  always @(posedge clk) begin
    if (rst_n && (lth_tb_top.u_dut.u_uop_cache.uc_ras_tag_err_valid ||
                  lth_tb_top.u_dut.u_uop_cache.uc_ras_data_err_valid)) begin
      cover_hit("uc_parity_error");
      if (redirect_cycle + 1 == tb_cycle) cover_hit("uc_parity_error_with_redirect");
    end
    if (lth_tb_top.be_ifu_redirect_valid && lth_tb_top.ifu_be_redirect_ready) redirect_cycle = tb_cycle;
  end

  // Between edges, so stores made at an edge are already in memory
  always @(negedge clk) begin
    if (rst_n && (flip_permille != 0) && chance_permille(flip_permille)) flip_random_line();
    if (rst_n && (period != 0) && ((tb_cycle % period) == 0)) begin
      for (int unsigned set = 0; set < UC_SETS; set++) begin
        for (int unsigned way = 0; way < UC_WAYS; way++) begin
          lth_uc_line_view_t view;
          view = lth_tb_top.u_dut.u_uop_cache.backdoor_read_line(set, way);
          if (view.valid) check_line(set, way, view);
        end
      end
    end
  end

  final begin
    $display("STATS micro-op cache sweep: %0d lines checked, %0d left while their memory changed", lines_checked,
             lines_skipped);
  end

endmodule
