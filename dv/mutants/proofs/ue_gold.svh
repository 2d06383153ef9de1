// ============================================================================
// ue_gold.svh: harness inputs and the gold update engine
// ============================================================================

  input wire clk;
  input wire rst_n;
  input wire acl_init_done;
  input wire [PROFILES*PROF_CTRL_W-1:0] rg_prof_ctrl;
  input wire s_cmd_tvalid;
  input wire [CMD_DATA_W-1:0] s_cmd_tdata;
  input wire s_cmd_tlast;
  input wire m_cpl_tready;
  input wire ue_tok_ready;
  input wire [ROWS-1:0] sr_lock_req;
  input wire [PAIRS-1:0] ss_bind_lost;
  input wire rg_bind_inj_ue;
  input wire [LOG_ADDR_W-1:0] rg_inj_addr;
  input wire [15:0] rg_inj_bit0;
  input wire [15:0] rg_inj_bit1;
  input wire rg_inj_two;
  input wire ss_bind_pick;
  input wire [PAIRS*BIND_W-1:0] ss_bind_copy;
  input wire [PAIRS-1:0] ss_bind_copy_ok;
  input wire [PAIRS-1:0] ss_bind_written;
  input wire sh_init_done;
  input wire sh_rec_rd_valid;
  input wire [2*KEY_BITS-1:0] sh_rec_rd_value;
  input wire [2*KEY_BITS-1:0] sh_rec_rd_mask;
  input wire [2*SH_META_W-1:0] sh_rec_rd_meta;
  input wire [1:0] sh_rec_rd_ded;
  input wire sh_map_rd_valid;
  input wire [RM_DATA_W-1:0] sh_map_rd_data;
  input wire sh_map_rd_ded;
  input wire [SLOTS*PRIO_W-1:0] sh_pi_row_prio;
  input wire [SLOTS-1:0] sh_pi_row_err;
  input wire [SLOTS-1:0] sh_pi_row_ded;
  input wire sh_hold_done;
  input wire [ROWS*PRIO_W-1:0] sh_pb_high;
  input wire [ROWS*PRIO_W-1:0] sh_pb_low;
  input wire [ROWS-1:0] sh_pb_err;
  input wire [ROWS-1:0] sh_pb_ded;
  input wire [POSITIONS-1:0] sh_occ_bits;
  input wire [POSITIONS/VAL_DATA_W-1:0] sh_occ_ded;
  input wire [POSITIONS/VAL_DATA_W-1:0] sh_occ_err;

  // Gold engine
  dw_ue u_gold (
      .clk               (clk),
      .rst_n             (rst_n),
      .acl_init_done     (acl_init_done),
      .rg_prof_ctrl      (rg_prof_ctrl),
      .s_cmd_tvalid      (s_cmd_tvalid),
      .s_cmd_tready      (),
      .s_cmd_tdata       (s_cmd_tdata),
      .s_cmd_tlast       (s_cmd_tlast),
      .m_cpl_tvalid      (),
      .m_cpl_tready      (m_cpl_tready),
      .m_cpl_tdata       (),
      .m_cpl_tlast       (),
      .ue_tok_valid      (),
      .ue_tok_ready      (ue_tok_ready),
      .ue_tok_data       (),
      .ue_init_done      (),
      .ue_bind_state     (),
      .ue_prof_bound     (),
      .ue_cpl_event      (),
      .ue_cpl_refused    (),
      .ue_cpl_moves      (),
      .ue_cpl_latency    (),
      .ue_busy           (),
      .ue_cpl_restore    (),
      .sr_lock_req       (sr_lock_req),
      .ue_lock_ack       (),
      .ue_lost_fixed_valid(),
      .ue_lost_fixed_row (),
      .ss_bind_lost      (ss_bind_lost),
      .rg_bind_inj_ue    (rg_bind_inj_ue),
      .rg_inj_addr       (rg_inj_addr),
      .rg_inj_bit0       (rg_inj_bit0),
      .rg_inj_bit1       (rg_inj_bit1),
      .rg_inj_two        (rg_inj_two),
      .ss_bind_pick      (ss_bind_pick),
      .ss_bind_copy      (ss_bind_copy),
      .ss_bind_copy_ok   (ss_bind_copy_ok),
      .ss_bind_written   (ss_bind_written),
      .ue_bind_lost      (),
      .ue_bind_err_valid (),
      .ue_bind_err_ded   (),
      .ue_bind_err_syndrome(),
      .ue_bind_err_addr  (),
      .sh_init_done      (sh_init_done),
      .ue_sh_rec_en      (),
      .ue_sh_rec_key_we  (),
      .ue_sh_rec_meta_we (),
      .ue_sh_rec_addr    (),
      .ue_sh_rec_value   (),
      .ue_sh_rec_mask    (),
      .ue_sh_rec_meta    (),
      .sh_rec_rd_valid   (sh_rec_rd_valid),
      .sh_rec_rd_value   (sh_rec_rd_value),
      .sh_rec_rd_mask    (sh_rec_rd_mask),
      .sh_rec_rd_meta    (sh_rec_rd_meta),
      .sh_rec_rd_ded     (sh_rec_rd_ded),
      .ue_sh_map_en      (),
      .ue_sh_map_we      (),
      .ue_sh_map_rid     (),
      .ue_sh_map_data    (),
      .sh_map_rd_valid   (sh_map_rd_valid),
      .sh_map_rd_data    (sh_map_rd_data),
      .sh_map_rd_ded     (sh_map_rd_ded),
      .ue_sh_pi_wr_en    (),
      .ue_sh_pi_wr_pos   (),
      .ue_sh_pi_wr_prio  (),
      .ue_sh_pi_ld_en    (),
      .ue_sh_pi_ld_row   (),
      .sh_pi_row_prio    (sh_pi_row_prio),
      .sh_pi_row_err     (sh_pi_row_err),
      .sh_pi_row_ded     (sh_pi_row_ded),
      .ue_sh_hold_req    (),
      .sh_hold_done      (sh_hold_done),
      .ue_sh_pb_wr_en    (),
      .ue_sh_pb_wr_row   (),
      .ue_sh_pb_wr_high  (),
      .ue_sh_pb_wr_low   (),
      .ue_sh_pb_wr_unk   (),
      .sh_pb_high        (sh_pb_high),
      .sh_pb_low         (sh_pb_low),
      .sh_pb_err         (sh_pb_err),
      .sh_pb_ded         (sh_pb_ded),
      .ue_sh_occ_wr_en   (),
      .ue_sh_occ_wr_pos  (),
      .ue_sh_occ_wr_value(),
      .sh_occ_bits       (sh_occ_bits),
      .sh_occ_ded        (sh_occ_ded),
      .sh_occ_err        (sh_occ_err)
  );
