// ============================================================================
// dw_secded_enc.v: extended Hamming SECDED encoder
// ============================================================================

module dw_secded_enc (
    data,
    check
);

  parameter DATA_W = 64;

  `include "dw_secded_func.vh"

  localparam CHECK_W = dw_secded_check_w(DATA_W);
  localparam HAMMING_W = CHECK_W - 1;

  input wire [DATA_W-1:0] data;
  output wire [CHECK_W-1:0] check;

  wire [HAMMING_W*DATA_W-1:0] hamming_mask;
  wire [HAMMING_W-1:0] hamming;

  // Parity masks, one row per Hamming bit
  genvar bit_index;
  genvar row;
  generate
    for (bit_index = 0; bit_index < DATA_W; bit_index = bit_index + 1) begin : g_column
      localparam integer POSITION = dw_secded_position(bit_index);
      for (row = 0; row < HAMMING_W; row = row + 1) begin : g_row
        assign hamming_mask[row*DATA_W+bit_index] = POSITION[row];
      end
    end

    for (row = 0; row < HAMMING_W; row = row + 1) begin : g_hamming
      assign hamming[row] = ^(data & hamming_mask[row*DATA_W+:DATA_W]);
    end
  endgenerate

  assign check = {(^data) ^ (^hamming), hamming};

endmodule
