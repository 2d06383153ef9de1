// ============================================================================
// dw_rg_chk.sv: register block interrupt and request checks
// ============================================================================

module dw_rg_chk #(
    parameter int IRQ_W    = 6,
    parameter int PROFILES = 16
) (
    input logic                clk,
    input logic                rst_n,
    input logic                irq,
    input logic [   IRQ_W-1:0] irq_raw,
    input logic [   IRQ_W-1:0] irq_enable,
    input logic                wr_en,
    input logic                inj_go,
    input logic [PROFILES-1:0] cfg_bad,
    input logic                cfg_ev,
    input logic                bind_ev,
    input logic                unit_inj_go,
    input logic                inj_busy,
    input logic                inj_done,
    input logic [        59:0] inj_fields,
    input logic                snap_go,
    input logic                snap_busy,
    input logic                snap_done,
    input logic [        12:0] snap_fields
);

  // A two-state simulator gives no falling edge to a reset net that starts
  // low, so flops take their reset at the first clock edge, which is not
  // checked
  bit chk_edge_seen = 1'b0;
  always @(posedge clk) chk_edge_seen <= 1'b1;

  a_irq_level :
  assert property (@(posedge clk) disable iff (!rst_n) ##1 irq == $past(|(irq_raw & irq_enable)))
  else $error("irq does not follow the pending bits");

  a_irq_reset :
  assert property (@(posedge clk) chk_edge_seen && !rst_n |-> !irq)
  else $error("irq high in reset");

  a_wr_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) wr_en |=> !wr_en)
  else $error("register write strobe held for two cycles");

  a_inj_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) inj_go |=> !inj_go)
  else $error("injection request held for two cycles");

  a_bad_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(cfg_bad))
  else $error("configuration damage flags unknown");

  a_one_config_event :
  assert property (@(posedge clk) disable iff (!rst_n) !(cfg_ev && bind_ev))
  else $error("register and binding errors reported in one cycle");

  a_unit_inj_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) unit_inj_go |=> !unit_inj_go)
  else $error("unit injection request held for two cycles");

  a_unit_inj_held :
  assert property (@(posedge clk) disable iff (!rst_n) unit_inj_go |=> inj_busy)
  else $error("GO not held after a unit injection request");

  a_inj_fields_stable :
  assert property (@(posedge clk) disable iff (!rst_n) inj_busy |=> $stable(inj_fields))
  else $error("injection fields changed while GO reads 1");

  a_inj_done_busy :
  assert property (@(posedge clk) disable iff (!rst_n) inj_busy && inj_done |=> !inj_busy)
  else $error("GO still set after the injection was done");

  a_snap_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) snap_go |=> !snap_go)
  else $error("snapshot request held for two cycles");

  a_snap_go_busy :
  assert property (@(posedge clk) disable iff (!rst_n) snap_go |-> snap_busy)
  else $error("snapshot request without GO set");

  a_snap_fields_stable :
  assert property (@(posedge clk) disable iff (!rst_n) snap_busy && $past(
      snap_busy
  ) |-> $stable(
      snap_fields
  ))
  else $error("snapshot fields changed while GO reads 1");

  a_snap_done_clears :
  assert property (@(posedge clk) disable iff (!rst_n) snap_busy && snap_done |=> !snap_busy)
  else $error("snapshot GO still set after its values arrived");

  c_irq :
  cover property (@(posedge clk) disable iff (!rst_n) $rose(irq));

endmodule
