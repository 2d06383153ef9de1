// ============================================================================
// dw_rg_hold_chk.sv: key type hold list checks
// ============================================================================

module dw_rg_hold_chk #(
    parameter int DEPTH    = 4,
    parameter int COUNT_W  = 3,
    parameter int PROFILES = 16
) (
    input logic                clk,
    input logic                rst_n,
    input logic                push,
    input logic                pop,
    input logic [ COUNT_W-1:0] count,
    input logic [   DEPTH-1:0] valid,
    input logic                cmd_hs,
    input logic                cmd_open,
    input logic                cpl_valid,
    input logic                cpl_ready,
    input logic                cpl_last,
    input logic [PROFILES-1:0] hold
);

  // Every BIND has exactly one completion, after its first beat
  a_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n) push && !pop |-> int'(count) < DEPTH)
  else $error("BIND hold list overflow");

  a_no_underflow :
  assert property (@(posedge clk) disable iff (!rst_n) pop |-> count != '0)
  else $error("BIND completion with no BIND in the hold list");

  a_valid_packed :
  assert property (@(posedge clk) disable iff (!rst_n) valid == DEPTH'((1 << count) - 1))
  else $error("hold list entries are not packed from the oldest");

  a_hold_needs_entry :
  assert property (@(posedge clk) disable iff (!rst_n) count == '0 |-> hold == '0)
  else $error("key type held with no BIND in flight");

  // Completion beats hold still until taken
  a_cpl_stable :
  assert property (@(posedge clk) disable iff (!rst_n) cpl_valid && !cpl_ready |=> cpl_valid)
  else $error("completion valid dropped before it was taken");

  c_push_pop :
  cover property (@(posedge clk) disable iff (!rst_n) push && pop);

  c_three_in_flight :
  cover property (@(posedge clk) disable iff (!rst_n) count == 3);

  c_open_packet :
  cover property (@(posedge clk) disable iff (!rst_n) cmd_hs && cmd_open && cpl_valid && cpl_last);

endmodule
