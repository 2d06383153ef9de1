// ============================================================================
// dw_ram_1r1w.v: formal RAM model with a free bit-flip input
// ============================================================================

// Stands in for the RAM wrapper of the same name in the fault proofs. It
// behaves as the wrapper's behavioural model and adds ram_flip, a free input
// that flips stored bits at any clock edge. The proof harness constrains
// ram_flip through hierarchical references.
module dw_ram_1r1w (
    clk,
    rst_n,
    rd_en,
    rd_addr,
    rd_data,
    wr_en,
    wr_addr,
    wr_data,
    wr_mask
);

  parameter DEPTH = 16;
  parameter WIDTH = 32;
  parameter MACRO_MIN_BITS = 4097;
  parameter WR_REGISTERED = 0;

  localparam ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1;
  localparam BITS = DEPTH * WIDTH;

  input wire clk;
  input wire rst_n;
  input wire rd_en;
  input wire [ADDR_W-1:0] rd_addr;
  output wire [WIDTH-1:0] rd_data;
  input wire wr_en;
  input wire [ADDR_W-1:0] wr_addr;
  input wire [WIDTH-1:0] wr_data;
  input wire [WIDTH-1:0] wr_mask;

  // Storage, word w in bits [w*WIDTH +: WIDTH]
  reg  [ BITS-1:0] ram_bits_q;
  reg  [WIDTH-1:0] ram_rd_data_q;
  reg  [WIDTH-1:0] ram_rd_word;
  reg  [ BITS-1:0] ram_written;

  (* anyseq *)wire [ BITS-1:0] ram_flip;

  // Read, with a registered write forwarded to a same-address read
  always @(*) begin
    ram_rd_word = ram_bits_q[rd_addr*WIDTH+:WIDTH];
    if ((WR_REGISTERED != 0) && wr_en && (wr_addr == rd_addr))
      ram_rd_word = (ram_rd_word & ~wr_mask) | (wr_data & wr_mask);
  end

  // Masked write, then the upset of this edge
  always @(*) begin
    ram_written = ram_bits_q;
    if (wr_en)
      ram_written[wr_addr*WIDTH+:WIDTH] = (ram_bits_q[wr_addr*WIDTH+:WIDTH] & ~wr_mask) |
          (wr_data & wr_mask);
  end

  always @(posedge clk) begin
    if (rd_en) ram_rd_data_q <= ram_rd_word;
    ram_bits_q <= ram_written ^ ram_flip;
  end

  assign rd_data = ram_rd_data_q;

endmodule
