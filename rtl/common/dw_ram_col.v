// ============================================================================
// dw_ram_col.v: register array with column and word ports
// ============================================================================

module dw_ram_col (
    clk,
    rd_en,
    rd_addr,
    rd_data,
    col_en,
    col_index,
    col_bits,
    word_en,
    word_addr,
    word_mask,
    word_data,
    word_flip
);

  parameter DEPTH = 16;
  parameter WIDTH = 256;

  localparam ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1;
  localparam INDEX_W = (WIDTH > 1) ? $clog2(WIDTH) : 1;

  input wire clk;

  input wire rd_en;
  input wire [ADDR_W-1:0] rd_addr;
  output wire [WIDTH-1:0] rd_data;

  input wire col_en;
  input wire [INDEX_W-1:0] col_index;
  input wire [DEPTH-1:0] col_bits;

  input wire word_en;
  input wire [ADDR_W-1:0] word_addr;
  input wire [WIDTH-1:0] word_mask;
  input wire [WIDTH-1:0] word_data;
  input wire [WIDTH-1:0] word_flip;

  // ==========================================================================
  // Column select from predecoded index halves
  // ==========================================================================

  localparam LOW_W = (INDEX_W + 1) / 2;
  localparam HIGH_W = INDEX_W - LOW_W;
  localparam LOW_N = 1 << LOW_W;
  localparam HIGH_N = 1 << HIGH_W;
  localparam [LOW_N-1:0] LOW_ONE = 1;
  localparam [HIGH_N-1:0] HIGH_ONE = 1;

  wire [ LOW_N-1:0] ram_low_hot;
  wire [HIGH_N-1:0] ram_high_hot;
  wire [ WIDTH-1:0] ram_col_sel;

  assign ram_low_hot = LOW_ONE << col_index[LOW_W-1:0];

  generate
    if (HIGH_W > 0) begin : g_high
      assign ram_high_hot = {HIGH_N{col_en}} & (HIGH_ONE << col_index[INDEX_W-1:LOW_W]);
    end else begin : g_no_high
      assign ram_high_hot = col_en;
    end
  endgenerate

  genvar group;
  generate
    for (group = 0; group < HIGH_N; group = group + 1) begin : g_col_sel
      localparam integer FIRST = group * LOW_N;
      if (FIRST < WIDTH) begin : g_used
        localparam integer COUNT = (WIDTH - FIRST < LOW_N) ? (WIDTH - FIRST) : LOW_N;
        assign ram_col_sel[FIRST+:COUNT] = ram_low_hot[COUNT-1:0] & {COUNT{ram_high_hot[group]}};
      end
    end
  endgenerate

  // ==========================================================================
  // Words
  // ==========================================================================

  // The word port wins if both ports name one word in a cycle. The caller
  // never does that, and its checker says so.
  wire [DEPTH*WIDTH-1:0] ram_bits;

  genvar word;
  generate
    for (word = 0; word < DEPTH; word = word + 1) begin : g_word
      localparam [ADDR_W-1:0] WORD_INDEX = word;

      reg  [WIDTH-1:0] ram_word_q;
      wire             ram_word_sel;
      wire [WIDTH-1:0] ram_word_next;
      wire [WIDTH-1:0] ram_col_next;

      assign ram_word_sel  = word_en & (word_addr == WORD_INDEX);
      assign ram_word_next = ((ram_word_q & ~word_mask) | (word_data & word_mask)) ^ word_flip;
      assign ram_col_next  = (ram_word_q & ~ram_col_sel) | (ram_col_sel & {WIDTH{col_bits[word]}});

      always @(posedge clk) begin
        if (ram_word_sel) ram_word_q <= ram_word_next;
        else if (col_en) ram_word_q <= ram_col_next;
      end

      assign ram_bits[word*WIDTH+:WIDTH] = ram_word_q;
    end
  endgenerate

  // ==========================================================================
  // Read port, old word on a same-cycle write
  // ==========================================================================

  reg [WIDTH-1:0] ram_rd_data_q;

  always @(posedge clk) begin
    if (rd_en) ram_rd_data_q <= ram_bits[rd_addr*WIDTH+:WIDTH];
  end

  assign rd_data = ram_rd_data_q;

endmodule
