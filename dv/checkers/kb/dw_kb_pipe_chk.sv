// ============================================================================
// dw_kb_pipe_chk.sv: key builder handshake and latency checks
// ============================================================================

module dw_kb_pipe_chk (
    clk,
    rst_n,
    s_lk_tvalid,
    s_lk_tuser,
    ss_lk_ready,
    kb_accept,
    kb_valid,
    kb_key,
    kb_wide,
    kb_prof,
    kb_len
);

  `include "dw_acl_defs.vh"

  input logic clk;
  input logic rst_n;
  input logic s_lk_tvalid;
  input logic [LK_USER_W-1:0] s_lk_tuser;
  input logic ss_lk_ready;
  input logic kb_accept;
  input logic kb_valid;
  input logic [KEY_WIDE_W-1:0] kb_key;
  input logic kb_wide;
  input logic [PROF_W-1:0] kb_prof;
  input logic [LEN_W-1:0] kb_len;

  a_accept :
  assert property (@(posedge clk) kb_accept == (s_lk_tvalid && ss_lk_ready))
  else $error("kb_accept is not the lookup handshake");

  a_latency :
  assert property (@(posedge clk) disable iff (!rst_n) kb_accept |-> ##KB_CYCLES kb_valid)
  else $error("accepted lookup not on kb_valid %0d cycles later", KB_CYCLES);

  a_no_extra :
  assert property (@(posedge clk) disable iff (!rst_n) !kb_accept |-> ##KB_CYCLES !kb_valid)
  else $error("kb_valid without an accepted lookup");

  a_fields :
  assert property (@(posedge clk) disable iff (!rst_n) kb_accept |-> ##KB_CYCLES kb_prof == $past(
      s_lk_tuser[LK_USER_PROF_LSB+:PROF_W], KB_CYCLES
  ) && kb_len == $past(
      s_lk_tuser[LK_USER_LEN_LSB+:LEN_W], KB_CYCLES
  ))
  else $error("profile or length changed in the key builder");

  a_narrow_top :
  assert property (@(posedge clk) disable iff (!rst_n)
      kb_valid && !kb_wide |-> kb_key[KEY_WIDE_W-1:KEY_NARROW_W] == '0)
  else $error("narrow key with bits set above bit %0d", KEY_NARROW_W - 1);

  a_range_clear :
  assert property (@(posedge clk) disable iff (!rst_n)
      kb_valid |-> kb_wide ? kb_key[K6_RANGE_LSB+:KEY_RANGE_W] == '0 :
      kb_key[K4_RANGE_LSB+:KEY_RANGE_W] == '0)
  else $error("range field set before the range encoder");

endmodule
