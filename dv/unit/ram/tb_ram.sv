// ============================================================================
// tb_ram.sv: RAM wrappers against an array model
// ============================================================================

module tb_ram;

  localparam int ENVS = 6;
  localparam int WATCHDOG_CYCLES = 400000;

  logic clk = 1'b0;
  logic [ENVS-1:0] done;
  int errors[ENVS];

  always #5 clk = ~clk;

  // Array stage shape, forced onto macros in the macro-mapped build
  ram_env_1r1w #(
      .DEPTH         (16),
      .WIDTH         (256),
      .MACRO_MIN_BITS(1),
      .SEED          (32'h1616_0256)
  ) u_stage (
      .clk   (clk),
      .done  (done[0]),
      .errors(errors[0])
  );

  // Banked in depth with a padded last column
  ram_env_1r1w #(
      .DEPTH(200),
      .WIDTH(70),
      .SEED (32'h0200_0070)
  ) u_banked (
      .clk   (clk),
      .done  (done[1]),
      .errors(errors[1])
  );

  // 4,096 bits stays behavioural
  ram_env_1r1w #(
      .DEPTH(64),
      .WIDTH(64),
      .SEED (32'h0064_0064)
  ) u_small (
      .clk   (clk),
      .done  (done[2]),
      .errors(errors[2])
  );

  ram_env_1p #(
      .DEPTH(2048),
      .WIDTH(39),
      .SEED (32'h2048_0039)
  ) u_single_large (
      .clk   (clk),
      .done  (done[3]),
      .errors(errors[3])
  );

  ram_env_1p #(
      .DEPTH(300),
      .WIDTH(30),
      .SEED (32'h0300_0030)
  ) u_single_banked (
      .clk   (clk),
      .done  (done[4]),
      .errors(errors[4])
  );

  ram_env_1p #(
      .DEPTH(16),
      .WIDTH(8),
      .SEED (32'h0016_0008)
  ) u_single_small (
      .clk   (clk),
      .done  (done[5]),
      .errors(errors[5])
  );

`ifdef DW_ASAP7_MACROS
  // The hierarchy names fail to elaborate unless the macro tiling was taken
  initial begin
    $display("macro tiles: stage %0dx%0d of %0dx%0d, banked %0dx%0d of %0dx%0d",
             u_stage.u_dut.g_macro.u_asap7.BANKS, u_stage.u_dut.g_macro.u_asap7.COLUMNS,
             u_stage.u_dut.g_macro.u_asap7.TILE_WORDS, u_stage.u_dut.g_macro.u_asap7.TILE_BITS,
             u_banked.u_dut.g_macro.u_asap7.BANKS, u_banked.u_dut.g_macro.u_asap7.COLUMNS,
             u_banked.u_dut.g_macro.u_asap7.TILE_WORDS, u_banked.u_dut.g_macro.u_asap7.TILE_BITS);
    $display(
        "macro tiles: single port %0dx%0d of %0dx%0d and %0dx%0d of %0dx%0d",
        u_single_large.u_dut.g_macro.u_asap7.BANKS, u_single_large.u_dut.g_macro.u_asap7.COLUMNS,
        u_single_large.u_dut.g_macro.u_asap7.TILE_WORDS,
        u_single_large.u_dut.g_macro.u_asap7.TILE_BITS,
        u_single_banked.u_dut.g_macro.u_asap7.BANKS, u_single_banked.u_dut.g_macro.u_asap7.COLUMNS,
        u_single_banked.u_dut.g_macro.u_asap7.TILE_WORDS,
        u_single_banked.u_dut.g_macro.u_asap7.TILE_BITS);
  end
`endif

  initial begin
    int total;
    int cycles;

    cycles = 0;
    while (!(&done) && cycles < WATCHDOG_CYCLES) begin
      @(posedge clk);
      cycles++;
    end

    total = 0;
    foreach (errors[i]) total += errors[i];
    if (!(&done)) begin
      $display("watchdog: %0d cycles without every RAM finishing", WATCHDOG_CYCLES);
      total++;
    end

    if (total == 0) begin
      $display("TEST PASSED");
      $finish;
    end else begin
      $display("TEST FAILED");
      $fatal(1, "%0d errors", total);
    end
  end

endmodule
