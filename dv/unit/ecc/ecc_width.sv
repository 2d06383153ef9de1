// ============================================================================
// ecc_width.sv: SECDED encoder, decoder and column checks at one width
// ============================================================================

module ecc_width #(
    parameter int DATA_W = 8,
    // 1 walks every data value with every single flip
    parameter int EXHAUSTIVE = 1,
    // Every double flip on each PAIR_STRIDE-th value, random pairs on the rest
    parameter int PAIR_STRIDE = 1,
    parameter int RANDOM_WORDS = 200,
    parameter int RANDOM_PAIRS = 64,
    parameter logic [31:0] SEED = 32'h1
) (
    output logic done,
    output int   errors,
    output int   checks
);

  // --------------------------------------------------------------------------
  // Reference code, written from the textbook layout: codeword positions
  // 1..N, parity bits at the powers of two, data bits in the other positions
  // in order, overall parity over the whole codeword.
  // --------------------------------------------------------------------------

  function automatic int parity_bits();
    int r = 0;
    while ((2 ** r) < DATA_W + r + 1) r++;
    return r;
  endfunction

  localparam int R = parity_bits();
  localparam int CHECK_W = R + 1;
  localparam int CODE_N = DATA_W + R;
  localparam int INDEX_W = (DATA_W > 1) ? $clog2(DATA_W) : 1;
  localparam int FLIP_N = DATA_W + CHECK_W;

  typedef logic [DATA_W-1:0] data_t;
  typedef logic [CHECK_W-1:0] check_t;

  int data_position[DATA_W];

  function automatic bit is_power_of_two(int value);
    return value != 0 && (value & (value - 1)) == 0;
  endfunction

  function automatic void place_data();
    int next = 0;
    for (int position = 1; position <= CODE_N; position++) begin
      if (!is_power_of_two(position)) begin
        data_position[next] = position;
        next++;
      end
    end
  endfunction

  function automatic check_t reference_encode(data_t data);
    logic codeword[CODE_N+1];
    check_t check;
    logic overall;
    int next = 0;

    foreach (codeword[position]) codeword[position] = 1'b0;
    for (int position = 1; position <= CODE_N; position++) begin
      if (!is_power_of_two(position)) begin
        codeword[position] = data[next];
        next++;
      end
    end

    for (int i = 0; i < R; i++) begin
      logic parity = 1'b0;
      for (int position = 1; position <= CODE_N; position++) begin
        if (((position >> i) & 1) != 0 && position != (1 << i)) parity ^= codeword[position];
      end
      codeword[1<<i] = parity;
      check[i] = parity;
    end

    overall = 1'b0;
    for (int position = 1; position <= CODE_N; position++) overall ^= codeword[position];
    check[R] = overall;
    return check;
  endfunction

  // Codeword position of flip index: data bits first, then check bits
  function automatic int flip_position(int flip);
    if (flip < DATA_W) return data_position[flip];
    if (flip - DATA_W < R) return 1 << (flip - DATA_W);
    return 0;
  endfunction

  // --------------------------------------------------------------------------
  // Designs under test
  // --------------------------------------------------------------------------

  data_t enc_data;
  check_t enc_check;
  data_t dec_data_in;
  check_t dec_check_in;
  data_t dec_data_out;
  check_t dec_syndrome;
  logic dec_single;
  logic dec_double;
  logic [INDEX_W-1:0] col_index;
  check_t col_column;

  dw_secded_enc #(
      .DATA_W(DATA_W)
  ) u_enc (
      .data (enc_data),
      .check(enc_check)
  );

  dw_secded_dec #(
      .DATA_W(DATA_W)
  ) u_dec (
      .data_in     (dec_data_in),
      .check_in    (dec_check_in),
      .data_out    (dec_data_out),
      .syndrome    (dec_syndrome),
      .single_error(dec_single),
      .double_error(dec_double)
  );

  dw_secded_col #(
      .DATA_W(DATA_W)
  ) u_col (
      .bit_index(col_index),
      .column   (col_column)
  );

  // --------------------------------------------------------------------------
  // Checks
  // --------------------------------------------------------------------------

  logic [31:0] rand_state = SEED;

  function automatic logic [31:0] next_rand();
    rand_state ^= rand_state << 13;
    rand_state ^= rand_state >> 17;
    rand_state ^= rand_state << 5;
    return rand_state;
  endfunction

  function automatic data_t random_data();
    data_t data;
    for (int i = 0; i < DATA_W; i += 32) data = (data << 32) | DATA_W'(next_rand());
    return data;
  endfunction

  task automatic fail(string what);
    errors++;
    if (errors <= 10) $display("ecc DATA_W=%0d: %s", DATA_W, what);
  endtask

  // Apply a codeword with up to two flipped bits and check the decoder
  task automatic decode_case(data_t data, check_t check, int flip_a, int flip_b);
    logic [FLIP_N-1:0] flips;
    check_t expect_syndrome;
    int flip_count;

    flips = '0;
    flip_count = 0;
    expect_syndrome = '0;
    if (flip_a >= 0) begin
      flips[flip_a] = 1'b1;
      flip_count++;
      expect_syndrome[R-1:0] ^= R'(flip_position(flip_a));
    end
    if (flip_b >= 0) begin
      flips[flip_b] = 1'b1;
      flip_count++;
      expect_syndrome[R-1:0] ^= R'(flip_position(flip_b));
    end
    expect_syndrome[R] = (flip_count == 1);

    dec_data_in = data ^ flips[DATA_W-1:0];
    dec_check_in = check ^ flips[FLIP_N-1:DATA_W];
    #1;
    checks++;

    if (dec_syndrome !== expect_syndrome)
      fail($sformatf(
           "data %h flips %0d,%0d: syndrome %h, expected %h",
           data,
           flip_a,
           flip_b,
           dec_syndrome,
           expect_syndrome
           ));
    if (flip_count < 2 && dec_data_out !== data)
      fail($sformatf("data %h flip %0d: corrected to %h", data, flip_a, dec_data_out));
    if (dec_single !== (flip_count == 1) || dec_double !== (flip_count == 2))
      fail(
          $sformatf(
          "data %h flips %0d,%0d: single %b double %b", data, flip_a, flip_b, dec_single, dec_double
          ));
  endtask

  task automatic word_case(data_t data, bit all_pairs);
    check_t check;

    check = reference_encode(data);
    enc_data = data;
    #1;
    checks++;
    if (enc_check !== check)
      fail($sformatf("data %h: check %h, expected %h", data, enc_check, check));

    decode_case(data, check, -1, -1);
    for (int a = 0; a < FLIP_N; a++) decode_case(data, check, a, -1);

    if (all_pairs) begin
      for (int a = 0; a < FLIP_N; a++) begin
        for (int b = a + 1; b < FLIP_N; b++) decode_case(data, check, a, b);
      end
    end else begin
      for (int pair = 0; pair < RANDOM_PAIRS; pair++) begin
        int a = int'(next_rand() % FLIP_N);
        int b = int'(next_rand() % (FLIP_N - 1));
        if (b >= a) b++;
        decode_case(data, check, a, b);
      end
    end
  endtask

  task automatic column_cases();
    for (int index = 0; index < 2 ** INDEX_W; index++) begin
      data_t  one_hot = '0;
      check_t expect_column;
      if (index < DATA_W) one_hot[index] = 1'b1;
      expect_column = reference_encode(one_hot);
      col_index = INDEX_W'(index);
      #1;
      checks++;
      if (col_column !== expect_column)
        fail($sformatf("column %0d: %h, expected %h", index, col_column, expect_column));
    end

    // A bit flip updates the check bits by XOR with its column
    for (int trial = 0; trial < 50; trial++) begin
      data_t data = random_data();
      int index = int'(next_rand() % DATA_W);
      data_t flipped = data;
      flipped[index] = ~flipped[index];
      col_index = INDEX_W'(index);
      #1;
      checks++;
      if ((reference_encode(data) ^ col_column) !== reference_encode(flipped))
        fail($sformatf("column %0d does not update the check bits of %h", index, data));
    end
  endtask

  initial begin
    done   = 1'b0;
    errors = 0;
    checks = 0;
    place_data();

    // Zero data gives zero check bits
    enc_data = '0;
    #1;
    if (enc_check !== '0) fail($sformatf("zero data gave check bits %h", enc_check));

    if (EXHAUSTIVE != 0) begin
      for (longint value = 0; value < (longint'(1) << DATA_W); value++) begin
        word_case(DATA_W'(value), (value % longint'(PAIR_STRIDE)) == 0);
      end
    end else begin
      word_case('0, 1'b1);
      word_case('1, 1'b1);
      for (int i = 0; i < DATA_W; i++) word_case(data_t'(1) << i, 1'b0);
      for (int word = 0; word < RANDOM_WORDS; word++) word_case(random_data(), 1'b0);
    end

    column_cases();

    $display("ecc DATA_W=%0d CHECK_W=%0d: %0d checks, %0d errors", DATA_W, CHECK_W, checks, errors);
    done = 1'b1;
  end

endmodule
