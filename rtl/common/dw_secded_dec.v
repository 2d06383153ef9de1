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

  // Syndrome halves of the predecoders
  localparam integer LOW_W = (HAMMING_W + 1) / 2;
  localparam integer HIGH_W = HAMMING_W - LOW_W;
  localparam integer LOW_N = 1 << LOW_W;
  localparam integer HIGH_N = 1 << HIGH_W;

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

  // Syndrome predecode
  wire [ LOW_N-1:0] ecc_low_hot;
  wire [HIGH_N-1:0] ecc_high_hot;

  genvar line;
  generate
    for (line = 0; line < LOW_N; line = line + 1) begin : g_low
      localparam [LOW_W-1:0] LOW_VALUE = line;
      assign ecc_low_hot[line] = ecc_parity_syn & (ecc_hamming_syn[LOW_W-1:0] == LOW_VALUE);
    end

    for (line = 0; line < HIGH_N; line = line + 1) begin : g_high
      localparam [HIGH_W-1:0] HIGH_VALUE = line;
      assign ecc_high_hot[line] = (ecc_hamming_syn[HAMMING_W-1:LOW_W] == HIGH_VALUE);
    end
  endgenerate

  // Correction
  genvar position;
  generate
    for (position = 3; position <= LAST_INDEX; position = position + 1) begin : g_correct
      if ((position & (position - 1)) != 0) begin : g_data
        localparam integer DATA_INDEX = position - 1 - $clog2(position + 1);
        localparam integer LOW_LINE = position % LOW_N;
        localparam integer HIGH_LINE = position / LOW_N;
        assign data_out[DATA_INDEX] = data_in[DATA_INDEX] ^
            (ecc_low_hot[LOW_LINE] & ecc_high_hot[HIGH_LINE]);
      end
    end
  endgenerate

endmodule
