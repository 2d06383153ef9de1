// ============================================================================
// dw_secded_enc.v: extended Hamming SECDED encoder
// ============================================================================

module dw_secded_enc (
    data,
    check
);

  parameter DATA_W = 64;

  // Smallest r with 2^r >= DATA_W + r + 1, in closed form
  localparam HAMMING_W = $clog2(DATA_W + $clog2(DATA_W + 1) + 1);
  localparam CHECK_W = HAMMING_W + 1;
  localparam LAST_POSITION = DATA_W + HAMMING_W;

  input wire [DATA_W-1:0] data;
  output wire [CHECK_W-1:0] check;

  wire [HAMMING_W-1:0] hamming;

  // Data bits fill the codeword positions that are not powers of two, in
  // order. Hamming bit r covers every data bit whose position has bit r set.
  function automatic [DATA_W-1:0] parity_mask;
    input integer row;
    integer position;
    integer data_index;
    begin
      parity_mask = {DATA_W{1'b0}};
      data_index  = 0;
      for (position = 3; position <= LAST_POSITION; position = position + 1) begin
        if ((position & (position - 1)) != 0) begin
          parity_mask[data_index] = ((position >> row) & 1) != 0;
          data_index = data_index + 1;
        end
      end
    end
  endfunction

  // Masks are constants rather than a generate block per data bit, which
  // keeps elaboration of the 768 full-size array stages fast
  genvar row;
  generate
    for (row = 0; row < HAMMING_W; row = row + 1) begin : g_hamming
      localparam [DATA_W-1:0] MASK = parity_mask(row);
      assign hamming[row] = ^(data & MASK);
    end
  endgenerate

  assign check = {(^data) ^ (^hamming), hamming};

endmodule
