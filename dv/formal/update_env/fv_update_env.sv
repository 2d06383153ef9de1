// ============================================================================
// fv_update_env.sv: update path with a legal command source
// ============================================================================

module fv_update_env #(
    parameter integer RID_LIMIT = 8,
    parameter integer CMD_GAP   = 16,
    parameter integer LK_ALWAYS = 0,
    parameter integer KEY_W     = 12,
    parameter integer QUIET     = 0,
    parameter integer PROGRAM   = 0
) (
    input wire clk,
    input wire rst_n,

    // free choices
    input wire             lk_offer,
    input wire [KEY_W-1:0] lk_key,
    input wire             cmd_go,
    input wire [      1:0] cmd_kind,
    input wire             cmd_actonly,
    input wire [      2:0] cmd_rid,
    input wire [     15:0] cmd_prio,
    input wire [KEY_W-1:0] cmd_value,
    input wire [KEY_W-1:0] cmd_mask,
    input wire [     63:0] cmd_action,

    // lookups and results
    output wire         preload_done,
    output wire         program_done,
    output wire         lk_accept,
    output wire         res_valid,
    output wire [127:0] res_data,

    // commands and completions
    output wire         cmd_offer_first,
    output wire         cmd_first,
    output wire         cmd_inflight,
    output wire         cmd_rule,
    output wire         cpl_fire,
    output wire [255:0] cpl_data,

    // update tokens at the scheduler
    output wire tok_valid,
    output wire tok_ready,
    output wire tok_verify,

    // rule model, committed and with the command in flight applied
    output wire [RID_LIMIT-1:0]    model_live,
    output wire [RID_LIMIT*16-1:0] model_prio,
    output wire [RID_LIMIT*KEY_W-1:0] model_value,
    output wire [RID_LIMIT*KEY_W-1:0] model_mask,
    output wire [RID_LIMIT*64-1:0] model_action,
    output wire [RID_LIMIT-1:0]    next_live,
    output wire [RID_LIMIT*16-1:0] next_prio,
    output wire [RID_LIMIT*KEY_W-1:0] next_value,
    output wire [RID_LIMIT*KEY_W-1:0] next_mask,
    output wire [RID_LIMIT*64-1:0] next_action
);

  `include "dw_acl_defs.vh"

  localparam [1:0] KIND_INSERT = 2'd0;
  localparam [1:0] KIND_DELETE = 2'd1;
  localparam [1:0] KIND_MODIFY = 2'd2;

  localparam [1:0] SRC_IDLE = 2'd0;
  localparam [1:0] SRC_SEND = 2'd1;
  localparam [1:0] SRC_WAIT = 2'd2;

  localparam integer GAP_W = 6;

  // ==========================================================================
  // Interconnect
  // ==========================================================================

  wire [PROFILES*PROF_CTRL_W-1:0] rg_prof_ctrl;
  wire [PROFILES*ACT_W-1:0] rg_prof_miss;
  wire [PROFILES*ACT_W-1:0] rg_prof_fail;

  wire bv_init_done;
  wire at_init_done;
  wire ue_init_done;
  wire acl_init_done;

  wire ss_lk_ready;
  wire s_cmd_tvalid;
  wire s_cmd_tready;
  wire [CMD_DATA_W-1:0] s_cmd_tdata;
  wire s_cmd_tlast;
  wire m_cpl_tvalid;
  wire [CMD_DATA_W-1:0] m_cpl_tdata;

  wire ue_tok_valid;
  wire ue_tok_ready;
  wire [TOK_W-1:0] ue_tok_data;

  wire [ROWS*KEY_BITS-1:0] ss_slot_row_key;
  wire [TOK_W-1:0] ss_slot_tok;
  wire [SIDE_W-1:0] ss_slot_side;

  wire ss_bind_pick;
  wire [PAIRS*BIND_W-1:0] ss_bind_copy;
  wire [PAIRS-1:0] ss_bind_copy_ok;
  wire [PAIRS-1:0] ss_bind_written;
  wire [PAIRS-1:0] ss_bind_lost;
  wire [PAIRS-1:0] ue_bind_lost;

  wire [ROWS*SLOTS-1:0] bv_out_vec;
  wire [ROWS-1:0] bv_out_ded;
  wire [SIDE_W-1:0] bv_out_side;

  wire pr_out_hit;
  wire [POS_W-1:0] pr_out_pos;
  wire pr_out_ded;
  wire [SIDE_W-1:0] pr_out_side;

  wire at_res_valid;
  wire [RS_DATA_W-1:0] at_res_data;

  // Every profile is IPv4 with no options, and miss and fail-safe actions
  // are zero, so a result is told apart by its flags.
  assign rg_prof_ctrl  = {PROFILES * PROF_CTRL_W{1'b0}};
  assign rg_prof_miss  = {PROFILES * ACT_W{1'b0}};
  assign rg_prof_fail  = {PROFILES * ACT_W{1'b0}};
  assign acl_init_done = bv_init_done & at_init_done & ue_init_done;

  // ==========================================================================
  // Lookup front end
  // ==========================================================================

  // The key builder and range encoder are replaced by a delay line of their
  // latency, so the scheduler sees a lookup four cycles after its accept.
  localparam integer FRONT_DELAY = 4;

  reg [FRONT_DELAY-1:0] front_valid_q;
  reg [KEY_BITS-1:0] front_key_q[0:FRONT_DELAY-1];
  wire [KEY_WIDE_W-1:0] re_key;
  integer stage;

  assign lk_accept = (LK_ALWAYS != 0 ? 1'b1 : lk_offer) & preload_done & ss_lk_ready;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      front_valid_q <= {FRONT_DELAY{1'b0}};
    end else begin
      front_valid_q <= {front_valid_q[FRONT_DELAY-2:0], lk_accept};
    end
  end

  always @(posedge clk) begin
    front_key_q[0] <= lk_key;
    for (stage = 1; stage < FRONT_DELAY; stage = stage + 1) begin
      front_key_q[stage] <= front_key_q[stage-1];
    end
  end

  assign re_key = {
    {(KEY_WIDE_W - KEY_NARROW_W - KEY_BITS) {1'b0}},
    front_key_q[FRONT_DELAY-1],
    {(KEY_NARROW_W - KEY_BITS) {1'b0}},
    front_key_q[FRONT_DELAY-1]
  };

  // ==========================================================================
  // Units under proof
  // ==========================================================================

  dw_ss u_ss (
      .clk                 (clk),
      .rst_n               (rst_n),
      .acl_init_done       (acl_init_done),
      .ro_credit_ok        (1'b1),
      .ss_lk_ready         (ss_lk_ready),
      .kb_accept           (lk_accept),
      .re_valid            (front_valid_q[FRONT_DELAY-1]),
      .re_key              (re_key),
      .re_wide             (1'b0),
      .re_prof             ({PROF_W{1'b0}}),
      .re_len              ({LEN_W{1'b0}}),
      .ue_tok_valid        (ue_tok_valid),
      .ue_tok_ready        (ue_tok_ready),
      .ue_tok_data         (ue_tok_data),
      .sr_tok_pri_valid    (1'b0),
      .sr_tok_pri_ready    (),
      .sr_tok_pri_data     ({TOK_W{1'b0}}),
      .sr_tok_bub_valid    (1'b0),
      .sr_tok_bub_ready    (),
      .sr_tok_bub_data     ({TOK_W{1'b0}}),
      .ss_slot_row_key     (ss_slot_row_key),
      .ss_slot_tok         (ss_slot_tok),
      .ss_slot_side        (ss_slot_side),
      .ss_forced_bubble    (),
      .ss_bind_bad         (),
      .ss_bind_lost        (ss_bind_lost),
      .ss_bind_err_valid   (),
      .ss_bind_err_ded     (),
      .ss_bind_err_syndrome(),
      .ss_bind_err_addr    (),
      .ss_bind_pick        (ss_bind_pick),
      .ss_bind_copy        (ss_bind_copy),
      .ss_bind_copy_ok     (ss_bind_copy_ok),
      .ss_bind_written     (ss_bind_written),
      .ue_bind_lost        (ue_bind_lost),
      .rg_bind_inj_ss      (1'b0),
      .rg_inj_addr         ({LOG_ADDR_W{1'b0}}),
      .rg_inj_bit0         (16'd0),
      .rg_inj_bit1         (16'd0),
      .rg_inj_two          (1'b0)
  );

  dw_bv u_bv (
      .clk            (clk),
      .rst_n          (rst_n),
      .ss_slot_row_key(ss_slot_row_key),
      .ss_slot_tok    (ss_slot_tok),
      .ss_slot_side   (ss_slot_side),
      .sr_rep_data    ({ARR_CW_W{1'b0}}),
      .bv_init_done   (bv_init_done),
      .bv_out_vec     (bv_out_vec),
      .bv_out_ded     (bv_out_ded),
      .bv_out_side    (bv_out_side),
      .bv_err_valid   (),
      .bv_err_ded     (),
      .bv_err_table   (),
      .bv_err_row     (),
      .bv_err_stage   (),
      .bv_err_word    (),
      .bv_err_bit     (),
      .bv_err_value   (),
      .bv_err_syndrome()
  );

  dw_pr u_pr (
      .clk        (clk),
      .rst_n      (rst_n),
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
      .rst_n           (rst_n),
      .rg_prof_miss    (rg_prof_miss),
      .rg_prof_fail    (rg_prof_fail),
      .rg_cfg_bad      ({PROFILES{1'b0}}),
      .pr_out_hit      (pr_out_hit),
      .pr_out_pos      (pr_out_pos),
      .pr_out_ded      (pr_out_ded),
      .pr_out_side     (pr_out_side),
      .at_init_done    (at_init_done),
      .at_res_valid    (at_res_valid),
      .at_res_data     (at_res_data),
      .at_err_valid    (),
      .at_err_ded      (),
      .at_err_pos      (),
      .at_err_syndrome (),
      .at_err_bit      (),
      .at_err_value    (),
      .at_ctr_clr_valid(),
      .at_ctr_clr_rid  ()
  );

  assign tok_valid  = ue_tok_valid;
  assign tok_ready  = ue_tok_ready;
  assign tok_verify = (ue_tok_data[0+:TOK_KIND_W] == TK_COLRV);

  assign res_valid  = at_res_valid;
  assign res_data   = at_res_data;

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
  wire [SLOTS-1:0] sh_pi_row_err;
  wire ue_sh_hold_req;
  wire sh_hold_done;
  wire [ROWS-1:0] sh_pb_err;
  wire [POSITIONS/VAL_DATA_W-1:0] sh_occ_err;
  wire ue_sh_pb_wr_en;
  wire [ROW_W-1:0] ue_sh_pb_wr_row;
  wire [PRIO_W-1:0] ue_sh_pb_wr_high;
  wire [PRIO_W-1:0] ue_sh_pb_wr_low;
  wire [ROWS*PRIO_W-1:0] sh_pb_high;
  wire [ROWS*PRIO_W-1:0] sh_pb_low;
  wire ue_sh_occ_wr_en;
  wire [POS_W-1:0] ue_sh_occ_wr_pos;
  wire ue_sh_occ_wr_value;
  wire [POSITIONS-1:0] sh_occ_bits;

  dw_ue u_ue (
      .rg_bind_inj_ue      (1'b0),
      .rg_inj_addr         ({LOG_ADDR_W{1'b0}}),
      .rg_inj_bit0         (16'd0),
      .rg_inj_bit1         (16'd0),
      .rg_inj_two          (1'b0),
      .ss_bind_pick        (ss_bind_pick),
      .ss_bind_copy        (ss_bind_copy),
      .ss_bind_copy_ok     (ss_bind_copy_ok),
      .ss_bind_written     (ss_bind_written),
      .ue_bind_lost        (ue_bind_lost),
      .ue_bind_err_valid   (),
      .ue_bind_err_ded     (),
      .ue_bind_err_syndrome(),
      .ue_bind_err_addr    (),
      .clk                 (clk),
      .rst_n               (rst_n),
      .acl_init_done       (acl_init_done),
      .rg_prof_ctrl        (rg_prof_ctrl),
      .s_cmd_tvalid        (s_cmd_tvalid),
      .s_cmd_tready        (s_cmd_tready),
      .s_cmd_tdata         (s_cmd_tdata),
      .s_cmd_tlast         (s_cmd_tlast),
      .m_cpl_tvalid        (m_cpl_tvalid),
      .m_cpl_tready        (1'b1),
      .m_cpl_tdata         (m_cpl_tdata),
      .m_cpl_tlast         (),
      .ue_tok_valid        (ue_tok_valid),
      .ue_tok_ready        (ue_tok_ready),
      .ue_tok_data         (ue_tok_data),
      .ue_init_done        (ue_init_done),
      .ue_bind_state       (),
      .ue_prof_bound       (),
      .ue_cpl_event        (),
      .ue_cpl_refused      (),
      .ue_cpl_moves        (),
      .ue_cpl_latency      (),
      .ue_busy             (),
      .ue_cpl_restore      (),
      .sr_lock_req         ({ROWS{1'b0}}),
      .ue_lock_ack         (),
      .ue_lost_fixed_valid (),
      .ue_lost_fixed_row   (),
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
      .ue_sh_hold_req      (ue_sh_hold_req),
      .sh_hold_done        (sh_hold_done),
      .sh_pb_err           (sh_pb_err),
      .sh_occ_err          (sh_occ_err),
      .ue_sh_pb_wr_en      (ue_sh_pb_wr_en),
      .ue_sh_pb_wr_row     (ue_sh_pb_wr_row),
      .ue_sh_pb_wr_high    (ue_sh_pb_wr_high),
      .ue_sh_pb_wr_low     (ue_sh_pb_wr_low),
      .sh_pb_high          (sh_pb_high),
      .sh_pb_low           (sh_pb_low),
      .ue_sh_occ_wr_en     (ue_sh_occ_wr_en),
      .ue_sh_occ_wr_pos    (ue_sh_occ_wr_pos),
      .ue_sh_occ_wr_value  (ue_sh_occ_wr_value),
      .sh_occ_bits         (sh_occ_bits)
  );

  dw_sh u_sh (
      .clk               (clk),
      .rst_n             (rst_n),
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
      .sh_rec_rd_sec     (),
      .sh_rec_rd_ded     (sh_rec_rd_ded),
      .ue_sh_map_en      (ue_sh_map_en),
      .ue_sh_map_we      (ue_sh_map_we),
      .ue_sh_map_rid     (ue_sh_map_rid),
      .ue_sh_map_data    (ue_sh_map_data),
      .sh_map_rd_valid   (sh_map_rd_valid),
      .sh_map_rd_data    (sh_map_rd_data),
      .sh_map_rd_sec     (),
      .sh_map_rd_ded     (sh_map_rd_ded),
      .ue_sh_pi_wr_en    (ue_sh_pi_wr_en),
      .ue_sh_pi_wr_pos   (ue_sh_pi_wr_pos),
      .ue_sh_pi_wr_prio  (ue_sh_pi_wr_prio),
      .ue_sh_pi_ld_en    (ue_sh_pi_ld_en),
      .ue_sh_pi_ld_row   (ue_sh_pi_ld_row),
      .sh_pi_row_prio    (sh_pi_row_prio),
      .sh_pi_row_err     (sh_pi_row_err),
      .ue_sh_hold_req    (ue_sh_hold_req),
      .sh_hold_done      (sh_hold_done),
      .sh_pb_err         (sh_pb_err),
      .sh_occ_err        (sh_occ_err),
      .sh_pi_row_sec     (),
      .sh_pi_row_ded     (),
      .ue_sh_pb_wr_en    (ue_sh_pb_wr_en),
      .ue_sh_pb_wr_row   (ue_sh_pb_wr_row),
      .ue_sh_pb_wr_high  (ue_sh_pb_wr_high),
      .ue_sh_pb_wr_low   (ue_sh_pb_wr_low),
      .sh_pb_high        (sh_pb_high),
      .sh_pb_low         (sh_pb_low),
      .sh_pb_sec         (),
      .sh_pb_ded         (),
      .ue_sh_occ_wr_en   (ue_sh_occ_wr_en),
      .ue_sh_occ_wr_pos  (ue_sh_occ_wr_pos),
      .ue_sh_occ_wr_value(ue_sh_occ_wr_value),
      .sh_occ_bits       (sh_occ_bits),
      .sh_occ_sec        (),
      .sh_occ_ded        (),
      .sr_sh_rd_req      (2'b00),
      .sr_sh_rd_addr     ({2 * SH_ADDR_W{1'b0}}),
      .sh_sr_rd_gnt      (),
      .sh_sr_rd_valid    (),
      .sh_sr_rd_value    (),
      .sh_sr_rd_mask     (),
      .sh_sr_rd_meta     (),
      .sh_sr_rd_ded      (),
      .sh_err_valid      (),
      .sh_err_ded        (),
      .sh_err_table      (),
      .sh_err_syndrome   (),
      .sh_err_addr       (),
      .sh_err_ready      (1'b1),
      .sh_shadow_lost    (),
      .sr_sh_scrub_go    (1'b0),
      .sh_scrub_done     (),
      .sr_sh_inj_go      (1'b0),
      .sr_sh_inj_table   ({ERR_TABLE_W{1'b0}}),
      .sr_sh_inj_addr    ({LOG_ADDR_W{1'b0}}),
      .sr_sh_inj_bit0    (16'd0),
      .sr_sh_inj_bit1    (16'd0),
      .sr_sh_inj_two     (1'b0),
      .sh_inj_done       ()
  );

  // ==========================================================================
  // Rule model
  // ==========================================================================

  reg [RID_LIMIT-1:0] live_q;
  reg [15:0] prio_q[0:RID_LIMIT-1];
  reg [KEY_BITS-1:0] value_q[0:RID_LIMIT-1];
  reg [KEY_BITS-1:0] mask_q[0:RID_LIMIT-1];
  reg [63:0] action_q[0:RID_LIMIT-1];

  // command held by the source
  reg [1:0] src_state_q;
  reg src_pre_q;
  reg src_bound_q;
  reg src_bind_q;
  reg [1:0] src_beat_q;
  reg [GAP_W-1:0] src_gap_q;
  reg [1:0] hold_kind_q;
  reg hold_actonly_q;
  reg [2:0] hold_rid_q;
  reg [15:0] hold_prio_q;
  reg [KEY_BITS-1:0] hold_value_q;
  reg [KEY_BITS-1:0] hold_mask_q;
  reg [63:0] hold_action_q;
  reg [15:0] src_tag_q;

  integer rid;

  // model outputs
  genvar entry;
  generate
    for (entry = 0; entry < RID_LIMIT; entry = entry + 1) begin : g_model
      wire hit_entry;
      assign hit_entry = !src_bind_q && (hold_rid_q == entry);

      assign model_live[entry] = live_q[entry];
      assign model_prio[entry*16+:16] = prio_q[entry];
      assign model_value[entry*KEY_BITS+:KEY_BITS] = value_q[entry];
      assign model_mask[entry*KEY_BITS+:KEY_BITS] = mask_q[entry];
      assign model_action[entry*64+:64] = action_q[entry];

      assign next_live[entry] = hit_entry ? (hold_kind_q != KIND_DELETE) : live_q[entry];
      assign next_prio[entry*16+:16] =
          (hit_entry && !(hold_kind_q == KIND_MODIFY && hold_actonly_q)) ?
          hold_prio_q : prio_q[entry];
      assign next_value[entry*KEY_BITS+:KEY_BITS] =
          (hit_entry && !(hold_kind_q == KIND_MODIFY && hold_actonly_q)) ?
          hold_value_q : value_q[entry];
      assign next_mask[entry*KEY_BITS+:KEY_BITS] =
          (hit_entry && !(hold_kind_q == KIND_MODIFY && hold_actonly_q)) ?
          hold_mask_q : mask_q[entry];
      assign next_action[entry*64+:64] = hit_entry ? hold_action_q : action_q[entry];
    end
  endgenerate

  // ==========================================================================
  // Program
  // ==========================================================================

  // Fixed commands sent after the bind. The first QUIET are inserts sent
  // back to back with no lookups, to build a table of six rules with those
  // of priority 3 and 1 in neighbouring positions. The rest run under
  // lookups: an insert between those two, which moves one rule, a full
  // modify to the lowest priority, an action-only modify and a delete.
  localparam integer PROGRAM_W = 4;

  reg [PROGRAM_W-1:0] prog_count_q;
  reg [1:0] prog_kind;
  reg prog_actonly;
  reg [2:0] prog_rid;
  reg [15:0] prog_prio;
  reg [KEY_W-1:0] prog_value;
  reg [KEY_W-1:0] prog_mask;
  reg [3:0] prog_action;

  // Column-aligned command table
  // verilog_format: off
  always @(*) begin
    case (prog_count_q)
      4'd0:    {prog_kind, prog_actonly, prog_rid, prog_prio, prog_value, prog_mask, prog_action} = {KIND_INSERT, 1'b0, 3'd0, 16'd7, 12'h001, 12'h00f, 4'd1};
      4'd1:    {prog_kind, prog_actonly, prog_rid, prog_prio, prog_value, prog_mask, prog_action} = {KIND_INSERT, 1'b0, 3'd1, 16'd5, 12'h002, 12'h00f, 4'd2};
      4'd2:    {prog_kind, prog_actonly, prog_rid, prog_prio, prog_value, prog_mask, prog_action} = {KIND_INSERT, 1'b0, 3'd2, 16'd3, 12'h000, 12'h001, 4'd3};
      4'd3:    {prog_kind, prog_actonly, prog_rid, prog_prio, prog_value, prog_mask, prog_action} = {KIND_INSERT, 1'b0, 3'd3, 16'd1, 12'h000, 12'h000, 4'd4};
      4'd4:    {prog_kind, prog_actonly, prog_rid, prog_prio, prog_value, prog_mask, prog_action} = {KIND_INSERT, 1'b0, 3'd4, 16'd6, 12'h003, 12'h00f, 4'd5};
      4'd5:    {prog_kind, prog_actonly, prog_rid, prog_prio, prog_value, prog_mask, prog_action} = {KIND_INSERT, 1'b0, 3'd5, 16'd4, 12'h010, 12'h0f0, 4'd6};
      4'd6:    {prog_kind, prog_actonly, prog_rid, prog_prio, prog_value, prog_mask, prog_action} = {KIND_INSERT, 1'b0, 3'd6, 16'd2, 12'h004, 12'h00c, 4'd7};
      4'd7:    {prog_kind, prog_actonly, prog_rid, prog_prio, prog_value, prog_mask, prog_action} = {KIND_MODIFY, 1'b0, 3'd1, 16'd0, 12'h002, 12'h00e, 4'd8};
      4'd8:    {prog_kind, prog_actonly, prog_rid, prog_prio, prog_value, prog_mask, prog_action} = {KIND_MODIFY, 1'b1, 3'd0, 16'd7, 12'h001, 12'h00f, 4'd9};
      default: {prog_kind, prog_actonly, prog_rid, prog_prio, prog_value, prog_mask, prog_action} = {KIND_DELETE, 1'b0, 3'd2, 16'd3, 12'h000, 12'h001, 4'd3};
    endcase
  end
  // verilog_format: on

  // lookups start when the quiet inserts are done
  assign preload_done = src_bound_q && (prog_count_q >= QUIET[PROGRAM_W-1:0]) &&
      !(src_pre_q && (src_state_q != SRC_IDLE));

  // ==========================================================================
  // Command source
  // ==========================================================================

  wire src_program;
  wire src_quiet;
  wire src_start;
  wire src_fire;
  wire src_last;
  wire [1:0] src_beats;
  reg [255:0] src_header;
  reg cmd_live_q;
  reg legal;
  reg prio_free;

  assign src_program = src_bound_q && (prog_count_q != PROGRAM[PROGRAM_W-1:0]);
  assign src_quiet = src_bound_q && (prog_count_q < QUIET[PROGRAM_W-1:0]);
  assign src_start = (src_state_q == SRC_IDLE) &&
      (!src_bound_q || (((src_gap_q >= CMD_GAP) || src_quiet) && (src_program || cmd_go)));
  assign program_done = src_bound_q && !src_program && (src_state_q == SRC_IDLE);
  assign src_beats = (!src_bind_q && (hold_kind_q == KIND_INSERT ||
                      (hold_kind_q == KIND_MODIFY && !hold_actonly_q))) ? 2'd3 : 2'd1;
  assign s_cmd_tvalid = (src_state_q == SRC_SEND);
  assign src_fire = s_cmd_tvalid && s_cmd_tready;
  assign src_last = (src_beat_q == src_beats - 2'd1);
  assign s_cmd_tlast = src_last;

  always @(*) begin
    src_header = 256'd0;
    src_header[CMD_TAG_LSB+:CMD_TAG_W] = src_tag_q;
    if (src_bind_q) begin
      src_header[CMD_OP_LSB+:CMD_OP_W] = OP_BIND;
    end else begin
      src_header[CMD_OP_LSB+:CMD_OP_W] =
          (hold_kind_q == KIND_INSERT) ? OP_INSERT :
          (hold_kind_q == KIND_DELETE) ? OP_DELETE : OP_MODIFY;
      src_header[CMD_RID_LSB+:3] = hold_rid_q;
      src_header[CMD_ACTONLY] = (hold_kind_q == KIND_MODIFY) && hold_actonly_q;
      src_header[CMD_PRIO_LSB+:16] = hold_prio_q;
      src_header[CMD_ACT_LSB+:64] = hold_action_q;
    end
  end

  assign s_cmd_tdata = (src_beat_q == 2'd0) ? src_header :
      (src_beat_q == 2'd1) ? {{(CMD_DATA_W - KEY_BITS) {1'b0}}, hold_value_q} :
      {{(CMD_DATA_W - KEY_BITS) {1'b0}}, hold_mask_q};

  // Legal choices: the rule ID is free for an insert and in use otherwise,
  // and a new priority differs from that of every other rule in use, so the
  // answer of a table never depends on the order the block gives to ties.
  always @(*) begin
    prio_free = 1'b1;
    for (rid = 0; rid < RID_LIMIT; rid = rid + 1) begin
      if (live_q[rid] && (rid != cmd_rid) && (prio_q[rid] == cmd_prio)) prio_free = 1'b0;
    end
    case (cmd_kind)
      KIND_INSERT: legal = !live_q[cmd_rid] && prio_free;
      KIND_DELETE: legal = live_q[cmd_rid];
      KIND_MODIFY: legal = live_q[cmd_rid] && (cmd_actonly || prio_free);
      default:     legal = 1'b0;
    endcase
  end

  always @(*) begin
    if (src_start && src_bound_q && !src_program) assume (legal);
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      src_state_q <= SRC_IDLE;
      src_bound_q <= 1'b0;
      src_bind_q <= 1'b0;
      src_beat_q <= 2'd0;
      src_gap_q <= {GAP_W{1'b0}};
      src_tag_q <= 16'd0;
      cmd_live_q <= 1'b0;
      src_pre_q <= 1'b0;
      prog_count_q <= {PROGRAM_W{1'b0}};
    end else begin
      case (src_state_q)
        SRC_IDLE: begin
          if (src_gap_q != {GAP_W{1'b1}}) src_gap_q <= src_gap_q + 1'b1;
          if (src_start) begin
            src_state_q <= SRC_SEND;
            src_bind_q  <= !src_bound_q;
            src_bound_q <= 1'b1;
            src_beat_q  <= 2'd0;
            src_pre_q   <= src_quiet;
            if (src_program) prog_count_q <= prog_count_q + 1'b1;
          end
        end
        SRC_SEND: begin
          if (src_fire) begin
            src_beat_q <= src_beat_q + 2'd1;
            if (src_last) src_state_q <= SRC_WAIT;
          end
        end
        default: begin
          // No lookup is taken before the quiet inserts end, so the next
          // command may follow them at once
          if (cpl_fire) begin
            src_state_q <= SRC_IDLE;
            src_gap_q   <= (src_bind_q || src_pre_q) ? {GAP_W{1'b1}} : {GAP_W{1'b0}};
            src_tag_q   <= src_tag_q + 16'd1;
          end
        end
      endcase

      if (cmd_first) cmd_live_q <= 1'b1;
      else if (cpl_fire) cmd_live_q <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (src_start && src_program) begin
      hold_kind_q    <= prog_kind;
      hold_actonly_q <= prog_actonly;
      hold_rid_q     <= prog_rid;
      hold_prio_q    <= prog_prio;
      hold_value_q   <= prog_value;
      hold_mask_q    <= prog_mask;
      hold_action_q  <= {60'd0, prog_action};
    end else if (src_start) begin
      hold_kind_q    <= cmd_kind;
      hold_actonly_q <= cmd_actonly;
      hold_rid_q     <= cmd_rid;
      hold_prio_q    <= cmd_prio;
      hold_value_q   <= cmd_value;
      hold_mask_q    <= cmd_mask;
      hold_action_q  <= cmd_action;
    end
  end

  assign cmd_offer_first = s_cmd_tvalid && (src_beat_q == 2'd0);
  assign cmd_first = src_fire && (src_beat_q == 2'd0);
  assign cmd_inflight = cmd_first || cmd_live_q;
  assign cmd_rule = !src_bind_q;
  assign cpl_fire = m_cpl_tvalid;
  assign cpl_data = m_cpl_tdata;

  // commit at the completion
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      live_q <= {RID_LIMIT{1'b0}};
    end else if (cpl_fire && !src_bind_q) begin
      live_q <= next_live;
    end
  end

  always @(posedge clk) begin
    if (cpl_fire && !src_bind_q) begin
      for (rid = 0; rid < RID_LIMIT; rid = rid + 1) begin
        prio_q[rid]   <= next_prio[rid*16+:16];
        value_q[rid]  <= next_value[rid*KEY_BITS+:KEY_BITS];
        mask_q[rid]   <= next_mask[rid*KEY_BITS+:KEY_BITS];
        action_q[rid] <= next_action[rid*64+:64];
      end
    end
  end

endmodule
