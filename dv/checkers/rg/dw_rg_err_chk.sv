// ============================================================================
// dw_rg_err_chk.sv: every reported error raises its count, and every error
// that is not logged raises the dropped count
// ============================================================================

module dw_rg_err_chk #(
    parameter int TABLES  = 8,
    parameter int COUNT_W = 32,
    parameter int DROP_W  = 16
) (
    input logic                      clk,
    input logic                      rst_n,
    input logic [        TABLES-1:0] err_valid,
    input logic [        TABLES-1:0] err_ded,
    input logic [      TABLES*2-1:0] drop_sec,
    input logic [      TABLES*2-1:0] drop_ded,
    input logic                      counter_write,
    input logic [TABLES*COUNT_W-1:0] sec_count,
    input logic [TABLES*COUNT_W-1:0] ded_count,
    input logic                      log_push,
    input logic [        DROP_W-1:0] dropped,
    input logic                      irq_overflow
);

  localparam logic [COUNT_W-1:0] COUNT_MAX = '1;
  localparam logic [DROP_W-1:0] DROP_MAX = '1;

  // Events of a cycle: logged or not, each one counts once in its table
  genvar t;
  generate
    for (t = 0; t < TABLES; t++) begin : g_table
      int sec_now;
      int ded_now;
      logic [COUNT_W-1:0] sec_q;
      logic [COUNT_W-1:0] ded_q;

      assign sec_now = int'(drop_sec[t*2+:2]) + int'(err_valid[t] && !err_ded[t]);
      assign ded_now = int'(drop_ded[t*2+:2]) + int'(err_valid[t] && err_ded[t]);
      assign sec_q   = sec_count[t*COUNT_W+:COUNT_W];
      assign ded_q   = ded_count[t*COUNT_W+:COUNT_W];

      a_sec_counted :
      assert property (@(posedge clk) disable iff (!rst_n)
          sec_now > 0 && !counter_write |=> sec_q == COUNT_MAX ||
          longint'(sec_q) == longint'($past(
          sec_q
      )) + longint'($past(
          sec_now
      )))
      else $error("table %0d single-bit errors not counted", t);

      a_ded_counted :
      assert property (@(posedge clk) disable iff (!rst_n)
          ded_now > 0 && !counter_write |=> ded_q == COUNT_MAX ||
          longint'(ded_q) == longint'($past(
          ded_q
      )) + longint'($past(
          ded_now
      )))
      else $error("table %0d double-bit errors not counted", t);
    end
  endgenerate

  // Reported and not logged: every such error is a dropped log entry
  int reported_now;
  int unlogged_now;

  always_comb begin
    reported_now = 0;
    for (int i = 0; i < TABLES; i++)
    reported_now += int'(err_valid[i]) + int'(drop_sec[i*2+:2]) + int'(drop_ded[i*2+:2]);
    unlogged_now = reported_now - int'(log_push);
  end

  a_unlogged_dropped :
  assert property (@(posedge clk) disable iff (!rst_n)
      unlogged_now > 0 |=> irq_overflow && (dropped == DROP_MAX ||
      int'(dropped) == int'($past(
      dropped
  )) + $past(
      unlogged_now
  )))
  else $error("errors not logged and not counted as dropped");

  a_dropped_steady :
  assert property (@(posedge clk) disable iff (!rst_n) unlogged_now == 0 |=> $stable(dropped))
  else $error("dropped count moved with no dropped error");

endmodule
