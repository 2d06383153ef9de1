// ============================================================================
// dw_asap7_sram_tile.v: one ASAP7 fakeram7 single-port macro by size
// ============================================================================

module dw_asap7_sram_tile (
    clk,
    ce,
    we,
    addr,
    wdata,
    rdata
);

  parameter WORDS = 64;
  parameter BITS = 21;

  localparam ADDR_W = $clog2(WORDS);

  input wire clk;
  input wire ce;
  input wire we;
  input wire [ADDR_W-1:0] addr;
  input wire [BITS-1:0] wdata;
  output wire [BITS-1:0] rdata;

  generate
    if (WORDS == 64 && BITS == 21) begin : g_64x21
      fakeram7_64x21 u_macro (
          .clk    (clk),
          .ce_in  (ce),
          .we_in  (we),
          .addr_in(addr),
          .wd_in  (wdata),
          .rd_out (rdata)
      );
    end else if (WORDS == 64 && BITS == 25) begin : g_64x25
      fakeram7_64x25 u_macro (
          .clk    (clk),
          .ce_in  (ce),
          .we_in  (we),
          .addr_in(addr),
          .wd_in  (wdata),
          .rd_out (rdata)
      );
    end else if (WORDS == 64 && BITS == 28) begin : g_64x28
      fakeram7_64x28 u_macro (
          .clk    (clk),
          .ce_in  (ce),
          .we_in  (we),
          .addr_in(addr),
          .wd_in  (wdata),
          .rd_out (rdata)
      );
    end else if (WORDS == 128 && BITS == 64) begin : g_128x64
      fakeram7_128x64 u_macro (
          .clk    (clk),
          .ce_in  (ce),
          .we_in  (we),
          .addr_in(addr),
          .wd_in  (wdata),
          .rd_out (rdata)
      );
    end else if (WORDS == 256 && BITS == 32) begin : g_256x32
      fakeram7_256x32 u_macro (
          .clk    (clk),
          .ce_in  (ce),
          .we_in  (we),
          .addr_in(addr),
          .wd_in  (wdata),
          .rd_out (rdata)
      );
    end else if (WORDS == 256 && BITS == 34) begin : g_256x34
      fakeram7_256x34 u_macro (
          .clk    (clk),
          .ce_in  (ce),
          .we_in  (we),
          .addr_in(addr),
          .wd_in  (wdata),
          .rd_out (rdata)
      );
    end else if (WORDS == 64 && BITS == 256) begin : g_64x256
      fakeram7_64x256 u_macro (
          .clk    (clk),
          .ce_in  (ce),
          .we_in  (we),
          .addr_in(addr),
          .wd_in  (wdata),
          .rd_out (rdata)
      );
    end else if (WORDS == 256 && BITS == 256) begin : g_256x256
      fakeram7_256x256 u_macro (
          .clk    (clk),
          .ce_in  (ce),
          .we_in  (we),
          .addr_in(addr),
          .wd_in  (wdata),
          .rd_out (rdata)
      );
    end else begin : g_2048x39
      fakeram7_2048x39 u_macro (
          .clk    (clk),
          .ce_in  (ce),
          .we_in  (we),
          .addr_in(addr),
          .wd_in  (wdata),
          .rd_out (rdata)
      );
    end
  endgenerate

endmodule
