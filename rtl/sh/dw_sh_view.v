// ============================================================================
// dw_sh_view.v: record reads seen by row parity
// ============================================================================

module dw_sh_view (
    clk,
    rst_n,
    vw_ret,
    vw_data,
    vw_out
);

  `include "dw_acl_defs.vh"

  parameter integer WIDTH = 8;

  localparam integer BANKS = SH_PBANKS;
  localparam integer SIDES = 2;
  localparam [BANKS-1:0] FIRST_BANKS = (1 << SIDES) - 1;

  input wire clk;
  input wire rst_n;
  input wire [BANKS-1:0] vw_ret;
  input wire [BANKS*WIDTH-1:0] vw_data;
  output reg [SIDES*WIDTH-1:0] vw_out;

  // A side shows the bank that returned its read in this cycle, else the
  // bank that returned its last one, as an unbanked port would
  reg [BANKS-1:0] vw_last_q;
  reg [BANKS-1:0] vw_sel;
  reg [SIDES-1:0] vw_side_ret;
  integer bank;

  always @(*) begin
    vw_side_ret = {SIDES{1'b0}};
    for (bank = 0; bank < BANKS; bank = bank + 1) begin
      if (vw_ret[bank]) vw_side_ret[bank%SIDES] = 1'b1;
    end
    vw_out = {(SIDES * WIDTH) {1'b0}};
    for (bank = 0; bank < BANKS; bank = bank + 1) begin
      vw_sel[bank] = vw_side_ret[bank%SIDES] ? vw_ret[bank] : vw_last_q[bank];
      if (vw_sel[bank]) begin
        vw_out[(bank%SIDES)*WIDTH+:WIDTH] = vw_out[(bank%SIDES)*WIDTH+:WIDTH] |
            vw_data[bank*WIDTH+:WIDTH];
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) vw_last_q <= FIRST_BANKS;
    else vw_last_q <= vw_sel;
  end

endmodule
