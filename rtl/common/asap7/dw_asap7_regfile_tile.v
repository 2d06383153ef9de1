// ============================================================================
// dw_asap7_regfile_tile.v: one ASAP7 fakeregfile macro by size
// ============================================================================

module dw_asap7_regfile_tile (
    rclk,
    ren,
    raddr,
    rdata,
    wclk,
    wen,
    waddr,
    wdata,
    wmask
);

  parameter WORDS = 64;
  parameter BITS = 64;

  localparam ADDR_W = $clog2(WORDS);

  input wire rclk;
  input wire ren;
  input wire [ADDR_W-1:0] raddr;
  output wire [BITS-1:0] rdata;
  input wire wclk;
  input wire wen;
  input wire [ADDR_W-1:0] waddr;
  input wire [BITS-1:0] wdata;
  input wire [BITS-1:0] wmask;

  generate
    if (WORDS == 32) begin : g_32x46
      fakeregfile_32x46 u_macro (
          .rclk     (rclk),
          .ren_in   (ren),
          .raddr_in (raddr),
          .rdata_out(rdata),
          .wclk     (wclk),
          .wen_in   (wen),
          .waddr_in (waddr),
          .wdata_in (wdata),
          .wmask_in (wmask)
      );
    end else if (WORDS == 64) begin : g_64x64
      fakeregfile_64x64 u_macro (
          .rclk     (rclk),
          .ren_in   (ren),
          .raddr_in (raddr),
          .rdata_out(rdata),
          .wclk     (wclk),
          .wen_in   (wen),
          .waddr_in (waddr),
          .wdata_in (wdata),
          .wmask_in (wmask)
      );
    end else begin : g_128x64
      fakeregfile_128x64 u_macro (
          .rclk     (rclk),
          .ren_in   (ren),
          .raddr_in (raddr),
          .rdata_out(rdata),
          .wclk     (wclk),
          .wen_in   (wen),
          .waddr_in (waddr),
          .wdata_in (wdata),
          .wmask_in (wmask)
      );
    end
  endgenerate

endmodule
