// ============================================================================
// dw_common_fifo_chk.sv: dw_fifo_sync handshake and occupancy checks
// ============================================================================

module dw_common_fifo_chk #(
    parameter int DEPTH   = 4,
    parameter int WIDTH   = 32,
    parameter int COUNT_W = $clog2(DEPTH + 1)
) (
    input logic               clk,
    input logic               rst_n,
    input logic               in_valid,
    input logic               in_ready,
    input logic               out_valid,
    input logic               out_ready,
    input logic [  WIDTH-1:0] out_data,
    input logic [COUNT_W-1:0] count
);

  logic push;
  logic pop;
  logic [COUNT_W-1:0] count_model_q;
  logic stall_q;
  logic [WIDTH-1:0] out_data_q;

  assign push = in_valid && in_ready;
  assign pop  = out_valid && out_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      count_model_q <= '0;
      stall_q <= 1'b0;
    end else begin
      count_model_q <= count + COUNT_W'(push) - COUNT_W'(pop);
      stall_q <= out_valid && !out_ready;
    end
  end

  always_ff @(posedge clk) out_data_q <= out_data;

  // A two-state simulator gives no falling edge to a reset net that starts
  // low, so flops take their reset at the first clock edge, which is not
  // checked
  bit chk_edge_seen = 1'b0;
  always @(posedge clk) chk_edge_seen <= 1'b1;

  // Overflow and underflow
  a_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n) in_ready |-> count < COUNT_W'(DEPTH))
  else $error("FIFO ready with %0d of %0d entries", count, DEPTH);

  a_count_range :
  assert property (@(posedge clk) disable iff (!rst_n) int'(count) <= DEPTH)
  else $error("FIFO count %0d past depth %0d", count, DEPTH);

  a_no_underflow :
  assert property (@(posedge clk) disable iff (!rst_n) out_valid |-> count != '0)
  else $error("FIFO valid while empty");

  a_count_track :
  assert property (@(posedge clk) disable iff (!rst_n) count == count_model_q)
  else $error("FIFO count %0d does not follow push and pop", count);

  // Output held until taken
  a_out_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      stall_q |-> out_valid && out_data == out_data_q)
  else $error("FIFO output dropped or changed before it was taken");

  // Nothing accepted in reset
  a_reset_quiet :
  assert property (@(posedge clk) chk_edge_seen && !rst_n |-> !in_ready && !out_valid)
  else $error("FIFO handshake active in reset");

endmodule
