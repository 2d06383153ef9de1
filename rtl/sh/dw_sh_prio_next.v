// ============================================================================
// dw_sh_prio_next.v: next value of one priority index entry
// ============================================================================

module dw_sh_prio_next (
    pn_wr_hit,
    pn_wr_word,
    pn_fx_hit,
    pn_fx_word,
    pn_inj_hit,
    pn_inj_flip,
    pn_word,
    pn_next
);

  `include "dw_acl_defs.vh"

  localparam integer PI_W = PRIO_W + PI_CHK_W;

  input wire pn_wr_hit;
  input wire [PI_W-1:0] pn_wr_word;
  input wire pn_fx_hit;
  input wire [PI_W-1:0] pn_fx_word;
  input wire pn_inj_hit;
  input wire [PI_W-1:0] pn_inj_flip;
  input wire [PI_W-1:0] pn_word;
  output wire [PI_W-1:0] pn_next;

  // The engine's write wins over a rebuild or write-back of the same entry,
  // and an injection flips the bits after either
  wire [PI_W-1:0] pn_kept;
  wire [PI_W-1:0] pn_flip;

  assign pn_kept = pn_wr_hit ? pn_wr_word : (pn_fx_hit ? pn_fx_word : pn_word);
  assign pn_flip = pn_inj_hit ? pn_inj_flip : {PI_W{1'b0}};
  assign pn_next = pn_kept ^ pn_flip;

endmodule
