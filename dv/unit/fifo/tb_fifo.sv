// ============================================================================
// tb_fifo.sv: dw_fifo_sync against a queue model
// ============================================================================

module tb_fifo;

  localparam int ENVS = 8;
  localparam int WATCHDOG_CYCLES = 200000;

  logic clk = 1'b0;
  logic [ENVS-1:0] done;
  int errors[ENVS];

  always #5 clk = ~clk;

  // Register and RAM builds at several depths
  fifo_env #(
      .DEPTH(1),
      .WIDTH(8),
      .SEED (32'h1234_5678)
  ) u_env_reg1 (
      .clk   (clk),
      .done  (done[0]),
      .errors(errors[0])
  );

  fifo_env #(
      .DEPTH(2),
      .WIDTH(16),
      .SEED (32'h0bad_cafe)
  ) u_env_reg2 (
      .clk   (clk),
      .done  (done[1]),
      .errors(errors[1])
  );

  fifo_env #(
      .DEPTH(5),
      .WIDTH(33),
      .SEED (32'h5eed_0005)
  ) u_env_reg5 (
      .clk   (clk),
      .done  (done[2]),
      .errors(errors[2])
  );

  fifo_env #(
      .DEPTH(16),
      .WIDTH(37),
      .SEED (32'h0000_1616)
  ) u_env_reg16 (
      .clk   (clk),
      .done  (done[3]),
      .errors(errors[3])
  );

  fifo_env #(
      .DEPTH  (2),
      .WIDTH  (12),
      .USE_RAM(1),
      .SEED   (32'h2222_aaaa)
  ) u_env_ram2 (
      .clk   (clk),
      .done  (done[4]),
      .errors(errors[4])
  );

  fifo_env #(
      .DEPTH  (7),
      .WIDTH  (40),
      .USE_RAM(1),
      .SEED   (32'h7777_0007)
  ) u_env_ram7 (
      .clk   (clk),
      .done  (done[5]),
      .errors(errors[5])
  );

  fifo_env #(
      .DEPTH  (64),
      .WIDTH  (72),
      .USE_RAM(1),
      .SEED   (32'h6464_4646)
  ) u_env_ram64 (
      .clk   (clk),
      .done  (done[6]),
      .errors(errors[6])
  );

  fifo_env #(
      .DEPTH  (128),
      .WIDTH  (64),
      .USE_RAM(1),
      .SEED   (32'h0128_0128)
  ) u_env_ram128 (
      .clk   (clk),
      .done  (done[7]),
      .errors(errors[7])
  );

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
      $display("watchdog: %0d cycles without every FIFO finishing", WATCHDOG_CYCLES);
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
