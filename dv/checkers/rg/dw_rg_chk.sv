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
    input logic                bind_ev
);

  a_irq_level :
  assert property (@(posedge clk) disable iff (!rst_n) ##1 irq == $past(|(irq_raw & irq_enable)))
  else $error("irq does not follow the pending bits");

  a_irq_reset :
  assert property (@(posedge clk) !rst_n |-> !irq)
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

  c_irq :
  cover property (@(posedge clk) disable iff (!rst_n) $rose(irq));

endmodule
