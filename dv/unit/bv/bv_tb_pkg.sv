// ============================================================================
// bv_tb_pkg.sv: extended Hamming reference code for array tests
// ============================================================================

package bv_tb_pkg;

  typedef logic [511:0] word_t;

  // ==========================================================================
  // Code geometry
  // ==========================================================================

  function automatic int hamming_bits(int data_w);
    int r = 1;
    while ((1 << r) < data_w + r + 1) r++;
    return r;
  endfunction

  function automatic int check_bits(int data_w);
    return hamming_bits(data_w) + 1;
  endfunction

  // Position 1.. of data bit i in the Hamming word, powers of two skipped
  function automatic int data_position(int i);
    int position = 0;
    int seen = -1;
    while (seen < i) begin
      position++;
      if ((position & (position - 1)) != 0) seen++;
    end
    return position;
  endfunction

  // ==========================================================================
  // Encode and decode
  // ==========================================================================

  function automatic logic [15:0] encode(word_t data, int data_w);
    int h = hamming_bits(data_w);
    logic [15:0] syn = '0;
    logic parity = 1'b0;
    for (int i = 0; i < data_w; i++) begin
      if (data[i]) begin
        syn ^= 16'(data_position(i));
        parity ^= 1'b1;
      end
    end
    for (int k = 0; k < h; k++) parity ^= syn[k];
    syn[h] = parity;
    return syn;
  endfunction

  typedef struct {
    word_t fixed;
    logic [15:0] syndrome;
    bit sec;
    bit ded;
    int error_bit;  // code word index, data bits first, -1 if none
    bit value;  // corrected value of error_bit
  } decode_t;

  function automatic decode_t decode(word_t data, logic [15:0] check, int data_w);
    decode_t result;
    int h = hamming_bits(data_w);
    logic [15:0] expect_check = encode(data, data_w);
    logic [15:0] hamming_syn = (expect_check ^ check) & 16'((1 << h) - 1);
    logic parity_syn = 1'b0;
    for (int i = 0; i < data_w; i++) parity_syn ^= data[i];
    for (int k = 0; k <= h; k++) parity_syn ^= check[k];
    result.fixed = data;
    result.syndrome = hamming_syn | (16'(parity_syn) << h);
    result.sec = 0;
    result.ded = 0;
    result.error_bit = -1;
    result.value = 0;
    if (!parity_syn) begin
      result.ded = (hamming_syn != 0);
    end else if (hamming_syn > 16'(data_w + h)) begin
      result.ded = 1;
    end else begin
      result.sec = 1;
      if (hamming_syn == 0) begin
        result.error_bit = data_w + h;
        result.value = ~check[h];
      end else if ((hamming_syn & (hamming_syn - 1)) == 0) begin
        for (int k = 0; k < h; k++) begin
          if (hamming_syn == 16'(1 << k)) begin
            result.error_bit = data_w + k;
            result.value = ~check[k];
          end
        end
      end else begin
        for (int i = 0; i < data_w; i++) begin
          if (16'(data_position(i)) == hamming_syn) begin
            result.error_bit = i;
            result.value = ~data[i];
            result.fixed[i] = ~data[i];
          end
        end
      end
    end
    return result;
  endfunction

  // Check column of one data bit
  function automatic logic [15:0] column(int bit_index, int data_w);
    word_t one = '0;
    one[bit_index] = 1'b1;
    return encode(one, data_w);
  endfunction

  function automatic word_t random_word(int data_w);
    word_t w = '0;
    for (int i = 0; i < data_w; i += 32) w[i+:32] = $urandom();
    for (int i = data_w; i < 512; i++) w[i] = 1'b0;
    return w;
  endfunction

endpackage
