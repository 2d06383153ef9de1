// ============================================================================
// dw_ss_entry_chk.sv: every accepted lookup reaches slot entry on time
// ============================================================================

module dw_ss_entry_chk (
    clk,
    rst_n,
    kb_accept,
    s_lk_tuser,
    ss_slot_side
);

  `include "dw_acl_defs.vh"

  input logic clk;
  input logic rst_n;
  input logic kb_accept;
  input logic [LK_USER_W-1:0] s_lk_tuser;
  input logic [SIDE_W-1:0] ss_slot_side;

  logic [LK_ENTRY_CYCLES-1:0] accept_q;
  logic [LK_USER_W-1:0] user_q[LK_ENTRY_CYCLES];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      accept_q <= '0;
    end else begin
      accept_q <= {accept_q[LK_ENTRY_CYCLES-2:0], kb_accept};
    end
  end

  always_ff @(posedge clk) begin
    user_q[0] <= s_lk_tuser;
    for (int i = 1; i < LK_ENTRY_CYCLES; i++) user_q[i] <= user_q[i-1];
  end

  a_entry :
  assert property (@(posedge clk) disable iff (!rst_n)
      ss_slot_side[SD_LK] == accept_q[LK_ENTRY_CYCLES-1])
  else $error("slot entry does not follow lookup accept by %0d cycles", LK_ENTRY_CYCLES);

  a_entry_fields :
  assert property (@(posedge clk) disable iff (!rst_n)
      accept_q[LK_ENTRY_CYCLES-1] |->
      ss_slot_side[SD_PROF+:PROF_W] == user_q[LK_ENTRY_CYCLES-1][LK_USER_PROF_LSB+:PROF_W] &&
      ss_slot_side[SD_LEN+:LEN_W] == user_q[LK_ENTRY_CYCLES-1][LK_USER_LEN_LSB+:LEN_W])
  else $error("lookup reached slot entry with another profile or length");

  initial begin
    a_entry_bound :
    assert (LK_ENTRY_CYCLES <= LK_ENTRY_MAX)
    else $error("entry latency %0d above %0d", LK_ENTRY_CYCLES, LK_ENTRY_MAX);
  end

endmodule
