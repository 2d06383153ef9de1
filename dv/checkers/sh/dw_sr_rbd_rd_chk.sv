// ============================================================================
// dw_sr_rbd_rd_chk.sv: rebuild reader ownership and read order checks
// ============================================================================

module dw_sr_rbd_rd_chk (
    clk,
    rst_n,
    own_done,
    rb_sh_rd_req,
    sh_rb_rd_gnt,
    sh_rb_rd_valid,
    ret_pop
);

  input logic clk;
  input logic rst_n;
  input logic [1:0] own_done;
  input logic [1:0] rb_sh_rd_req;
  input logic [1:0] sh_rb_rd_gnt;
  input logic [1:0] sh_rb_rd_valid;
  input logic [1:0] ret_pop;

  localparam int RET_DEPTH = 4;

  // Reads granted and not yet returned, per bank
  int in_flight[2];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_flight[0] <= 0;
      in_flight[1] <= 0;
    end else begin
      for (int b = 0; b < 2; b++)
      in_flight[b] <= in_flight[b] + int'(rb_sh_rd_req[b] && sh_rb_rd_gnt[b]) - int'(ret_pop[b]);
    end
  end

  for (genvar b = 0; b < 2; b++) begin : g_bank
    assert property (@(posedge clk) disable iff (!rst_n) own_done[b] |-> in_flight[b] == 0)
    else $error("bank %0d pass ended with reads in flight", b);

    assert property (@(posedge clk) disable iff (!rst_n) in_flight[b] <= RET_DEPTH)
    else $error("bank %0d has more reads in flight than its return record holds", b);

    assert property (@(posedge clk) disable iff (!rst_n) sh_rb_rd_valid[b] |-> in_flight[b] > 0)
    else $error("bank %0d read data with no read in flight", b);
  end

endmodule
