// ============================================================================
// dw_secded_dec.v: extended Hamming SECDED decoder and corrector
// ============================================================================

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
  localparam integer LAST_INDEX = DATA_W + HAMMING_W;
  localparam [HAMMING_W-1:0] LAST_POSITION = LAST_INDEX[HAMMING_W-1:0];

  input wire [DATA_W-1:0] data_in;
  input wire [CHECK_W-1:0] check_in;
  output wire [DATA_W-1:0] data_out;
  output wire [CHECK_W-1:0] syndrome;
  output wire single_error;
  output wire double_error;

  wire [CHECK_W-1:0] ecc_check;
  wire [HAMMING_W-1:0] ecc_hamming_syn;
  wire ecc_parity_syn;
  wire ecc_position_valid;

  dw_secded_enc #(
      .DATA_W(DATA_W)
  ) u_enc (
      .data (data_in),
      .check(ecc_check)
  );

  // Syndrome
  assign ecc_hamming_syn = ecc_check[HAMMING_W-1:0] ^ check_in[HAMMING_W-1:0];
  assign ecc_parity_syn = ecc_check[HAMMING_W] ^ check_in[HAMMING_W] ^ (^ecc_hamming_syn);
  assign syndrome = {ecc_parity_syn, ecc_hamming_syn};

  // An odd error count that points past the last codeword position is three
  // or more flips, so it is reported as uncorrectable.
  generate
    if (LAST_INDEX == (1 << HAMMING_W) - 1) begin : g_full_code
      assign ecc_position_valid = 1'b1;
    end else begin : g_short_code
      assign ecc_position_valid = (ecc_hamming_syn <= LAST_POSITION);
    end
  endgenerate

  assign single_error = ecc_parity_syn & ecc_position_valid;
  assign double_error = ecc_parity_syn ? !ecc_position_valid : (ecc_hamming_syn != {HAMMING_W{1'b0}});

  // Correction
  genvar position;
  generate
    for (position = 3; position <= LAST_INDEX; position = position + 1) begin : g_correct
      if ((position & (position - 1)) != 0) begin : g_data
        localparam integer DATA_INDEX = position - 1 - $clog2(position + 1);
        localparam [HAMMING_W-1:0] POSITION = position;
        assign data_out[DATA_INDEX] = data_in[DATA_INDEX] ^
            (ecc_parity_syn & (ecc_hamming_syn == POSITION));
      end
    end
  endgenerate

endmodule
