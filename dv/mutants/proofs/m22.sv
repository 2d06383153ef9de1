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
    sr_tok_bub_data,
    kb_accept,
    ue_bind_lost,
    rg_bind_inj_ss,
    rg_inj_addr,
    rg_inj_bit0,
    rg_inj_bit1,
    rg_inj_two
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
  input wire kb_accept;
  input wire [PAIRS-1:0] ue_bind_lost;
  input wire rg_bind_inj_ss;
  input wire [LOG_ADDR_W-1:0] rg_inj_addr;
  input wire [15:0] rg_inj_bit0;
  input wire [15:0] rg_inj_bit1;
  input wire rg_inj_two;

  // Outputs of both copies, gold first
  wire ss_lk_ready_copy[0:1];
  wire ue_tok_ready_copy[0:1];
  wire sr_tok_pri_ready_copy[0:1];
  wire sr_tok_bub_ready_copy[0:1];
  wire [ROWS*KEY_BITS-1:0] ss_slot_row_key_copy[0:1];
  wire [TOK_W-1:0] ss_slot_tok_copy[0:1];
  wire [SIDE_W-1:0] ss_slot_side_copy[0:1];
  wire ss_forced_bubble_copy[0:1];
  wire ss_bind_bad_copy[0:1];
  wire ss_bind_err_valid_copy[0:1];
  wire ss_bind_err_ded_copy[0:1];
  wire [LOG_SYN_W-1:0] ss_bind_err_syndrome_copy[0:1];
  wire [LOG_ADDR_W-1:0] ss_bind_err_addr_copy[0:1];
  wire [PAIRS-1:0] ss_bind_lost_copy[0:1];
  wire ss_bind_pick_copy[0:1];
  wire [PAIRS*BIND_W-1:0] ss_bind_copy_copy[0:1];
  wire [PAIRS-1:0] ss_bind_copy_ok_copy[0:1];
  wire [PAIRS-1:0] ss_bind_written_copy[0:1];

  gold u_gold (
      .clk                 (clk),
      .rst_n               (rst_n),
      .acl_init_done       (acl_init_done),
      .ro_credit_ok        (ro_credit_ok),
      .ss_lk_ready         (ss_lk_ready_copy[0]),
      .re_valid            (re_valid),
      .re_key              (re_key),
      .re_wide             (re_wide),
      .re_prof             (re_prof),
      .re_len              (re_len),
      .ue_tok_valid        (ue_tok_valid),
      .ue_tok_ready        (ue_tok_ready_copy[0]),
      .ue_tok_data         (ue_tok_data),
      .sr_tok_pri_valid    (sr_tok_pri_valid),
      .sr_tok_pri_ready    (sr_tok_pri_ready_copy[0]),
      .sr_tok_pri_data     (sr_tok_pri_data),
      .sr_tok_bub_valid    (sr_tok_bub_valid),
      .sr_tok_bub_ready    (sr_tok_bub_ready_copy[0]),
      .sr_tok_bub_data     (sr_tok_bub_data),
      .ss_slot_row_key     (ss_slot_row_key_copy[0]),
      .ss_slot_tok         (ss_slot_tok_copy[0]),
      .ss_slot_side        (ss_slot_side_copy[0]),
      .ss_forced_bubble    (ss_forced_bubble_copy[0]),
      .ss_bind_bad         (ss_bind_bad_copy[0]),
      .ss_bind_err_valid   (ss_bind_err_valid_copy[0]),
      .ss_bind_err_ded     (ss_bind_err_ded_copy[0]),
      .ss_bind_err_syndrome(ss_bind_err_syndrome_copy[0]),
      .ss_bind_err_addr    (ss_bind_err_addr_copy[0]),
      .ss_bind_lost        (ss_bind_lost_copy[0]),
      .kb_accept           (kb_accept),
      .ue_bind_lost        (ue_bind_lost),
      .rg_bind_inj_ss      (rg_bind_inj_ss),
      .rg_inj_addr         (rg_inj_addr),
      .rg_inj_bit0         (rg_inj_bit0),
      .rg_inj_bit1         (rg_inj_bit1),
      .rg_inj_two          (rg_inj_two),
      .ss_bind_pick        (ss_bind_pick_copy[0]),
      .ss_bind_copy        (ss_bind_copy_copy[0]),
      .ss_bind_copy_ok     (ss_bind_copy_ok_copy[0]),
      .ss_bind_written     (ss_bind_written_copy[0])
  );

  mutant u_mutant (
      .clk                 (clk),
      .rst_n               (rst_n),
      .acl_init_done       (acl_init_done),
      .ro_credit_ok        (ro_credit_ok),
      .ss_lk_ready         (ss_lk_ready_copy[1]),
      .re_valid            (re_valid),
      .re_key              (re_key),
      .re_wide             (re_wide),
      .re_prof             (re_prof),
      .re_len              (re_len),
      .ue_tok_valid        (ue_tok_valid),
      .ue_tok_ready        (ue_tok_ready_copy[1]),
      .ue_tok_data         (ue_tok_data),
      .sr_tok_pri_valid    (sr_tok_pri_valid),
      .sr_tok_pri_ready    (sr_tok_pri_ready_copy[1]),
      .sr_tok_pri_data     (sr_tok_pri_data),
      .sr_tok_bub_valid    (sr_tok_bub_valid),
      .sr_tok_bub_ready    (sr_tok_bub_ready_copy[1]),
      .sr_tok_bub_data     (sr_tok_bub_data),
      .ss_slot_row_key     (ss_slot_row_key_copy[1]),
      .ss_slot_tok         (ss_slot_tok_copy[1]),
      .ss_slot_side        (ss_slot_side_copy[1]),
      .ss_forced_bubble    (ss_forced_bubble_copy[1]),
      .ss_bind_bad         (ss_bind_bad_copy[1]),
      .ss_bind_err_valid   (ss_bind_err_valid_copy[1]),
      .ss_bind_err_ded     (ss_bind_err_ded_copy[1]),
      .ss_bind_err_syndrome(ss_bind_err_syndrome_copy[1]),
      .ss_bind_err_addr    (ss_bind_err_addr_copy[1]),
      .ss_bind_lost        (ss_bind_lost_copy[1]),
      .kb_accept           (kb_accept),
      .ue_bind_lost        (ue_bind_lost),
      .rg_bind_inj_ss      (rg_bind_inj_ss),
      .rg_inj_addr         (rg_inj_addr),
      .rg_inj_bit0         (rg_inj_bit0),
      .rg_inj_bit1         (rg_inj_bit1),
      .rg_inj_two          (rg_inj_two),
      .ss_bind_pick        (ss_bind_pick_copy[1]),
      .ss_bind_copy        (ss_bind_copy_copy[1]),
      .ss_bind_copy_ok     (ss_bind_copy_ok_copy[1]),
      .ss_bind_written     (ss_bind_written_copy[1])
  );

  // Reset first
  initial assume (!rst_n);

  // Every output, every cycle
  always @(*) begin
    assert (ss_lk_ready_copy[0] == ss_lk_ready_copy[1]);
    assert (ue_tok_ready_copy[0] == ue_tok_ready_copy[1]);
    assert (sr_tok_pri_ready_copy[0] == sr_tok_pri_ready_copy[1]);
    assert (sr_tok_bub_ready_copy[0] == sr_tok_bub_ready_copy[1]);
    assert (ss_slot_row_key_copy[0] == ss_slot_row_key_copy[1]);
    assert (ss_slot_tok_copy[0] == ss_slot_tok_copy[1]);
    assert (ss_slot_side_copy[0] == ss_slot_side_copy[1]);
    assert (ss_forced_bubble_copy[0] == ss_forced_bubble_copy[1]);
    assert (ss_bind_bad_copy[0] == ss_bind_bad_copy[1]);
    assert (ss_bind_err_valid_copy[0] == ss_bind_err_valid_copy[1]);
    assert (ss_bind_err_ded_copy[0] == ss_bind_err_ded_copy[1]);
    assert (ss_bind_err_syndrome_copy[0] == ss_bind_err_syndrome_copy[1]);
    assert (ss_bind_err_addr_copy[0] == ss_bind_err_addr_copy[1]);
    assert (ss_bind_lost_copy[0] == ss_bind_lost_copy[1]);
    assert (ss_bind_pick_copy[0] == ss_bind_pick_copy[1]);
    assert (ss_bind_copy_copy[0] == ss_bind_copy_copy[1]);
    assert (ss_bind_copy_ok_copy[0] == ss_bind_copy_ok_copy[1]);
    assert (ss_bind_written_copy[0] == ss_bind_written_copy[1]);
  end

endmodule
