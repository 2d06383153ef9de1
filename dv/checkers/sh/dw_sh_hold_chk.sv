// ============================================================================
// dw_sh_hold_chk.sv: placement hold checks
// ============================================================================

module dw_sh_hold_chk (
    input logic clk,
    input logic rst_n,
    input logic hold_busy,
    input logic engine_map_answer,
    input logic engine_index_load,
    input logic answer,
    input logic open_words
);

  a_one_map_read :
  assert property (@(posedge clk) disable iff (!rst_n) engine_map_answer |-> !hold_busy)
  else $error("engine map read or hold request while an earlier answer is held");

  a_no_load_while_held :
  assert property (@(posedge clk) disable iff (!rst_n) engine_index_load |-> !hold_busy)
  else $error("engine index row load while its map answer is held");

  a_answer_whole :
  assert property (@(posedge clk) disable iff (!rst_n) answer |-> $past(!open_words))
  else $error("map answer or hold end with a placement word under rebuild");

  c_held :
  cover property (@(posedge clk) disable iff (!rst_n) hold_busy && open_words);

endmodule
