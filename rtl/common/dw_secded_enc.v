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

  wire [HAMMING_W*DATA_W-1:0] hamming_mask;
  wire [HAMMING_W-1:0] hamming;

  // Parity masks. Data bits fill the codeword positions that are not powers
  // of two, in order, so position p holds data bit p - 1 - clog2(p + 1).
  genvar position;
  genvar row;
  generate
    for (position = 3; position <= LAST_POSITION; position = position + 1) begin : g_position
      if ((position & (position - 1)) != 0) begin : g_data
        localparam integer DATA_INDEX = position - 1 - $clog2(position + 1);
        for (row = 0; row < HAMMING_W; row = row + 1) begin : g_row
          assign hamming_mask[row*DATA_W+DATA_INDEX] = ((position >> row) & 1) != 0;
        end
      end
    end

    for (row = 0; row < HAMMING_W; row = row + 1) begin : g_hamming
      assign hamming[row] = ^(data & hamming_mask[row*DATA_W+:DATA_W]);
    end
  endgenerate

  assign check = {(^data) ^ (^hamming), hamming};

endmodule
