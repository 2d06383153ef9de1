// ============================================================================
// fakeram7_64x21.v: simulation model of the ASAP7 fakeram7_64x21 macro
// ============================================================================

module fakeram7_64x21 (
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
  input wire [5:0] addr_in;
  input wire [20:0] wd_in;
  output wire [20:0] rd_out;

  dw_asap7_sram_model #(
      .WORDS(64),
      .BITS (21)
  ) u_model (
      .clk    (clk),
      .ce_in  (ce_in),
      .we_in  (we_in),
      .addr_in(addr_in),
      .wd_in  (wd_in),
      .rd_out (rd_out)
  );

endmodule
