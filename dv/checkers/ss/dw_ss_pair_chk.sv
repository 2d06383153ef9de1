// ============================================================================
// dw_ss_pair_chk.sv: pair binding copy protection checks
// ============================================================================

module dw_ss_pair_chk (
    clk,
    rst_n,
    bind_touch,
    bind_double,
    bind_wb,
    bind_repaired,
    ss_bind_bad,
    ss_bind_err_valid,
    ss_bind_err_ded,
    ss_bind_err_addr,
    ss_bind_pick,
    bind_bad_q,
    ss_bind_lost,
    ue_bind_lost
);

  `include "dw_acl_defs.vh"

  localparam int BIND_LAST = int'(REG_BIND_BASE) + 4 * (PAIRS - 1);

  input logic clk;
  input logic rst_n;
  input logic [PAIRS-1:0] bind_touch;
  input logic [PAIRS-1:0] bind_double;
  input logic [PAIRS-1:0] bind_wb;
  input logic [PAIRS-1:0] bind_repaired;
  input logic ss_bind_bad;
  input logic ss_bind_err_valid;
  input logic ss_bind_err_ded;
  input logic [LOG_ADDR_W-1:0] ss_bind_err_addr;
  input logic ss_bind_pick;
  input logic [PAIRS-1:0] bind_bad_q;
  input logic [PAIRS-1:0] ss_bind_lost;
  input logic [PAIRS-1:0] ue_bind_lost;

  // ==========================================================================
  // Write-back
  // ==========================================================================

  a_one_write_back :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(bind_wb))
  else $error("two binding write-backs in one cycle");

  a_write_back_alone :
  assert property (@(posedge clk) disable iff (!rst_n) (bind_wb & bind_touch) == '0)
  else $error("binding write-back collides with a token for the same pair");

  a_event_address :
  assert property (@(posedge clk) disable iff (!rst_n)
      ss_bind_err_valid |-> int'(ss_bind_err_addr) >= REG_BIND_BASE &&
                            int'(ss_bind_err_addr) <= BIND_LAST &&
                            ss_bind_err_addr[1:0] == 2'b00)
  else $error("binding error event with address 0x%06h", ss_bind_err_addr);

  a_pick_reported :
  assert property (@(posedge clk) disable iff (!rst_n) ss_bind_pick |=> ss_bind_err_valid)
  else $error("binding error picked and not reported");

  a_report_picked :
  assert property (@(posedge clk) disable iff (!rst_n) ss_bind_err_valid |-> $past(ss_bind_pick))
  else $error("binding error reported without a pick");

  // ==========================================================================
  // Damage mark
  // ==========================================================================

  a_double_marks :
  assert property (@(posedge clk) disable iff (!rst_n) (bind_double != '0) |=> ss_bind_bad)
  else $error("damaged binding word left unmarked");

  a_ded_event_marked :
  assert property (@(posedge clk) disable iff (!rst_n)
      ss_bind_err_valid && ss_bind_err_ded |-> ss_bind_bad)
  else $error("binding double-bit event without the damage mark");

  // The mark must outlast every lookup that sampled the damaged word
  int unsigned hold_left;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) hold_left <= 0;
    else if (bind_repaired != '0) hold_left <= LATENCY_MAX;
    else if (hold_left != 0) hold_left <= hold_left - 1;
  end

  a_hold_after_repair :
  assert property (@(posedge clk) disable iff (!rst_n) hold_left != 0 |-> ss_bind_bad)
  else $error("binding damage mark dropped %0d cycles early", hold_left);

  a_lost_resent :
  assert property (@(posedge clk) disable iff (!rst_n) ss_bind_lost == (bind_bad_q & ~ue_bind_lost))
  else $error("binding resend request differs from the lost pairs the engine still holds");

  c_sec_event :
  cover property (@(posedge clk) disable iff (!rst_n) ss_bind_err_valid && !ss_bind_err_ded);

  c_ded_event :
  cover property (@(posedge clk) disable iff (!rst_n) ss_bind_err_valid && ss_bind_err_ded);

  c_repair :
  cover property (@(posedge clk) disable iff (!rst_n) $fell(ss_bind_bad));

endmodule
