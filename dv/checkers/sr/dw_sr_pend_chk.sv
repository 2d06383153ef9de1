// ============================================================================
// dw_sr_pend_chk.sv: every error is counted or logged, shadow reports wait
// ============================================================================

module dw_sr_pend_chk #(
    parameter int KEY_W    = 27,
    parameter int FIELDS_W = 40
) (
    input logic                clk,
    input logic                rst_n,
    input logic                sh_err_valid,
    input logic                sh_err_ready,
    input logic [FIELDS_W-1:0] sh_err_fields,
    input logic [         2:0] sh_queue_count,
    input logic                sh_head_pop,
    input logic                ev_sh_win,
    input logic                win_any,
    input logic                win_new,
    input logic [   KEY_W-1:0] win_key,
    input logic                pe_any_free,
    input logic                sr_err_valid,
    input logic                sr_drop_valid
);

  // ==========================================================================
  // Shadow reports
  // ==========================================================================

  // A shadow report is held, unchanged, until the queue takes it
  a_sh_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      sh_err_valid && !sh_err_ready |=> sh_err_valid && $stable(
      sh_err_fields
  ))
  else $error("shadow report withdrawn or changed before the queue took it");

  // Every report the queue takes is in it until the table takes it: the
  // reports taken equal the reports passed on plus those still queued
  int sh_taken;
  int sh_passed;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sh_taken  <= 0;
      sh_passed <= 0;
    end else begin
      if (sh_err_valid && sh_err_ready) sh_taken <= sh_taken + 1;
      if (sh_head_pop) sh_passed <= sh_passed + 1;
    end
  end

  a_sh_none_lost :
  assert property (@(posedge clk) disable iff (!rst_n) sh_taken == sh_passed + int'(sh_queue_count))
  else
    $error(
        "shadow reports taken %0d, passed on %0d, queued %0d", sh_taken, sh_passed, sh_queue_count
    );

  // A shadow report is never counted as dropped: it waits for an entry
  a_sh_not_dropped :
  assert property (@(posedge clk) disable iff (!rst_n) sr_drop_valid |-> $past(!ev_sh_win))
  else $error("shadow report counted as dropped");

  // ==========================================================================
  // Array and action events
  // ==========================================================================

  // The word refused last, as the datasheet defines it, kept here on its own
  logic refused_valid;
  logic [KEY_W-1:0] refused_key;
  logic repeat_now;

  assign repeat_now = refused_valid && refused_key == win_key;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      refused_valid <= 1'b0;
      refused_key   <= '0;
    end else if (pe_any_free) begin
      refused_valid <= 1'b0;
    end else if (win_any && win_new && !ev_sh_win) begin
      refused_valid <= 1'b1;
      refused_key   <= win_key;
    end
  end

  // Every array or action event that wins the cycle gives a log entry, a
  // count with a dropped log entry, or repeats the word refused last
  a_event_counted :
  assert property (@(posedge clk) disable iff (!rst_n)
      win_any && !ev_sh_win && !(win_new && !pe_any_free && repeat_now) |=>
      sr_err_valid || sr_drop_valid)
  else $error("array or action error neither logged nor counted");

  a_repeat_not_counted :
  assert property (@(posedge clk) disable iff (!rst_n)
      win_any && !ev_sh_win && win_new && !pe_any_free && repeat_now |=> !sr_drop_valid &&
      !sr_err_valid)
  else $error("word refused last counted again while the table stays full");

  a_drop_only_full :
  assert property (@(posedge clk) disable iff (!rst_n) sr_drop_valid |-> $past(
      !pe_any_free && win_new
  ) && !sr_err_valid)
  else $error("error counted as dropped with an entry free");

endmodule
