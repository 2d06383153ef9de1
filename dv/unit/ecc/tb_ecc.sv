// ============================================================================
// tb_ecc.sv: SECDED library against a reference encoder
// ============================================================================

module tb_ecc;

  // Narrow widths walk every data value and wide ones take random words. They
  // are separate builds because each step evaluates every decoder of a build.
`ifdef ECC_WIDE
  localparam int WIDTHS_N = 10;
  localparam int WIDTHS[WIDTHS_N] = '{26, 27, 57, 64, 76, 120, 247, 256, 502, 512};
  localparam int PAIR_STRIDES[WIDTHS_N] = '{default: 1};
  localparam int EXHAUSTIVE = 0;
  localparam int RANDOM_PAIRS = 64;
`else
  localparam int WIDTHS_N = 11;
  localparam int WIDTHS[WIDTHS_N] = '{1, 2, 3, 4, 5, 6, 7, 8, 11, 12, 16};
  localparam int PAIR_STRIDES[WIDTHS_N] = '{1, 1, 1, 1, 1, 1, 1, 1, 1, 1, 16};
  localparam int EXHAUSTIVE = 1;
  localparam int RANDOM_PAIRS = 8;
`endif
  localparam longint WATCHDOG_STEPS = 64'd100_000_000;

  logic [WIDTHS_N-1:0] done;
  int errors[WIDTHS_N];
  int checks[WIDTHS_N];

  for (genvar i = 0; i < WIDTHS_N; i++) begin : g_width
    ecc_width #(
        .DATA_W      (WIDTHS[i]),
        .EXHAUSTIVE  (EXHAUSTIVE),
        .PAIR_STRIDE (PAIR_STRIDES[i]),
        .RANDOM_PAIRS(RANDOM_PAIRS),
        .SEED        (32'h0ecc_0000 + 32'(WIDTHS[i]))
    ) u_width (
        .done  (done[i]),
        .errors(errors[i]),
        .checks(checks[i])
    );
  end

  initial begin
    int total_errors;
    longint total_checks;

    // Time advances one unit per check, so the watchdog counts steps
    wait (&done || $time > WATCHDOG_STEPS);

    total_errors = 0;
    total_checks = 0;
    foreach (errors[i]) begin
      total_errors += errors[i];
      total_checks += longint'(checks[i]);
    end
    if (!(&done)) begin
      $display("watchdog: %0d steps without every width finishing", WATCHDOG_STEPS);
      total_errors++;
    end
    if (total_checks == 0) total_errors++;

    $display("%0d checks over %0d widths", total_checks, WIDTHS_N);
    if (total_errors == 0) begin
      $display("TEST PASSED");
      $finish;
    end else begin
      $display("TEST FAILED");
      $fatal(1, "%0d errors", total_errors);
    end
  end

endmodule
