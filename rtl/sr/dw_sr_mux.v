// ============================================================================
// dw_sr_mux.v: repair and bubble token ports
// ============================================================================

module dw_sr_mux (
    clk,
    rst_n,
    rb_tok_valid,
    rb_tok_ready,
    rb_tok_data,
    pd_wb_valid,
    pd_wb_ready,
    pd_wb_data,
    pd_wb_shown,
    in_tok_valid,
    in_tok_ready,
    in_tok_data,
    sc_tok_valid,
    sc_tok_ready,
    sc_tok_data,
    sr_tok_pri_valid,
    sr_tok_pri_ready,
    sr_tok_pri_data,
    sr_tok_bub_valid,
    sr_tok_bub_ready,
    sr_tok_bub_data
);

  `include "dw_acl_defs.vh"

  // ==========================================================================
  // Ports
  // ==========================================================================

  input wire clk;
  input wire rst_n;

  input wire rb_tok_valid;
  output wire rb_tok_ready;
  input wire [TOK_W-1:0] rb_tok_data;
  input wire pd_wb_valid;
  output wire pd_wb_ready;
  input wire [TOK_W-1:0] pd_wb_data;
  output wire pd_wb_shown;

  input wire in_tok_valid;
  output wire in_tok_ready;
  input wire [TOK_W-1:0] in_tok_data;
  input wire sc_tok_valid;
  output wire sc_tok_ready;
  input wire [TOK_W-1:0] sc_tok_data;

  output wire sr_tok_pri_valid;
  input wire sr_tok_pri_ready;
  output wire [TOK_W-1:0] sr_tok_pri_data;
  output wire sr_tok_bub_valid;
  input wire sr_tok_bub_ready;
  output wire [TOK_W-1:0] sr_tok_bub_data;

  // ==========================================================================
  // Priority port
  // ==========================================================================

  // Rebuild tokens go ahead of write-backs that are not yet shown. A token
  // shown and not taken stays on the port unchanged until it is taken, so a
  // rebuild token that arrives while a write-back waits goes after it. The
  // slot after an array injection carries no token: the scheduler holds its
  // ready low for that slot, and a shown token waits through it.
  reg  mx_pri_wb_q;
  wire mx_pri_wb;

  assign mx_pri_wb = mx_pri_wb_q | ~rb_tok_valid;
  assign sr_tok_pri_valid = mx_pri_wb ? pd_wb_valid : rb_tok_valid;
  assign sr_tok_pri_data = mx_pri_wb ? pd_wb_data : rb_tok_data;
  assign rb_tok_ready = sr_tok_pri_ready & ~mx_pri_wb;
  assign pd_wb_ready = sr_tok_pri_ready & mx_pri_wb;

  // The pending table keeps a shown write-back on its port
  assign pd_wb_shown = mx_pri_wb;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) mx_pri_wb_q <= 1'b0;
    else mx_pri_wb_q <= mx_pri_wb & pd_wb_valid & ~sr_tok_pri_ready;
  end

  // ==========================================================================
  // Bubble port
  // ==========================================================================

  // A token shown and not taken stays on the port, so an injection that
  // arrives while a scrub read waits goes after it
  reg  mx_bub_hold_q;
  reg  mx_bub_inj_q;
  wire mx_bub_inj;

  assign mx_bub_inj = mx_bub_hold_q ? mx_bub_inj_q : in_tok_valid;
  assign sr_tok_bub_valid = mx_bub_inj ? in_tok_valid : sc_tok_valid;
  assign sr_tok_bub_data = mx_bub_inj ? in_tok_data : sc_tok_data;
  assign in_tok_ready = sr_tok_bub_ready & mx_bub_inj;
  assign sc_tok_ready = sr_tok_bub_ready & ~mx_bub_inj;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mx_bub_hold_q <= 1'b0;
      mx_bub_inj_q  <= 1'b0;
    end else begin
      mx_bub_hold_q <= sr_tok_bub_valid & ~sr_tok_bub_ready;
      mx_bub_inj_q  <= mx_bub_inj;
    end
  end

endmodule
