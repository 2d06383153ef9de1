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

  // Syndrome predecode, one line pair per code position
  localparam [LOW_N-1:0] LOW_ONE = 1;
  localparam [HIGH_N-1:0] HIGH_ONE = 1;

  wire [LOW_N-1:0] ecc_low_hot;
  wire [HIGH_N-1:0] ecc_high_hot;
  /* verilator lint_off UNUSEDSIGNAL */
  wire [HIGH_N*LOW_N-1:0] ecc_position_hot;
  /* verilator lint_on UNUSEDSIGNAL */

  assign ecc_low_hot  = {LOW_N{ecc_parity_syn}} & (LOW_ONE << ecc_hamming_syn[LOW_W-1:0]);
  assign ecc_high_hot = HIGH_ONE << ecc_hamming_syn[HAMMING_W-1:LOW_W];

  genvar line;
  generate
    for (line = 0; line < HIGH_N; line = line + 1) begin : g_position
      assign ecc_position_hot[line*LOW_N+:LOW_N] = ecc_low_hot & {LOW_N{ecc_high_hot[line]}};
    end
  endgenerate

  // Data bits sit between the check positions 2**k, so the data bits of
  // positions 2**k + 1 up to 2**(k + 1) - 1 form one run.
  genvar run;
  generate
    for (run = 1; run < HAMMING_W; run = run + 1) begin : g_correct
      localparam integer FIRST_POSITION = (1 << run) + 1;
      localparam integer RUN_END = (1 << (run + 1)) - 1;
      localparam integer LAST_POSITION_RUN = (RUN_END < LAST_INDEX) ? RUN_END : LAST_INDEX;
      localparam integer RUN_W = LAST_POSITION_RUN - FIRST_POSITION + 1;
      localparam integer FIRST_DATA = FIRST_POSITION - run - 2;

      if (RUN_W > 0) begin : g_run
        assign data_out[FIRST_DATA+:RUN_W] = data_in[FIRST_DATA+:RUN_W] ^
            ecc_position_hot[FIRST_POSITION+:RUN_W];
      end
    end
  endgenerate

endmodule
