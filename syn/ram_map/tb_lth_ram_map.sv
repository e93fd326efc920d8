// RAM wrapper macro map against the flop build, one instance per shape
module tb_lth_ram_map;

  localparam int unsigned SHAPES = 11;
  localparam int unsigned CYCLES = 100000;

  logic clk = 1'b0;
  int unsigned cycle = 0;
  int unsigned mismatches[SHAPES];
  int unsigned reads[SHAPES];

  always #5 clk = ~clk;

  // One-port shapes: one macro, ragged width, deep and ragged rows, small ones
  tb_lth_ram_map_sram #(
      .DEPTH       (256),
      .WIDTH       (256),
      .STORE_PARITY(1'b0)
  ) u_sram_256x256 (
      .clk       (clk),
      .cycle     (cycle),
      .mismatches(mismatches[0]),
      .reads     (reads[0])
  );

  tb_lth_ram_map_sram #(
      .DEPTH       (256),
      .WIDTH       (256),
      .PARITY_GRAIN(16)
  ) u_sram_256x272 (
      .clk       (clk),
      .cycle     (cycle),
      .mismatches(mismatches[1]),
      .reads     (reads[1])
  );

  tb_lth_ram_map_sram #(
      .DEPTH(3000),
      .WIDTH(40)
  ) u_sram_3000x41 (
      .clk       (clk),
      .cycle     (cycle),
      .mismatches(mismatches[2]),
      .reads     (reads[2])
  );

  tb_lth_ram_map_sram #(
      .DEPTH       (256),
      .WIDTH       (48),
      .PARITY_GRAIN(3)
  ) u_sram_256x64 (
      .clk       (clk),
      .cycle     (cycle),
      .mismatches(mismatches[3]),
      .reads     (reads[3])
  );

  tb_lth_ram_map_sram #(
      .DEPTH       (128),
      .WIDTH       (40),
      .PARITY_GRAIN(8)
  ) u_sram_128x45 (
      .clk       (clk),
      .cycle     (cycle),
      .mismatches(mismatches[4]),
      .reads     (reads[4])
  );

  tb_lth_ram_map_sram #(
      .DEPTH(1024),
      .WIDTH(7)
  ) u_sram_1024x8 (
      .clk       (clk),
      .cycle     (cycle),
      .mismatches(mismatches[5]),
      .reads     (reads[5])
  );

  tb_lth_ram_map_sram #(
      .DEPTH(32),
      .WIDTH(60)
  ) u_sram_32x61 (
      .clk       (clk),
      .cycle     (cycle),
      .mismatches(mismatches[6]),
      .reads     (reads[6])
  );

  // 1R1W shapes
  tb_lth_ram_map_regfile #(
      .DEPTH       (128),
      .WIDTH       (64),
      .STORE_PARITY(1'b0)
  ) u_regfile_128x64 (
      .clk       (clk),
      .cycle     (cycle),
      .mismatches(mismatches[7]),
      .reads     (reads[7])
  );

  tb_lth_ram_map_regfile #(
      .DEPTH(100),
      .WIDTH(60)
  ) u_regfile_100x61 (
      .clk       (clk),
      .cycle     (cycle),
      .mismatches(mismatches[8]),
      .reads     (reads[8])
  );

  tb_lth_ram_map_regfile #(
      .DEPTH(256),
      .WIDTH(45)
  ) u_regfile_256x46 (
      .clk       (clk),
      .cycle     (cycle),
      .mismatches(mismatches[9]),
      .reads     (reads[9])
  );

  tb_lth_ram_map_regfile #(
      .DEPTH(32),
      .WIDTH(46)
  ) u_regfile_32x47 (
      .clk       (clk),
      .cycle     (cycle),
      .mismatches(mismatches[10]),
      .reads     (reads[10])
  );

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle == CYCLES) begin
      int unsigned total_mismatches;
      int unsigned total_reads;
      total_mismatches = 0;
      total_reads = 0;
      for (int shape = 0; shape < SHAPES; shape++) begin
        total_mismatches += mismatches[shape];
        total_reads += reads[shape];
        // Every shape must have been read, or the comparison proves nothing
        if (reads[shape] == 0) begin
          total_mismatches++;
          $display("ERROR shape %0d was never read", shape);
        end
      end
      $display("%0d cycles, %0d reads compared, %0d mismatches", CYCLES, total_reads,
               total_mismatches);
      if (total_mismatches == 0) begin
        $display("PASS");
      end else begin
        $display("FAIL");
      end
      $finish;
    end
  end

endmodule
