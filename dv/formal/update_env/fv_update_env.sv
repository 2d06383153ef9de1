// ============================================================================
// fv_update_env.sv: update path with a free, legal command source
// ============================================================================

module fv_update_env #(
    parameter integer RID_BITS  = 4,
    parameter integer CMD_GAP   = 16,
    parameter integer KEY_W     = 12,
    parameter integer TIES      = 0,
    parameter integer PRELOAD   = 0,
    parameter integer PROGRAM   = 0,
    parameter integer GAP_FROM  = 0,
    parameter integer FREE_CMDS = -1
) (
    input wire clk,
    input wire rst_n,

    // free choices
    input wire [   KEY_W-1:0] lk_key,
    input wire [         1:0] cmd_kind,
    input wire                cmd_actonly,
    input wire [RID_BITS-1:0] cmd_rid,
    input wire [        15:0] cmd_prio,
    input wire [   KEY_W-1:0] cmd_value,
    input wire [   KEY_W-1:0] cmd_mask,
    input wire [        63:0] cmd_action,

    // lookups and results
    output wire         lk_live,
    output wire [  4:0] pre_count,
    output wire         lk_accept,
    output wire         res_valid,
    output wire [127:0] res_data,

    // commands and completions
    output wire         cmd_first,
    output wire         cmd_inflight,
    output wire         cmd_rule,
    output wire         cmd_offered,
    output wire         cmd_pending,
    output wire [  8:0] cmd_elapsed,
    output wire         cpl_fire,
    output wire [255:0] cpl_data,
    output wire         restore_move,

    // update tokens at the scheduler
    output wire tok_valid,
    output wire tok_ready,
    output wire tok_verify,

    // rule model, committed and with the command in flight applied
    output wire [      (1<<RID_BITS)-1:0] model_live,
    output wire [   (1<<RID_BITS)*16-1:0] model_prio,
    output wire [(1<<RID_BITS)*KEY_W-1:0] model_value,
    output wire [(1<<RID_BITS)*KEY_W-1:0] model_mask,
    output wire [   (1<<RID_BITS)*64-1:0] model_action,
    output wire [      (1<<RID_BITS)-1:0] next_live,
    output wire [   (1<<RID_BITS)*16-1:0] next_prio,
    output wire [(1<<RID_BITS)*KEY_W-1:0] next_value,
    output wire [(1<<RID_BITS)*KEY_W-1:0] next_mask,
    output wire [   (1<<RID_BITS)*64-1:0] next_action
);

  `include "dw_acl_defs.vh"

  localparam integer RID_LIMIT = 1 << RID_BITS;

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

  assign lk_accept = lk_live & ss_lk_ready;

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
  wire [SLOTS-1:0] sh_pi_row_ded;
  wire ue_sh_hold_req;
  wire sh_hold_done;
  wire [ROWS-1:0] sh_pb_err;
  wire [ROWS-1:0] sh_pb_ded;
  wire [POSITIONS/VAL_DATA_W-1:0] sh_occ_ded;
  wire [POSITIONS/VAL_DATA_W-1:0] sh_occ_err;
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
      .ue_cpl_restore      (restore_move),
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
      .sh_pi_row_ded       (sh_pi_row_ded),
      .ue_sh_hold_req      (ue_sh_hold_req),
      .sh_hold_done        (sh_hold_done),
      .sh_pb_err           (sh_pb_err),
      .sh_pb_ded           (sh_pb_ded),
      .sh_occ_ded          (sh_occ_ded),
      .sh_occ_err          (sh_occ_err),
      .ue_sh_pb_wr_en      (ue_sh_pb_wr_en),
      .ue_sh_pb_wr_row     (ue_sh_pb_wr_row),
      .ue_sh_pb_wr_high    (ue_sh_pb_wr_high),
      .ue_sh_pb_wr_low     (ue_sh_pb_wr_low),
      .ue_sh_pb_wr_unk     (ue_sh_pb_wr_unk),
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
      .sh_pi_row_ded     (sh_pi_row_ded),
      .ue_sh_pb_wr_en    (ue_sh_pb_wr_en),
      .ue_sh_pb_wr_row   (ue_sh_pb_wr_row),
      .ue_sh_pb_wr_high  (ue_sh_pb_wr_high),
      .ue_sh_pb_wr_low   (ue_sh_pb_wr_low),
      .ue_sh_pb_wr_unk   (ue_sh_pb_wr_unk),
      .sh_pb_high        (sh_pb_high),
      .sh_pb_low         (sh_pb_low),
      .sh_pb_sec         (),
      .sh_pb_ded         (sh_pb_ded),
      .ue_sh_occ_wr_en   (ue_sh_occ_wr_en),
      .ue_sh_occ_wr_pos  (ue_sh_occ_wr_pos),
      .ue_sh_occ_wr_value(ue_sh_occ_wr_value),
      .sh_occ_bits       (sh_occ_bits),
      .sh_occ_sec        (),
      .sh_occ_ded        (sh_occ_ded),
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
  reg src_bound_q;
  reg src_bind_q;
  reg [1:0] src_beat_q;
  reg [GAP_W-1:0] src_gap_q;
  reg [1:0] hold_kind_q;
  reg hold_actonly_q;
  reg [RID_BITS-1:0] hold_rid_q;
  reg [15:0] hold_prio_q;
  reg [KEY_BITS-1:0] hold_value_q;
  reg [KEY_BITS-1:0] hold_mask_q;
  reg [63:0] hold_action_q;
  reg [15:0] src_tag_q;

  integer rid;

  genvar entry;
  generate
    for (entry = 0; entry < RID_LIMIT; entry = entry + 1) begin : g_model
      wire hit_entry;
      wire rekey_entry;

      assign hit_entry = !src_bind_q && (hold_rid_q == entry);
      assign rekey_entry = hit_entry && !(hold_kind_q == KIND_MODIFY && hold_actonly_q);

      assign model_live[entry] = live_q[entry];
      assign model_prio[entry*16+:16] = prio_q[entry];
      assign model_value[entry*KEY_BITS+:KEY_BITS] = value_q[entry];
      assign model_mask[entry*KEY_BITS+:KEY_BITS] = mask_q[entry];
      assign model_action[entry*64+:64] = action_q[entry];

      assign next_live[entry] = hit_entry ? (hold_kind_q != KIND_DELETE) : live_q[entry];
      assign next_prio[entry*16+:16] = rekey_entry ? hold_prio_q : prio_q[entry];
      assign next_value[entry*KEY_BITS+:KEY_BITS] = rekey_entry ? hold_value_q : value_q[entry];
      assign next_mask[entry*KEY_BITS+:KEY_BITS] = rekey_entry ? hold_mask_q : mask_q[entry];
      assign next_action[entry*64+:64] = hit_entry ? hold_action_q : action_q[entry];
    end
  endgenerate

  // ==========================================================================
  // Preload
  // ==========================================================================

  // The first PRELOAD rule commands come from one of two fixed programs.
  // Each value repeats the rule ID in the nibble chosen by the mask, so a
  // key can match up to three rules of different priorities.
  //
  // Program 0 inserts rules 0 to 9 in falling priority, so each lands below
  // the last and the later ones need chains of up to seven moves and start
  // restoration. A full modify then takes rule 0 from the top to the
  // bottom, an action-only modify and a delete follow, and rule 15 is
  // inserted at the bottom as a rule that matches every key.
  //
  // Program 1 fills all 16 positions, rule r at rank r (priority 27 - r),
  // and deletes the last rule, so the only free position is the last one
  // whatever placement chose. An insert above every rule then has to move
  // all 15 others. The new last rule is deleted in turn and the last rule
  // left is moved to the top by a full modify, its old copy on the chain,
  // for 15 moves again. A delete in the second row then leaves it two free
  // positions and the first none, so restoration starts, and an
  // all-wildcard insert waits behind it.
  localparam integer PRELOAD_W = 5;

  reg [PRELOAD_W-1:0] pre_count_q;
  reg [1:0] pre_kind;
  reg pre_actonly;
  reg [3:0] pre_rid;
  reg [4:0] pre_prio;
  reg [KEY_BITS-1:0] pre_mask;
  wire pre_active;
  wire [1:0] pick_kind;
  wire pick_actonly;
  wire [RID_BITS-1:0] pick_rid;
  wire [15:0] pick_prio;
  wire [KEY_BITS-1:0] pick_value;
  wire [KEY_BITS-1:0] pick_mask;
  wire [63:0] pick_action;

  // Column-aligned program table
  // verilog_format: off
  always @(*) begin
    if (PROGRAM == 0) begin
      case (pre_count_q)
        5'd0:    {pre_kind, pre_actonly, pre_rid, pre_prio, pre_mask} = {KIND_INSERT, 1'b0, 4'd0,  5'd30, 12'h00f};
        5'd1:    {pre_kind, pre_actonly, pre_rid, pre_prio, pre_mask} = {KIND_INSERT, 1'b0, 4'd1,  5'd28, 12'h0f0};
        5'd2:    {pre_kind, pre_actonly, pre_rid, pre_prio, pre_mask} = {KIND_INSERT, 1'b0, 4'd2,  5'd26, 12'hf00};
        5'd3:    {pre_kind, pre_actonly, pre_rid, pre_prio, pre_mask} = {KIND_INSERT, 1'b0, 4'd3,  5'd24, 12'h00f};
        5'd4:    {pre_kind, pre_actonly, pre_rid, pre_prio, pre_mask} = {KIND_INSERT, 1'b0, 4'd4,  5'd22, 12'h0f0};
        5'd5:    {pre_kind, pre_actonly, pre_rid, pre_prio, pre_mask} = {KIND_INSERT, 1'b0, 4'd5,  5'd20, 12'hf00};
        5'd6:    {pre_kind, pre_actonly, pre_rid, pre_prio, pre_mask} = {KIND_INSERT, 1'b0, 4'd6,  5'd18, 12'h00f};
        5'd7:    {pre_kind, pre_actonly, pre_rid, pre_prio, pre_mask} = {KIND_INSERT, 1'b0, 4'd7,  5'd16, 12'h0f0};
        5'd8:    {pre_kind, pre_actonly, pre_rid, pre_prio, pre_mask} = {KIND_INSERT, 1'b0, 4'd8,  5'd14, 12'hf00};
        5'd9:    {pre_kind, pre_actonly, pre_rid, pre_prio, pre_mask} = {KIND_INSERT, 1'b0, 4'd9,  5'd12, 12'h00f};
        5'd10:   {pre_kind, pre_actonly, pre_rid, pre_prio, pre_mask} = {KIND_MODIFY, 1'b0, 4'd0,  5'd1,  12'h0f0};
        5'd11:   {pre_kind, pre_actonly, pre_rid, pre_prio, pre_mask} = {KIND_MODIFY, 1'b1, 4'd5,  5'd20, 12'hf00};
        5'd12:   {pre_kind, pre_actonly, pre_rid, pre_prio, pre_mask} = {KIND_DELETE, 1'b0, 4'd7,  5'd16, 12'h0f0};
        default: {pre_kind, pre_actonly, pre_rid, pre_prio, pre_mask} = {KIND_INSERT, 1'b0, 4'd15, 5'd0,  12'h000};
      endcase
    end else begin
      case (pre_count_q)
        5'd0:    {pre_kind, pre_actonly, pre_rid, pre_prio, pre_mask} = {KIND_INSERT, 1'b0, 4'd7,  5'd20, 12'h0f0};
        5'd1:    {pre_kind, pre_actonly, pre_rid, pre_prio, pre_mask} = {KIND_INSERT, 1'b0, 4'd3,  5'd24, 12'h00f};
        5'd2:    {pre_kind, pre_actonly, pre_rid, pre_prio, pre_mask} = {KIND_INSERT, 1'b0, 4'd11, 5'd16, 12'hf00};
        5'd3:    {pre_kind, pre_actonly, pre_rid, pre_prio, pre_mask} = {KIND_INSERT, 1'b0, 4'd1,  5'd26, 12'h0f0};
        5'd4:    {pre_kind, pre_actonly, pre_rid, pre_prio, pre_mask} = {KIND_INSERT, 1'b0, 4'd5,  5'd22, 12'hf00};
        5'd5:    {pre_kind, pre_actonly, pre_rid, pre_prio, pre_mask} = {KIND_INSERT, 1'b0, 4'd9,  5'd18, 12'h00f};
        5'd6:    {pre_kind, pre_actonly, pre_rid, pre_prio, pre_mask} = {KIND_INSERT, 1'b0, 4'd13, 5'd14, 12'h0f0};
        5'd7:    {pre_kind, pre_actonly, pre_rid, pre_prio, pre_mask} = {KIND_INSERT, 1'b0, 4'd0,  5'd27, 12'h00f};
        5'd8:    {pre_kind, pre_actonly, pre_rid, pre_prio, pre_mask} = {KIND_INSERT, 1'b0, 4'd2,  5'd25, 12'hf00};
        5'd9:    {pre_kind, pre_actonly, pre_rid, pre_prio, pre_mask} = {KIND_INSERT, 1'b0, 4'd4,  5'd23, 12'h0f0};
        5'd10:   {pre_kind, pre_actonly, pre_rid, pre_prio, pre_mask} = {KIND_INSERT, 1'b0, 4'd8,  5'd19, 12'hf00};
        5'd11:   {pre_kind, pre_actonly, pre_rid, pre_prio, pre_mask} = {KIND_INSERT, 1'b0, 4'd10, 5'd17, 12'h0f0};
        5'd12:   {pre_kind, pre_actonly, pre_rid, pre_prio, pre_mask} = {KIND_INSERT, 1'b0, 4'd12, 5'd15, 12'h00f};
        5'd13:   {pre_kind, pre_actonly, pre_rid, pre_prio, pre_mask} = {KIND_INSERT, 1'b0, 4'd14, 5'd13, 12'hf00};
        5'd14:   {pre_kind, pre_actonly, pre_rid, pre_prio, pre_mask} = {KIND_INSERT, 1'b0, 4'd6,  5'd21, 12'h00f};
        5'd15:   {pre_kind, pre_actonly, pre_rid, pre_prio, pre_mask} = {KIND_INSERT, 1'b0, 4'd15, 5'd12, 12'h00f};
        5'd16:   {pre_kind, pre_actonly, pre_rid, pre_prio, pre_mask} = {KIND_DELETE, 1'b0, 4'd15, 5'd12, 12'h00f};
        5'd17:   {pre_kind, pre_actonly, pre_rid, pre_prio, pre_mask} = {KIND_INSERT, 1'b0, 4'd15, 5'd30, 12'h0f0};
        5'd18:   {pre_kind, pre_actonly, pre_rid, pre_prio, pre_mask} = {KIND_DELETE, 1'b0, 4'd14, 5'd13, 12'hf00};
        5'd19:   {pre_kind, pre_actonly, pre_rid, pre_prio, pre_mask} = {KIND_MODIFY, 1'b0, 4'd13, 5'd31, 12'hf00};
        5'd20:   {pre_kind, pre_actonly, pre_rid, pre_prio, pre_mask} = {KIND_DELETE, 1'b0, 4'd9,  5'd18, 12'h00f};
        default: {pre_kind, pre_actonly, pre_rid, pre_prio, pre_mask} = {KIND_INSERT, 1'b0, 4'd14, 5'd1,  12'h000};
      endcase
    end
  end
  // verilog_format: on

  assign pre_active = src_bound_q && (pre_count_q < PRELOAD[PRELOAD_W-1:0]);
  assign pick_kind = pre_active ? pre_kind : cmd_kind;
  assign pick_actonly = pre_active ? pre_actonly : cmd_actonly;
  assign pick_rid = pre_active ? pre_rid[RID_BITS-1:0] : cmd_rid;
  assign pick_prio = pre_active ? {11'd0, pre_prio} : cmd_prio;
  assign pick_value = pre_active ? {3{pre_rid}} : cmd_value;
  assign pick_mask = pre_active ? pre_mask : cmd_mask;
  assign pick_action = pre_active ? {59'd0, pre_count_q + 5'd1} : cmd_action;

  // ==========================================================================
  // Command source
  // ==========================================================================

  wire gap_done;
  wire src_start;
  wire src_fire;
  wire src_last;
  wire [1:0] src_beats;
  reg [255:0] src_header;
  reg cmd_live_q;
  reg legal;
  reg prio_free;
  reg [RID_BITS:0] live_count;

  // The bind of pair 0 to profile 0 goes first, then one rule command of
  // profile 0 at a time, CMD_GAP cycles after the last completion.
  // With FREE_CMDS of 0 or more, the source stops after that many free
  // commands
  reg [3:0] free_count_q;
  wire free_left;

  assign free_left = (FREE_CMDS < 0) || (free_count_q < FREE_CMDS);

  // Program commands before GAP_FROM follow the last completion at once
  assign gap_done = (src_gap_q >= CMD_GAP) || (pre_active && (pre_count_q < GAP_FROM));
  assign src_start = (src_state_q == SRC_IDLE) &&
      (!src_bound_q || (gap_done && (pre_active || free_left)));
  assign src_beats = (!src_bind_q && (hold_kind_q == KIND_INSERT ||
                      (hold_kind_q == KIND_MODIFY && !hold_actonly_q))) ? 2'd3 : 2'd1;
  assign s_cmd_tvalid = (src_state_q == SRC_SEND);
  assign src_fire = s_cmd_tvalid && s_cmd_tready;
  assign src_last = (src_beat_q == src_beats - 2'd1);
  assign s_cmd_tlast = src_last;
  assign lk_live = src_bound_q;
  assign pre_count = pre_count_q;

  always @(*) begin
    src_header = 256'd0;
    src_header[CMD_TAG_LSB+:CMD_TAG_W] = src_tag_q;
    if (src_bind_q) begin
      src_header[CMD_OP_LSB+:CMD_OP_W] = OP_BIND;
    end else begin
      src_header[CMD_OP_LSB+:CMD_OP_W] =
          (hold_kind_q == KIND_INSERT) ? OP_INSERT :
          (hold_kind_q == KIND_DELETE) ? OP_DELETE : OP_MODIFY;
      src_header[CMD_RID_LSB+:RID_BITS] = hold_rid_q;
      src_header[CMD_ACTONLY] = (hold_kind_q == KIND_MODIFY) && hold_actonly_q;
      src_header[CMD_PRIO_LSB+:16] = hold_prio_q;
      src_header[CMD_ACT_LSB+:64] = hold_action_q;
    end
  end

  assign s_cmd_tdata = (src_beat_q == 2'd0) ? src_header :
      (src_beat_q == 2'd1) ? {{(CMD_DATA_W - KEY_BITS) {1'b0}}, hold_value_q} :
      {{(CMD_DATA_W - KEY_BITS) {1'b0}}, hold_mask_q};

  // Legal choices: the rule ID is free for an insert and in use otherwise,
  // and an insert or full modify finds a free position. Unless TIES is set,
  // a new priority also differs from that of every other rule in use, so the
  // answer of a table never depends on the order the block gives to ties.
  always @(*) begin
    prio_free  = 1'b1;
    live_count = {(RID_BITS + 1) {1'b0}};
    for (rid = 0; rid < RID_LIMIT; rid = rid + 1) begin
      if (live_q[rid] && (rid != pick_rid) && (prio_q[rid] == pick_prio)) prio_free = 1'b0;
      live_count = live_count + live_q[rid];
    end
    if (TIES != 0) prio_free = 1'b1;
    case (pick_kind)
      KIND_INSERT: legal = !live_q[pick_rid] && (live_count < POSITIONS) && prio_free;
      KIND_DELETE: legal = live_q[pick_rid];
      KIND_MODIFY:
      legal = live_q[pick_rid] && (pick_actonly || ((live_count < POSITIONS) && prio_free));
      default: legal = 1'b0;
    endcase
  end

  // Free commands are assumed legal, and the preload must be
  always @(*) begin
    if (src_start && src_bound_q) begin
      if (pre_active)
        assert (legal);
        else assume (legal);
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      src_state_q <= SRC_IDLE;
      src_bound_q <= 1'b0;
      src_bind_q <= 1'b0;
      src_beat_q <= 2'd0;
      src_gap_q <= {GAP_W{1'b0}};
      src_tag_q <= 16'd0;
      free_count_q <= 4'd0;
      cmd_live_q <= 1'b0;
      pre_count_q <= {PRELOAD_W{1'b0}};
    end else begin
      case (src_state_q)
        SRC_IDLE: begin
          if (src_gap_q != {GAP_W{1'b1}}) src_gap_q <= src_gap_q + 1'b1;
          if (src_start) begin
            src_state_q <= SRC_SEND;
            src_bind_q  <= !src_bound_q;
            src_bound_q <= 1'b1;
            src_beat_q  <= 2'd0;
            if (pre_active) pre_count_q <= pre_count_q + 1'b1;
            if (src_bound_q && !pre_active && (free_count_q != 4'hf))
              free_count_q <= free_count_q + 4'd1;
          end
        end
        SRC_SEND: begin
          if (src_fire) begin
            src_beat_q <= src_beat_q + 2'd1;
            if (src_last) src_state_q <= SRC_WAIT;
          end
        end
        default: begin
          if (cpl_fire) begin
            src_state_q <= SRC_IDLE;
            src_gap_q   <= src_bind_q ? {GAP_W{1'b1}} : {GAP_W{1'b0}};
            src_tag_q   <= src_tag_q + 16'd1;
          end
        end
      endcase

      if (cmd_first) cmd_live_q <= 1'b1;
      else if (cpl_fire) cmd_live_q <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (src_start) begin
      hold_kind_q    <= pick_kind;
      hold_actonly_q <= pick_actonly;
      hold_rid_q     <= pick_rid;
      hold_prio_q    <= pick_prio;
      hold_value_q   <= pick_value;
      hold_mask_q    <= pick_mask;
      hold_action_q  <= pick_action;
    end
  end

  assign cmd_first = src_fire && (src_beat_q == 2'd0);
  assign cmd_offered = s_cmd_tvalid && (src_beat_q == 2'd0);
  assign cmd_inflight = cmd_first || cmd_live_q;
  assign cmd_pending = cmd_live_q;
  assign cmd_rule = !src_bind_q;
  assign cpl_fire = m_cpl_tvalid;
  assign cpl_data = m_cpl_tdata;

  // ==========================================================================
  // Command time
  // ==========================================================================

  // Cycles since the first beat of the command in flight, saturating
  localparam integer ELAPSED_W = 9;

  reg [ELAPSED_W-1:0] elapsed_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      elapsed_q <= {ELAPSED_W{1'b0}};
    end else if (cmd_first) begin
      elapsed_q <= {{(ELAPSED_W - 1) {1'b0}}, 1'b1};
    end else if (elapsed_q != {ELAPSED_W{1'b1}}) begin
      elapsed_q <= elapsed_q + 1'b1;
    end
  end

  assign cmd_elapsed = elapsed_q;

  // ==========================================================================
  // Rule model commit
  // ==========================================================================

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
