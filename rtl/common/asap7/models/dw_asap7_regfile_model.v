// ============================================================================
// dw_asap7_regfile_model.v: behavioural model of an ASAP7 fakeregfile
// ============================================================================

module dw_asap7_regfile_model (
    rclk,
    ren_in,
    raddr_in,
    rdata_out,
    wclk,
    wen_in,
    waddr_in,
    wdata_in,
    wmask_in
);

  parameter WORDS = 64;
  parameter BITS = 64;

  localparam ADDR_W = $clog2(WORDS);
  localparam [63:0] NEVER = 64'hffff_ffff_ffff_ffff;

  input wire rclk;
  input wire ren_in;
  input wire [ADDR_W-1:0] raddr_in;
  output wire [BITS-1:0] rdata_out;
  input wire wclk;
  input wire wen_in;
  input wire [ADDR_W-1:0] waddr_in;
  input wire [BITS-1:0] wdata_in;
  input wire [BITS-1:0] wmask_in;

  reg [BITS-1:0] model_mem[0:WORDS-1];
  reg [BITS-1:0] model_rdata_q;
  reg [63:0] model_read_time;
  reg [ADDR_W-1:0] model_read_addr;
  reg [63:0] model_write_time;
  reg [ADDR_W-1:0] model_write_addr;
  integer bit_index;

  // Left out of the reset check from X, in which nothing may start known.
  // An X time matches no edge, so the check starts with the first access.
`ifndef DW_X_START
  initial begin
    model_read_time  = NEVER;
    model_write_time = NEVER;
  end
`endif

  // The macro data sheet leaves a read and write of one word on coinciding
  // clock edges undefined, so the model stops on one.

  // Read port
  always @(posedge rclk) begin
    if (ren_in) begin
      if (model_write_time == $time && model_write_addr == raddr_in) begin
        $display("%m: read and write of word %0d on one edge", raddr_in);
        $stop;
      end
      model_rdata_q <= model_mem[raddr_in];
      model_read_time = $time;
      model_read_addr = raddr_in;
    end
  end

  // Write port
  always @(posedge wclk) begin
    if (wen_in) begin
      if (model_read_time == $time && model_read_addr == waddr_in) begin
        $display("%m: read and write of word %0d on one edge", waddr_in);
        $stop;
      end
      for (bit_index = 0; bit_index < BITS; bit_index = bit_index + 1) begin
        if (wmask_in[bit_index]) model_mem[waddr_in][bit_index] <= wdata_in[bit_index];
      end
      model_write_time = $time;
      model_write_addr = waddr_in;
    end
  end

  assign rdata_out = model_rdata_q;

endmodule
