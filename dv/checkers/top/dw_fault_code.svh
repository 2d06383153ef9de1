// ============================================================================
// dw_fault_code.svh: reference SECDED encode and decode
// ============================================================================

// Written from the code definition of the datasheet (section 11.2), apart
// from the RTL coder, so checkers and proofs can judge it. Callers pass data
// zero-extended to FC_DATA_MAX bits. Check bit r of a word with an r-bit
// Hamming part is its overall parity bit.

// verilog_format: off
localparam integer FC_DATA_MAX = 256;
localparam integer FC_CHECK_MAX = 10;
localparam integer FC_POS_W = 9;
// verilog_format: on

// ----------------------------------------------------------------------------
// Code geometry
// ----------------------------------------------------------------------------

function automatic integer fc_hamming_w(input integer data_w);
  integer r;
  begin
    r = 1;
    while ((1 << r) < (data_w + r + 1)) r = r + 1;
    fc_hamming_w = r;
  end
endfunction

// Data bit k sits at the k-th position from 3 upward that is not a power of two
function automatic [FC_DATA_MAX*FC_POS_W-1:0] fc_position_table(input integer unused);
  integer position;
  integer count;
  begin
    fc_position_table = {(FC_DATA_MAX * FC_POS_W) {1'b0}};
    count = 0;
    for (position = 3; position < (1 << FC_POS_W); position = position + 1) begin
      if (((position & (position - 1)) != 0) && (count < FC_DATA_MAX)) begin
        fc_position_table[count*FC_POS_W+:FC_POS_W] = position[FC_POS_W-1:0];
        count = count + 1;
      end
    end
  end
endfunction

localparam [FC_DATA_MAX*FC_POS_W-1:0] FC_POSITIONS = fc_position_table(0);

// Data bits covered by Hamming check bit i
function automatic [FC_POS_W*FC_DATA_MAX-1:0] fc_column_table(input integer unused);
  integer check;
  integer data;
  begin
    for (check = 0; check < FC_POS_W; check = check + 1) begin
      for (data = 0; data < FC_DATA_MAX; data = data + 1) begin
        fc_column_table[check*FC_DATA_MAX+data] = FC_POSITIONS[data*FC_POS_W+check];
      end
    end
  end
endfunction

localparam [FC_POS_W*FC_DATA_MAX-1:0] FC_COLUMNS = fc_column_table(0);

// ----------------------------------------------------------------------------
// Encode
// ----------------------------------------------------------------------------

function automatic [FC_CHECK_MAX-1:0] fc_encode(input [FC_DATA_MAX-1:0] data, input integer data_w);
  integer r;
  integer check;
  reg [FC_POS_W-1:0] hamming;
  begin
    r = fc_hamming_w(data_w);
    hamming = {FC_POS_W{1'b0}};
    for (check = 0; check < FC_POS_W; check = check + 1) begin
      if (check < r) hamming[check] = ^(data & FC_COLUMNS[check*FC_DATA_MAX+:FC_DATA_MAX]);
    end
    fc_encode = {{(FC_CHECK_MAX - FC_POS_W) {1'b0}}, hamming};
    for (check = 0; check < FC_CHECK_MAX; check = check + 1) begin
      if (check == r) fc_encode[check] = (^data) ^ (^hamming);
    end
  end
endfunction

// ----------------------------------------------------------------------------
// Decode
// ----------------------------------------------------------------------------

// Returns {uncorrectable, corrected data}. A nonzero Hamming syndrome with
// even overall parity is a double error. An odd one that points past the
// last data position is three or more flips.
function automatic [FC_DATA_MAX:0] fc_decode(
    input [FC_DATA_MAX-1:0] data, input [FC_CHECK_MAX-1:0] check_in, input integer data_w);
  integer r;
  integer index;
  integer log2;
  integer data_index;
  reg [FC_CHECK_MAX-1:0] recomputed;
  reg [FC_POS_W-1:0] syndrome;
  reg parity;
  reg uncorrectable;
  reg [FC_DATA_MAX-1:0] corrected;
  begin
    r = fc_hamming_w(data_w);
    recomputed = fc_encode(data, data_w);
    syndrome = {FC_POS_W{1'b0}};
    parity = ^data;
    for (index = 0; index < FC_CHECK_MAX; index = index + 1) begin
      if (index < r) syndrome[index] = recomputed[index] ^ check_in[index];
      if (index <= r) parity = parity ^ check_in[index];
    end

    log2 = 0;
    for (index = 0; index < FC_POS_W; index = index + 1) if (syndrome[index]) log2 = index;
    data_index = int'(syndrome) - 2 - log2;

    uncorrectable = 1'b0;
    corrected = data;
    if (!parity) begin
      uncorrectable = (syndrome != {FC_POS_W{1'b0}});
    end else if ((syndrome & (syndrome - 1'b1)) != {FC_POS_W{1'b0}}) begin
      if (data_index < data_w) corrected[data_index] = ~data[data_index];
      else uncorrectable = 1'b1;
    end
    fc_decode = {uncorrectable, corrected};
  end
endfunction
