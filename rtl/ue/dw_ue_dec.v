// ============================================================================
// dw_ue_dec.v: command fields, decode and pair bindings
// ============================================================================

module dw_ue_dec (
    clk,
    rst_n,
    rg_prof_ctrl,
    sh_occ_bits,
    cm_take,
    cm_header,
    cm_beats,
    cm_data,
    cm_age,
    rs_take,
    rs_prof,
    rs_wide,
    bd_take,
    bd_pair,
    dc_age_run,
    dc_bind_we,
    dc_tgt_odd,
    ex_op_q,
    ex_tag_q,
    ex_rid_q,
    ex_prof_q,
    ex_wide_q,
    ex_actonly_q,
    ex_unbind_q,
    ex_prio_q,
    ex_act_q,
    ex_age_q,
    ex_is_insert,
    ex_is_delete,
    ex_is_modify,
    ex_is_read,
    ex_is_bind,
    ex_is_fence,
    ex_malformed,
    ex_rid,
    ex_pair,
    ex_prof_wide,
    ex_rows,
    ex_step_rows,
    ex_new_value,
    ex_new_mask,
    ex_new_meta,
    ue_bind_state,
    ue_prof_bound,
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
    ue_bind_err_addr
);

  `include "dw_acl_defs.vh"

  localparam integer BEAT_W = 192;
  localparam integer DATA_BEATS = 4;
  localparam integer INJ_POS_W = 16;
  localparam [CMD_RID_W:0] RID_LIMIT = RULE_IDS[CMD_RID_W:0];
  localparam [CMD_PAIR_W:0] PAIR_LIMIT = PAIRS[CMD_PAIR_W:0];

  // ==========================================================================
  // Ports
  // ==========================================================================

  input wire clk;
  input wire rst_n;
  input wire [PROFILES*PROF_CTRL_W-1:0] rg_prof_ctrl;
  input wire [POSITIONS-1:0] sh_occ_bits;

  input wire cm_take;
  input wire [CMD_DATA_W-1:0] cm_header;
  input wire [2:0] cm_beats;
  input wire [DATA_BEATS*BEAT_W-1:0] cm_data;
  input wire [15:0] cm_age;
  input wire rs_take;
  input wire [PROF_W-1:0] rs_prof;
  input wire rs_wide;
  input wire bd_take;
  input wire [PAIR_W-1:0] bd_pair;
  input wire dc_age_run;
  input wire dc_bind_we;
  input wire dc_tgt_odd;

  output reg [CMD_OP_W-1:0] ex_op_q;
  output reg [CMD_TAG_W-1:0] ex_tag_q;
  output reg [CMD_RID_W-1:0] ex_rid_q;
  output reg [PROF_W-1:0] ex_prof_q;
  output reg ex_wide_q;
  output reg ex_actonly_q;
  output reg ex_unbind_q;
  output reg [PRIO_W-1:0] ex_prio_q;
  output reg [ACT_W-1:0] ex_act_q;
  output reg [15:0] ex_age_q;

  output wire ex_is_insert;
  output wire ex_is_delete;
  output wire ex_is_modify;
  output wire ex_is_read;
  output wire ex_is_bind;
  output wire ex_is_fence;
  output wire ex_malformed;
  output wire [RID_W-1:0] ex_rid;
  output wire [PAIR_W-1:0] ex_pair;
  output wire ex_prof_wide;
  output reg [ROWS-1:0] ex_rows;
  output reg [ROWS-1:0] ex_step_rows;
  output reg [2*KEY_BITS-1:0] ex_new_value;
  output reg [2*KEY_BITS-1:0] ex_new_mask;
  output reg [SH_META_W-1:0] ex_new_meta;

  output wire [PAIRS*BIND_W-1:0] ue_bind_state;
  output reg [PROFILES-1:0] ue_prof_bound;

  input wire rg_bind_inj_ue;
  input wire [LOG_ADDR_W-1:0] rg_inj_addr;
  input wire [INJ_POS_W-1:0] rg_inj_bit0;
  input wire [INJ_POS_W-1:0] rg_inj_bit1;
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

  // ==========================================================================
  // Command fields
  // ==========================================================================

  reg [CMD_PAIR_W-1:0] ex_pair_q;
  reg [2:0] ex_beats_q;
  // Rows store the low KEY_BITS of each beat
  /* verilator lint_save */
  /* verilator lint_off UNUSEDSIGNAL */
  reg [DATA_BEATS*BEAT_W-1:0] ex_data_q;
  /* verilator lint_restore */

  // A restoration move takes the profile and width of its pair, and a resent
  // binding takes its pair, with no opcode
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ex_op_q <= {CMD_OP_W{1'b0}};
      ex_tag_q <= {CMD_TAG_W{1'b0}};
      ex_rid_q <= {CMD_RID_W{1'b0}};
      ex_prof_q <= {PROF_W{1'b0}};
      ex_wide_q <= 1'b0;
      ex_actonly_q <= 1'b0;
      ex_unbind_q <= 1'b0;
      ex_pair_q <= {CMD_PAIR_W{1'b0}};
      ex_prio_q <= {PRIO_W{1'b0}};
      ex_act_q <= {ACT_W{1'b0}};
      ex_beats_q <= 3'd0;
      ex_data_q <= {(DATA_BEATS * BEAT_W) {1'b0}};
      ex_age_q <= 16'd0;
    end else if (bd_take) begin
      ex_op_q   <= {CMD_OP_W{1'b0}};
      ex_pair_q <= {{(CMD_PAIR_W - PAIR_W) {1'b0}}, bd_pair};
    end else if (rs_take) begin
      ex_op_q   <= {CMD_OP_W{1'b0}};
      ex_prof_q <= rs_prof;
      ex_wide_q <= rs_wide;
    end else if (cm_take) begin
      ex_op_q <= cm_header[CMD_OP_LSB+:CMD_OP_W];
      ex_tag_q <= cm_header[CMD_TAG_LSB+:CMD_TAG_W];
      ex_rid_q <= cm_header[CMD_RID_LSB+:CMD_RID_W];
      ex_prof_q <= cm_header[CMD_PROF_LSB+:PROF_W];
      ex_wide_q <= cm_header[CMD_WIDE];
      ex_actonly_q <= cm_header[CMD_ACTONLY];
      ex_unbind_q <= cm_header[CMD_UNBIND];
      ex_pair_q <= cm_header[CMD_PAIR_LSB+:CMD_PAIR_W];
      ex_prio_q <= cm_header[CMD_PRIO_LSB+:PRIO_W];
      ex_act_q <= cm_header[CMD_ACT_LSB+:ACT_W];
      ex_beats_q <= cm_beats;
      ex_data_q <= cm_data;
      ex_age_q <= (cm_age == 16'hFFFF) ? cm_age : cm_age + 16'd1;
    end else if (dc_age_run && (ex_age_q != 16'hFFFF)) begin
      ex_age_q <= ex_age_q + 16'd1;
    end
  end

  // ==========================================================================
  // Decode
  // ==========================================================================

  wire ex_full_modify;
  reg [2:0] ex_beats_expected;
  wire [PC_KTYPE_W-1:0] ex_ktype;

  assign ex_is_insert = (ex_op_q == OP_INSERT);
  assign ex_is_delete = (ex_op_q == OP_DELETE);
  assign ex_is_modify = (ex_op_q == OP_MODIFY);
  assign ex_is_read = (ex_op_q == OP_READ);
  assign ex_is_bind = (ex_op_q == OP_BIND);
  assign ex_is_fence = (ex_op_q == OP_FENCE);
  assign ex_full_modify = ex_is_modify & ~ex_actonly_q;

  always @(*) begin
    if (ex_is_insert || ex_full_modify) ex_beats_expected = ex_wide_q ? 3'd5 : 3'd3;
    else ex_beats_expected = 3'd1;
  end

  assign ex_malformed = ~(ex_is_insert | ex_is_delete | ex_is_modify | ex_is_read | ex_is_bind |
                          ex_is_fence) | (ex_beats_q != ex_beats_expected) |
      (~ex_is_bind & ~ex_is_fence & ({1'b0, ex_rid_q} >= RID_LIMIT)) |
      (ex_is_bind & ({1'b0, ex_pair_q} >= PAIR_LIMIT));

  assign ex_rid = ex_rid_q[RID_W-1:0];
  assign ex_pair = ex_pair_q[PAIR_W-1:0];
  assign ex_ktype = rg_prof_ctrl[ex_prof_q*PROF_CTRL_W+PC_KTYPE_LSB+:PC_KTYPE_W];
  assign ex_prof_wide = (ex_ktype == KTYPE_IPV6);

  // ==========================================================================
  // New rule records
  // ==========================================================================

  // Rule key per row bank: narrow value and mask beats, or the two halves
  wire [KEY_BITS-1:0] ex_beat0;
  wire [KEY_BITS-1:0] ex_beat1;
  wire [KEY_BITS-1:0] ex_beat2;
  wire [KEY_BITS-1:0] ex_beat3;

  assign ex_beat0 = ex_data_q[0*BEAT_W+:KEY_BITS];
  assign ex_beat1 = ex_data_q[1*BEAT_W+:KEY_BITS];
  assign ex_beat2 = ex_data_q[2*BEAT_W+:KEY_BITS];
  assign ex_beat3 = ex_data_q[3*BEAT_W+:KEY_BITS];

  always @(*) begin
    ex_new_value = {(2 * KEY_BITS) {1'b0}};
    ex_new_mask  = {(2 * KEY_BITS) {1'b0}};
    if (ex_wide_q) begin
      ex_new_value = {ex_beat1, ex_beat0};
      ex_new_mask  = {ex_beat3, ex_beat2};
    end else if (dc_tgt_odd) begin
      ex_new_value[KEY_BITS+:KEY_BITS] = ex_beat0;
      ex_new_mask[KEY_BITS+:KEY_BITS]  = ex_beat1;
    end else begin
      ex_new_value[0+:KEY_BITS] = ex_beat0;
      ex_new_mask[0+:KEY_BITS]  = ex_beat1;
    end

    ex_new_meta = {SH_META_W{1'b0}};
    ex_new_meta[SH_STATE_LSB+:SH_STATE_W] = SH_VALID;
    ex_new_meta[SH_WIDE] = ex_wide_q;
    ex_new_meta[SH_PROF_LSB+:PROF_W] = ex_prof_q;
    ex_new_meta[SH_PRIO_LSB+:PRIO_W] = ex_prio_q;
    ex_new_meta[SH_RID_LSB+:RID_W] = ex_rid;
    ex_new_meta[SH_ACT_LSB+:ACT_W] = ex_act_q;
  end

  // ==========================================================================
  // Pair bindings
  // ==========================================================================

  wire [BIND_W-1:0] dc_bind_value;

  assign dc_bind_value = ex_unbind_q ? {BIND_W{1'b0}} : {ex_prof_wide, 1'b1, ex_prof_q};

  dw_ue_bind u_bind (
      .clk                 (clk),
      .rst_n               (rst_n),
      .bd_wr_en            (dc_bind_we),
      .bd_wr_pair          (ex_pair),
      .bd_wr_value         (dc_bind_value),
      .bd_resend_take      (bd_take),
      .bd_resend_pair      (bd_pair),
      .rg_bind_inj_ue      (rg_bind_inj_ue),
      .rg_inj_addr         (rg_inj_addr),
      .rg_inj_bit0         (rg_inj_bit0),
      .rg_inj_bit1         (rg_inj_bit1),
      .rg_inj_two          (rg_inj_two),
      .ss_bind_pick        (ss_bind_pick),
      .ss_bind_copy        (ss_bind_copy),
      .ss_bind_copy_ok     (ss_bind_copy_ok),
      .ss_bind_written     (ss_bind_written),
      .ue_bind_state       (ue_bind_state),
      .ue_bind_lost        (ue_bind_lost),
      .ue_bind_err_valid   (ue_bind_err_valid),
      .ue_bind_err_ded     (ue_bind_err_ded),
      .ue_bind_err_syndrome(ue_bind_err_syndrome),
      .ue_bind_err_addr    (ue_bind_err_addr)
  );

  integer bind_pair;
  integer bind_prof;

  always @(*) begin
    ex_rows = {ROWS{1'b0}};
    ue_prof_bound = {PROFILES{1'b0}};
    for (bind_pair = 0; bind_pair < PAIRS; bind_pair = bind_pair + 1) begin
      if (ue_bind_state[bind_pair*BIND_W+BD_BOUND] &&
          (ue_bind_state[bind_pair*BIND_W+BD_PROF_LSB+:PROF_W] == ex_prof_q)) begin
        ex_rows[2*bind_pair]   = 1'b1;
        ex_rows[2*bind_pair+1] = ~ue_bind_state[bind_pair*BIND_W+BD_WIDE];
      end
      for (bind_prof = 0; bind_prof < PROFILES; bind_prof = bind_prof + 1) begin
        if (ue_bind_state[bind_pair*BIND_W+BD_BOUND] &&
            (ue_bind_state[bind_pair*BIND_W+BD_PROF_LSB+:PROF_W] == bind_prof[PROF_W-1:0]))
          ue_prof_bound[bind_prof] = 1'b1;
      end
    end
  end

  // Move chains pass over the rows of pairs that hold no valid rule. The
  // rows are registered to keep the free bitmap reduction out of the chain
  // step, which feeds the free bitmap write. A pair changes from live to
  // empty only by a move out of it, and the chain was scanned over the rows
  // from before that move, so the lag of one cycle is harmless.
  reg [ROWS-1:0] ex_live_rows;
  integer live_row;

  always @(*) begin
    for (live_row = 0; live_row < ROWS; live_row = live_row + 1)
    ex_live_rows[live_row] = ex_rows[live_row] & (|sh_occ_bits[(live_row>>1)*2*SLOTS+:2*SLOTS]);
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) ex_step_rows <= {ROWS{1'b0}};
    else ex_step_rows <= ex_live_rows;
  end

endmodule
