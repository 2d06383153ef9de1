// ============================================================================
// dw_sh_prio_pick.v: one priority index word out of several
// ============================================================================

module dw_sh_prio_pick (
    pk_words,
    pk_sel,
    pk_word
);

  parameter integer WAYS = 16;
  parameter integer SEL_W = 4;
  parameter integer WORD_W = 22;

  input wire [WAYS*WORD_W-1:0] pk_words;
  input wire [SEL_W-1:0] pk_sel;
  output wire [WORD_W-1:0] pk_word;

  assign pk_word = pk_words[pk_sel*WORD_W+:WORD_W];

endmodule
