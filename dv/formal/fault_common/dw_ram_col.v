// ============================================================================
// dw_ram_col.v: formal column array model with free bit flips
// ============================================================================

// Stands in for the wrapper of the same name in the fault proofs. It behaves
// as the wrapper and adds ram_flip, a free input that flips stored bits at
// any clock edge, after the writes of that edge. The proof harness
// constrains ram_flip through hierarchical references.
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
  localparam BITS = DEPTH * WIDTH;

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

  // Storage, word w in bits [w*WIDTH +: WIDTH]
  reg [BITS-1:0] ram_bits_q;
  reg [WIDTH-1:0] ram_rd_data_q;
  reg [BITS-1:0] ram_written;

  (* anyseq *) wire [BITS-1:0] ram_flip;

  integer word;

  // Writes of both ports as the wrapper makes them, word port first
  always @(*) begin
    ram_written = ram_bits_q;
    for (word = 0; word < DEPTH; word = word + 1) begin
      if (word_en && (word_addr == word))
        ram_written[word*WIDTH+:WIDTH] = ((ram_bits_q[word*WIDTH+:WIDTH] & ~word_mask) |
                                          (word_data & word_mask)) ^ word_flip;
      else if (col_en) ram_written[word*WIDTH+col_index] = col_bits[word];
    end
  end

  always @(posedge clk) begin
    if (rd_en) ram_rd_data_q <= ram_bits_q[rd_addr*WIDTH+:WIDTH];
    ram_bits_q <= ram_written ^ ram_flip;
  end

  assign rd_data = ram_rd_data_q;

endmodule
