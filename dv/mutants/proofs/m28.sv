// ============================================================================
// m28.sv: placement against mutant 28 inside the update engine
// ============================================================================

module m28 (
    `include "ue_ports.svh"
);

  `include "dw_acl_defs.vh"
  `include "dw_ue_defs.vh"

  // Engine sizes, as in dw_ue
  localparam integer BEAT_W = 192;
  localparam integer DATA_BEATS = 4;
  localparam integer NTOK_W = 5;

  `include "ue_gold.svh"

  // Mutant copy on the gold engine's own nets
  wire mutant_pl_done;
  wire [1:0] mutant_pl_status;
  wire [ROW_W-1:0] mutant_pl_row;
  wire [SLOT_W-1:0] mutant_pl_slot;
  wire mutant_pl_down_ok;
  wire [ROW_W-1:0] mutant_pl_down_row;
  wire [SLOT_W-1:0] mutant_pl_down_slot;
  wire [POS_W-1:0] mutant_pl_down_moves;
  wire mutant_pl_up_ok;
  wire [ROW_W-1:0] mutant_pl_up_row;
  wire [SLOT_W-1:0] mutant_pl_up_slot;
  wire [POS_W-1:0] mutant_pl_up_moves;
  wire mutant_pl_err;
  wire mutant_pl_lost;
  wire mutant_ue_sh_pi_ld_en;
  wire [ROW_W-1:0] mutant_ue_sh_pi_ld_row;
  wire mutant_ue_sh_pb_wr_en;
  wire [ROW_W-1:0] mutant_ue_sh_pb_wr_row;
  wire [PRIO_W-1:0] mutant_ue_sh_pb_wr_high;
  wire [PRIO_W-1:0] mutant_ue_sh_pb_wr_low;
  wire mutant_ue_sh_pb_wr_unk;

  dw_ue_place u_mutant (
      .clk             (clk),
      .rst_n           (rst_n),
      .pl_start        (u_gold.pl_start),
      .pl_bounds       (u_gold.pl_bounds),
      .pl_prio         (u_gold.pl_prio),
      .pl_rows         (u_gold.pl_rows),
      .pl_excl_en      (u_gold.pl_excl_en),
      .pl_excl_row     (u_gold.pl_excl_row),
      .pl_excl_slot    (u_gold.pl_excl_slot),
      .pl_bnd_row      (u_gold.pl_bnd_row),
      .pl_done         (mutant_pl_done),
      .pl_status       (mutant_pl_status),
      .pl_row          (mutant_pl_row),
      .pl_slot         (mutant_pl_slot),
      .pl_down_ok      (mutant_pl_down_ok),
      .pl_down_row     (mutant_pl_down_row),
      .pl_down_slot    (mutant_pl_down_slot),
      .pl_down_moves   (mutant_pl_down_moves),
      .pl_up_ok        (mutant_pl_up_ok),
      .pl_up_row       (mutant_pl_up_row),
      .pl_up_slot      (mutant_pl_up_slot),
      .pl_up_moves     (mutant_pl_up_moves),
      .pl_err          (mutant_pl_err),
      .pl_lost         (mutant_pl_lost),
      .sh_occ_bits     (u_gold.sh_occ_bits),
      .sh_pb_high      (u_gold.sh_pb_high),
      .sh_pb_low       (u_gold.sh_pb_low),
      .sh_pi_row_prio  (u_gold.sh_pi_row_prio),
      .sh_pi_row_err   (u_gold.sh_pi_row_err),
      .sh_pi_row_ded   (u_gold.sh_pi_row_ded),
      .sh_pb_err       (u_gold.sh_pb_err),
      .sh_pb_ded       (u_gold.sh_pb_ded),
      .pl_occ_row_err  (u_gold.ue_occ_row_err),
      .pl_occ_row_ded  (u_gold.ue_occ_row_ded),
      .ue_sh_pi_ld_en  (mutant_ue_sh_pi_ld_en),
      .ue_sh_pi_ld_row (mutant_ue_sh_pi_ld_row),
      .ue_sh_pb_wr_en  (mutant_ue_sh_pb_wr_en),
      .ue_sh_pb_wr_row (mutant_ue_sh_pb_wr_row),
      .ue_sh_pb_wr_high(mutant_ue_sh_pb_wr_high),
      .ue_sh_pb_wr_low (mutant_ue_sh_pb_wr_low),
      .ue_sh_pb_wr_unk (mutant_ue_sh_pb_wr_unk)
  );

  // Reset first
  reg first = 1'b1;

  always @(posedge clk) first <= 1'b0;

  always @(*) if (first) assume (!rst_n);

  // Set by the first load of pl_excl_slot_q after reset
  reg loaded = 1'b0;

  always @(posedge clk) begin
    if (!rst_n) loaded <= 1'b0;
    else if (u_gold.u_place.pl_state_q == u_gold.u_place.ST_IDLE && u_gold.pl_start) loaded <= 1'b1;
  end

  // Outputs, data only where the receiving unit samples it
  always @(*) begin
    assert (mutant_pl_done == u_gold.pl_done);
    if (u_gold.pl_done) assert (mutant_pl_status == u_gold.pl_status);
    if (u_gold.pl_done) assert (mutant_pl_row == u_gold.pl_row);
    if (u_gold.pl_done) assert (mutant_pl_slot == u_gold.pl_slot);
    if (u_gold.pl_done) assert (mutant_pl_err == u_gold.pl_err);
    if (u_gold.pl_done) assert (mutant_pl_lost == u_gold.pl_lost);
    if (u_gold.pl_start) assert (mutant_pl_down_ok == u_gold.pl_down_ok);
    if (u_gold.pl_start) assert (mutant_pl_down_row == u_gold.pl_down_row);
    if (u_gold.pl_start) assert (mutant_pl_down_slot == u_gold.pl_down_slot);
    if (u_gold.pl_start) assert (mutant_pl_down_moves == u_gold.pl_down_moves);
    if (u_gold.pl_start) assert (mutant_pl_up_ok == u_gold.pl_up_ok);
    if (u_gold.pl_start) assert (mutant_pl_up_row == u_gold.pl_up_row);
    if (u_gold.pl_start) assert (mutant_pl_up_slot == u_gold.pl_up_slot);
    if (u_gold.pl_start) assert (mutant_pl_up_moves == u_gold.pl_up_moves);
    assert (mutant_ue_sh_pi_ld_en == u_gold.ue_sh_pi_ld_en);
    if (u_gold.ue_sh_pi_ld_en) assert (mutant_ue_sh_pi_ld_row == u_gold.ue_sh_pi_ld_row);
    assert (mutant_ue_sh_pb_wr_en == u_gold.ue_sh_pb_wr_en);
    if (u_gold.ue_sh_pb_wr_en) assert (mutant_ue_sh_pb_wr_row == u_gold.ue_sh_pb_wr_row);
    if (u_gold.ue_sh_pb_wr_en) assert (mutant_ue_sh_pb_wr_high == u_gold.ue_sh_pb_wr_high);
    if (u_gold.ue_sh_pb_wr_en) assert (mutant_ue_sh_pb_wr_low == u_gold.ue_sh_pb_wr_low);
    if (u_gold.ue_sh_pb_wr_en) assert (mutant_ue_sh_pb_wr_unk == u_gold.ue_sh_pb_wr_unk);
  end

  // Induction lemmas. Only pl_excl_slot_q may differ, and only before its first load.
  always @(*) begin
    if (!first) begin
      assert (u_mutant.pl_state_q == u_gold.u_place.pl_state_q);
      assert (u_mutant.pl_prio_q == u_gold.u_place.pl_prio_q);
      assert (u_mutant.pl_rows_q == u_gold.u_place.pl_rows_q);
      assert (u_mutant.pl_excl_en_q == u_gold.u_place.pl_excl_en_q);
      assert (u_mutant.pl_excl_row_q == u_gold.u_place.pl_excl_row_q);
      assert ((u_mutant.pl_excl_slot_q == u_gold.u_place.pl_excl_slot_q) || (!rst_n || (!loaded && u_gold.u_place.pl_state_q == u_gold.u_place.ST_IDLE)));
      assert (u_mutant.pl_bnd_row_q == u_gold.u_place.pl_bnd_row_q);
      assert (u_mutant.pl_bnd_mode_q == u_gold.u_place.pl_bnd_mode_q);
      assert (u_mutant.pl_err == u_gold.u_place.pl_err);
      assert (u_mutant.pl_lost == u_gold.u_place.pl_lost);
      assert (u_mutant.pl_unk_q == u_gold.u_place.pl_unk_q);
      assert (u_mutant.pl_occ_q == u_gold.u_place.pl_occ_q);
      assert (u_mutant.pl_occ_b_q == u_gold.u_place.pl_occ_b_q);
      assert (u_mutant.pl_gt_q == u_gold.u_place.pl_gt_q);
      assert (u_mutant.pl_lt_q == u_gold.u_place.pl_lt_q);
      assert (u_mutant.pl_gx_q == u_gold.u_place.pl_gx_q);
      assert (u_mutant.pl_lx_q == u_gold.u_place.pl_lx_q);
      assert (u_mutant.pl_has_a_q == u_gold.u_place.pl_has_a_q);
      assert (u_mutant.pl_has_b_q == u_gold.u_place.pl_has_b_q);
      assert (u_mutant.pl_free_q == u_gold.u_place.pl_free_q);
      assert (u_mutant.pl_ka_q == u_gold.u_place.pl_ka_q);
      assert (u_mutant.pl_kb_q == u_gold.u_place.pl_kb_q);
      assert (u_mutant.pl_a_slot_q == u_gold.u_place.pl_a_slot_q);
      assert (u_mutant.pl_b_slot_q == u_gold.u_place.pl_b_slot_q);
      assert (u_mutant.pl_a1_q == u_gold.u_place.pl_a1_q);
      assert (u_mutant.pl_b1_q == u_gold.u_place.pl_b1_q);
      assert (u_mutant.pl_mid1_q == u_gold.u_place.pl_mid1_q);
      assert (u_mutant.pl_piv_ok_q == u_gold.u_place.pl_piv_ok_q);
      assert (u_mutant.pl_piv_row_q == u_gold.u_place.pl_piv_row_q);
      assert (u_mutant.pl_piv_slot_q == u_gold.u_place.pl_piv_slot_q);
      assert (u_mutant.pl_d1_q == u_gold.u_place.pl_d1_q);
      assert (u_mutant.pl_u1_q == u_gold.u_place.pl_u1_q);
      assert (u_mutant.pl_done == u_gold.u_place.pl_done);
      assert (u_mutant.pl_status == u_gold.u_place.pl_status);
      assert (u_mutant.pl_row == u_gold.u_place.pl_row);
      assert (u_mutant.pl_slot == u_gold.u_place.pl_slot);
      assert (u_mutant.pl_lo_rows_q == u_gold.u_place.pl_lo_rows_q);
      assert (u_mutant.pl_hi_rows_q == u_gold.u_place.pl_hi_rows_q);
      assert (u_mutant.pl_lo_any_q == u_gold.u_place.pl_lo_any_q);
      assert (u_mutant.pl_lo_slot_q == u_gold.u_place.pl_lo_slot_q);
      assert (u_mutant.pl_hi_any_q == u_gold.u_place.pl_hi_any_q);
      assert (u_mutant.pl_hi_slot_q == u_gold.u_place.pl_hi_slot_q);
      assert (u_mutant.pl_lo_row_any_q == u_gold.u_place.pl_lo_row_any_q);
      assert (u_mutant.pl_lo_row_q == u_gold.u_place.pl_lo_row_q);
      assert (u_mutant.pl_hi_row_any_q == u_gold.u_place.pl_hi_row_any_q);
      assert (u_mutant.pl_hi_row_q == u_gold.u_place.pl_hi_row_q);
      assert (u_mutant.pl_down_ok == u_gold.u_place.pl_down_ok);
      assert (u_mutant.pl_down_row == u_gold.u_place.pl_down_row);
      assert (u_mutant.pl_down_slot == u_gold.u_place.pl_down_slot);
      assert (u_mutant.pl_down_moves == u_gold.u_place.pl_down_moves);
      assert (u_mutant.pl_up_ok == u_gold.u_place.pl_up_ok);
      assert (u_mutant.pl_up_row == u_gold.u_place.pl_up_row);
      assert (u_mutant.pl_up_slot == u_gold.u_place.pl_up_slot);
      assert (u_mutant.pl_up_moves == u_gold.u_place.pl_up_moves);
      assert (u_mutant.ue_sh_pb_wr_en == u_gold.u_place.ue_sh_pb_wr_en);
      assert (u_mutant.ue_sh_pb_wr_row == u_gold.u_place.ue_sh_pb_wr_row);
      assert (u_mutant.ue_sh_pb_wr_high == u_gold.u_place.ue_sh_pb_wr_high);
      assert (u_mutant.ue_sh_pb_wr_low == u_gold.u_place.ue_sh_pb_wr_low);
      assert (u_mutant.ue_sh_pb_wr_unk == u_gold.u_place.ue_sh_pb_wr_unk);
    end
  end

endmodule

// verilog_format: off
config m28_config;
  design work.m28;
  default liblist work;
  instance m28.u_mutant use mutant.dw_ue_place;
endconfig
// verilog_format: on
