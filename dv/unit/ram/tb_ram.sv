// ============================================================================
// tb_ram.sv: RAM wrappers against an array model
// ============================================================================

module tb_ram;

  localparam int ENVS = 8;
  localparam int WATCHDOG_CYCLES = 400000;

  logic clk = 1'b0;
  logic [ENVS-1:0] done;
  int errors[ENVS];
  int fit_errors = 0;

  always #5 clk = ~clk;

  // 16 x 256, forced onto macros in the macro-mapped build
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

  // Column-write arrays of the full-size and proof array stages
  ram_env_col #(
      .DEPTH(16),
      .WIDTH(256),
      .SEED (32'h0c01_0256)
  ) u_column (
      .clk   (clk),
      .done  (done[6]),
      .errors(errors[6])
  );

  ram_env_col #(
      .DEPTH(4),
      .WIDTH(8),
      .SEED (32'h0c01_0008)
  ) u_column_small (
      .clk   (clk),
      .done  (done[7]),
      .errors(errors[7])
  );

`ifdef DW_ASAP7_MACROS
  // Single-port shapes of one macro each. No tiling of other macros has a
  // smaller area, so each must map to exactly one tile of its own macro.
  localparam int FIT_SHAPES = 8;
  localparam int FIT_WORDS[FIT_SHAPES] = '{64, 64, 64, 128, 256, 256, 256, 2048};
  localparam int FIT_BITS[FIT_SHAPES] = '{21, 25, 28, 64, 32, 34, 256, 39};

  for (genvar shape = 0; shape < FIT_SHAPES; shape++) begin : g_fit
    logic [FIT_BITS[shape]-1:0] rd_data;

    dw_ram_1p_asap7 #(
        .DEPTH(FIT_WORDS[shape]),
        .WIDTH(FIT_BITS[shape])
    ) u_ram (
        .clk    (clk),
        .rst_n  (1'b0),
        .rd_en  (1'b0),
        .wr_en  (1'b0),
        .addr   ('0),
        .wr_data('0),
        .rd_data(rd_data)
    );

    initial begin
      if (u_ram.TILE_WORDS != FIT_WORDS[shape] || u_ram.TILE_BITS != FIT_BITS[shape] ||
          u_ram.BANKS != 1 || u_ram.COLUMNS != 1) begin
        $display("macro fit: %0dx%0d took %0dx%0d tiles of %0dx%0d", FIT_WORDS[shape],
                 FIT_BITS[shape], u_ram.BANKS, u_ram.COLUMNS, u_ram.TILE_WORDS, u_ram.TILE_BITS);
        fit_errors++;
      end
    end
  end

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
    total += fit_errors;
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
