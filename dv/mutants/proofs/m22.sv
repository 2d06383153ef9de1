// ============================================================================
// m22.sv: slot scheduler against mutant 22 from reset
// ============================================================================

module m22 (
    clk,
    rst_n,
    acl_init_done,
    ro_credit_ok,
    re_valid,
    re_key,
    re_wide,
    re_prof,
    re_len,
    ue_tok_valid,
    ue_tok_data,
    sr_tok_pri_valid,
    sr_tok_pri_data,
    sr_tok_bub_valid,
    sr_tok_bub_data
);

  `include "dw_acl_defs.vh"

  input wire clk;
  input wire rst_n;
  input wire acl_init_done;
  input wire ro_credit_ok;
  input wire re_valid;
  input wire [KEY_WIDE_W-1:0] re_key;
  input wire re_wide;
  input wire [PROF_W-1:0] re_prof;
  input wire [LEN_W-1:0] re_len;
  input wire ue_tok_valid;
  input wire [TOK_W-1:0] ue_tok_data;
  input wire sr_tok_pri_valid;
  input wire [TOK_W-1:0] sr_tok_pri_data;
  input wire sr_tok_bub_valid;
  input wire [TOK_W-1:0] sr_tok_bub_data;

  // Outputs of both copies, gold first
  wire [1:0] lk_ready;
  wire [1:0] ue_ready;
  wire [1:0] pri_ready;
  wire [1:0] bub_ready;
  wire [ROWS*KEY_BITS-1:0] row_key[0:1];
  wire [TOK_W-1:0] slot_tok[0:1];
  wire [SIDE_W-1:0] slot_side[0:1];
  wire [1:0] forced_bubble;

  gold u_gold (
      .clk             (clk),
      .rst_n           (rst_n),
      .acl_init_done   (acl_init_done),
      .ro_credit_ok    (ro_credit_ok),
      .ss_lk_ready     (lk_ready[0]),
      .re_valid        (re_valid),
      .re_key          (re_key),
      .re_wide         (re_wide),
      .re_prof         (re_prof),
      .re_len          (re_len),
      .ue_tok_valid    (ue_tok_valid),
      .ue_tok_ready    (ue_ready[0]),
      .ue_tok_data     (ue_tok_data),
      .sr_tok_pri_valid(sr_tok_pri_valid),
      .sr_tok_pri_ready(pri_ready[0]),
      .sr_tok_pri_data (sr_tok_pri_data),
      .sr_tok_bub_valid(sr_tok_bub_valid),
      .sr_tok_bub_ready(bub_ready[0]),
      .sr_tok_bub_data (sr_tok_bub_data),
      .ss_slot_row_key (row_key[0]),
      .ss_slot_tok     (slot_tok[0]),
      .ss_slot_side    (slot_side[0]),
      .ss_forced_bubble(forced_bubble[0])
  );

  mutant u_mutant (
      .clk             (clk),
      .rst_n           (rst_n),
      .acl_init_done   (acl_init_done),
      .ro_credit_ok    (ro_credit_ok),
      .ss_lk_ready     (lk_ready[1]),
      .re_valid        (re_valid),
      .re_key          (re_key),
      .re_wide         (re_wide),
      .re_prof         (re_prof),
      .re_len          (re_len),
      .ue_tok_valid    (ue_tok_valid),
      .ue_tok_ready    (ue_ready[1]),
      .ue_tok_data     (ue_tok_data),
      .sr_tok_pri_valid(sr_tok_pri_valid),
      .sr_tok_pri_ready(pri_ready[1]),
      .sr_tok_pri_data (sr_tok_pri_data),
      .sr_tok_bub_valid(sr_tok_bub_valid),
      .sr_tok_bub_ready(bub_ready[1]),
      .sr_tok_bub_data (sr_tok_bub_data),
      .ss_slot_row_key (row_key[1]),
      .ss_slot_tok     (slot_tok[1]),
      .ss_slot_side    (slot_side[1]),
      .ss_forced_bubble(forced_bubble[1])
  );

  // Reset first
  initial assume (!rst_n);

  // Every output, every cycle, because the array reads the row keys in
  // every slot
  always @(*) begin
    assert (lk_ready[0] == lk_ready[1]);
    assert (ue_ready[0] == ue_ready[1]);
    assert (pri_ready[0] == pri_ready[1]);
    assert (bub_ready[0] == bub_ready[1]);
    assert (row_key[0] == row_key[1]);
    assert (slot_tok[0] == slot_tok[1]);
    assert (slot_side[0] == slot_side[1]);
    assert (forced_bubble[0] == forced_bubble[1]);
  end

endmodule
