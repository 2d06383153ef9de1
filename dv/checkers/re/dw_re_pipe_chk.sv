// ============================================================================
// dw_re_pipe_chk.sv: range encoder latency and pass-through checks
// ============================================================================

module dw_re_pipe_chk (
    clk,
    rst_n,
    kb_valid,
    kb_key,
    kb_wide,
    kb_prof,
    kb_len,
    kb_l4v,
    re_valid,
    re_key,
    re_wide,
    re_prof,
    re_len
);

  `include "dw_acl_defs.vh"

  input logic clk;
  input logic rst_n;
  input logic kb_valid;
  input logic [KEY_WIDE_W-1:0] kb_key;
  input logic kb_wide;
  input logic [PROF_W-1:0] kb_prof;
  input logic [LEN_W-1:0] kb_len;
  input logic kb_l4v;
  input logic re_valid;
  input logic [KEY_WIDE_W-1:0] re_key;
  input logic re_wide;
  input logic [PROF_W-1:0] re_prof;
  input logic [LEN_W-1:0] re_len;

  logic [KEY_WIDE_W-1:0] range_field;

  assign range_field = re_wide ? {{KEY_RANGE_W{1'b1}}, {K6_RANGE_LSB{1'b0}}} :
      {{(KEY_WIDE_W - KEY_NARROW_W) {1'b0}}, {KEY_RANGE_W{1'b1}}, {K4_RANGE_LSB{1'b0}}};

  a_latency :
  assert property (@(posedge clk) disable iff (!rst_n) kb_valid |-> ##RE_CYCLES re_valid)
  else $error("kb_valid not on re_valid %0d cycles later", RE_CYCLES);

  a_no_extra :
  assert property (@(posedge clk) disable iff (!rst_n) !kb_valid |-> ##RE_CYCLES !re_valid)
  else $error("re_valid without kb_valid");

  a_fields :
  assert property (@(posedge clk) disable iff (!rst_n) kb_valid |-> ##RE_CYCLES re_prof == $past(
      kb_prof, RE_CYCLES
  ) && re_len == $past(
      kb_len, RE_CYCLES
  ) && re_wide == $past(
      kb_wide, RE_CYCLES
  ) && (re_key & ~range_field) == $past(
      kb_key, RE_CYCLES
  ))
  else $error("key or fields changed outside the range field");

  a_no_l4 :
  assert property (@(posedge clk) disable iff (!rst_n)
      kb_valid && !kb_l4v |-> ##RE_CYCLES (re_key & range_field) == '0)
  else $error("range hit without the L4 flag");

endmodule
