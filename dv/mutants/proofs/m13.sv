// ============================================================================
// m13.sv: token generator against mutant 13 inside the update engine
// ============================================================================

module m13 (
    `include "ue_ports.svh"
);

  `include "dw_acl_defs.vh"
  `include "dw_ue_defs.vh"

  `include "ue_gold.svh"

  // Mutant token generator on the gold engine's own token inputs
  wire mutant_idle;
  wire mutant_free;
  wire [4:0] mutant_ntok;
  wire mutant_valid;
  wire [TOK_W-1:0] mutant_data;

  dw_ue_tok u_mutant (
      .clk          (clk),
      .rst_n        (rst_n),
      .tk_start     (u_gold.tk_start),
      .tk_prog      (u_gold.tk_prog),
      .tk_row       (u_gold.tk_row),
      .tk_slot      (u_gold.tk_slot),
      .tk_wide      (u_gold.tk_wide),
      .tk_old_row   (u_gold.tk_old_row),
      .tk_old_slot  (u_gold.tk_old_slot),
      .tk_act       (u_gold.tk_act),
      .tk_rid       (u_gold.tk_rid),
      .tk_rowen     (u_gold.tk_rowen),
      .tk_new_value (u_gold.tk_new_value),
      .tk_new_mask  (u_gold.tk_new_mask),
      .tk_old_state (u_gold.tk_old_state),
      .tk_old_value (u_gold.tk_old_value),
      .tk_old_mask  (u_gold.tk_old_mask),
      .tk_bind_pair (u_gold.tk_bind_pair),
      .tk_bind_bound(u_gold.tk_bind_bound),
      .tk_bind_prof (u_gold.tk_bind_prof),
      .tk_bind_wide (u_gold.tk_bind_wide),
      .tk_idle      (mutant_idle),
      .tk_free      (mutant_free),
      .tk_ntok      (mutant_ntok),
      .ue_tok_valid (mutant_valid),
      .ue_tok_ready (ue_tok_ready),
      .ue_tok_data  (mutant_data)
  );

  // Reset first, from one power-up state
  reg first = 1'b1;

  always @(posedge clk) first <= 1'b0;

  always @(*) begin
    if (first) begin
      assume (!rst_n);
      assume (u_mutant.tk_row_q == u_gold.u_tok.tk_row_q);
      assume (u_mutant.tk_slot_q == u_gold.u_tok.tk_slot_q);
      assume (u_mutant.tk_wide_q == u_gold.u_tok.tk_wide_q);
      assume (u_mutant.tk_old_row_q == u_gold.u_tok.tk_old_row_q);
      assume (u_mutant.tk_old_slot_q == u_gold.u_tok.tk_old_slot_q);
      assume (u_mutant.tk_act_q == u_gold.u_tok.tk_act_q);
      assume (u_mutant.tk_rid_q == u_gold.u_tok.tk_rid_q);
      assume (u_mutant.tk_rowen_q == u_gold.u_tok.tk_rowen_q);
      assume (u_mutant.tk_new_value_q == u_gold.u_tok.tk_new_value_q);
      assume (u_mutant.tk_new_mask_q == u_gold.u_tok.tk_new_mask_q);
      assume (u_mutant.tk_old_live_q == u_gold.u_tok.tk_old_live_q);
      assume (u_mutant.tk_old_value_q == u_gold.u_tok.tk_old_value_q);
      assume (u_mutant.tk_old_mask_q == u_gold.u_tok.tk_old_mask_q);
      assume (u_mutant.tk_bind_pair_q == u_gold.u_tok.tk_bind_pair_q);
      assume (u_mutant.tk_bind_bound_q == u_gold.u_tok.tk_bind_bound_q);
      assume (u_mutant.tk_bind_prof_q == u_gold.u_tok.tk_bind_prof_q);
      assume (u_mutant.tk_bind_wide_q == u_gold.u_tok.tk_bind_wide_q);
    end
  end

  // Every output of the token generator, every cycle
  always @(*) begin
    assert (mutant_idle == u_gold.tk_idle);
    assert (mutant_free == u_gold.tk_free);
    assert (mutant_ntok == u_gold.tk_ntok);
    assert (mutant_valid == u_gold.ue_tok_valid);
    assert (mutant_data == u_gold.ue_tok_data);
  end

  // Induction lemmas
  always @(*) begin
    if (!first) begin
      assert (u_gold.u_exec.ex_prog_q <= PRG_BIND);
      assert (!u_gold.u_tok.tk_active_q || (u_gold.u_tok.tk_prog_q != PRG_NONE &&
                                            u_gold.u_tok.tk_prog_q <= PRG_ERASE));
      assert (u_mutant.tk_active_q == u_gold.u_tok.tk_active_q);
      assert (u_mutant.tk_prog_q == u_gold.u_tok.tk_prog_q);
      assert (u_mutant.tk_step_q == u_gold.u_tok.tk_step_q);
      assert (u_mutant.tk_verify_q == u_gold.u_tok.tk_verify_q);
      assert (u_mutant.tk_row_q == u_gold.u_tok.tk_row_q);
      assert (u_mutant.tk_slot_q == u_gold.u_tok.tk_slot_q);
      assert (u_mutant.tk_wide_q == u_gold.u_tok.tk_wide_q);
      assert (u_mutant.tk_old_row_q == u_gold.u_tok.tk_old_row_q);
      assert (u_mutant.tk_old_slot_q == u_gold.u_tok.tk_old_slot_q);
      assert (u_mutant.tk_act_q == u_gold.u_tok.tk_act_q);
      assert (u_mutant.tk_rid_q == u_gold.u_tok.tk_rid_q);
      assert (u_mutant.tk_rowen_q == u_gold.u_tok.tk_rowen_q);
      assert (u_mutant.tk_new_value_q == u_gold.u_tok.tk_new_value_q);
      assert (u_mutant.tk_new_mask_q == u_gold.u_tok.tk_new_mask_q);
      assert (u_mutant.tk_old_live_q == u_gold.u_tok.tk_old_live_q);
      assert (u_mutant.tk_old_value_q == u_gold.u_tok.tk_old_value_q);
      assert (u_mutant.tk_old_mask_q == u_gold.u_tok.tk_old_mask_q);
      assert (u_mutant.tk_bind_pair_q == u_gold.u_tok.tk_bind_pair_q);
      assert (u_mutant.tk_bind_bound_q == u_gold.u_tok.tk_bind_bound_q);
      assert (u_mutant.tk_bind_prof_q == u_gold.u_tok.tk_bind_prof_q);
      assert (u_mutant.tk_bind_wide_q == u_gold.u_tok.tk_bind_wide_q);
    end
  end

endmodule

// verilog_format: off
config m13_config;
  design work.m13;
  default liblist work;
  instance m13.u_mutant use mutant.dw_ue_tok;
endconfig
// verilog_format: on
