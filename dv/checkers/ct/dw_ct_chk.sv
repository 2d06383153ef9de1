// ============================================================================
// dw_ct_chk.sv: counter requests, clears and error events
// ============================================================================

module dw_ct_chk #(
    parameter int RID_W    = 12,
    parameter int RULE_IDS = 4096
) (
    input logic                clk,
    input logic                rst_n,
    input logic                ct_init_done,
    input logic                hit,
    input logic                clr,
    input logic [   RID_W-1:0] clr_rid,
    input logic                rg_snap_go,
    input logic                snap_pend,
    input logic                ct_snap_done,
    input logic                inj_req,
    input logic                ct_inj_done,
    input logic [RULE_IDS-1:0] pend,
    input logic                ct_err_valid,
    input logic                ct_err_ded,
    input logic [        11:0] ct_err_syndrome,
    input logic [        23:0] ct_err_addr,
    input logic [         1:0] ev,
    input logic [         1:0] ev_ready,
    input logic [         1:0] drop_valid
);

  // Snapshot and injection requests
  logic snap_open;
  logic inj_open;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      snap_open <= 1'b0;
      inj_open  <= 1'b0;
    end else begin
      if (rg_snap_go) snap_open <= 1'b1;
      else if (ct_snap_done) snap_open <= 1'b0;
      if (inj_req) inj_open <= 1'b1;
      else if (ct_inj_done) inj_open <= 1'b0;
    end
  end

  a_snap_one :
  assert property (@(posedge clk) disable iff (!rst_n) rg_snap_go |-> !snap_open)
  else $error("snapshot requested while one is open");

  a_snap_done_open :
  assert property (@(posedge clk) disable iff (!rst_n) ct_snap_done |-> snap_open)
  else $error("snapshot done without a request");

  a_inj_one :
  assert property (@(posedge clk) disable iff (!rst_n) inj_req |-> !inj_open)
  else $error("counter injection requested while one is open");

  a_inj_done_open :
  assert property (@(posedge clk) disable iff (!rst_n) ct_inj_done |-> inj_open)
  else $error("injection done without a request");

  // Hits, clears and events
  a_no_hit_in_init :
  assert property (@(posedge clk) disable iff (!rst_n) !ct_init_done |-> !hit)
  else $error("counted hit during initialization");

  a_clear_sets_pending :
  assert property (@(posedge clk) disable iff (!rst_n) clr |=> pend[$past(clr_rid)])
  else $error("counter clear did not set its pending bit");

  a_err_known :
  assert property (@(posedge clk) disable iff (!rst_n) ct_err_valid |-> !$isunknown(
      {ct_err_ded, ct_err_syndrome, ct_err_addr}
  ))
  else $error("counter error event fields unknown");

  // Every error event of a counter word takes a queue place or is counted
  // at once as a dropped log entry, never both
  a_event_counted :
  assert property (@(posedge clk) disable iff (!rst_n) ev != 2'b00 |=> drop_valid == $past(
      ev & ~ev_ready
  ))
  else $error("counter error event neither queued nor counted");

  a_drop_only_full :
  assert property (@(posedge clk) disable iff (!rst_n) drop_valid != 2'b00 |-> (drop_valid & ~$past(
      ev & ~ev_ready
  )) == 2'b00)
  else $error("counter error counted as dropped with room in its queue");

  a_snap_waits :
  assert property (@(posedge clk) disable iff (!rst_n) snap_pend && !hit && ct_init_done |=> !snap_pend || $past(
      rg_snap_go
  ))
  else $error("snapshot not issued in a free cycle");

  c_clear :
  cover property (@(posedge clk) disable iff (!rst_n) clr);

endmodule
