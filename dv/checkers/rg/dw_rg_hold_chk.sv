// ============================================================================
// dw_rg_hold_chk.sv: key type hold list checks
// ============================================================================

module dw_rg_hold_chk #(
    parameter int DEPTH    = 4,
    parameter int COUNT_W  = 3,
    parameter int PROFILES = 16,
    parameter int PAIRS    = 8,
    parameter int PAIR_W   = 3,
    parameter int PROF_W   = 4,
    parameter int BIND_W   = 6
) (
    input logic                    clk,
    input logic                    rst_n,
    input logic                    push,
    input logic                    pop,
    input logic [     COUNT_W-1:0] count,
    input logic [       DEPTH-1:0] valid,
    input logic                    cmd_hs,
    input logic                    cmd_open,
    input logic                    cpl_valid,
    input logic                    cpl_ready,
    input logic                    cpl_last,
    input logic [    PROFILES-1:0] hold,
    input logic [             7:0] cpl_status,
    input logic [      PAIR_W-1:0] head_pair,
    input logic [      PROF_W-1:0] head_prof,
    input logic                    head_bound,
    input logic [PAIRS*BIND_W-1:0] bind_state,
    input logic [  PROFILES*8-1:0] prof_ctrl,
    input logic [    PROFILES-1:0] cfg_bad,
    input logic                    bind_bad
);

  localparam int BD_BOUND = 4;
  localparam int BD_WIDE = 5;
  localparam logic [1:0] KTYPE_IPV6 = 2'd1;

  logic [BIND_W-1:0] head_state;
  logic head_wide;

  assign head_state = bind_state[int'(head_pair)*BIND_W+:BIND_W];
  assign head_wide  = prof_ctrl[int'(head_prof)*8+:2] == KTYPE_IPV6;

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

  // A BIND has taken effect in the engine when its completion becomes valid,
  // with the width of its profile's key type. A damaged binding or control
  // register has no reliable value to compare.
  a_bind_done_at_completion :
  assert property (@(posedge clk) disable iff (!rst_n)
      pop && cpl_status == 8'h00 && int'(head_pair) < PAIRS && !bind_bad |->
      head_state[BD_BOUND] == head_bound &&
      (!head_bound || head_state[PROF_W-1:0] == head_prof))
  else $error("BIND completion valid before the pair's binding changed");

  a_bind_width_at_completion :
  assert property (@(posedge clk) disable iff (!rst_n)
      pop && cpl_status == 8'h00 && head_bound && int'(head_pair) < PAIRS && !bind_bad &&
      !cfg_bad[head_prof] |->
      head_state[BD_WIDE] == head_wide)
  else $error("pair bound with a width that disagrees with its profile's key type");

  c_push_pop :
  cover property (@(posedge clk) disable iff (!rst_n) push && pop);

  c_three_in_flight :
  cover property (@(posedge clk) disable iff (!rst_n) count == 3);

  c_open_packet :
  cover property (@(posedge clk) disable iff (!rst_n) cmd_hs && cmd_open && cpl_valid && cpl_last);

endmodule
