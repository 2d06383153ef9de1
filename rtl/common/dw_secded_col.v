// ============================================================================
// dw_secded_col.v: SECDED check-bit column of one data bit
// ============================================================================

module dw_secded_col (
    bit_index,
    column
);

  parameter DATA_W = 256;

  localparam CHECK_W = $clog2(DATA_W + $clog2(DATA_W + 1) + 1) + 1;
  localparam INDEX_W = (DATA_W > 1) ? $clog2(DATA_W) : 1;

  input wire [INDEX_W-1:0] bit_index;
  output wire [CHECK_W-1:0] column;

  localparam [DATA_W-1:0] LOWEST_BIT = 1;

  wire [DATA_W-1:0] ecc_one_hot;

  // An index past the last data bit gives a zero column
  assign ecc_one_hot = LOWEST_BIT << bit_index;

  dw_secded_enc #(
      .DATA_W(DATA_W)
  ) u_enc (
      .data (ecc_one_hot),
      .check(column)
  );

endmodule
