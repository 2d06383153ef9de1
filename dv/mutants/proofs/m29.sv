// ============================================================================
// m29.sv: command sequencer against mutant 29 inside the update engine
// ============================================================================

module m29 (
    `include "ue_ports.svh"
);

  `include "dw_acl_defs.vh"
  `include "dw_ue_defs.vh"

  // Engine sizes, as in dw_ue
  localparam integer BEAT_W = 192;
  localparam integer DATA_BEATS = 4;

  `include "ue_gold.svh"

  // Mutant copy on the gold engine's own nets
  wire mutant_cm_take;
  wire [1:0] mutant_ue_sh_rec_en;
  wire [1:0] mutant_ue_sh_rec_key_we;
  wire [1:0] mutant_ue_sh_rec_meta_we;
  wire [SH_ADDR_W-1:0] mutant_ue_sh_rec_addr;
  wire [2*KEY_BITS-1:0] mutant_ue_sh_rec_value;
  wire [2*KEY_BITS-1:0] mutant_ue_sh_rec_mask;
  wire [2*SH_META_W-1:0] mutant_ue_sh_rec_meta;
  wire mutant_ue_sh_map_en;
  wire mutant_ue_sh_map_we;
  wire [RID_W-1:0] mutant_ue_sh_map_rid;
  wire [RM_DATA_W-1:0] mutant_ue_sh_map_data;
  wire mutant_ue_sh_pi_wr_en;
  wire [POS_W-1:0] mutant_ue_sh_pi_wr_pos;
  wire [PRIO_W-1:0] mutant_ue_sh_pi_wr_prio;
  wire mutant_ue_sh_occ_wr_en;
  wire [POS_W-1:0] mutant_ue_sh_occ_wr_pos;
  wire mutant_ue_sh_occ_wr_value;
  wire mutant_pl_start;
  wire mutant_ue_sh_hold_req;
  wire mutant_pl_bounds;
  wire [PRIO_W-1:0] mutant_pl_prio;
  wire [ROWS-1:0] mutant_pl_rows;
  wire mutant_pl_excl_en;
  wire [ROW_W-1:0] mutant_pl_excl_row;
  wire [SLOT_W-1:0] mutant_pl_excl_slot;
  wire [ROW_W-1:0] mutant_pl_bnd_row;
  wire mutant_tk_start;
  wire [2:0] mutant_tk_prog;
  wire [ROW_W-1:0] mutant_tk_row;
  wire [SLOT_W-1:0] mutant_tk_slot;
  wire mutant_tk_wide;
  wire [ROW_W-1:0] mutant_tk_old_row;
  wire [SLOT_W-1:0] mutant_tk_old_slot;
  wire [ACT_W-1:0] mutant_tk_act;
  wire [RID_W-1:0] mutant_tk_rid;
  wire [1:0] mutant_tk_rowen;
  wire [2*KEY_BITS-1:0] mutant_tk_new_value;
  wire [2*KEY_BITS-1:0] mutant_tk_new_mask;
  wire [3:0] mutant_tk_old_state;
  wire [2*KEY_BITS-1:0] mutant_tk_old_value;
  wire [2*KEY_BITS-1:0] mutant_tk_old_mask;
  wire [PAIR_W-1:0] mutant_tk_bind_pair;
  wire mutant_tk_bind_bound;
  wire [PROF_W-1:0] mutant_tk_bind_prof;
  wire mutant_tk_bind_wide;
  wire mutant_pd_start;
  wire [ROW_W-1:0] mutant_pd_row;
  wire [SLOT_W-1:0] mutant_pd_slot;
  wire mutant_rs_take;
  wire mutant_rs_done;
  wire mutant_rs_fail;
  wire mutant_rs_stale;
  wire [ROWS-1:0] mutant_ue_lock_ack;
  wire mutant_ue_cpl_restore;
  wire mutant_cp_load;
  wire mutant_cp_resend;
  wire mutant_cp_move;
  wire [CPL_MOVES_W-1:0] mutant_cp_moves;
  wire [CMD_OP_W-1:0] mutant_cp_op;
  wire [7:0] mutant_cp_status;
  wire [CMD_TAG_W-1:0] mutant_cp_tag;
  wire [CMD_RID_W-1:0] mutant_cp_rid;
  wire [CPL_POS_W-1:0] mutant_cp_pos;
  wire [PRIO_W-1:0] mutant_cp_prio;
  wire [PROF_W-1:0] mutant_cp_prof;
  wire mutant_cp_wide;
  wire [ACT_W-1:0] mutant_cp_act;
  wire [2:0] mutant_cp_beats;
  wire [DATA_BEATS*BEAT_W-1:0] mutant_cp_data;
  wire [15:0] mutant_cp_age;
  wire [CPL_PRED_W-1:0] mutant_cp_pred;
  wire mutant_cp_predv;
  wire [PAIRS*BIND_W-1:0] mutant_ue_bind_state;
  wire [PROFILES-1:0] mutant_ue_prof_bound;
  wire mutant_ex_busy;

  dw_ue_exec u_mutant (
      .clk                 (clk),
      .rst_n               (rst_n),
      .rg_prof_ctrl        (u_gold.rg_prof_ctrl),
      .cm_valid            (u_gold.cm_valid),
      .cm_take             (mutant_cm_take),
      .cm_header           (u_gold.cm_header),
      .cm_beats            (u_gold.cm_beats),
      .cm_data             (u_gold.cm_data),
      .cm_age              (u_gold.cm_age),
      .ue_sh_rec_en        (mutant_ue_sh_rec_en),
      .ue_sh_rec_key_we    (mutant_ue_sh_rec_key_we),
      .ue_sh_rec_meta_we   (mutant_ue_sh_rec_meta_we),
      .ue_sh_rec_addr      (mutant_ue_sh_rec_addr),
      .ue_sh_rec_value     (mutant_ue_sh_rec_value),
      .ue_sh_rec_mask      (mutant_ue_sh_rec_mask),
      .ue_sh_rec_meta      (mutant_ue_sh_rec_meta),
      .sh_rec_rd_valid     (u_gold.sh_rec_rd_valid),
      .sh_rec_rd_value     (u_gold.sh_rec_rd_value),
      .sh_rec_rd_mask      (u_gold.sh_rec_rd_mask),
      .sh_rec_rd_meta      (u_gold.sh_rec_rd_meta),
      .sh_rec_rd_ded       (u_gold.sh_rec_rd_ded),
      .ue_sh_map_en        (mutant_ue_sh_map_en),
      .ue_sh_map_we        (mutant_ue_sh_map_we),
      .ue_sh_map_rid       (mutant_ue_sh_map_rid),
      .ue_sh_map_data      (mutant_ue_sh_map_data),
      .sh_map_rd_valid     (u_gold.sh_map_rd_valid),
      .sh_map_rd_data      (u_gold.sh_map_rd_data),
      .sh_map_rd_ded       (u_gold.sh_map_rd_ded),
      .ue_sh_pi_wr_en      (mutant_ue_sh_pi_wr_en),
      .ue_sh_pi_wr_pos     (mutant_ue_sh_pi_wr_pos),
      .ue_sh_pi_wr_prio    (mutant_ue_sh_pi_wr_prio),
      .ue_sh_occ_wr_en     (mutant_ue_sh_occ_wr_en),
      .ue_sh_occ_wr_pos    (mutant_ue_sh_occ_wr_pos),
      .ue_sh_occ_wr_value  (mutant_ue_sh_occ_wr_value),
      .sh_occ_bits         (u_gold.sh_occ_bits),
      .ex_occ_row_err      (u_gold.ue_occ_row_err),
      .ex_occ_row_ded      (u_gold.ue_occ_row_ded),
      .pl_start            (mutant_pl_start),
      .pl_bounds           (mutant_pl_bounds),
      .pl_prio             (mutant_pl_prio),
      .pl_rows             (mutant_pl_rows),
      .pl_excl_en          (mutant_pl_excl_en),
      .pl_excl_row         (mutant_pl_excl_row),
      .pl_excl_slot        (mutant_pl_excl_slot),
      .pl_bnd_row          (mutant_pl_bnd_row),
      .pl_done             (u_gold.pl_done),
      .pl_status           (u_gold.pl_status),
      .pl_row              (u_gold.pl_row),
      .pl_slot             (u_gold.pl_slot),
      .pl_down_ok          (u_gold.pl_down_ok),
      .pl_down_row         (u_gold.pl_down_row),
      .pl_down_slot        (u_gold.pl_down_slot),
      .pl_down_moves       (u_gold.pl_down_moves),
      .pl_up_ok            (u_gold.pl_up_ok),
      .pl_up_row           (u_gold.pl_up_row),
      .pl_up_slot          (u_gold.pl_up_slot),
      .pl_up_moves         (u_gold.pl_up_moves),
      .pl_err              (u_gold.pl_err),
      .pl_lost             (u_gold.pl_lost),
      .ue_sh_hold_req      (mutant_ue_sh_hold_req),
      .sh_hold_done        (u_gold.sh_hold_done),
      .tk_start            (mutant_tk_start),
      .tk_prog             (mutant_tk_prog),
      .tk_row              (mutant_tk_row),
      .tk_slot             (mutant_tk_slot),
      .tk_wide             (mutant_tk_wide),
      .tk_old_row          (mutant_tk_old_row),
      .tk_old_slot         (mutant_tk_old_slot),
      .tk_act              (mutant_tk_act),
      .tk_rid              (mutant_tk_rid),
      .tk_rowen            (mutant_tk_rowen),
      .tk_new_value        (mutant_tk_new_value),
      .tk_new_mask         (mutant_tk_new_mask),
      .tk_old_state        (mutant_tk_old_state),
      .tk_old_value        (mutant_tk_old_value),
      .tk_old_mask         (mutant_tk_old_mask),
      .tk_bind_pair        (mutant_tk_bind_pair),
      .tk_bind_bound       (mutant_tk_bind_bound),
      .tk_bind_prof        (mutant_tk_bind_prof),
      .tk_bind_wide        (mutant_tk_bind_wide),
      .tk_free             (u_gold.tk_free),
      .tk_idle             (u_gold.tk_idle),
      .pd_start            (mutant_pd_start),
      .pd_row              (mutant_pd_row),
      .pd_slot             (mutant_pd_slot),
      .pd_done             (u_gold.pd_done),
      .pd_found            (u_gold.pd_found),
      .pd_found_row        (u_gold.pd_found_row),
      .pd_found_slot       (u_gold.pd_found_slot),
      .pd_err              (u_gold.pd_err),
      .rs_req              (u_gold.rs_req),
      .rs_want             (u_gold.rs_want),
      .rs_take             (mutant_rs_take),
      .rs_done             (mutant_rs_done),
      .rs_fail             (mutant_rs_fail),
      .rs_stale            (mutant_rs_stale),
      .rs_prof             (u_gold.rs_prof),
      .rs_wide             (u_gold.rs_wide),
      .rs_side             (u_gold.rs_side),
      .rs_dst_row          (u_gold.rs_dst_row),
      .rs_dst_slot         (u_gold.rs_dst_slot),
      .rs_src_row          (u_gold.rs_src_row),
      .rs_src_slot         (u_gold.rs_src_slot),
      .sr_lock_req         (u_gold.sr_lock_req),
      .ue_lock_ack         (mutant_ue_lock_ack),
      .ue_cpl_restore      (mutant_ue_cpl_restore),
      .ss_bind_lost        (u_gold.ss_bind_lost),
      .rg_bind_inj_ue      (u_gold.rg_bind_inj_ue),
      .rg_inj_addr         (u_gold.rg_inj_addr),
      .rg_inj_bit0         (u_gold.rg_inj_bit0),
      .rg_inj_bit1         (u_gold.rg_inj_bit1),
      .rg_inj_two          (u_gold.rg_inj_two),
      .ss_bind_pick        (u_gold.ss_bind_pick),
      .ss_bind_copy        (u_gold.ss_bind_copy),
      .ss_bind_copy_ok     (u_gold.ss_bind_copy_ok),
      .ss_bind_written     (u_gold.ss_bind_written),
      .ue_bind_lost        (),
      .ue_bind_err_valid   (),
      .ue_bind_err_ded     (),
      .ue_bind_err_syndrome(),
      .ue_bind_err_addr    (),
      .cp_load             (mutant_cp_load),
      .cp_resend           (mutant_cp_resend),
      .cp_move             (mutant_cp_move),
      .cp_moves            (mutant_cp_moves),
      .cp_op               (mutant_cp_op),
      .cp_status           (mutant_cp_status),
      .cp_tag              (mutant_cp_tag),
      .cp_rid              (mutant_cp_rid),
      .cp_pos              (mutant_cp_pos),
      .cp_prio             (mutant_cp_prio),
      .cp_prof             (mutant_cp_prof),
      .cp_wide             (mutant_cp_wide),
      .cp_act              (mutant_cp_act),
      .cp_beats            (mutant_cp_beats),
      .cp_data             (mutant_cp_data),
      .cp_age              (mutant_cp_age),
      .cp_pred             (mutant_cp_pred),
      .cp_predv            (mutant_cp_predv),
      .cp_free             (u_gold.cp_free),
      .ue_bind_state       (mutant_ue_bind_state),
      .ue_prof_bound       (mutant_ue_prof_bound),
      .ex_busy             (mutant_ex_busy)
  );

  // Reset first
  reg first = 1'b1;

  always @(posedge clk) first <= 1'b0;

  // The prefetched record has no reset, so both copies start from one value
  always @(*) begin
    if (first) begin
      assume (!rst_n);
      assume (u_mutant.u_chain.pf_value_q == u_gold.u_exec.u_chain.pf_value_q);
      assume (u_mutant.u_chain.pf_mask_q == u_gold.u_exec.u_chain.pf_mask_q);
      assume (u_mutant.u_chain.pf_meta_q == u_gold.u_exec.u_chain.pf_meta_q);
    end
  end

  // Set by the first load of ex_tgt_row_q after reset
  reg loaded = 1'b0;

  always @(posedge clk) begin
    if (!rst_n) loaded <= 1'b0;
    else if (u_gold.u_exec.ex_state_q == u_gold.u_exec.EX_PLACE && u_gold.pl_done) loaded <= 1'b1;
  end

  // Outputs, data only where the receiving unit samples it
  always @(*) begin
    assert (mutant_cm_take == u_gold.cm_take);
    assert (mutant_ue_sh_rec_en == u_gold.ue_sh_rec_en);
    assert (mutant_ue_sh_rec_key_we == u_gold.ue_sh_rec_key_we);
    assert (mutant_ue_sh_rec_meta_we == u_gold.ue_sh_rec_meta_we);
    if (|u_gold.ue_sh_rec_en) assert (mutant_ue_sh_rec_addr == u_gold.ue_sh_rec_addr);
    for (int bank = 0; bank < 2; bank++)
    if (u_gold.ue_sh_rec_key_we[bank])
      assert (mutant_ue_sh_rec_value[bank*KEY_BITS+:KEY_BITS] == u_gold.ue_sh_rec_value[bank*KEY_BITS+:KEY_BITS]);
    for (int bank = 0; bank < 2; bank++)
    if (u_gold.ue_sh_rec_key_we[bank])
      assert (mutant_ue_sh_rec_mask[bank*KEY_BITS+:KEY_BITS] == u_gold.ue_sh_rec_mask[bank*KEY_BITS+:KEY_BITS]);
    for (int bank = 0; bank < 2; bank++)
    if (u_gold.ue_sh_rec_meta_we[bank])
      assert (mutant_ue_sh_rec_meta[bank*SH_META_W+:SH_META_W] == u_gold.ue_sh_rec_meta[bank*SH_META_W+:SH_META_W]);
    assert (mutant_ue_sh_map_en == u_gold.ue_sh_map_en);
    assert (mutant_ue_sh_map_we == u_gold.ue_sh_map_we);
    if (u_gold.ue_sh_map_en) assert (mutant_ue_sh_map_rid == u_gold.ue_sh_map_rid);
    if (u_gold.ue_sh_map_we) assert (mutant_ue_sh_map_data == u_gold.ue_sh_map_data);
    assert (mutant_ue_sh_pi_wr_en == u_gold.ue_sh_pi_wr_en);
    if (u_gold.ue_sh_pi_wr_en) assert (mutant_ue_sh_pi_wr_pos == u_gold.ue_sh_pi_wr_pos);
    if (u_gold.ue_sh_pi_wr_en) assert (mutant_ue_sh_pi_wr_prio == u_gold.ue_sh_pi_wr_prio);
    assert (mutant_ue_sh_occ_wr_en == u_gold.ue_sh_occ_wr_en);
    if (u_gold.ue_sh_occ_wr_en) assert (mutant_ue_sh_occ_wr_pos == u_gold.ue_sh_occ_wr_pos);
    if (u_gold.ue_sh_occ_wr_en) assert (mutant_ue_sh_occ_wr_value == u_gold.ue_sh_occ_wr_value);
    assert (mutant_pl_start == u_gold.pl_start);
    assert (mutant_ue_sh_hold_req == u_gold.ue_sh_hold_req);
    if (u_gold.pl_start) assert (mutant_pl_bounds == u_gold.pl_bounds);
    if (u_gold.pl_start) assert (mutant_pl_prio == u_gold.pl_prio);
    if (u_gold.pl_start) assert (mutant_pl_rows == u_gold.pl_rows);
    if (u_gold.pl_start) assert (mutant_pl_excl_en == u_gold.pl_excl_en);
    if (u_gold.pl_start) assert (mutant_pl_excl_row == u_gold.pl_excl_row);
    if (u_gold.pl_start) assert (mutant_pl_excl_slot == u_gold.pl_excl_slot);
    if (u_gold.pl_start && u_gold.pl_bounds) assert (mutant_pl_bnd_row == u_gold.pl_bnd_row);
    assert (mutant_tk_start == u_gold.tk_start);
    if (u_gold.tk_start) assert (mutant_tk_prog == u_gold.tk_prog);
    if (u_gold.tk_start && u_gold.tk_prog inside {PRG_INSERT, PRG_MODIFY, PRG_ACTION, PRG_MOVE})
      assert (mutant_tk_row == u_gold.tk_row);
    if (u_gold.tk_start && u_gold.tk_prog inside {PRG_INSERT, PRG_MODIFY, PRG_ACTION, PRG_MOVE})
      assert (mutant_tk_slot == u_gold.tk_slot);
    if (u_gold.tk_start) assert (mutant_tk_wide == u_gold.tk_wide);
    if (u_gold.tk_start) assert (mutant_tk_old_row == u_gold.tk_old_row);
    if (u_gold.tk_start) assert (mutant_tk_old_slot == u_gold.tk_old_slot);
    if (u_gold.tk_start) assert (mutant_tk_act == u_gold.tk_act);
    if (u_gold.tk_start) assert (mutant_tk_rid == u_gold.tk_rid);
    if (u_gold.tk_start && u_gold.tk_prog inside {PRG_INSERT, PRG_MODIFY, PRG_MOVE})
      assert (mutant_tk_rowen == u_gold.tk_rowen);
    if (u_gold.tk_start && u_gold.tk_prog inside {PRG_INSERT, PRG_MODIFY, PRG_MOVE})
      assert (mutant_tk_new_value == u_gold.tk_new_value);
    if (u_gold.tk_start && u_gold.tk_prog inside {PRG_INSERT, PRG_MODIFY, PRG_MOVE})
      assert (mutant_tk_new_mask == u_gold.tk_new_mask);
    if (u_gold.tk_start && u_gold.tk_prog inside {PRG_INSERT, PRG_MODIFY, PRG_MOVE})
      assert (mutant_tk_old_state == u_gold.tk_old_state);
    if (u_gold.tk_start && u_gold.tk_prog inside {PRG_INSERT, PRG_MODIFY, PRG_MOVE})
      assert (mutant_tk_old_value == u_gold.tk_old_value);
    if (u_gold.tk_start && u_gold.tk_prog inside {PRG_INSERT, PRG_MODIFY, PRG_MOVE})
      assert (mutant_tk_old_mask == u_gold.tk_old_mask);
    if (u_gold.tk_start) assert (mutant_tk_bind_pair == u_gold.tk_bind_pair);
    if (u_gold.tk_start) assert (mutant_tk_bind_bound == u_gold.tk_bind_bound);
    if (u_gold.tk_start) assert (mutant_tk_bind_prof == u_gold.tk_bind_prof);
    if (u_gold.tk_start) assert (mutant_tk_bind_wide == u_gold.tk_bind_wide);
    assert (mutant_pd_start == u_gold.pd_start);
    if (u_gold.pd_start) assert (mutant_pd_row == u_gold.pd_row);
    if (u_gold.pd_start) assert (mutant_pd_slot == u_gold.pd_slot);
    assert (mutant_rs_take == u_gold.rs_take);
    assert (mutant_rs_done == u_gold.rs_done);
    assert (mutant_rs_fail == u_gold.rs_fail);
    assert (mutant_rs_stale == u_gold.rs_stale);
    assert (mutant_ue_lock_ack == u_gold.ue_lock_ack);
    assert (mutant_ue_cpl_restore == u_gold.ue_cpl_restore);
    assert (mutant_cp_resend == u_gold.cp_resend);
    assert (mutant_cp_load == u_gold.cp_load);
    if (u_gold.cp_load) assert (mutant_cp_move == u_gold.cp_move);
    if (u_gold.cp_load) assert (mutant_cp_moves == u_gold.cp_moves);
    if (u_gold.cp_load) assert (mutant_cp_op == u_gold.cp_op);
    if (u_gold.cp_load) assert (mutant_cp_status == u_gold.cp_status);
    if (u_gold.cp_load) assert (mutant_cp_tag == u_gold.cp_tag);
    if (u_gold.cp_load) assert (mutant_cp_rid == u_gold.cp_rid);
    if (u_gold.cp_load) assert (mutant_cp_pos == u_gold.cp_pos);
    if (u_gold.cp_load) assert (mutant_cp_prio == u_gold.cp_prio);
    if (u_gold.cp_load) assert (mutant_cp_prof == u_gold.cp_prof);
    if (u_gold.cp_load) assert (mutant_cp_wide == u_gold.cp_wide);
    if (u_gold.cp_load) assert (mutant_cp_act == u_gold.cp_act);
    if (u_gold.cp_load) assert (mutant_cp_beats == u_gold.cp_beats);
    if (u_gold.cp_load) assert (mutant_cp_data == u_gold.cp_data);
    if (u_gold.cp_load) assert (mutant_cp_age == u_gold.cp_age);
    if (u_gold.cp_load) assert (mutant_cp_pred == u_gold.cp_pred);
    if (u_gold.cp_load) assert (mutant_cp_predv == u_gold.cp_predv);
    assert (mutant_ue_bind_state == u_gold.ue_bind_state);
    assert (mutant_ue_prof_bound == u_gold.ue_prof_bound);
    assert (mutant_ex_busy == u_gold.ex_busy);
  end

  // Induction lemmas of the binding table
  for (genvar q = 0; q < PAIRS; q++) begin : g_bind_lemma
    always @(*) begin
      if (!first) begin
        assert (u_mutant.u_dec.u_bind.g_pair[q].bd_data_q ==
                u_gold.u_exec.u_dec.u_bind.g_pair[q].bd_data_q);
        assert (u_mutant.u_dec.u_bind.g_pair[q].bd_chk_q ==
                u_gold.u_exec.u_dec.u_bind.g_pair[q].bd_chk_q);
        assert (u_mutant.u_dec.u_bind.g_pair[q].bd_flight_q ==
                u_gold.u_exec.u_dec.u_bind.g_pair[q].bd_flight_q);
      end
    end
  end

  always @(*) begin
    if (!first)
      assert (u_mutant.u_dec.u_bind.bd_reported_q == u_gold.u_exec.u_dec.u_bind.bd_reported_q);
  end

  // Induction lemmas. Only ex_tgt_row_q may differ, and only before its first load.
  always @(*) begin
    if (!first) begin
      assert (u_mutant.ex_state_q == u_gold.u_exec.ex_state_q);
      assert (u_mutant.ex_first_q == u_gold.u_exec.ex_first_q);
      assert (u_mutant.ex_status_q == u_gold.u_exec.ex_status_q);
      assert (u_mutant.ex_prog_q == u_gold.u_exec.ex_prog_q);
      assert (u_mutant.u_dec.ex_op_q == u_gold.u_exec.u_dec.ex_op_q);
      assert (u_mutant.u_dec.ex_tag_q == u_gold.u_exec.u_dec.ex_tag_q);
      assert (u_mutant.u_dec.ex_rid_q == u_gold.u_exec.u_dec.ex_rid_q);
      assert (u_mutant.u_dec.ex_prof_q == u_gold.u_exec.u_dec.ex_prof_q);
      assert (u_mutant.u_dec.ex_wide_q == u_gold.u_exec.u_dec.ex_wide_q);
      assert (u_mutant.u_dec.ex_actonly_q == u_gold.u_exec.u_dec.ex_actonly_q);
      assert (u_mutant.u_dec.ex_unbind_q == u_gold.u_exec.u_dec.ex_unbind_q);
      assert (u_mutant.u_dec.ex_pair_q == u_gold.u_exec.u_dec.ex_pair_q);
      assert (u_mutant.u_dec.ex_prio_q == u_gold.u_exec.u_dec.ex_prio_q);
      assert (u_mutant.u_dec.ex_act_q == u_gold.u_exec.u_dec.ex_act_q);
      assert (u_mutant.u_dec.ex_beats_q == u_gold.u_exec.u_dec.ex_beats_q);
      assert (u_mutant.u_dec.ex_data_q == u_gold.u_exec.u_dec.ex_data_q);
      assert (u_mutant.u_dec.ex_age_q == u_gold.u_exec.u_dec.ex_age_q);
      assert (u_mutant.u_dec.ue_bind_state == u_gold.u_exec.u_dec.ue_bind_state);
      assert (u_mutant.ex_pos_q == u_gold.u_exec.ex_pos_q);
      assert (u_mutant.ex_meta_q == u_gold.u_exec.ex_meta_q);
      assert (u_mutant.ex_value_q == u_gold.u_exec.ex_value_q);
      assert (u_mutant.ex_mask_q == u_gold.u_exec.ex_mask_q);
      assert (u_mutant.ex_live_q == u_gold.u_exec.ex_live_q);
      assert (u_mutant.ex_tgt_slot_q == u_gold.u_exec.ex_tgt_slot_q);
      assert (u_mutant.ex_tgt_value_q == u_gold.u_exec.ex_tgt_value_q);
      assert (u_mutant.ex_tgt_mask_q == u_gold.u_exec.ex_tgt_mask_q);
      assert (u_mutant.ex_tgt_state_q == u_gold.u_exec.ex_tgt_state_q);
      assert (u_mutant.mv_side_q == u_gold.u_exec.mv_side_q);
      assert (u_mutant.mv_alt_ok_q == u_gold.u_exec.mv_alt_ok_q);
      assert (u_mutant.u_chain.mv_vac_row_q == u_gold.u_exec.u_chain.mv_vac_row_q);
      assert (u_mutant.u_chain.mv_vac_slot_q == u_gold.u_exec.u_chain.mv_vac_slot_q);
      assert (u_mutant.u_chain.mv_moves_q == u_gold.u_exec.u_chain.mv_moves_q);
      assert (u_mutant.u_chain.mv_alt_row_q == u_gold.u_exec.u_chain.mv_alt_row_q);
      assert (u_mutant.u_chain.mv_alt_slot_q == u_gold.u_exec.u_chain.mv_alt_slot_q);
      assert (u_mutant.u_chain.mv_alt_moves_q == u_gold.u_exec.u_chain.mv_alt_moves_q);
      assert (u_mutant.mv_at_vac_q == u_gold.u_exec.mv_at_vac_q);
      assert (u_mutant.mv_cur_row_q == u_gold.u_exec.mv_cur_row_q);
      assert (u_mutant.mv_cur_slot_q == u_gold.u_exec.mv_cur_slot_q);
      assert (u_mutant.mv_left_q == u_gold.u_exec.mv_left_q);
      assert (u_mutant.mv_done_q == u_gold.u_exec.mv_done_q);
      assert (u_mutant.mv_value_q == u_gold.u_exec.mv_value_q);
      assert (u_mutant.mv_mask_q == u_gold.u_exec.mv_mask_q);
      assert (u_mutant.mv_meta_q == u_gold.u_exec.mv_meta_q);
      assert (u_mutant.u_chain.sc_left_q == u_gold.u_exec.u_chain.sc_left_q);
      assert (u_mutant.u_chain.sc_out_q == u_gold.u_exec.u_chain.sc_out_q);
      assert (u_mutant.u_chain.sc_drop_q == u_gold.u_exec.u_chain.sc_drop_q);
      assert (u_mutant.u_chain.sc_row_q == u_gold.u_exec.u_chain.sc_row_q);
      assert (u_mutant.u_chain.sc_slot_q == u_gold.u_exec.u_chain.sc_slot_q);
      assert (u_mutant.u_chain.mv_step_row_q == u_gold.u_exec.u_chain.mv_step_row_q);
      assert (u_mutant.u_chain.mv_step_slot_q == u_gold.u_exec.u_chain.mv_step_slot_q);
      assert (u_mutant.u_dec.ex_step_rows == u_gold.u_exec.u_dec.ex_step_rows);
      assert (u_mutant.u_chain.mv_rows_q == u_gold.u_exec.u_chain.mv_rows_q);
      assert (u_mutant.ex_bnd_rows_q == u_gold.u_exec.ex_bnd_rows_q);
      assert (u_mutant.ex_restore_q == u_gold.u_exec.ex_restore_q);
      assert (u_mutant.u_chain.mv_rs_row_q == u_gold.u_exec.u_chain.mv_rs_row_q);
      assert (u_mutant.u_chain.mv_rs_slot_q == u_gold.u_exec.u_chain.mv_rs_slot_q);
      assert (u_mutant.u_seq.ex_chain_q == u_gold.u_exec.u_seq.ex_chain_q);
      assert (u_mutant.ex_predv_q == u_gold.u_exec.ex_predv_q);
      assert (u_mutant.ex_pred_q == u_gold.u_exec.ex_pred_q);
      assert (u_mutant.ex_pred_row_q == u_gold.u_exec.ex_pred_row_q);
      assert (u_mutant.ex_pred_slot_q == u_gold.u_exec.ex_pred_slot_q);
      assert (u_mutant.u_seq.rs_used_q == u_gold.u_exec.u_seq.rs_used_q);
      assert (u_mutant.u_seq.ex_lost_q == u_gold.u_exec.u_seq.ex_lost_q);
      assert (u_mutant.u_rewrite.ue_lost_fixed_valid == u_gold.u_exec.u_rewrite.ue_lost_fixed_valid);
      assert (u_mutant.u_rewrite.ue_lost_fixed_row == u_gold.u_exec.u_rewrite.ue_lost_fixed_row);
      assert (u_mutant.ex_resend_q == u_gold.u_exec.ex_resend_q);
      assert (u_mutant.u_seq.ex_rd_err_q == u_gold.u_exec.u_seq.ex_rd_err_q);
      assert (!u_gold.u_exec.u_seq.ex_rd_err_q || (!u_gold.u_exec.ex_restore_q && (u_gold.u_exec.ex_state_q == u_gold.u_exec.EX_PLACE || u_gold.u_exec.ex_state_q == u_gold.u_exec.EX_TARGET || u_gold.u_exec.ex_state_q == u_gold.u_exec.EX_PRED || u_gold.u_exec.ex_state_q == u_gold.u_exec.EX_PRED_REC || u_gold.u_exec.ex_state_q == u_gold.u_exec.EX_SCAN || u_gold.u_exec.ex_state_q == u_gold.u_exec.EX_MV_SRC || u_gold.u_exec.ex_state_q == u_gold.u_exec.EX_MV_ISSUE || u_gold.u_exec.ex_state_q == u_gold.u_exec.EX_ISSUE || u_gold.u_exec.ex_state_q == u_gold.u_exec.EX_HOLD)));
      assert (u_mutant.ue_lock_ack == u_gold.u_exec.ue_lock_ack);
      assert (u_mutant.u_seq.ex_resent_q == u_gold.u_exec.u_seq.ex_resent_q);
      assert (u_mutant.u_chain.pf_value_q == u_gold.u_exec.u_chain.pf_value_q);
      assert (u_mutant.u_chain.pf_mask_q == u_gold.u_exec.u_chain.pf_mask_q);
      assert (u_mutant.u_chain.pf_meta_q == u_gold.u_exec.u_chain.pf_meta_q);
      assert (u_mutant.u_seq.rs_pf_out_q == u_gold.u_exec.u_seq.rs_pf_out_q);
      assert (u_mutant.u_seq.rs_plan_valid_q == u_gold.u_exec.u_seq.rs_plan_valid_q);
      assert (u_mutant.u_seq.rs_plan_rid_q == u_gold.u_exec.u_seq.rs_plan_rid_q);
      assert (u_mutant.u_seq.rs_plan_row_q == u_gold.u_exec.u_seq.rs_plan_row_q);
      assert (u_mutant.u_seq.rs_plan_slot_q == u_gold.u_exec.u_seq.rs_plan_slot_q);
      assert (u_mutant.u_seq.rs_fresh_q == u_gold.u_exec.u_seq.rs_fresh_q);
      assert (u_mutant.u_seq.rs_last_row_q == u_gold.u_exec.u_seq.rs_last_row_q);
      assert (u_mutant.u_seq.rs_last_slot_q == u_gold.u_exec.u_seq.rs_last_slot_q);
      assert ((u_mutant.ex_tgt_row_q == u_gold.u_exec.ex_tgt_row_q) || (!rst_n || (!loaded && (u_gold.u_exec.ex_restore_q || (u_gold.u_exec.ex_state_q != u_gold.u_exec.EX_TARGET && u_gold.u_exec.ex_state_q != u_gold.u_exec.EX_RETIRE && u_gold.u_exec.ex_state_q != u_gold.u_exec.EX_SCAN && u_gold.u_exec.ex_state_q != u_gold.u_exec.EX_MV_SRC && u_gold.u_exec.ex_state_q != u_gold.u_exec.EX_MV_ISSUE && u_gold.u_exec.ex_state_q != u_gold.u_exec.EX_MV_DST && u_gold.u_exec.ex_state_q != u_gold.u_exec.EX_MV_OLD && u_gold.u_exec.ex_state_q != u_gold.u_exec.EX_PRED && u_gold.u_exec.ex_state_q != u_gold.u_exec.EX_PRED_REC)) && u_gold.u_exec.ex_prog_q != PRG_INSERT && u_gold.u_exec.ex_prog_q != PRG_MODIFY)));
      assert (u_gold.u_exec.ex_prog_q <= PRG_BIND);
      assert (u_gold.u_exec.ex_state_q != u_gold.u_exec.EX_RS_VAC || u_gold.u_exec.ex_restore_q);
      assert (!u_gold.u_exec.ex_restore_q || u_gold.u_exec.ex_state_q == u_gold.u_exec.EX_IDLE || u_gold.u_exec.ex_state_q == u_gold.u_exec.EX_RS_VAC || u_gold.u_exec.ex_state_q == u_gold.u_exec.EX_MV_SRC || u_gold.u_exec.ex_state_q == u_gold.u_exec.EX_MV_ISSUE || u_gold.u_exec.ex_state_q == u_gold.u_exec.EX_MV_DST || u_gold.u_exec.ex_state_q == u_gold.u_exec.EX_MV_OLD || u_gold.u_exec.ex_state_q == u_gold.u_exec.EX_BOUND);
      assert (!rst_n || loaded || u_gold.u_exec.ex_restore_q || (u_gold.u_exec.ex_state_q != u_gold.u_exec.EX_TARGET && u_gold.u_exec.ex_state_q != u_gold.u_exec.EX_RETIRE && u_gold.u_exec.ex_state_q != u_gold.u_exec.EX_SCAN && u_gold.u_exec.ex_state_q != u_gold.u_exec.EX_MV_SRC && u_gold.u_exec.ex_state_q != u_gold.u_exec.EX_MV_ISSUE && u_gold.u_exec.ex_state_q != u_gold.u_exec.EX_MV_DST && u_gold.u_exec.ex_state_q != u_gold.u_exec.EX_MV_OLD && u_gold.u_exec.ex_state_q != u_gold.u_exec.EX_PRED && u_gold.u_exec.ex_state_q != u_gold.u_exec.EX_PRED_REC));
      assert (!rst_n || loaded || (u_gold.u_exec.ex_prog_q != PRG_INSERT && u_gold.u_exec.ex_prog_q != PRG_MODIFY));
      assert (!u_gold.u_exec.ex_resend_q || u_gold.u_exec.ex_state_q == u_gold.u_exec.EX_IDLE || u_gold.u_exec.ex_state_q == u_gold.u_exec.EX_RESEND);
      assert (u_gold.u_exec.ex_state_q != u_gold.u_exec.EX_RESEND || (u_gold.u_exec.ex_resend_q && u_gold.u_exec.ex_pair < PAIRS));
    end
  end

endmodule

// verilog_format: off
config m29_config;
  design work.m29;
  default liblist work;
  instance m29.u_mutant.u_seq use mutant.dw_ue_seq;
endconfig
// verilog_format: on
