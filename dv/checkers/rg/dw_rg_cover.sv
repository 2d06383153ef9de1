// ============================================================================
// dw_rg_cover.sv: interrupt and error cover points of the registers
// ============================================================================

module dw_rg_cover #(
    parameter int TABLE_W = 3
) (
    input logic               clk,
    input logic               rst_n,
    input logic               sr_err_valid,
    input logic               sr_err_ded,
    input logic [TABLE_W-1:0] sr_err_table,
    input logic               sr_repair_open,
    input logic               sr_shadow_lost,
    input logic               ue_cpl_event,
    input logic               ue_cpl_refused,
    input logic               ct_ctr_err
);

  localparam logic [TABLE_W-1:0] TABLE_SHADOW = 3'd3;

  // DED in the shadow during repair
  c_shadow_ded_in_repair :
  cover property (@(posedge clk) disable iff (!rst_n)
      sr_err_valid && sr_err_ded && sr_err_table == TABLE_SHADOW && sr_repair_open);

  // Interrupt sources outside the error counters
  c_irq_shadow_lost :
  cover property (@(posedge clk) disable iff (!rst_n) sr_shadow_lost);
  c_irq_cmd_refused :
  cover property (@(posedge clk) disable iff (!rst_n) ue_cpl_event && ue_cpl_refused);
  c_irq_counter_error :
  cover property (@(posedge clk) disable iff (!rst_n) ct_ctr_err);

endmodule
