// ============================================================================
// dw_sr_rbd_rd_chk.sv: rebuild reader read order checks
// ============================================================================

module dw_sr_rbd_rd_chk (
    clk,
    rst_n,
    rb_sh_rd_req,
    sh_rb_rd_gnt,
    ret_valid,
    ret_pop,
    bs_ret,
    own_cur,
    ret_head
);

  `include "dw_acl_defs.vh"

  localparam int RET_DEPTH = 4;
  localparam int ALL_TGTS = 16;
  localparam int RET_W = SLOT_W + ALL_TGTS;
  localparam int BANKS = SH_PBANKS;

  input logic clk;
  input logic rst_n;
  input logic [BANKS-1:0] rb_sh_rd_req;
  input logic [BANKS-1:0] sh_rb_rd_gnt;
  input logic [BANKS-1:0] ret_valid;
  input logic [BANKS-1:0] ret_pop;
  input logic [BANKS-1:0] bs_ret;
  input logic [BANKS*SLOT_W-1:0] own_cur;
  input logic [BANKS*RET_W-1:0] ret_head;

  // Slots granted and not yet returned, per bank, in grant order
  int in_flight[BANKS];
  logic [SLOT_W-1:0] issued[BANKS][$];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int b = 0; b < BANKS; b++) begin
        in_flight[b] <= 0;
        issued[b].delete();
      end
    end else begin
      for (int b = 0; b < BANKS; b++) begin
        in_flight[b] <= in_flight[b] + int'(rb_sh_rd_req[b] && sh_rb_rd_gnt[b]) - int'(ret_pop[b]);
        if (ret_pop[b] && issued[b].size() > 0) begin
          if (ret_head[b*RET_W+:SLOT_W] != issued[b][0])
            $error(
                "bank %0d read of slot %0d returned as slot %0d",
                b,
                issued[b][0],
                ret_head[b*RET_W+:SLOT_W]
            );
          void'(issued[b].pop_front());
        end
        if (rb_sh_rd_req[b] && sh_rb_rd_gnt[b]) issued[b].push_back(own_cur[b*SLOT_W+:SLOT_W]);
      end
    end
  end

  for (genvar b = 0; b < BANKS; b++) begin : g_bank
    assert property (@(posedge clk) disable iff (!rst_n) in_flight[b] <= RET_DEPTH)
    else $error("bank %0d has more reads in flight than its return record holds", b);

    assert property (@(posedge clk) disable iff (!rst_n) ret_valid[b] |-> in_flight[b] > 0)
    else $error("bank %0d read data with no read in flight", b);

    // Every read but one of the binding scan is taken by at least one word
    assert property (@(posedge clk) disable iff (!rst_n)
        ret_pop[b] && !bs_ret[b] |-> ret_head[b*RET_W+SLOT_W+:ALL_TGTS] != '0)
    else $error("bank %0d read returned for no word", b);
  end

endmodule
