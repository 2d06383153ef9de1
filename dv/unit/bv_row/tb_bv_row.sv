// ============================================================================
// tb_bv_row.sv: array test at the proof build, one row pair
// ============================================================================

module tb_bv_row;

  bv_array_env #(
      .RANDOM_SLOTS(32000),
      .SEED        (32'h2f0c_a11e)
  ) u_env ();

endmodule
