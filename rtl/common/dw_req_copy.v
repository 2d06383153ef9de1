// ============================================================================
// dw_req_copy.v: request copy for one RAM part
// ============================================================================

module dw_req_copy (
    rc_init,
    rc_init_addr,
    rc_addr,
    rc_data,
    rc_hit,
    rc_rd_en,
    rc_wr_en,
    rc_ram_addr,
    rc_ram_data,
    rc_ram_rd_en,
    rc_ram_wr_en
);

  parameter integer ADDR_W = 8;
  parameter integer DATA_W = 8;

  input wire rc_init;
  input wire [ADDR_W-1:0] rc_init_addr;
  input wire [ADDR_W-1:0] rc_addr;
  input wire [DATA_W-1:0] rc_data;
  input wire rc_hit;
  input wire rc_rd_en;
  input wire rc_wr_en;
  output wire [ADDR_W-1:0] rc_ram_addr;
  output wire [DATA_W-1:0] rc_ram_data;
  output wire rc_ram_rd_en;
  output wire rc_ram_wr_en;

  // Init writes zero words, whose check bits are zero too
  assign rc_ram_addr  = rc_init ? rc_init_addr : rc_addr;
  assign rc_ram_data  = rc_data & {DATA_W{~rc_init}};
  assign rc_ram_rd_en = rc_rd_en & rc_hit;
  assign rc_ram_wr_en = rc_wr_en & rc_hit;

endmodule
