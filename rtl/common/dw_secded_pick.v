// ============================================================================
// dw_secded_pick.v: one SECDED error report per cycle
// ============================================================================

module dw_secded_pick (
    clk,
    rst_n,
    sec_req,
    ded_req,
    grant,
    syndrome,
    wb_select,
    ded_select,
    err_valid,
    err_ded,
    err_syndrome,
    err_addr
);

  parameter WORDS = 2;
  parameter INDEX_W = 1;
  parameter CHECK_W = 5;
  parameter SYN_W = 12;
  parameter ADDR_W = 24;
  parameter [ADDR_W-1:0] ADDR_BASE = {ADDR_W{1'b0}};
  // Event address step between words, as a power of two in bytes
  parameter ADDR_SHIFT = 2;

  input wire clk;
  input wire rst_n;
  input wire [WORDS-1:0] sec_req;
  input wire [WORDS-1:0] ded_req;
  input wire grant;
  input wire [WORDS*CHECK_W-1:0] syndrome;
  output reg [WORDS-1:0] wb_select;
  output reg [WORDS-1:0] ded_select;
  output reg err_valid;
  output reg err_ded;
  output reg [SYN_W-1:0] err_syndrome;
  output reg [ADDR_W-1:0] err_addr;

  reg pick_found;
  reg pick_ded;
  reg [INDEX_W-1:0] pick_index;
  wire pick_take;

  // --------------------------------------------------------------------------
  // Pick
  // --------------------------------------------------------------------------

  // The lowest word wins, and a double-bit error wins over every single-bit
  // error. Only a granted single-bit pick is written back.
  integer index;
  always @(*) begin
    pick_found = 1'b0;
    pick_ded   = 1'b0;
    pick_index = {INDEX_W{1'b0}};
    for (index = WORDS - 1; index >= 0; index = index - 1) begin
      if (sec_req[index]) begin
        pick_found = 1'b1;
        pick_index = index[INDEX_W-1:0];
      end
    end
    for (index = WORDS - 1; index >= 0; index = index - 1) begin
      if (ded_req[index]) begin
        pick_found = 1'b1;
        pick_ded   = 1'b1;
        pick_index = index[INDEX_W-1:0];
      end
    end
  end

  assign pick_take = pick_found & grant;

  always @(*) begin
    wb_select  = {WORDS{1'b0}};
    ded_select = {WORDS{1'b0}};
    if (pick_take && !pick_ded) wb_select[pick_index] = 1'b1;
    if (pick_take && pick_ded) ded_select[pick_index] = 1'b1;
  end

  // --------------------------------------------------------------------------
  // Log event
  // --------------------------------------------------------------------------

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      err_valid    <= 1'b0;
      err_ded      <= 1'b0;
      err_syndrome <= {SYN_W{1'b0}};
      err_addr     <= {ADDR_W{1'b0}};
    end else begin
      err_valid    <= pick_take;
      err_ded      <= pick_ded;
      err_syndrome <= {{(SYN_W - CHECK_W) {1'b0}}, syndrome[pick_index*CHECK_W+:CHECK_W]};
      err_addr     <= ADDR_BASE + ({{(ADDR_W - INDEX_W) {1'b0}}, pick_index} << ADDR_SHIFT);
    end
  end

endmodule
