// ============================================================================
// dw_acl_top.v: Dingwall-ACL classifier top level
// ============================================================================

module dw_acl_top (
    clk,
    rst_n,
    s_lk_tvalid,
    s_lk_tready,
    s_lk_tdata,
    s_lk_tuser,
    m_rs_tvalid,
    m_rs_tready,
    m_rs_tdata,
    s_cmd_tvalid,
    s_cmd_tready,
    s_cmd_tdata,
    s_cmd_tlast,
    m_cpl_tvalid,
    m_cpl_tready,
    m_cpl_tdata,
    m_cpl_tlast,
    s_axil_awvalid,
    s_axil_awready,
    s_axil_awaddr,
    s_axil_awprot,
    s_axil_wvalid,
    s_axil_wready,
    s_axil_wdata,
    s_axil_wstrb,
    s_axil_bvalid,
    s_axil_bready,
    s_axil_bresp,
    s_axil_arvalid,
    s_axil_arready,
    s_axil_araddr,
    s_axil_arprot,
    s_axil_rvalid,
    s_axil_rready,
    s_axil_rdata,
    s_axil_rresp,
    irq
);

  `include "dw_acl_defs.vh"

  // ==========================================================================
  // Ports
  // ==========================================================================

  input wire clk;
  input wire rst_n;

  input wire s_lk_tvalid;
  output wire s_lk_tready;
  input wire [LK_DATA_W-1:0] s_lk_tdata;
  input wire [LK_USER_W-1:0] s_lk_tuser;

  output wire m_rs_tvalid;
  input wire m_rs_tready;
  output wire [RS_DATA_W-1:0] m_rs_tdata;

  input wire s_cmd_tvalid;
  output wire s_cmd_tready;
  input wire [CMD_DATA_W-1:0] s_cmd_tdata;
  input wire s_cmd_tlast;

  output wire m_cpl_tvalid;
  input wire m_cpl_tready;
  output wire [CMD_DATA_W-1:0] m_cpl_tdata;
  output wire m_cpl_tlast;

  input wire s_axil_awvalid;
  output wire s_axil_awready;
  input wire [AXIL_ADDR_W-1:0] s_axil_awaddr;
  input wire [2:0] s_axil_awprot;
  input wire s_axil_wvalid;
  output wire s_axil_wready;
  input wire [AXIL_DATA_W-1:0] s_axil_wdata;
  input wire [AXIL_DATA_W/8-1:0] s_axil_wstrb;
  output wire s_axil_bvalid;
  input wire s_axil_bready;
  output wire [1:0] s_axil_bresp;
  input wire s_axil_arvalid;
  output wire s_axil_arready;
  input wire [AXIL_ADDR_W-1:0] s_axil_araddr;
  input wire [2:0] s_axil_arprot;
  output wire s_axil_rvalid;
  input wire s_axil_rready;
  output wire [AXIL_DATA_W-1:0] s_axil_rdata;
  output wire [1:0] s_axil_rresp;

  output wire irq;

  // ==========================================================================
  // Reset
  // ==========================================================================

  wire acl_rst_n;

  dw_reset_sync u_rst_sync (
      .clk      (clk),
      .rst_n_in (rst_n),
      .rst_n_out(acl_rst_n)
  );

  // ==========================================================================
  // Interconnect
  // ==========================================================================

  // configuration
  wire [PROFILES*PROF_CTRL_W-1:0] rg_prof_ctrl;
  wire [PROFILES*ACT_W-1:0] rg_prof_miss;
  wire [PROFILES*ACT_W-1:0] rg_prof_fail;
  wire [RANGES*RANGE_W-1:0] rg_range;
  wire [PROFILES-1:0] rg_cfg_bad;

  // initialization
  wire bv_init_done;
  wire ct_init_done;
  wire at_init_done;
  wire ue_init_done;
  wire acl_init_done;

  // key builder to range encoder
  wire ss_lk_ready;
  wire kb_accept;
  wire kb_valid;
  wire [KEY_WIDE_W-1:0] kb_key;
  wire kb_wide;
  wire [PROF_W-1:0] kb_prof;
  wire [LEN_W-1:0] kb_len;
  wire [15:0] kb_sport;
  wire [15:0] kb_dport;
  wire kb_l4v;

  // range encoder to slot scheduler
  wire re_valid;
  wire [KEY_WIDE_W-1:0] re_key;
  wire re_wide;
  wire [PROF_W-1:0] re_prof;
  wire [LEN_W-1:0] re_len;

  // token sources
  wire ue_tok_valid;
  wire ue_tok_ready;
  wire [TOK_W-1:0] ue_tok_data;
  wire sr_tok_pri_valid;
  wire [TOK_W-1:0] sr_tok_pri_data;
  wire sr_tok_bub_valid;
  wire sr_tok_pri_ready;
  wire sr_tok_bub_ready;
  wire [TOK_W-1:0] sr_tok_bub_data;
  wire [ARR_CW_W-1:0] sr_rep_data;

  // slot stream at array entry
  wire [ROWS*KEY_BITS-1:0] ss_slot_row_key;
  wire [TOK_W-1:0] ss_slot_tok;
  wire [SIDE_W-1:0] ss_slot_side;
  wire ss_forced_bubble;

  // binding copy errors
  wire ss_bind_bad;
  wire [PAIRS-1:0] ss_bind_lost;
  wire ss_bind_err_valid;
  wire ss_bind_err_ded;
  wire [LOG_SYN_W-1:0] ss_bind_err_syndrome;
  wire [LOG_ADDR_W-1:0] ss_bind_err_addr;
  wire ss_bind_pick;
  wire [PAIRS*BIND_W-1:0] ss_bind_copy;
  wire [PAIRS-1:0] ss_bind_copy_ok;
  wire [PAIRS-1:0] ss_bind_written;
  wire [PAIRS-1:0] ue_bind_lost;
  wire ue_bind_err_valid;
  wire ue_bind_err_ded;
  wire [LOG_SYN_W-1:0] ue_bind_err_syndrome;
  wire [LOG_ADDR_W-1:0] ue_bind_err_addr;
  wire rg_bind_inj_ss;
  wire rg_bind_inj_ue;
  wire [LOG_ADDR_W-1:0] rg_inj_addr;
  wire [15:0] rg_inj_bit0;
  wire [15:0] rg_inj_bit1;
  wire rg_inj_two;

  // array to resolver
  wire [ROWS*SLOTS-1:0] bv_out_vec;
  wire [ROWS-1:0] bv_out_ded;
  wire [SIDE_W-1:0] bv_out_side;

  // array error events to the scrubber
  wire bv_err_valid;
  wire bv_err_ded;
  wire [ERR_TABLE_W-1:0] bv_err_table;
  wire [ROW_W-1:0] bv_err_row;
  wire [STAGE_W-1:0] bv_err_stage;
  wire [WORD_W-1:0] bv_err_word;
  wire [WB_BIT_W-1:0] bv_err_bit;
  wire bv_err_value;
  wire [ARR_CHK_W-1:0] bv_err_syndrome;

  // resolver to action table
  wire pr_out_hit;
  wire [POS_W-1:0] pr_out_pos;
  wire pr_out_ded;
  wire [SIDE_W-1:0] pr_out_side;

  // action table error events to the scrubber
  wire at_err_valid;
  wire at_err_ded;
  wire [POS_W-1:0] at_err_pos;
  wire [AT_CHK_W-1:0] at_err_syndrome;
  wire [WB_BIT_W-1:0] at_err_bit;
  wire at_err_value;

  // action table to result output
  wire at_ctr_clr_valid;
  wire [RID_W-1:0] at_ctr_clr_rid;
  wire at_res_valid;
  wire [RS_DATA_W-1:0] at_res_data;
  wire ro_credit_ok;

  // update engine status
  wire [PAIRS*BIND_W-1:0] ue_bind_state;
  wire [PROFILES-1:0] ue_prof_bound;
  wire ue_cpl_event;
  wire ue_cpl_refused;
  wire [CPL_MOVES_W-1:0] ue_cpl_moves;
  wire [15:0] ue_cpl_latency;
  wire ue_busy;

  // update engine rebuild lock, lost record rewrites and restoration events
  wire [ROWS-1:0] ue_sr_lock_req;
  wire [ROWS-1:0] ue_lock_ack;
  wire ue_lost_fixed_valid;
  wire [ROW_W-1:0] ue_lost_fixed_row;
  wire ue_cpl_restore;

  assign acl_init_done = bv_init_done & at_init_done & ue_init_done & ct_init_done;
  assign s_lk_tready   = ss_lk_ready;

  // ==========================================================================
  // Lookup front end
  // ==========================================================================

  dw_kb u_kb (
      .clk         (clk),
      .rst_n       (acl_rst_n),
      .s_lk_tvalid (s_lk_tvalid),
      .s_lk_tdata  (s_lk_tdata),
      .s_lk_tuser  (s_lk_tuser),
      .ss_lk_ready (ss_lk_ready),
      .rg_prof_ctrl(rg_prof_ctrl),
      .kb_accept   (kb_accept),
      .kb_valid    (kb_valid),
      .kb_key      (kb_key),
      .kb_wide     (kb_wide),
      .kb_prof     (kb_prof),
      .kb_len      (kb_len),
      .kb_sport    (kb_sport),
      .kb_dport    (kb_dport),
      .kb_l4v      (kb_l4v)
  );

  dw_re u_re (
      .clk     (clk),
      .rst_n   (acl_rst_n),
      .rg_range(rg_range),
      .kb_valid(kb_valid),
      .kb_key  (kb_key),
      .kb_wide (kb_wide),
      .kb_prof (kb_prof),
      .kb_len  (kb_len),
      .kb_sport(kb_sport),
      .kb_dport(kb_dport),
      .kb_l4v  (kb_l4v),
      .re_valid(re_valid),
      .re_key  (re_key),
      .re_wide (re_wide),
      .re_prof (re_prof),
      .re_len  (re_len)
  );

  dw_ss u_ss (
      .kb_accept           (kb_accept),
      .ss_bind_pick        (ss_bind_pick),
      .ss_bind_copy        (ss_bind_copy),
      .ss_bind_copy_ok     (ss_bind_copy_ok),
      .ss_bind_written     (ss_bind_written),
      .ue_bind_lost        (ue_bind_lost),
      .rg_bind_inj_ss      (rg_bind_inj_ss),
      .rg_inj_addr         (rg_inj_addr),
      .rg_inj_bit0         (rg_inj_bit0),
      .rg_inj_bit1         (rg_inj_bit1),
      .rg_inj_two          (rg_inj_two),
      .clk                 (clk),
      .rst_n               (acl_rst_n),
      .acl_init_done       (acl_init_done),
      .ro_credit_ok        (ro_credit_ok),
      .ss_lk_ready         (ss_lk_ready),
      .re_valid            (re_valid),
      .re_key              (re_key),
      .re_wide             (re_wide),
      .re_prof             (re_prof),
      .re_len              (re_len),
      .ue_tok_valid        (ue_tok_valid),
      .ue_tok_ready        (ue_tok_ready),
      .ue_tok_data         (ue_tok_data),
      .sr_tok_pri_valid    (sr_tok_pri_valid),
      .sr_tok_pri_ready    (sr_tok_pri_ready),
      .sr_tok_pri_data     (sr_tok_pri_data),
      .sr_tok_bub_valid    (sr_tok_bub_valid),
      .sr_tok_bub_ready    (sr_tok_bub_ready),
      .sr_tok_bub_data     (sr_tok_bub_data),
      .ss_slot_row_key     (ss_slot_row_key),
      .ss_slot_tok         (ss_slot_tok),
      .ss_slot_side        (ss_slot_side),
      .ss_forced_bubble    (ss_forced_bubble),
      .ss_bind_bad         (ss_bind_bad),
      .ss_bind_lost        (ss_bind_lost),
      .ss_bind_err_valid   (ss_bind_err_valid),
      .ss_bind_err_ded     (ss_bind_err_ded),
      .ss_bind_err_syndrome(ss_bind_err_syndrome),
      .ss_bind_err_addr    (ss_bind_err_addr)
  );

  // ==========================================================================
  // Array, resolver, action table, result output
  // ==========================================================================

  dw_bv u_bv (
      .clk            (clk),
      .rst_n          (acl_rst_n),
      .ss_slot_row_key(ss_slot_row_key),
      .ss_slot_tok    (ss_slot_tok),
      .ss_slot_side   (ss_slot_side),
      .sr_rep_data    (sr_rep_data),
      .bv_init_done   (bv_init_done),
      .bv_out_vec     (bv_out_vec),
      .bv_out_ded     (bv_out_ded),
      .bv_out_side    (bv_out_side),
      .bv_err_valid   (bv_err_valid),
      .bv_err_ded     (bv_err_ded),
      .bv_err_table   (bv_err_table),
      .bv_err_row     (bv_err_row),
      .bv_err_stage   (bv_err_stage),
      .bv_err_word    (bv_err_word),
      .bv_err_bit     (bv_err_bit),
      .bv_err_value   (bv_err_value),
      .bv_err_syndrome(bv_err_syndrome)
  );

  dw_pr u_pr (
      .clk        (clk),
      .rst_n      (acl_rst_n),
      .bv_out_vec (bv_out_vec),
      .bv_out_ded (bv_out_ded),
      .bv_out_side(bv_out_side),
      .pr_out_hit (pr_out_hit),
      .pr_out_pos (pr_out_pos),
      .pr_out_ded (pr_out_ded),
      .pr_out_side(pr_out_side)
  );

  dw_at u_at (
      .clk             (clk),
      .rst_n           (acl_rst_n),
      .rg_prof_miss    (rg_prof_miss),
      .rg_prof_fail    (rg_prof_fail),
      .rg_cfg_bad      (rg_cfg_bad),
      .pr_out_hit      (pr_out_hit),
      .pr_out_pos      (pr_out_pos),
      .pr_out_ded      (pr_out_ded),
      .pr_out_side     (pr_out_side),
      .at_init_done    (at_init_done),
      .at_res_valid    (at_res_valid),
      .at_res_data     (at_res_data),
      .at_err_valid    (at_err_valid),
      .at_err_ded      (at_err_ded),
      .at_err_pos      (at_err_pos),
      .at_err_syndrome (at_err_syndrome),
      .at_err_bit      (at_err_bit),
      .at_err_value    (at_err_value),
      .at_ctr_clr_valid(at_ctr_clr_valid),
      .at_ctr_clr_rid  (at_ctr_clr_rid)
  );

  dw_ro u_ro (
      .clk         (clk),
      .rst_n       (acl_rst_n),
      .kb_accept   (kb_accept),
      .at_res_valid(at_res_valid),
      .at_res_data (at_res_data),
      .ro_credit_ok(ro_credit_ok),
      .m_rs_tvalid (m_rs_tvalid),
      .m_rs_tready (m_rs_tready),
      .m_rs_tdata  (m_rs_tdata)
  );

  // ==========================================================================
  // Update engine and rule shadow
  // ==========================================================================

  // shadow port of the engine
  wire sh_init_done;
  wire [1:0] ue_sh_rec_en;
  wire [1:0] ue_sh_rec_key_we;
  wire [1:0] ue_sh_rec_meta_we;
  wire [SH_ADDR_W-1:0] ue_sh_rec_addr;
  wire [2*KEY_BITS-1:0] ue_sh_rec_value;
  wire [2*KEY_BITS-1:0] ue_sh_rec_mask;
  wire [2*SH_META_W-1:0] ue_sh_rec_meta;
  wire sh_rec_rd_valid;
  wire [2*KEY_BITS-1:0] sh_rec_rd_value;
  wire [2*KEY_BITS-1:0] sh_rec_rd_mask;
  wire [2*SH_META_W-1:0] sh_rec_rd_meta;
  wire [1:0] sh_rec_rd_ded;
  wire ue_sh_map_en;
  wire ue_sh_map_we;
  wire [RID_W-1:0] ue_sh_map_rid;
  wire [RM_DATA_W-1:0] ue_sh_map_data;
  wire sh_map_rd_valid;
  wire [RM_DATA_W-1:0] sh_map_rd_data;
  wire sh_map_rd_ded;
  wire ue_sh_pi_wr_en;
  wire [POS_W-1:0] ue_sh_pi_wr_pos;
  wire [PRIO_W-1:0] ue_sh_pi_wr_prio;
  wire ue_sh_pi_ld_en;
  wire [ROW_W-1:0] ue_sh_pi_ld_row;
  wire [SLOTS*PRIO_W-1:0] sh_pi_row_prio;
  wire ue_sh_pb_wr_en;
  wire [ROW_W-1:0] ue_sh_pb_wr_row;
  wire [PRIO_W-1:0] ue_sh_pb_wr_high;
  wire [PRIO_W-1:0] ue_sh_pb_wr_low;
  wire ue_sh_pb_wr_unk;
  wire [ROWS*PRIO_W-1:0] sh_pb_high;
  wire [ROWS*PRIO_W-1:0] sh_pb_low;
  wire ue_sh_occ_wr_en;
  wire [POS_W-1:0] ue_sh_occ_wr_pos;
  wire ue_sh_occ_wr_value;
  wire [POSITIONS-1:0] sh_occ_bits;

  // The shadow reports its own errors to the scrubber, so the per-read flags
  // are left unread here
  /* verilator lint_save */
  /* verilator lint_off UNUSEDSIGNAL */
  wire [1:0] sh_rec_rd_sec;
  wire sh_map_rd_sec;
  wire [SLOTS-1:0] sh_pi_row_sec;
  wire [SLOTS-1:0] sh_pi_row_ded;
  wire [ROWS-1:0] sh_pb_sec;
  wire [ROWS-1:0] sh_pb_ded;
  wire [POSITIONS/VAL_DATA_W-1:0] sh_occ_sec;
  wire [POSITIONS/VAL_DATA_W-1:0] sh_occ_ded;
  /* verilator lint_restore */

  // Placement reads: errors that stop placement, and the hold it asks for
  wire [SLOTS-1:0] sh_pi_row_err;
  wire [ROWS-1:0] sh_pb_err;
  wire [POSITIONS/VAL_DATA_W-1:0] sh_occ_err;
  wire ue_sh_hold_req;
  wire sh_hold_done;

  dw_ue u_ue (
      .rg_bind_inj_ue      (rg_bind_inj_ue),
      .rg_inj_addr         (rg_inj_addr),
      .rg_inj_bit0         (rg_inj_bit0),
      .rg_inj_bit1         (rg_inj_bit1),
      .rg_inj_two          (rg_inj_two),
      .ss_bind_pick        (ss_bind_pick),
      .ss_bind_copy        (ss_bind_copy),
      .ss_bind_copy_ok     (ss_bind_copy_ok),
      .ss_bind_written     (ss_bind_written),
      .ue_bind_lost        (ue_bind_lost),
      .ue_bind_err_valid   (ue_bind_err_valid),
      .ue_bind_err_ded     (ue_bind_err_ded),
      .ue_bind_err_syndrome(ue_bind_err_syndrome),
      .ue_bind_err_addr    (ue_bind_err_addr),
      .clk                 (clk),
      .rst_n               (acl_rst_n),
      .acl_init_done       (acl_init_done),
      .rg_prof_ctrl        (rg_prof_ctrl),
      .s_cmd_tvalid        (s_cmd_tvalid),
      .s_cmd_tready        (s_cmd_tready),
      .s_cmd_tdata         (s_cmd_tdata),
      .s_cmd_tlast         (s_cmd_tlast),
      .m_cpl_tvalid        (m_cpl_tvalid),
      .m_cpl_tready        (m_cpl_tready),
      .m_cpl_tdata         (m_cpl_tdata),
      .m_cpl_tlast         (m_cpl_tlast),
      .ue_tok_valid        (ue_tok_valid),
      .ue_tok_ready        (ue_tok_ready),
      .ue_tok_data         (ue_tok_data),
      .ue_init_done        (ue_init_done),
      .ue_bind_state       (ue_bind_state),
      .ue_prof_bound       (ue_prof_bound),
      .ue_cpl_event        (ue_cpl_event),
      .ue_cpl_refused      (ue_cpl_refused),
      .ue_cpl_moves        (ue_cpl_moves),
      .ue_cpl_latency      (ue_cpl_latency),
      .ue_busy             (ue_busy),
      .ue_cpl_restore      (ue_cpl_restore),
      .sr_lock_req         (ue_sr_lock_req),
      .ue_lock_ack         (ue_lock_ack),
      .ue_lost_fixed_valid (ue_lost_fixed_valid),
      .ue_lost_fixed_row   (ue_lost_fixed_row),
      .ss_bind_lost        (ss_bind_lost),
      .sh_init_done        (sh_init_done),
      .ue_sh_rec_en        (ue_sh_rec_en),
      .ue_sh_rec_key_we    (ue_sh_rec_key_we),
      .ue_sh_rec_meta_we   (ue_sh_rec_meta_we),
      .ue_sh_rec_addr      (ue_sh_rec_addr),
      .ue_sh_rec_value     (ue_sh_rec_value),
      .ue_sh_rec_mask      (ue_sh_rec_mask),
      .ue_sh_rec_meta      (ue_sh_rec_meta),
      .sh_rec_rd_valid     (sh_rec_rd_valid),
      .sh_rec_rd_value     (sh_rec_rd_value),
      .sh_rec_rd_mask      (sh_rec_rd_mask),
      .sh_rec_rd_meta      (sh_rec_rd_meta),
      .sh_rec_rd_ded       (sh_rec_rd_ded),
      .ue_sh_map_en        (ue_sh_map_en),
      .ue_sh_map_we        (ue_sh_map_we),
      .ue_sh_map_rid       (ue_sh_map_rid),
      .ue_sh_map_data      (ue_sh_map_data),
      .sh_map_rd_valid     (sh_map_rd_valid),
      .sh_map_rd_data      (sh_map_rd_data),
      .sh_map_rd_ded       (sh_map_rd_ded),
      .ue_sh_pi_wr_en      (ue_sh_pi_wr_en),
      .ue_sh_pi_wr_pos     (ue_sh_pi_wr_pos),
      .ue_sh_pi_wr_prio    (ue_sh_pi_wr_prio),
      .ue_sh_pi_ld_en      (ue_sh_pi_ld_en),
      .ue_sh_pi_ld_row     (ue_sh_pi_ld_row),
      .sh_pi_row_prio      (sh_pi_row_prio),
      .sh_pi_row_err       (sh_pi_row_err),
      .sh_pi_row_ded       (sh_pi_row_ded),
      .ue_sh_hold_req      (ue_sh_hold_req),
      .sh_hold_done        (sh_hold_done),
      .ue_sh_pb_wr_en      (ue_sh_pb_wr_en),
      .ue_sh_pb_wr_row     (ue_sh_pb_wr_row),
      .ue_sh_pb_wr_high    (ue_sh_pb_wr_high),
      .ue_sh_pb_wr_low     (ue_sh_pb_wr_low),
      .ue_sh_pb_wr_unk     (ue_sh_pb_wr_unk),
      .sh_pb_high          (sh_pb_high),
      .sh_pb_low           (sh_pb_low),
      .sh_pb_err           (sh_pb_err),
      .sh_pb_ded           (sh_pb_ded),
      .ue_sh_occ_wr_en     (ue_sh_occ_wr_en),
      .ue_sh_occ_wr_pos    (ue_sh_occ_wr_pos),
      .ue_sh_occ_wr_value  (ue_sh_occ_wr_value),
      .sh_occ_bits         (sh_occ_bits),
      .sh_occ_ded          (sh_occ_ded),
      .sh_occ_err          (sh_occ_err)
  );

  // ==========================================================================
  // Counters
  // ==========================================================================

  // counter clears beside the results

  // register requests to the counters and the scrubber
  wire rg_scrub_en;
  wire [AXIL_DATA_W-1:0] rg_scrub_ivl;
  wire rg_inj_go;
  wire [ERR_TABLE_W-1:0] rg_inj_table;
  wire rg_snap_go;
  wire [RID_W-1:0] rg_snap_rid;
  wire rg_snap_clear;

  // counter results and events
  wire ct_snap_done;
  wire [63:0] ct_snap_pkt;
  wire [63:0] ct_snap_byte;
  wire ct_snap_err;
  wire ct_inj_done;
  wire ct_err_valid;
  wire ct_err_ded;
  wire [LOG_SYN_W-1:0] ct_err_syndrome;
  wire [LOG_ADDR_W-1:0] ct_err_addr;
  wire [1:0] ct_drop_valid;
  wire [1:0] ct_drop_ded;
  wire ct_ctr_err;

  dw_ct u_ct (
      .clk             (clk),
      .rst_n           (acl_rst_n),
      .at_res_valid    (at_res_valid),
      .at_res_data     (at_res_data),
      .at_ctr_clr_valid(at_ctr_clr_valid),
      .at_ctr_clr_rid  (at_ctr_clr_rid),
      .rg_snap_go      (rg_snap_go),
      .rg_snap_rid     (rg_snap_rid),
      .rg_snap_clear   (rg_snap_clear),
      .ct_snap_done    (ct_snap_done),
      .ct_snap_pkt     (ct_snap_pkt),
      .ct_snap_byte    (ct_snap_byte),
      .ct_snap_err     (ct_snap_err),
      .rg_inj_go       (rg_inj_go),
      .rg_inj_table    (rg_inj_table),
      .rg_inj_addr     (rg_inj_addr),
      .rg_inj_bit0     (rg_inj_bit0),
      .rg_inj_bit1     (rg_inj_bit1),
      .rg_inj_two      (rg_inj_two),
      .ct_inj_done     (ct_inj_done),
      .ct_err_valid    (ct_err_valid),
      .ct_err_ded      (ct_err_ded),
      .ct_err_syndrome (ct_err_syndrome),
      .ct_err_addr     (ct_err_addr),
      .ct_drop_valid   (ct_drop_valid),
      .ct_drop_ded     (ct_drop_ded),
      .ct_ctr_err      (ct_ctr_err),
      .ct_init_done    (ct_init_done)
  );

  // ==========================================================================
  // Scrubber and repair engine
  // ==========================================================================

  // reports and status to the registers
  wire sr_inj_done;
  wire sr_err_valid;
  wire sr_err_ded;
  wire [ERR_TABLE_W-1:0] sr_err_table;
  wire [LOG_SYN_W-1:0] sr_err_syndrome;
  wire [LOG_ADDR_W-1:0] sr_err_addr;
  wire sr_drop_valid;
  wire sr_shadow_lost;
  wire sr_scrub_pass;
  wire sr_rbd_done;
  wire [15:0] sr_rbd_cycles;
  wire sr_repair_open;

  // rebuild lock of the update engine
  wire [ROWS-1:0] sr_lock_req;

  assign ue_sr_lock_req = sr_lock_req;

  // shadow side of the rebuild, sweep and injection
  wire [SH_PBANKS-1:0] sr_sh_rd_req;
  wire [SH_PBANKS*SH_ADDR_W-1:0] sr_sh_rd_addr;
  wire sr_sh_scrub_go;
  wire sr_sh_inj_go;
  wire [ERR_TABLE_W-1:0] sr_sh_inj_table;
  wire [LOG_ADDR_W-1:0] sr_sh_inj_addr;
  wire [15:0] sr_sh_inj_bit0;
  wire [15:0] sr_sh_inj_bit1;
  wire sr_sh_inj_two;
  wire [SH_PBANKS-1:0] sh_sr_rd_gnt;
  wire [SH_PBANKS-1:0] sh_sr_rd_valid;
  wire [SH_PBANKS*KEY_BITS-1:0] sh_sr_rd_value;
  wire [SH_PBANKS*KEY_BITS-1:0] sh_sr_rd_mask;
  wire [SH_PBANKS*SH_META_W-1:0] sh_sr_rd_meta;
  wire [SH_PBANKS-1:0] sh_sr_rd_ded;
  wire [SH_PBANKS-1:0] sh_sr_rd_free;
  wire sh_err_valid;
  wire sh_err_ded;
  wire [ERR_TABLE_W-1:0] sh_err_table;
  wire [LOG_SYN_W-1:0] sh_err_syndrome;
  wire [LOG_ADDR_W-1:0] sh_err_addr;
  wire sh_err_ready;
  wire sh_shadow_lost;
  wire sh_scrub_done;
  wire sh_inj_done;

  // Rule shadow
  dw_sh u_sh (
      .clk               (clk),
      .rst_n             (acl_rst_n),
      .sh_init_done      (sh_init_done),
      .ue_sh_rec_en      (ue_sh_rec_en),
      .ue_sh_rec_key_we  (ue_sh_rec_key_we),
      .ue_sh_rec_meta_we (ue_sh_rec_meta_we),
      .ue_sh_rec_addr    (ue_sh_rec_addr),
      .ue_sh_rec_value   (ue_sh_rec_value),
      .ue_sh_rec_mask    (ue_sh_rec_mask),
      .ue_sh_rec_meta    (ue_sh_rec_meta),
      .sh_rec_rd_valid   (sh_rec_rd_valid),
      .sh_rec_rd_value   (sh_rec_rd_value),
      .sh_rec_rd_mask    (sh_rec_rd_mask),
      .sh_rec_rd_meta    (sh_rec_rd_meta),
      .sh_rec_rd_sec     (sh_rec_rd_sec),
      .sh_rec_rd_ded     (sh_rec_rd_ded),
      .ue_sh_map_en      (ue_sh_map_en),
      .ue_sh_map_we      (ue_sh_map_we),
      .ue_sh_map_rid     (ue_sh_map_rid),
      .ue_sh_map_data    (ue_sh_map_data),
      .sh_map_rd_valid   (sh_map_rd_valid),
      .sh_map_rd_data    (sh_map_rd_data),
      .sh_map_rd_sec     (sh_map_rd_sec),
      .sh_map_rd_ded     (sh_map_rd_ded),
      .ue_sh_pi_wr_en    (ue_sh_pi_wr_en),
      .ue_sh_pi_wr_pos   (ue_sh_pi_wr_pos),
      .ue_sh_pi_wr_prio  (ue_sh_pi_wr_prio),
      .ue_sh_pi_ld_en    (ue_sh_pi_ld_en),
      .ue_sh_pi_ld_row   (ue_sh_pi_ld_row),
      .sh_pi_row_prio    (sh_pi_row_prio),
      .sh_pi_row_sec     (sh_pi_row_sec),
      .sh_pi_row_ded     (sh_pi_row_ded),
      .sh_pi_row_err     (sh_pi_row_err),
      .ue_sh_hold_req    (ue_sh_hold_req),
      .sh_hold_done      (sh_hold_done),
      .ue_sh_pb_wr_en    (ue_sh_pb_wr_en),
      .ue_sh_pb_wr_row   (ue_sh_pb_wr_row),
      .ue_sh_pb_wr_high  (ue_sh_pb_wr_high),
      .ue_sh_pb_wr_low   (ue_sh_pb_wr_low),
      .ue_sh_pb_wr_unk   (ue_sh_pb_wr_unk),
      .sh_pb_high        (sh_pb_high),
      .sh_pb_low         (sh_pb_low),
      .sh_pb_sec         (sh_pb_sec),
      .sh_pb_ded         (sh_pb_ded),
      .sh_pb_err         (sh_pb_err),
      .ue_sh_occ_wr_en   (ue_sh_occ_wr_en),
      .ue_sh_occ_wr_pos  (ue_sh_occ_wr_pos),
      .ue_sh_occ_wr_value(ue_sh_occ_wr_value),
      .sh_occ_bits       (sh_occ_bits),
      .sh_occ_sec        (sh_occ_sec),
      .sh_occ_ded        (sh_occ_ded),
      .sh_occ_err        (sh_occ_err),
      .sr_sh_rd_req      (sr_sh_rd_req),
      .sr_sh_rd_addr     (sr_sh_rd_addr),
      .sh_sr_rd_gnt      (sh_sr_rd_gnt),
      .sh_sr_rd_valid    (sh_sr_rd_valid),
      .sh_sr_rd_value    (sh_sr_rd_value),
      .sh_sr_rd_mask     (sh_sr_rd_mask),
      .sh_sr_rd_meta     (sh_sr_rd_meta),
      .sh_sr_rd_ded      (sh_sr_rd_ded),
      .sh_sr_rd_free     (sh_sr_rd_free),
      .sh_err_valid      (sh_err_valid),
      .sh_err_ded        (sh_err_ded),
      .sh_err_table      (sh_err_table),
      .sh_err_syndrome   (sh_err_syndrome),
      .sh_err_addr       (sh_err_addr),
      .sh_err_ready      (sh_err_ready),
      .sh_shadow_lost    (sh_shadow_lost),
      .sr_sh_scrub_go    (sr_sh_scrub_go),
      .sh_scrub_done     (sh_scrub_done),
      .sr_sh_inj_go      (sr_sh_inj_go),
      .sr_sh_inj_table   (sr_sh_inj_table),
      .sr_sh_inj_addr    (sr_sh_inj_addr),
      .sr_sh_inj_bit0    (sr_sh_inj_bit0),
      .sr_sh_inj_bit1    (sr_sh_inj_bit1),
      .sr_sh_inj_two     (sr_sh_inj_two),
      .sh_inj_done       (sh_inj_done)
  );

  dw_sr u_sr (
      .clk                (clk),
      .rst_n              (acl_rst_n),
      .acl_init_done      (acl_init_done),
      .rg_scrub_en        (rg_scrub_en),
      .rg_scrub_ivl       (rg_scrub_ivl),
      .rg_inj_go          (rg_inj_go),
      .rg_inj_table       (rg_inj_table),
      .rg_inj_addr        (rg_inj_addr),
      .rg_inj_bit0        (rg_inj_bit0),
      .rg_inj_bit1        (rg_inj_bit1),
      .rg_inj_two         (rg_inj_two),
      .sr_inj_done        (sr_inj_done),
      .sr_err_valid       (sr_err_valid),
      .sr_err_ded         (sr_err_ded),
      .sr_err_table       (sr_err_table),
      .sr_err_syndrome    (sr_err_syndrome),
      .sr_err_addr        (sr_err_addr),
      .sr_drop_valid      (sr_drop_valid),
      .sr_shadow_lost     (sr_shadow_lost),
      .sr_scrub_pass      (sr_scrub_pass),
      .sr_rbd_done        (sr_rbd_done),
      .sr_rbd_cycles      (sr_rbd_cycles),
      .sr_repair_open     (sr_repair_open),
      .sr_tok_pri_valid   (sr_tok_pri_valid),
      .sr_tok_pri_ready   (sr_tok_pri_ready),
      .sr_tok_pri_data    (sr_tok_pri_data),
      .sr_tok_bub_valid   (sr_tok_bub_valid),
      .sr_tok_bub_ready   (sr_tok_bub_ready),
      .sr_tok_bub_data    (sr_tok_bub_data),
      .sr_rep_data        (sr_rep_data),
      .bv_err_valid       (bv_err_valid),
      .bv_err_ded         (bv_err_ded),
      .bv_err_table       (bv_err_table),
      .bv_err_row         (bv_err_row),
      .bv_err_stage       (bv_err_stage),
      .bv_err_word        (bv_err_word),
      .bv_err_bit         (bv_err_bit),
      .bv_err_value       (bv_err_value),
      .bv_err_syndrome    (bv_err_syndrome),
      .at_err_valid       (at_err_valid),
      .at_err_ded         (at_err_ded),
      .at_err_pos         (at_err_pos),
      .at_err_syndrome    (at_err_syndrome),
      .at_err_bit         (at_err_bit),
      .at_err_value       (at_err_value),
      .ss_slot_tok        (ss_slot_tok),
      .sr_lock_req        (sr_lock_req),
      .ue_lock_ack        (ue_lock_ack),
      .ue_lost_fixed_valid(ue_lost_fixed_valid),
      .ue_lost_fixed_row  (ue_lost_fixed_row),
      .ss_bind_copy_ok    (ss_bind_copy_ok),
      .ue_bind_lost       (ue_bind_lost),
      .sr_sh_rd_req       (sr_sh_rd_req),
      .sr_sh_rd_addr      (sr_sh_rd_addr),
      .sh_sr_rd_gnt       (sh_sr_rd_gnt),
      .sh_sr_rd_valid     (sh_sr_rd_valid),
      .sh_sr_rd_value     (sh_sr_rd_value),
      .sh_sr_rd_mask      (sh_sr_rd_mask),
      .sh_sr_rd_meta      (sh_sr_rd_meta),
      .sh_sr_rd_ded       (sh_sr_rd_ded),
      .sh_sr_rd_free      (sh_sr_rd_free),
      .sh_err_valid       (sh_err_valid),
      .sh_err_ded         (sh_err_ded),
      .sh_err_table       (sh_err_table),
      .sh_err_syndrome    (sh_err_syndrome),
      .sh_err_addr        (sh_err_addr),
      .sh_err_ready       (sh_err_ready),
      .sh_shadow_lost     (sh_shadow_lost),
      .sr_sh_scrub_go     (sr_sh_scrub_go),
      .sh_scrub_done      (sh_scrub_done),
      .sr_sh_inj_go       (sr_sh_inj_go),
      .sr_sh_inj_table    (sr_sh_inj_table),
      .sr_sh_inj_addr     (sr_sh_inj_addr),
      .sr_sh_inj_bit0     (sr_sh_inj_bit0),
      .sr_sh_inj_bit1     (sr_sh_inj_bit1),
      .sr_sh_inj_two      (sr_sh_inj_two),
      .sh_inj_done        (sh_inj_done)
  );

  // ==========================================================================
  // Registers
  // ==========================================================================

  dw_rg u_rg (
      .ue_bind_err_valid   (ue_bind_err_valid),
      .ue_bind_err_ded     (ue_bind_err_ded),
      .ue_bind_err_syndrome(ue_bind_err_syndrome),
      .ue_bind_err_addr    (ue_bind_err_addr),
      .rg_bind_inj_ss      (rg_bind_inj_ss),
      .rg_bind_inj_ue      (rg_bind_inj_ue),
      .clk                 (clk),
      .rst_n               (acl_rst_n),
      .s_axil_awvalid      (s_axil_awvalid),
      .s_axil_awready      (s_axil_awready),
      .s_axil_awaddr       (s_axil_awaddr),
      .s_axil_awprot       (s_axil_awprot),
      .s_axil_wvalid       (s_axil_wvalid),
      .s_axil_wready       (s_axil_wready),
      .s_axil_wdata        (s_axil_wdata),
      .s_axil_wstrb        (s_axil_wstrb),
      .s_axil_bvalid       (s_axil_bvalid),
      .s_axil_bready       (s_axil_bready),
      .s_axil_bresp        (s_axil_bresp),
      .s_axil_arvalid      (s_axil_arvalid),
      .s_axil_arready      (s_axil_arready),
      .s_axil_araddr       (s_axil_araddr),
      .s_axil_arprot       (s_axil_arprot),
      .s_axil_rvalid       (s_axil_rvalid),
      .s_axil_rready       (s_axil_rready),
      .s_axil_rdata        (s_axil_rdata),
      .s_axil_rresp        (s_axil_rresp),
      .irq                 (irq),
      .acl_init_done       (acl_init_done),
      .rg_prof_ctrl        (rg_prof_ctrl),
      .rg_prof_miss        (rg_prof_miss),
      .rg_prof_fail        (rg_prof_fail),
      .rg_range            (rg_range),
      .rg_cfg_bad          (rg_cfg_bad),
      .ue_bind_state       (ue_bind_state),
      .ue_prof_bound       (ue_prof_bound),
      .s_cmd_tvalid        (s_cmd_tvalid),
      .s_cmd_tready        (s_cmd_tready),
      .s_cmd_tdata         (s_cmd_tdata),
      .s_cmd_tlast         (s_cmd_tlast),
      .m_cpl_tvalid        (m_cpl_tvalid),
      .m_cpl_tready        (m_cpl_tready),
      .m_cpl_tdata         (m_cpl_tdata),
      .m_cpl_tlast         (m_cpl_tlast),
      .ue_cpl_event        (ue_cpl_event),
      .ue_cpl_refused      (ue_cpl_refused),
      .ue_cpl_moves        (ue_cpl_moves),
      .ue_cpl_latency      (ue_cpl_latency),
      .ue_busy             (ue_busy),
      .kb_accept           (kb_accept),
      .ss_forced_bubble    (ss_forced_bubble),
      .ss_bind_bad         (ss_bind_bad),
      .ss_bind_err_valid   (ss_bind_err_valid),
      .ss_bind_err_ded     (ss_bind_err_ded),
      .ss_bind_err_syndrome(ss_bind_err_syndrome),
      .ss_bind_err_addr    (ss_bind_err_addr),
      .ue_cpl_restore      (ue_cpl_restore),
      .rg_scrub_en         (rg_scrub_en),
      .rg_scrub_ivl        (rg_scrub_ivl),
      .rg_inj_go           (rg_inj_go),
      .rg_inj_table        (rg_inj_table),
      .rg_inj_addr         (rg_inj_addr),
      .rg_inj_bit0         (rg_inj_bit0),
      .rg_inj_bit1         (rg_inj_bit1),
      .rg_inj_two          (rg_inj_two),
      .sr_inj_done         (sr_inj_done),
      .ct_inj_done         (ct_inj_done),
      .sr_err_valid        (sr_err_valid),
      .sr_err_ded          (sr_err_ded),
      .sr_err_table        (sr_err_table),
      .sr_err_syndrome     (sr_err_syndrome),
      .sr_err_addr         (sr_err_addr),
      .sr_drop_valid       (sr_drop_valid),
      .sr_shadow_lost      (sr_shadow_lost),
      .sr_scrub_pass       (sr_scrub_pass),
      .sr_rbd_done         (sr_rbd_done),
      .sr_rbd_cycles       (sr_rbd_cycles),
      .sr_repair_open      (sr_repair_open),
      .ct_err_valid        (ct_err_valid),
      .ct_err_ded          (ct_err_ded),
      .ct_err_syndrome     (ct_err_syndrome),
      .ct_err_addr         (ct_err_addr),
      .ct_drop_valid       (ct_drop_valid),
      .ct_drop_ded         (ct_drop_ded),
      .ct_ctr_err          (ct_ctr_err),
      .rg_snap_go          (rg_snap_go),
      .rg_snap_rid         (rg_snap_rid),
      .rg_snap_clear       (rg_snap_clear),
      .ct_snap_done        (ct_snap_done),
      .ct_snap_pkt         (ct_snap_pkt),
      .ct_snap_byte        (ct_snap_byte),
      .ct_snap_err         (ct_snap_err)
  );

endmodule
