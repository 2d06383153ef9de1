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

  // Events of a cycle: logged or not, each one counts once in its table.
  // The count a table must reach is kept for each table, and the tables
  // that miss it are gathered into one vector and asserted whole.
  logic [TABLES-1:0] check_q;
  longint want_sec_q[TABLES];
  longint want_ded_q[TABLES];
  logic [TABLES-1:0] missed;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      check_q <= '0;
    end else begin
      for (int i = 0; i < TABLES; i++) begin
        int sec_now;
        int ded_now;
        sec_now = int'(drop_sec[i*2+:2]) + int'(err_valid[i] && !err_ded[i]);
        ded_now = int'(drop_ded[i*2+:2]) + int'(err_valid[i] && err_ded[i]);
        check_q[i] <= !counter_write;
        want_sec_q[i] <= longint'(sec_count[i*COUNT_W+:COUNT_W]) + longint'(sec_now);
        want_ded_q[i] <= longint'(ded_count[i*COUNT_W+:COUNT_W]) + longint'(ded_now);
      end
    end
  end

  always_comb begin
    for (int i = 0; i < TABLES; i++) begin
      missed[i] = check_q[i] && !(sec_count[i*COUNT_W+:COUNT_W] == COUNT_MAX ||
                                  longint'(sec_count[i*COUNT_W+:COUNT_W]) == want_sec_q[i]) ||
          check_q[i] && !(ded_count[i*COUNT_W+:COUNT_W] == COUNT_MAX ||
                          longint'(ded_count[i*COUNT_W+:COUNT_W]) == want_ded_q[i]);
    end
  end

  a_counted :
  assert property (@(posedge clk) disable iff (!rst_n) missed == '0)
  else $error("errors of tables %b not counted", missed);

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
