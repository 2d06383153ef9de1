// ============================================================================
// dw_rg_err_cover.sv: counted errors of every table and their interrupts
// ============================================================================

module dw_rg_err_cover #(
    parameter int TABLES = 8
) (
    input logic              clk,
    input logic              rst_n,
    input logic [TABLES-1:0] err_valid,
    input logic [TABLES-1:0] err_ded,
    input logic              err_irq_sec,
    input logic              err_irq_ded,
    input logic              err_irq_overflow
);

  logic [TABLES-1:0] sec;
  logic [TABLES-1:0] ded;

  assign sec = err_valid & ~err_ded;
  assign ded = err_valid & err_ded;

  // SEC and DED per table
  c_sec_array :
  cover property (@(posedge clk) disable iff (!rst_n) sec[0]);
  c_ded_array :
  cover property (@(posedge clk) disable iff (!rst_n) ded[0]);
  c_sec_valid :
  cover property (@(posedge clk) disable iff (!rst_n) sec[1]);
  c_ded_valid :
  cover property (@(posedge clk) disable iff (!rst_n) ded[1]);
  c_sec_action :
  cover property (@(posedge clk) disable iff (!rst_n) sec[2]);
  c_ded_action :
  cover property (@(posedge clk) disable iff (!rst_n) ded[2]);
  c_sec_shadow :
  cover property (@(posedge clk) disable iff (!rst_n) sec[3]);
  c_ded_shadow :
  cover property (@(posedge clk) disable iff (!rst_n) ded[3]);
  c_sec_rid_map :
  cover property (@(posedge clk) disable iff (!rst_n) sec[4]);
  c_ded_rid_map :
  cover property (@(posedge clk) disable iff (!rst_n) ded[4]);
  c_sec_prio_index :
  cover property (@(posedge clk) disable iff (!rst_n) sec[5]);
  c_ded_prio_index :
  cover property (@(posedge clk) disable iff (!rst_n) ded[5]);
  c_sec_counters :
  cover property (@(posedge clk) disable iff (!rst_n) sec[6]);
  c_ded_counters :
  cover property (@(posedge clk) disable iff (!rst_n) ded[6]);
  c_sec_config :
  cover property (@(posedge clk) disable iff (!rst_n) sec[7]);
  c_ded_config :
  cover property (@(posedge clk) disable iff (!rst_n) ded[7]);

  // Interrupt sources of the error counters and log
  c_irq_sec :
  cover property (@(posedge clk) disable iff (!rst_n) err_irq_sec);
  c_irq_ded :
  cover property (@(posedge clk) disable iff (!rst_n) err_irq_ded);
  c_irq_log_overflow :
  cover property (@(posedge clk) disable iff (!rst_n) err_irq_overflow);

endmodule
