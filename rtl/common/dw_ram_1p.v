// ============================================================================
// dw_ram_1p.v: single-port RAM, full-word write
// ============================================================================

module dw_ram_1p (
    clk,
    rst_n,
    rd_en,
    wr_en,
    addr,
    wr_data,
    rd_data
);

  parameter DEPTH = 256;
  parameter WIDTH = 32;
  // Smallest size in bits that goes to macros in the macro-mapped build
  parameter MACRO_MIN_BITS = 4097;

  localparam ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1;
`ifdef DW_ASAP7_MACROS
  localparam USE_MACRO = (DEPTH * WIDTH >= MACRO_MIN_BITS) ? 1 : 0;
`else
  localparam USE_MACRO = 0;
`endif

  input wire clk;
  input wire rst_n;
  input wire rd_en;
  input wire wr_en;
  input wire [ADDR_W-1:0] addr;
  input wire [WIDTH-1:0] wr_data;
  output wire [WIDTH-1:0] rd_data;

  generate
    if (USE_MACRO != 0) begin : g_macro
`ifdef DW_ASAP7_MACROS
      dw_ram_1p_asap7 #(
          .DEPTH(DEPTH),
          .WIDTH(WIDTH)
      ) u_asap7 (
          .clk    (clk),
          .rst_n  (rst_n),
          .rd_en  (rd_en),
          .wr_en  (wr_en),
          .addr   (addr),
          .wr_data(wr_data),
          .rd_data(rd_data)
      );
`endif
    end else begin : g_model
      reg [WIDTH-1:0] ram_mem[0:DEPTH-1];
      reg [WIDTH-1:0] ram_rd_data_q;

      // Every access reads, so a write leaves the old word on rd_data
      always @(posedge clk) begin
        if (rd_en || wr_en) ram_rd_data_q <= ram_mem[addr];
        if (wr_en) ram_mem[addr] <= wr_data;
      end

      assign rd_data = ram_rd_data_q;
    end
  endgenerate

endmodule
