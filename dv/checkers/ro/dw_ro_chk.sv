// ============================================================================
// dw_ro_chk.sv: result FIFO, credit and result stream checks
// ============================================================================

module dw_ro_chk (
    clk,
    rst_n,
    kb_accept,
    at_res_valid,
    at_res_data,
    ro_credit_ok,
    ro_credit_q,
    ro_fifo_ready,
    ro_fifo_count,
    m_rs_tvalid,
    m_rs_tready,
    m_rs_tdata
);

  `include "dw_acl_defs.vh"

  localparam int CREDIT_W = $clog2(RES_DEPTH + 1);

  input logic clk;
  input logic rst_n;
  input logic kb_accept;
  input logic at_res_valid;
  input logic [RS_DATA_W-1:0] at_res_data;
  input logic ro_credit_ok;
  input logic [CREDIT_W-1:0] ro_credit_q;
  input logic ro_fifo_ready;
  input logic [CREDIT_W-1:0] ro_fifo_count;
  input logic m_rs_tvalid;
  input logic m_rs_tready;
  input logic [RS_DATA_W-1:0] m_rs_tdata;

  int   chk_in_flight_q;
  logic chk_pop;

  assign chk_pop = m_rs_tvalid && m_rs_tready;

  // Lookups accepted whose results have not reached the FIFO
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) chk_in_flight_q <= 0;
    else chk_in_flight_q <= chk_in_flight_q + int'(kb_accept) - int'(at_res_valid);
  end

  // A two-state simulator gives no falling edge to a reset net that starts
  // low, so flops take their reset at the first clock edge, which is not
  // checked
  bit chk_edge_seen = 1'b0;
  always @(posedge clk) chk_edge_seen <= 1'b1;

  // Credit
  a_credit_range :
  assert property (@(posedge clk) disable iff (!rst_n) int'(ro_credit_q) <= RES_DEPTH)
  else $error("credit %0d above %0d", ro_credit_q, RES_DEPTH);

  a_credit_not_negative :
  assert property (@(posedge clk) disable iff (!rst_n) kb_accept |-> ro_credit_q != '0)
  else $error("lookup accepted with no credit");

  a_credit_flag :
  assert property (@(posedge clk) disable iff (!rst_n) ro_credit_ok == (ro_credit_q != '0))
  else $error("credit flag %b with credit %0d", ro_credit_ok, ro_credit_q);

  a_credit_sum :
  assert property (@(posedge clk) disable iff (!rst_n)
      int'(ro_credit_q) + int'(ro_fifo_count) + chk_in_flight_q == RES_DEPTH)
  else
    $error(
        "credit %0d, FIFO %0d and %0d in flight do not add up to %0d",
        ro_credit_q,
        ro_fifo_count,
        chk_in_flight_q,
        RES_DEPTH
    );

  a_no_early_result :
  assert property (@(posedge clk) disable iff (!rst_n) at_res_valid |-> chk_in_flight_q > 0)
  else $error("result with no lookup in flight");

  // FIFO
  a_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n) at_res_valid |-> ro_fifo_ready)
  else $error("result arrived at a full result FIFO");

  a_empty_path :
  assert property (@(posedge clk) disable iff (!rst_n)
      at_res_valid && ro_fifo_count == '0 |=> m_rs_tvalid && m_rs_tdata == $past(
      at_res_data
  ))
  else $error("result into an empty FIFO did not leave on the next cycle");

  // Result stream
  a_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_rs_tvalid && !m_rs_tready |=> m_rs_tvalid && $stable(
      m_rs_tdata
  ))
  else $error("result stream dropped or changed a beat before it was taken");

  a_reset_quiet :
  assert property (@(posedge clk) chk_edge_seen && !rst_n |-> !m_rs_tvalid)
  else $error("result valid in reset");

  a_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {ro_credit_ok, m_rs_tvalid}
  ) && (m_rs_tvalid -> !$isunknown(
      m_rs_tdata
  )))
  else $error("result output control unknown");

endmodule
