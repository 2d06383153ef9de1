// ============================================================================
// dw_ue.v: update engine
// ============================================================================

module dw_ue (
    clk,
    rst_n,
    acl_init_done,
    rg_prof_ctrl,
    s_cmd_tvalid,
    s_cmd_tready,
    s_cmd_tdata,
    s_cmd_tlast,
    m_cpl_tvalid,
    m_cpl_tready,
    m_cpl_tdata,
    m_cpl_tlast,
    ue_tok_valid,
    ue_tok_ready,
    ue_tok_data,
    ue_init_done,
    ue_bind_state,
    ue_prof_bound,
    ue_cpl_event,
    ue_cpl_refused,
    ue_cpl_moves,
    ue_cpl_latency,
    ue_busy,
    ue_cpl_restore,
    sr_lock_req,
    ue_lock_ack,
    ue_lost_fixed_valid,
    ue_lost_fixed_row,
    ss_bind_lost,
    rg_bind_inj_ue,
    rg_inj_addr,
    rg_inj_bit0,
    rg_inj_bit1,
    rg_inj_two,
    ss_bind_pick,
    ss_bind_copy,
    ss_bind_copy_ok,
    ss_bind_written,
    ue_bind_lost,
    ue_bind_err_valid,
    ue_bind_err_ded,
    ue_bind_err_syndrome,
    ue_bind_err_addr,
    sh_init_done,
    ue_sh_rec_en,
    ue_sh_rec_key_we,
    ue_sh_rec_meta_we,
    ue_sh_rec_addr,
    ue_sh_rec_value,
    ue_sh_rec_mask,
    ue_sh_rec_meta,
    sh_rec_rd_valid,
    sh_rec_rd_value,
    sh_rec_rd_mask,
    sh_rec_rd_meta,
    sh_rec_rd_ded,
    ue_sh_map_en,
    ue_sh_map_we,
    ue_sh_map_rid,
    ue_sh_map_data,
    sh_map_rd_valid,
    sh_map_rd_data,
    sh_map_rd_ded,
    ue_sh_pi_wr_en,
    ue_sh_pi_wr_pos,
    ue_sh_pi_wr_prio,
    ue_sh_pi_ld_en,
    ue_sh_pi_ld_row,
    sh_pi_row_prio,
    sh_pi_row_err,
    sh_pi_row_ded,
    ue_sh_hold_req,
    sh_hold_done,
    ue_sh_pb_wr_en,
    ue_sh_pb_wr_row,
    ue_sh_pb_wr_high,
    ue_sh_pb_wr_low,
    ue_sh_pb_wr_unk,
    sh_pb_high,
    sh_pb_low,
    sh_pb_err,
    sh_pb_ded,
    ue_sh_occ_wr_en,
    ue_sh_occ_wr_pos,
    ue_sh_occ_wr_value,
    sh_occ_bits,
    sh_occ_ded,
    sh_occ_err
);

  `include "dw_acl_defs.vh"
  `include "dw_ue_defs.vh"

  localparam integer BEAT_W = 192;
  localparam integer DATA_BEATS = 4;
  localparam integer NTOK_W = 5;
  localparam integer OCC_WORDS = POSITIONS / VAL_DATA_W;

  // ==========================================================================
  // Ports
  // ==========================================================================

  input wire clk;
  input wire rst_n;
  input wire acl_init_done;
  input wire [PROFILES*PROF_CTRL_W-1:0] rg_prof_ctrl;

  input wire s_cmd_tvalid;
  output wire s_cmd_tready;
  input wire [CMD_DATA_W-1:0] s_cmd_tdata;
  input wire s_cmd_tlast;

  output wire m_cpl_tvalid;
  input wire m_cpl_tready;
  output wire [CMD_DATA_W-1:0] m_cpl_tdata;
  output wire m_cpl_tlast;

  output wire ue_tok_valid;
  input wire ue_tok_ready;
  output wire [TOK_W-1:0] ue_tok_data;

  output wire ue_init_done;
  output wire [PAIRS*BIND_W-1:0] ue_bind_state;
  output wire [PROFILES-1:0] ue_prof_bound;
  output wire ue_cpl_event;
  output wire ue_cpl_refused;
  output wire [CPL_MOVES_W-1:0] ue_cpl_moves;
  output wire [15:0] ue_cpl_latency;
  output wire ue_busy;
  output wire ue_cpl_restore;

  input wire [ROWS-1:0] sr_lock_req;
  output wire [ROWS-1:0] ue_lock_ack;
  output wire ue_lost_fixed_valid;
  output wire [ROW_W-1:0] ue_lost_fixed_row;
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
  output wire [PAIRS-1:0] ue_bind_lost;
  output wire ue_bind_err_valid;
  output wire ue_bind_err_ded;
  output wire [LOG_SYN_W-1:0] ue_bind_err_syndrome;
  output wire [LOG_ADDR_W-1:0] ue_bind_err_addr;

  input wire sh_init_done;
  output wire [1:0] ue_sh_rec_en;
  output wire [1:0] ue_sh_rec_key_we;
  output wire [1:0] ue_sh_rec_meta_we;
  output wire [SH_ADDR_W-1:0] ue_sh_rec_addr;
  output wire [2*KEY_BITS-1:0] ue_sh_rec_value;
  output wire [2*KEY_BITS-1:0] ue_sh_rec_mask;
  output wire [2*SH_META_W-1:0] ue_sh_rec_meta;
  input wire sh_rec_rd_valid;
  input wire [2*KEY_BITS-1:0] sh_rec_rd_value;
  input wire [2*KEY_BITS-1:0] sh_rec_rd_mask;
  input wire [2*SH_META_W-1:0] sh_rec_rd_meta;
  input wire [1:0] sh_rec_rd_ded;

  output wire ue_sh_map_en;
  output wire ue_sh_map_we;
  output wire [RID_W-1:0] ue_sh_map_rid;
  output wire [RM_DATA_W-1:0] ue_sh_map_data;
  input wire sh_map_rd_valid;
  input wire [RM_DATA_W-1:0] sh_map_rd_data;
  input wire sh_map_rd_ded;

  output wire ue_sh_pi_wr_en;
  output wire [POS_W-1:0] ue_sh_pi_wr_pos;
  output wire [PRIO_W-1:0] ue_sh_pi_wr_prio;
  output wire ue_sh_pi_ld_en;
  output wire [ROW_W-1:0] ue_sh_pi_ld_row;
  input wire [SLOTS*PRIO_W-1:0] sh_pi_row_prio;
  input wire [SLOTS-1:0] sh_pi_row_err;
  input wire [SLOTS-1:0] sh_pi_row_ded;
  output wire ue_sh_hold_req;
  input wire sh_hold_done;

  output wire ue_sh_pb_wr_en;
  output wire [ROW_W-1:0] ue_sh_pb_wr_row;
  output wire [PRIO_W-1:0] ue_sh_pb_wr_high;
  output wire [PRIO_W-1:0] ue_sh_pb_wr_low;
  output wire ue_sh_pb_wr_unk;
  input wire [ROWS*PRIO_W-1:0] sh_pb_high;
  input wire [ROWS*PRIO_W-1:0] sh_pb_low;
  input wire [ROWS-1:0] sh_pb_err;
  input wire [ROWS-1:0] sh_pb_ded;

  output wire ue_sh_occ_wr_en;
  output wire [POS_W-1:0] ue_sh_occ_wr_pos;
  output wire ue_sh_occ_wr_value;
  input wire [POSITIONS-1:0] sh_occ_bits;
  input wire [OCC_WORDS-1:0] sh_occ_ded;
  input wire [OCC_WORDS-1:0] sh_occ_err;

  // ==========================================================================
  // Interconnect
  // ==========================================================================

  // command buffer
  wire cm_valid;
  wire cm_take;
  wire [CMD_DATA_W-1:0] cm_header;
  wire [2:0] cm_beats;
  wire [DATA_BEATS*BEAT_W-1:0] cm_data;
  wire [15:0] cm_age;
  wire cm_busy;

  // placement
  wire pl_start;
  wire pl_bounds;
  wire [PRIO_W-1:0] pl_prio;
  wire [ROWS-1:0] pl_rows;
  wire pl_excl_en;
  wire [ROW_W-1:0] pl_excl_row;
  wire [SLOT_W-1:0] pl_excl_slot;
  wire [ROW_W-1:0] pl_bnd_row;
  wire pl_done;
  wire [1:0] pl_status;
  wire [ROW_W-1:0] pl_row;
  wire [SLOT_W-1:0] pl_slot;
  wire pl_down_ok;
  wire [ROW_W-1:0] pl_down_row;
  wire [SLOT_W-1:0] pl_down_slot;
  wire [POS_W-1:0] pl_down_moves;
  wire pl_up_ok;
  wire [ROW_W-1:0] pl_up_row;
  wire [SLOT_W-1:0] pl_up_slot;
  wire [POS_W-1:0] pl_up_moves;
  wire pl_err;
  wire pl_lost;

  // token program
  wire tk_start;
  wire [2:0] tk_prog;
  wire [ROW_W-1:0] tk_row;
  wire [SLOT_W-1:0] tk_slot;
  wire tk_wide;
  wire [ROW_W-1:0] tk_old_row;
  wire [SLOT_W-1:0] tk_old_slot;
  wire [ACT_W-1:0] tk_act;
  wire [RID_W-1:0] tk_rid;
  wire [1:0] tk_rowen;
  wire [2*KEY_BITS-1:0] tk_new_value;
  wire [2*KEY_BITS-1:0] tk_new_mask;
  wire [3:0] tk_old_state;
  wire [2*KEY_BITS-1:0] tk_old_value;
  wire [2*KEY_BITS-1:0] tk_old_mask;
  wire [PAIR_W-1:0] tk_bind_pair;
  wire tk_bind_bound;
  wire [PROF_W-1:0] tk_bind_prof;
  wire tk_bind_wide;
  wire tk_idle;
  wire tk_free;
  wire [NTOK_W-1:0] tk_ntok;

  // predecessor search
  wire pd_start;
  wire [ROW_W-1:0] pd_row;
  wire [SLOT_W-1:0] pd_slot;
  wire pd_done;
  wire pd_found;
  wire [ROW_W-1:0] pd_found_row;
  wire [SLOT_W-1:0] pd_found_slot;
  wire pd_err;

  // restoration
  wire rs_idle;
  wire rs_clear;
  wire rs_req;
  wire rs_want;
  wire rs_take;
  wire rs_done;
  wire rs_fail;
  wire rs_stale;
  wire [1:0] rs_wr_banks;
  wire [PROF_W-1:0] rs_prof;
  wire rs_wide;
  wire rs_side;
  wire [ROW_W-1:0] rs_dst_row;
  wire [SLOT_W-1:0] rs_dst_slot;
  wire [ROW_W-1:0] rs_src_row;
  wire [SLOT_W-1:0] rs_src_slot;

  // completion
  wire cp_load;
  wire cp_resend;
  wire cp_move;
  wire cp_erase;
  wire [CPL_MOVES_W-1:0] cp_moves;
  wire [CMD_OP_W-1:0] cp_op;
  wire [7:0] cp_status;
  wire [CMD_TAG_W-1:0] cp_tag;
  wire [CMD_RID_W-1:0] cp_rid;
  wire [CPL_POS_W-1:0] cp_pos;
  wire [PRIO_W-1:0] cp_prio;
  wire [PROF_W-1:0] cp_prof;
  wire cp_wide;
  wire [ACT_W-1:0] cp_act;
  wire [2:0] cp_beats;
  wire [DATA_BEATS*BEAT_W-1:0] cp_data;
  wire [15:0] cp_age;
  wire [CPL_PRED_W-1:0] cp_pred;
  wire cp_predv;
  wire cp_free;
  wire cp_busy;
  wire ex_busy;

  // Rows that share a free bitmap word with an error placement waits out,
  // and with any double-bit error
  wire [ROWS-1:0] ue_occ_row_err;
  wire [ROWS-1:0] ue_occ_row_ded;
  wire ue_occ_err_any;

  genvar err_row;
  generate
    for (err_row = 0; err_row < ROWS; err_row = err_row + 1) begin : g_occ_err
      localparam integer FIRST_WORD = (err_row * SLOTS) / VAL_DATA_W;
      localparam integer LAST_WORD = (err_row * SLOTS + SLOTS - 1) / VAL_DATA_W;
      assign ue_occ_row_err[err_row] = |sh_occ_err[LAST_WORD:FIRST_WORD];
      assign ue_occ_row_ded[err_row] = |sh_occ_ded[LAST_WORD:FIRST_WORD];
    end
  endgenerate

  // Restoration also stops for a word whose rebuild waits on a lost record,
  // because a pair read as empty from it would be stepped over
  assign ue_occ_err_any = |sh_occ_ded;

  assign ue_init_done = sh_init_done;
  assign rs_idle = ~ex_busy;
  assign rs_clear = cm_take;
  assign rs_wr_banks = ue_sh_rec_en & (ue_sh_rec_key_we | ue_sh_rec_meta_we) & {2{ex_busy}};

  assign ue_busy = cm_busy | ex_busy | ~tk_idle | cp_busy;

  // ==========================================================================
  // Units
  // ==========================================================================

  dw_ue_cmd u_cmd (
      .clk          (clk),
      .rst_n        (rst_n),
      .acl_init_done(acl_init_done),
      .s_cmd_tvalid (s_cmd_tvalid),
      .s_cmd_tready (s_cmd_tready),
      .s_cmd_tdata  (s_cmd_tdata),
      .s_cmd_tlast  (s_cmd_tlast),
      .cm_valid     (cm_valid),
      .cm_take      (cm_take),
      .cm_header    (cm_header),
      .cm_beats     (cm_beats),
      .cm_data      (cm_data),
      .cm_age       (cm_age),
      .cm_busy      (cm_busy)
  );

  dw_ue_exec u_exec (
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
      .rst_n               (rst_n),
      .rg_prof_ctrl        (rg_prof_ctrl),
      .cm_valid            (cm_valid),
      .cm_take             (cm_take),
      .cm_header           (cm_header),
      .cm_beats            (cm_beats),
      .cm_data             (cm_data),
      .cm_age              (cm_age),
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
      .ue_sh_occ_wr_en     (ue_sh_occ_wr_en),
      .ue_sh_occ_wr_pos    (ue_sh_occ_wr_pos),
      .ue_sh_occ_wr_value  (ue_sh_occ_wr_value),
      .sh_occ_bits         (sh_occ_bits),
      .ex_occ_row_err      (ue_occ_row_err),
      .ex_occ_row_ded      (ue_occ_row_ded),
      .pl_start            (pl_start),
      .pl_bounds           (pl_bounds),
      .pl_prio             (pl_prio),
      .pl_rows             (pl_rows),
      .pl_excl_en          (pl_excl_en),
      .pl_excl_row         (pl_excl_row),
      .pl_excl_slot        (pl_excl_slot),
      .pl_bnd_row          (pl_bnd_row),
      .pl_done             (pl_done),
      .pl_status           (pl_status),
      .pl_row              (pl_row),
      .pl_slot             (pl_slot),
      .pl_down_ok          (pl_down_ok),
      .pl_down_row         (pl_down_row),
      .pl_down_slot        (pl_down_slot),
      .pl_down_moves       (pl_down_moves),
      .pl_up_ok            (pl_up_ok),
      .pl_up_row           (pl_up_row),
      .pl_up_slot          (pl_up_slot),
      .pl_up_moves         (pl_up_moves),
      .pl_err              (pl_err),
      .pl_lost             (pl_lost),
      .ue_sh_hold_req      (ue_sh_hold_req),
      .sh_hold_done        (sh_hold_done),
      .tk_start            (tk_start),
      .tk_prog             (tk_prog),
      .tk_row              (tk_row),
      .tk_slot             (tk_slot),
      .tk_wide             (tk_wide),
      .tk_old_row          (tk_old_row),
      .tk_old_slot         (tk_old_slot),
      .tk_act              (tk_act),
      .tk_rid              (tk_rid),
      .tk_rowen            (tk_rowen),
      .tk_new_value        (tk_new_value),
      .tk_new_mask         (tk_new_mask),
      .tk_old_state        (tk_old_state),
      .tk_old_value        (tk_old_value),
      .tk_old_mask         (tk_old_mask),
      .tk_bind_pair        (tk_bind_pair),
      .tk_bind_bound       (tk_bind_bound),
      .tk_bind_prof        (tk_bind_prof),
      .tk_bind_wide        (tk_bind_wide),
      .tk_free             (tk_free),
      .tk_idle             (tk_idle),
      .pd_start            (pd_start),
      .pd_row              (pd_row),
      .pd_slot             (pd_slot),
      .pd_done             (pd_done),
      .pd_found            (pd_found),
      .pd_found_row        (pd_found_row),
      .pd_found_slot       (pd_found_slot),
      .pd_err              (pd_err),
      .rs_req              (rs_req),
      .rs_want             (rs_want),
      .rs_take             (rs_take),
      .rs_done             (rs_done),
      .rs_fail             (rs_fail),
      .rs_stale            (rs_stale),
      .rs_prof             (rs_prof),
      .rs_wide             (rs_wide),
      .rs_side             (rs_side),
      .rs_dst_row          (rs_dst_row),
      .rs_dst_slot         (rs_dst_slot),
      .rs_src_row          (rs_src_row),
      .rs_src_slot         (rs_src_slot),
      .sr_lock_req         (sr_lock_req),
      .ue_lock_ack         (ue_lock_ack),
      .ue_cpl_restore      (ue_cpl_restore),
      .ue_lost_fixed_valid (ue_lost_fixed_valid),
      .ue_lost_fixed_row   (ue_lost_fixed_row),
      .ss_bind_lost        (ss_bind_lost),
      .cp_load             (cp_load),
      .cp_resend           (cp_resend),
      .cp_move             (cp_move),
      .cp_erase            (cp_erase),
      .cp_moves            (cp_moves),
      .cp_op               (cp_op),
      .cp_status           (cp_status),
      .cp_tag              (cp_tag),
      .cp_rid              (cp_rid),
      .cp_pos              (cp_pos),
      .cp_prio             (cp_prio),
      .cp_prof             (cp_prof),
      .cp_wide             (cp_wide),
      .cp_act              (cp_act),
      .cp_beats            (cp_beats),
      .cp_data             (cp_data),
      .cp_age              (cp_age),
      .cp_pred             (cp_pred),
      .cp_predv            (cp_predv),
      .cp_free             (cp_free),
      .ue_bind_state       (ue_bind_state),
      .ue_prof_bound       (ue_prof_bound),
      .ex_busy             (ex_busy)
  );

  dw_ue_place u_place (
      .clk             (clk),
      .rst_n           (rst_n),
      .pl_start        (pl_start),
      .pl_bounds       (pl_bounds),
      .pl_prio         (pl_prio),
      .pl_rows         (pl_rows),
      .pl_excl_en      (pl_excl_en),
      .pl_excl_row     (pl_excl_row),
      .pl_excl_slot    (pl_excl_slot),
      .pl_bnd_row      (pl_bnd_row),
      .pl_done         (pl_done),
      .pl_status       (pl_status),
      .pl_row          (pl_row),
      .pl_slot         (pl_slot),
      .pl_down_ok      (pl_down_ok),
      .pl_down_row     (pl_down_row),
      .pl_down_slot    (pl_down_slot),
      .pl_down_moves   (pl_down_moves),
      .pl_up_ok        (pl_up_ok),
      .pl_up_row       (pl_up_row),
      .pl_up_slot      (pl_up_slot),
      .pl_up_moves     (pl_up_moves),
      .pl_err          (pl_err),
      .pl_lost         (pl_lost),
      .sh_occ_bits     (sh_occ_bits),
      .sh_pb_high      (sh_pb_high),
      .sh_pb_low       (sh_pb_low),
      .sh_pi_row_prio  (sh_pi_row_prio),
      .sh_pi_row_err   (sh_pi_row_err),
      .sh_pi_row_ded   (sh_pi_row_ded),
      .sh_pb_err       (sh_pb_err),
      .sh_pb_ded       (sh_pb_ded),
      .pl_occ_row_err  (ue_occ_row_err),
      .pl_occ_row_ded  (ue_occ_row_ded),
      .ue_sh_pi_ld_en  (ue_sh_pi_ld_en),
      .ue_sh_pi_ld_row (ue_sh_pi_ld_row),
      .ue_sh_pb_wr_en  (ue_sh_pb_wr_en),
      .ue_sh_pb_wr_row (ue_sh_pb_wr_row),
      .ue_sh_pb_wr_high(ue_sh_pb_wr_high),
      .ue_sh_pb_wr_low (ue_sh_pb_wr_low),
      .ue_sh_pb_wr_unk (ue_sh_pb_wr_unk)
  );

  dw_ue_pred u_pred (
      .clk           (clk),
      .rst_n         (rst_n),
      .pd_start      (pd_start),
      .pd_rows       (pl_rows),
      .pd_row        (pd_row),
      .pd_slot       (pd_slot),
      .pd_excl_en    (pl_excl_en),
      .pd_excl_row   (pl_excl_row),
      .pd_excl_slot  (pl_excl_slot),
      .sh_occ_bits   (sh_occ_bits),
      .pd_occ_row_err(ue_occ_row_err),
      .pd_done       (pd_done),
      .pd_found      (pd_found),
      .pd_found_row  (pd_found_row),
      .pd_found_slot (pd_found_slot),
      .pd_err        (pd_err)
  );

  dw_ue_rst u_rst (
      .clk          (clk),
      .rst_n        (rst_n),
      .ue_bind_state(ue_bind_state),
      .sh_occ_bits  (sh_occ_bits),
      .rs_occ_err   (ue_occ_err_any),
      .rs_idle      (rs_idle),
      .rs_clear     (rs_clear),
      .rs_req       (rs_req),
      .rs_want      (rs_want),
      .rs_take      (rs_take),
      .rs_done      (rs_done),
      .rs_fail      (rs_fail),
      .rs_stale     (rs_stale),
      .rs_wr_banks  (rs_wr_banks),
      .rs_wr_addr   (ue_sh_rec_addr),
      .rs_prof      (rs_prof),
      .rs_wide      (rs_wide),
      .rs_side      (rs_side),
      .rs_dst_row   (rs_dst_row),
      .rs_dst_slot  (rs_dst_slot),
      .rs_src_row   (rs_src_row),
      .rs_src_slot  (rs_src_slot)
  );

  dw_ue_tok u_tok (
      .clk          (clk),
      .rst_n        (rst_n),
      .tk_start     (tk_start),
      .tk_prog      (tk_prog),
      .tk_row       (tk_row),
      .tk_slot      (tk_slot),
      .tk_wide      (tk_wide),
      .tk_old_row   (tk_old_row),
      .tk_old_slot  (tk_old_slot),
      .tk_act       (tk_act),
      .tk_rid       (tk_rid),
      .tk_rowen     (tk_rowen),
      .tk_new_value (tk_new_value),
      .tk_new_mask  (tk_new_mask),
      .tk_old_state (tk_old_state),
      .tk_old_value (tk_old_value),
      .tk_old_mask  (tk_old_mask),
      .tk_bind_pair (tk_bind_pair),
      .tk_bind_bound(tk_bind_bound),
      .tk_bind_prof (tk_bind_prof),
      .tk_bind_wide (tk_bind_wide),
      .tk_idle      (tk_idle),
      .tk_free      (tk_free),
      .tk_ntok      (tk_ntok),
      .ue_tok_valid (ue_tok_valid),
      .ue_tok_ready (ue_tok_ready),
      .ue_tok_data  (ue_tok_data)
  );

  dw_ue_cpl u_cpl (
      .clk           (clk),
      .rst_n         (rst_n),
      .cp_load       (cp_load),
      .cp_resend     (cp_resend),
      .cp_ntok       (tk_ntok),
      .cp_move       (cp_move),
      .cp_erase      (cp_erase),
      .cp_moves      (cp_moves),
      .cp_op         (cp_op),
      .cp_status     (cp_status),
      .cp_tag        (cp_tag),
      .cp_rid        (cp_rid),
      .cp_pos        (cp_pos),
      .cp_prio       (cp_prio),
      .cp_prof       (cp_prof),
      .cp_wide       (cp_wide),
      .cp_act        (cp_act),
      .cp_beats      (cp_beats),
      .cp_data       (cp_data),
      .cp_age        (cp_age),
      .cp_pred       (cp_pred),
      .cp_predv      (cp_predv),
      .cp_free       (cp_free),
      .cp_busy       (cp_busy),
      .ue_tok_valid  (ue_tok_valid),
      .ue_tok_ready  (ue_tok_ready),
      .m_cpl_tvalid  (m_cpl_tvalid),
      .m_cpl_tready  (m_cpl_tready),
      .m_cpl_tdata   (m_cpl_tdata),
      .m_cpl_tlast   (m_cpl_tlast),
      .ue_cpl_event  (ue_cpl_event),
      .ue_cpl_refused(ue_cpl_refused),
      .ue_cpl_moves  (ue_cpl_moves),
      .ue_cpl_latency(ue_cpl_latency)
  );

endmodule
