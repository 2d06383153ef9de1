// ============================================================================
// dw_ram_1r1w.v: one-read one-write RAM with bit write mask
// ============================================================================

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
  // Smallest size in bits that goes to macros in the macro-mapped build
  parameter MACRO_MIN_BITS = 4097;
  // 1 when the caller drives the write port from its own registers. The
  // write then lands before the next read, which sees the new word.
  parameter WR_REGISTERED = 0;

  localparam ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1;
`ifdef DW_ASAP7_MACROS
  localparam USE_MACRO = (DEPTH * WIDTH >= MACRO_MIN_BITS) ? 1 : 0;
`else
  localparam USE_MACRO = 0;
`endif

  input wire clk;
  input wire rst_n;
  input wire rd_en;
  input wire [ADDR_W-1:0] rd_addr;
  output wire [WIDTH-1:0] rd_data;
  input wire wr_en;
  input wire [ADDR_W-1:0] wr_addr;
  input wire [WIDTH-1:0] wr_data;
  input wire [WIDTH-1:0] wr_mask;

  generate
    if (USE_MACRO != 0) begin : g_macro
`ifdef DW_ASAP7_MACROS
      dw_ram_1r1w_asap7 #(
          .DEPTH        (DEPTH),
          .WIDTH        (WIDTH),
          .WR_REGISTERED(WR_REGISTERED)
      ) u_asap7 (
          .clk    (clk),
          .rst_n  (rst_n),
          .rd_en  (rd_en),
          .rd_addr(rd_addr),
          .rd_data(rd_data),
          .wr_en  (wr_en),
          .wr_addr(wr_addr),
          .wr_data(wr_data),
          .wr_mask(wr_mask)
      );
`endif
    end else begin : g_model
      reg [WIDTH-1:0] ram_mem[0:DEPTH-1];
      reg [WIDTH-1:0] ram_rd_data_q;
      reg [WIDTH-1:0] ram_rd_word;

      // A registered write is forwarded to a same-address read
      always @(*) begin
        ram_rd_word = ram_mem[rd_addr];
        if ((WR_REGISTERED != 0) && wr_en && (wr_addr == rd_addr))
          ram_rd_word = (ram_rd_word & ~wr_mask) | (wr_data & wr_mask);
      end

      // Otherwise nonblocking read and write give the old word on a
      // same-address hit
      always @(posedge clk) begin
        if (rd_en) ram_rd_data_q <= ram_rd_word;
        if (wr_en) ram_mem[wr_addr] <= (ram_mem[wr_addr] & ~wr_mask) | (wr_data & wr_mask);
      end

      assign rd_data = ram_rd_data_q;
    end
  endgenerate

endmodule
