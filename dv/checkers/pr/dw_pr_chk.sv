// ============================================================================
// dw_pr_chk.sv: priority resolver latency and winner checks
// ============================================================================

module dw_pr_chk (
    clk,
    rst_n,
    bv_out_vec,
    bv_out_side,
    pr_out_hit,
    pr_out_pos,
    pr_out_ded,
    pr_out_side
);

  `include "dw_acl_defs.vh"

  localparam int PR_LATENCY = 3;

  input logic clk;
  input logic rst_n;
  input logic [ROWS*SLOTS-1:0] bv_out_vec;
  input logic [SIDE_W-1:0] bv_out_side;
  input logic pr_out_hit;
  input logic [POS_W-1:0] pr_out_pos;
  input logic pr_out_ded;
  input logic [SIDE_W-1:0] pr_out_side;

  logic [1:0] chk_age_q;
  logic chk_primed;
  logic [ROWS*SLOTS-1:0] chk_vec_d1;
  logic [ROWS*SLOTS-1:0] chk_vec_d2;
  logic [ROWS*SLOTS-1:0] chk_vec_d3;
  logic [ROW_W-1:0] chk_row;
  logic [PAIR_W-1:0] chk_pair;
  logic [SLOT_W-1:0] chk_slot;

  // Cycles since reset, to know when the pipeline holds no reset values
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) chk_age_q <= '0;
    else if (chk_age_q != 2'd3) chk_age_q <= chk_age_q + 2'd1;
  end

  assign chk_primed = (chk_age_q == 2'd3);

  always_ff @(posedge clk) begin
    chk_vec_d1 <= bv_out_vec;
    chk_vec_d2 <= chk_vec_d1;
    chk_vec_d3 <= chk_vec_d2;
  end

  assign chk_row  = pr_out_pos[POS_W-1:SLOT_W];
  assign chk_pair = PAIR_W'(chk_row >> 1);
  assign chk_slot = pr_out_pos[SLOT_W-1:0];

  // Fixed latency
  a_side_latency :
  assert property (@(posedge clk) disable iff (!rst_n) chk_primed |-> pr_out_side == $past(
      bv_out_side, PR_LATENCY
  ))
  else $error("resolver sideband is not the input delayed by %0d cycles", PR_LATENCY);

  // Winner lies in the row mask and has its bit set
  a_hit_in_mask :
  assert property (@(posedge clk) disable iff (!rst_n)
      pr_out_hit |-> pr_out_side[SD_ROWMASK+int'(chk_row)])
  else $error("resolver hit on row %0d outside the row mask", chk_row);

  a_hit_even_if_wide :
  assert property (@(posedge clk) disable iff (!rst_n)
      pr_out_hit && pr_out_side[SD_WIDE+int'(chk_pair)] |-> !chk_row[0])
  else $error("resolver hit on the odd row %0d of a wide pair", chk_row);

  a_hit_bit_set :
  assert property (@(posedge clk) disable iff (!rst_n)
      chk_primed && pr_out_hit |-> chk_vec_d3[pr_out_pos])
  else $error("resolver winner %0d had no bit in the array vector", pr_out_pos);

  // Known outputs
  a_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {pr_out_hit, pr_out_ded, pr_out_side}
  ))
  else $error("resolver control outputs unknown");

  a_pos_known :
  assert property (@(posedge clk) disable iff (!rst_n) pr_out_hit |-> !$isunknown(pr_out_pos))
  else $error("resolver position unknown on a hit");

endmodule
