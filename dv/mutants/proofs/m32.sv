// ============================================================================
// m32.sv: SECDED encoder against mutant 32 at every width up to 256
// ============================================================================

module m32 (
    data
);

  localparam integer WIDTHS = 256;

  input wire [WIDTHS-1:0] data;

  genvar width;
  generate
    for (width = 1; width <= WIDTHS; width = width + 1) begin : g_width
      localparam integer CHECK_W = $clog2(width + $clog2(width + 1) + 1) + 1;

      wire [CHECK_W-1:0] gold_check;
      wire [CHECK_W-1:0] mutant_check;

      dw_secded_enc #(
          .DATA_W(width)
      ) u_gold (
          .data (data[width-1:0]),
          .check(gold_check)
      );

      mutant_enc #(
          .DATA_W(width)
      ) u_mutant (
          .data (data[width-1:0]),
          .check(mutant_check)
      );

      always @(*) assert (gold_check == mutant_check);
    end
  endgenerate

endmodule

// verilog_format: off
config m32_config;
  design work.m32;
  default liblist work;
  cell mutant_enc use mutant.dw_secded_enc;
endconfig
// verilog_format: on
