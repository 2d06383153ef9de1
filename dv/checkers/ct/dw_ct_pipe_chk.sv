// ============================================================================
// dw_ct_pipe_chk.sv: counter pipeline issue and forwarding invariants
// ============================================================================

module dw_ct_pipe_chk #(
    parameter int RID_W     = 12,
    parameter int FWD       = 4,
    parameter int CLR_CNT_W = 3
) (
    input logic                 clk,
    input logic                 rst_n,
    input logic                 ct_init_done,
    input logic                 hit,
    input logic                 v_s0,
    input logic                 inc_s0,
    input logic                 v_s2,
    input logic [      FWD-1:0] fsel_s2,
    input logic                 v_s5,
    input logic [CLR_CNT_W-1:0] cnt_s5,
    input logic                 wr_en,
    input logic [    RID_W-1:0] wr_rid
);

  a_hit_issued :
  assert property (@(posedge clk) disable iff (!rst_n) hit |=> v_s0 && inc_s0)
  else $error("counted hit not issued in the next cycle");

  a_no_op_in_init :
  assert property (@(posedge clk) disable iff (!rst_n) !ct_init_done |=> !v_s0 || $past(
      ct_init_done
  ))
  else $error("operation issued during initialization");

  a_fsel_onehot :
  assert property (@(posedge clk) disable iff (!rst_n) v_s2 |-> $onehot0(fsel_s2))
  else $error("forwarding select not one-hot");

  a_cnt_bound :
  assert property (@(posedge clk) disable iff (!rst_n) v_s5 |-> cnt_s5 <= 5)
  else $error("clear count past the pipeline depth");

  a_write_known :
  assert property (@(posedge clk) disable iff (!rst_n) wr_en |-> !$isunknown(wr_rid))
  else $error("counter write address unknown");

  c_fwd1 :
  cover property (@(posedge clk) disable iff (!rst_n) v_s2 && fsel_s2[0]);
  c_fwd4 :
  cover property (@(posedge clk) disable iff (!rst_n) v_s2 && fsel_s2[FWD-1]);

endmodule
