// ============================================================================
// fakeram7_128x64.v: simulation model of the ASAP7 fakeram7_128x64 macro
// ============================================================================

module fakeram7_128x64 (
    clk,
    ce_in,
    we_in,
    addr_in,
    wd_in,
    rd_out
);

  input wire clk;
  input wire ce_in;
  input wire we_in;
  input wire [6:0] addr_in;
  input wire [63:0] wd_in;
  output wire [63:0] rd_out;

  dw_asap7_sram_model #(
      .WORDS(128),
      .BITS (64)
  ) u_model (
      .clk    (clk),
      .ce_in  (ce_in),
      .we_in  (we_in),
      .addr_in(addr_in),
      .wd_in  (wd_in),
      .rd_out (rd_out)
  );

endmodule
