// ============================================================================
// fault_code.sv: decoder lemma at every proof-build data width
// ============================================================================

// Array and valid words (8), range and staging registers (32), profile
// actions (64), action table words (68). Profile control registers share
// width 8 with the array.
module fault_code #(
    parameter integer DOUBLE = 0
) (
    clk
);

  input wire clk;

  dw_fault_code_width #(
      .DATA_W(8),
      .DOUBLE(DOUBLE)
  ) u_width_8 ();

  dw_fault_code_width #(
      .DATA_W(32),
      .DOUBLE(DOUBLE)
  ) u_width_32 ();

  dw_fault_code_width #(
      .DATA_W(64),
      .DOUBLE(DOUBLE)
  ) u_width_64 ();

  dw_fault_code_width #(
      .DATA_W(68),
      .DOUBLE(DOUBLE)
  ) u_width_68 ();

endmodule
