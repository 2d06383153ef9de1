// ============================================================================
// dw_sh_inj_chk.sv: shadow injection write-back freshness
// ============================================================================

module dw_sh_inj_chk (
    input logic clk,
    input logic rst_n,
    input logic rec_read,
    input logic rec_write,
    input logic rec_written,
    input logic map_read,
    input logic map_write,
    input logic map_written
);

  // Copies overtaken by another write of their word
  logic rec_stale_q;
  logic map_stale_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rec_stale_q <= 1'b0;
      map_stale_q <= 1'b0;
    end else begin
      if (rec_read) rec_stale_q <= 1'b0;
      else if (rec_written && !rec_write) rec_stale_q <= 1'b1;
      if (map_read) map_stale_q <= 1'b0;
      else if (map_written && !map_write) map_stale_q <= 1'b1;
    end
  end

  a_rec_fresh :
  assert property (@(posedge clk) disable iff (!rst_n) rec_write |-> !rec_stale_q)
  else $error("injection wrote back a shadow record that was written after its read");

  a_map_fresh :
  assert property (@(posedge clk) disable iff (!rst_n) map_write |-> !map_stale_q)
  else $error("injection wrote back a map entry that was written after its read");

  c_rec_reread :
  cover property (@(posedge clk) disable iff (!rst_n) rec_read && rec_stale_q);

  c_map_reread :
  cover property (@(posedge clk) disable iff (!rst_n) map_read && map_stale_q);

endmodule
