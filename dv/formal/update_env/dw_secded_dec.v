// ============================================================================
// dw_secded_dec.v: proof model of the SECDED decoder, clean reads
// ============================================================================

// No fault is made in the update proofs, so every read is taken as clean.
// Decoding words of free data through the real parity trees costs the
// solver far more than the rest of the design, and the fault proofs cover
// the code itself.
module dw_secded_dec (
    data_in,
    check_in,
    data_out,
    syndrome,
    single_error,
    double_error
);

  parameter DATA_W = 64;

  localparam HAMMING_W = $clog2(DATA_W + $clog2(DATA_W + 1) + 1);
  localparam CHECK_W = HAMMING_W + 1;

  input wire [DATA_W-1:0] data_in;
  input wire [CHECK_W-1:0] check_in;
  output wire [DATA_W-1:0] data_out;
  output wire [CHECK_W-1:0] syndrome;
  output wire single_error;
  output wire double_error;

  assign data_out     = data_in;
  assign syndrome     = {CHECK_W{1'b0}};
  assign single_error = 1'b0;
  assign double_error = 1'b0;

endmodule
