// ============================================================================
// tb_bv.sv: array test at the small build
// ============================================================================

module tb_bv;

  bv_array_env #(
      .RANDOM_SLOTS(16000),
      .SEED        (32'h0bad_5eed)
  ) u_env ();

endmodule
