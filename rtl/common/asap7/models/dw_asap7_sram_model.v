// ============================================================================
// dw_asap7_sram_model.v: behavioural model of an ASAP7 fakeram7
// ============================================================================

module dw_asap7_sram_model (
    clk,
    ce_in,
    we_in,
    addr_in,
    wd_in,
    rd_out
);

  parameter WORDS = 64;
  parameter BITS = 21;

  localparam ADDR_W = $clog2(WORDS);

  input wire clk;
  input wire ce_in;
  input wire we_in;
  input wire [ADDR_W-1:0] addr_in;
  input wire [BITS-1:0] wd_in;
  output wire [BITS-1:0] rd_out;

  reg [BITS-1:0] model_mem  [0:WORDS-1];
  reg [BITS-1:0] model_rd_q;

  // Every enabled cycle reads, a write cycle returning the old word
  always @(posedge clk) begin
    if (ce_in) begin
      model_rd_q <= model_mem[addr_in];
      if (we_in) model_mem[addr_in] <= wd_in;
    end
  end

  assign rd_out = model_rd_q;

endmodule
