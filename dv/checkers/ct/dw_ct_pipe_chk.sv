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
    input logic                 issue_snap,
    input logic                 snap_clear,
    input logic                 issue_inj,
    input logic                 v_s0,
    input logic                 inc_s0,
    input logic                 v_s2,
    input logic [      FWD-1:0] fsel_s2,
    input logic                 v_s4,
    input logic                 store_s4,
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

  // Write-over of an injected word
  localparam int S4_DELAY = 5;
  localparam int INJ_WINDOW = 4;

  logic [S4_DELAY-1:0] hit_delay;
  logic [S4_DELAY-1:0] zero_delay;
  logic [S4_DELAY-1:0] inj_delay;
  logic [         2:0] inj_age;
  logic [   RID_W-1:0] inj_rid;
  logic                inj_write;
  logic                count_write;

  assign inj_write   = wr_en && ct_init_done && inj_delay[S4_DELAY-1];
  assign count_write = hit_delay[S4_DELAY-1] || zero_delay[S4_DELAY-1] || inj_delay[S4_DELAY-1];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hit_delay  <= '0;
      zero_delay <= '0;
      inj_delay  <= '0;
      inj_age    <= '0;
      inj_rid    <= '0;
    end else begin
      hit_delay  <= {hit_delay[S4_DELAY-2:0], hit};
      zero_delay <= {zero_delay[S4_DELAY-2:0], issue_snap && snap_clear};
      inj_delay  <= {inj_delay[S4_DELAY-2:0], issue_inj};
      if (inj_write) begin
        inj_age <= 3'(INJ_WINDOW);
        inj_rid <= wr_rid;
      end else if (inj_age != 0) begin
        inj_age <= inj_age - 1'b1;
      end
    end
  end

  // Section 12.3: only a counted hit, a clearing snapshot or another
  // injection writes over an injected word in the next 4 cycles. A read
  // of the word itself comes later and reports the error.
  a_inj_word_kept :
  assert property (@(posedge clk) disable iff (!rst_n) inj_age != 0 && wr_en && wr_rid == inj_rid
      |-> count_write)
  else $error("injected counter word written over by a read");

  c_read_not_stored :
  cover property (@(posedge clk) disable iff (!rst_n) v_s4 && !store_s4);

  c_fwd1 :
  cover property (@(posedge clk) disable iff (!rst_n) v_s2 && fsel_s2[0]);
  c_fwd4 :
  cover property (@(posedge clk) disable iff (!rst_n) v_s2 && fsel_s2[FWD-1]);

endmodule
