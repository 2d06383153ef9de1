// ============================================================================
// m34.sv: injection unit against mutant 34 from reset
// ============================================================================

module m34 (
    clk,
    rst_n,
    acl_init_done,
    rg_inj_go,
    rg_inj_table,
    rg_inj_addr,
    rg_inj_bit0,
    rg_inj_bit1,
    rg_inj_two,
    in_tok_ready,
    sh_inj_done
);

  `include "dw_acl_defs.vh"
  `include "dw_sr_defs.vh"

  input wire clk;
  input wire rst_n;
  input wire acl_init_done;
  input wire rg_inj_go;
  input wire [ERR_TABLE_W-1:0] rg_inj_table;
  input wire [LOG_ADDR_W-1:0] rg_inj_addr;
  input wire [INJ_BIT_IN_W-1:0] rg_inj_bit0;
  input wire [INJ_BIT_IN_W-1:0] rg_inj_bit1;
  input wire rg_inj_two;
  input wire in_tok_ready;
  input wire sh_inj_done;

  // Outputs of both copies, gold first
  wire in_tok_valid_copy[0:1];
  wire [TOK_W-1:0] in_tok_data_copy[0:1];
  wire sr_sh_inj_go_copy[0:1];
  wire [ERR_TABLE_W-1:0] sr_sh_inj_table_copy[0:1];
  wire [LOG_ADDR_W-1:0] sr_sh_inj_addr_copy[0:1];
  wire [INJ_BIT_IN_W-1:0] sr_sh_inj_bit0_copy[0:1];
  wire [INJ_BIT_IN_W-1:0] sr_sh_inj_bit1_copy[0:1];
  wire sr_sh_inj_two_copy[0:1];
  wire sr_inj_done_copy[0:1];

  dw_sr_inj u_gold (
      .clk            (clk),
      .rst_n          (rst_n),
      .acl_init_done  (acl_init_done),
      .rg_inj_go      (rg_inj_go),
      .rg_inj_table   (rg_inj_table),
      .rg_inj_addr    (rg_inj_addr),
      .rg_inj_bit0    (rg_inj_bit0),
      .rg_inj_bit1    (rg_inj_bit1),
      .rg_inj_two     (rg_inj_two),
      .in_tok_valid   (in_tok_valid_copy[0]),
      .in_tok_ready   (in_tok_ready),
      .in_tok_data    (in_tok_data_copy[0]),
      .sr_sh_inj_go   (sr_sh_inj_go_copy[0]),
      .sr_sh_inj_table(sr_sh_inj_table_copy[0]),
      .sr_sh_inj_addr (sr_sh_inj_addr_copy[0]),
      .sr_sh_inj_bit0 (sr_sh_inj_bit0_copy[0]),
      .sr_sh_inj_bit1 (sr_sh_inj_bit1_copy[0]),
      .sr_sh_inj_two  (sr_sh_inj_two_copy[0]),
      .sh_inj_done    (sh_inj_done),
      .sr_inj_done    (sr_inj_done_copy[0])
  );

  dw_sr_inj u_mutant (
      .clk            (clk),
      .rst_n          (rst_n),
      .acl_init_done  (acl_init_done),
      .rg_inj_go      (rg_inj_go),
      .rg_inj_table   (rg_inj_table),
      .rg_inj_addr    (rg_inj_addr),
      .rg_inj_bit0    (rg_inj_bit0),
      .rg_inj_bit1    (rg_inj_bit1),
      .rg_inj_two     (rg_inj_two),
      .in_tok_valid   (in_tok_valid_copy[1]),
      .in_tok_ready   (in_tok_ready),
      .in_tok_data    (in_tok_data_copy[1]),
      .sr_sh_inj_go   (sr_sh_inj_go_copy[1]),
      .sr_sh_inj_table(sr_sh_inj_table_copy[1]),
      .sr_sh_inj_addr (sr_sh_inj_addr_copy[1]),
      .sr_sh_inj_bit0 (sr_sh_inj_bit0_copy[1]),
      .sr_sh_inj_bit1 (sr_sh_inj_bit1_copy[1]),
      .sr_sh_inj_two  (sr_sh_inj_two_copy[1]),
      .sh_inj_done    (sh_inj_done),
      .sr_inj_done    (sr_inj_done_copy[1])
  );

  reg first = 1'b1;

  always @(posedge clk) first <= 1'b0;

  // Reset first, from one power-up state of the registers without reset
  always @(*) begin
    if (first) begin
      assume (!rst_n);
      assume (u_mutant.in_tok_data == u_gold.in_tok_data);
      assume (u_mutant.sr_sh_inj_table == u_gold.sr_sh_inj_table);
      assume (u_mutant.sr_sh_inj_addr == u_gold.sr_sh_inj_addr);
      assume (u_mutant.sr_sh_inj_bit0 == u_gold.sr_sh_inj_bit0);
      assume (u_mutant.sr_sh_inj_bit1 == u_gold.sr_sh_inj_bit1);
      assume (u_mutant.sr_sh_inj_two == u_gold.sr_sh_inj_two);
    end
  end

  // Every output, every cycle
  always @(*) begin
    assert (in_tok_valid_copy[0] == in_tok_valid_copy[1]);
    assert (in_tok_data_copy[0] == in_tok_data_copy[1]);
    assert (sr_sh_inj_go_copy[0] == sr_sh_inj_go_copy[1]);
    assert (sr_sh_inj_table_copy[0] == sr_sh_inj_table_copy[1]);
    assert (sr_sh_inj_addr_copy[0] == sr_sh_inj_addr_copy[1]);
    assert (sr_sh_inj_bit0_copy[0] == sr_sh_inj_bit0_copy[1]);
    assert (sr_sh_inj_bit1_copy[0] == sr_sh_inj_bit1_copy[1]);
    assert (sr_sh_inj_two_copy[0] == sr_sh_inj_two_copy[1]);
    assert (sr_inj_done_copy[0] == sr_inj_done_copy[1]);
  end

endmodule

// verilog_format: off
config m34_config;
  design work.m34;
  default liblist work;
  instance m34.u_mutant use mutant.dw_sr_inj;
endconfig
// verilog_format: on
