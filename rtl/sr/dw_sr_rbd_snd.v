// ============================================================================
// dw_sr_rbd_snd.v: rebuild token sender and repair word encoder
// ============================================================================

module dw_sr_rbd_snd (
    clk,
    rst_n,
    snd_any,
    snd_job,
    fset_any,
    fset_job,
    fset_row,
    fset_sent,
    rs_any,
    rs_row,
    rs_lost,
    rs_set,
    rs_sent,
    bind_any,
    bind_tok,
    bind_sent,
    bind_taken,
    sd_job,
    sd_sel,
    sd_end,
    cur_flag,
    cur_lost,
    cur_pend,
    cur_row,
    sel_valid,
    sel_rep,
    sel_lost,
    sel_kind,
    sel_stage,
    sel_word,
    sel_pos,
    sel_acc,
    sel_act,
    sel_rid,
    rb_tok_valid,
    rb_tok_ready,
    rb_tok_data,
    rb_rep_data
);

  `include "dw_acl_defs.vh"

  localparam integer JOB_W = 2;
  localparam integer TARGETS = 4;
  localparam integer TGT_W = 2;
  localparam integer TGT_LAST_INDEX = TARGETS - 1;
  localparam [TGT_W-1:0] TGT_LAST = TGT_LAST_INDEX[TGT_W-1:0];

  // The repair word must stay on rb_rep_data until its token has reached
  // the stage it repairs, one cycle per stage after the array entry, so the
  // next word waits this long after the token is taken.
  localparam integer REP_HOLD_BASE = TOK_ENTRY_CYCLES + 6;
  localparam integer REP_HOLD = REP_HOLD_BASE + STAGES;
  localparam integer HOLD_W = $clog2(REP_HOLD + 1);
  localparam [HOLD_W-1:0] HOLD_BASE = REP_HOLD_BASE[HOLD_W-1:0];

  localparam [1:0] TG_ARRAY = 2'd0;
  localparam [1:0] TG_VALID = 2'd1;
  localparam [1:0] TG_ACTION = 2'd2;
  localparam [1:0] TG_CHECK = 2'd3;

  localparam [FLAG_REASON_W-1:0] REASON_WAIT = 3'd4;
  localparam [FLAG_REASON_W-1:0] REASON_LOST = 3'd5;

  localparam [1:0] SD_STAGE = 2'd0;
  localparam [1:0] SD_EMIT = 2'd1;
  localparam [1:0] SD_CLEAR = 2'd2;
  localparam [1:0] SD_DRAIN = 2'd3;

  // ==========================================================================
  // Ports
  // ==========================================================================

  input wire clk;
  input wire rst_n;

  input wire snd_any;
  input wire [JOB_W-1:0] snd_job;
  input wire fset_any;
  input wire [JOB_W-1:0] fset_job;
  input wire [ROW_W-1:0] fset_row;
  output wire fset_sent;

  input wire rs_any;
  input wire [ROW_W-1:0] rs_row;
  input wire rs_lost;
  input wire rs_set;
  output wire rs_sent;
  input wire bind_any;
  input wire [TOK_W-1:0] bind_tok;
  output wire bind_sent;
  output wire bind_taken;

  output reg [JOB_W-1:0] sd_job;
  output wire [JOB_W+TGT_W-1:0] sd_sel;
  output wire sd_end;
  input wire cur_flag;
  input wire cur_lost;
  input wire cur_pend;
  input wire [ROW_W-1:0] cur_row;

  input wire sel_valid;
  input wire sel_rep;
  input wire sel_lost;
  input wire [1:0] sel_kind;
  input wire [STAGE_W-1:0] sel_stage;
  input wire [WORD_W-1:0] sel_word;
  input wire [POS_W-1:0] sel_pos;
  input wire [SLOTS-1:0] sel_acc;
  input wire [ACT_W-1:0] sel_act;
  input wire [RID_W-1:0] sel_rid;

  output reg rb_tok_valid;
  input wire rb_tok_ready;
  output reg [TOK_W-1:0] rb_tok_data;
  output reg [ARR_CW_W-1:0] rb_rep_data;

  // ==========================================================================
  // Token choice
  // ==========================================================================

  reg sd_v_q;
  reg [1:0] sd_st_q;
  reg [TGT_W-1:0] sd_tgt_q;
  reg [1:0] sd_kind_q;
  reg [SLOTS-1:0] sd_word_q;
  reg [VAL_DATA_W-1:0] sd_vdata_q;
  reg [TOK_W-1:0] sd_tok_q;
  reg [HOLD_W-1:0] hold_q;

  wire tok_free;
  wire rep_busy;
  wire sd_take;
  wire sd_skip;
  reg sd_load;
  reg sd_clear_load;
  reg [TOK_W-1:0] tok_next;
  reg tok_load;
  wire [ARR_CHK_W-1:0] sd_chk;
  wire [VAL_CHK_W-1:0] sd_vchk;

  assign tok_free = ~rb_tok_valid | rb_tok_ready;
  assign rep_busy = (hold_q != {HOLD_W{1'b0}}) |
      (rb_tok_valid & (rb_tok_data[TOK_KIND_W-1:0] == TK_REPAIR));
  assign sd_take = ~sd_v_q & snd_any;
  assign sd_sel = {sd_job, sd_tgt_q};
  assign rs_sent = tok_free & rs_any;
  assign fset_sent = tok_free & fset_any & ~rs_any;
  assign bind_sent = tok_free & bind_any & ~fset_any & ~rs_any;
  assign bind_taken = rb_tok_valid & rb_tok_ready & (rb_tok_data[TOK_KIND_W-1:0] == TK_BIND);
  // A job ends only after the waiting and lost-record reasons of its row
  // have gone out, so that they leave while the row is still held
  assign sd_end = sd_v_q & (sd_st_q == SD_DRAIN) & ~rb_tok_valid & ~cur_pend;

  // Action words of lost records keep their error, and a check pass writes
  // nothing
  assign sd_skip = ~sel_valid | sel_rep | ((sel_kind == TG_ACTION) & sel_lost) |
      (sel_kind == TG_CHECK);

  // Waiting and lost-record reasons go out first, then the flag set of a
  // newly opened job and then a rebuilt pair binding, all ahead of the
  // sender
  always @(*) begin
    sd_load = 1'b0;
    sd_clear_load = 1'b0;
    tok_load = 1'b0;
    tok_next = {TOK_W{1'b0}};
    if (tok_free && rs_any) begin
      tok_load = 1'b1;
      tok_next[TOK_KIND_W-1:0] = TK_FLAG;
      tok_next[TF_ROW+:ROW_W] = rs_row;
      tok_next[TF_SET] = rs_set;
      tok_next[TF_REASON+:FLAG_REASON_W] = rs_lost ? REASON_LOST : REASON_WAIT;
    end else if (tok_free && fset_any) begin
      tok_load = 1'b1;
      tok_next[TOK_KIND_W-1:0] = TK_FLAG;
      tok_next[TF_ROW+:ROW_W] = fset_row;
      tok_next[TF_SET] = 1'b1;
      tok_next[TF_REASON+:FLAG_REASON_W] = {{(FLAG_REASON_W - JOB_W) {1'b0}}, fset_job};
    end else if (tok_free && bind_any) begin
      tok_load = 1'b1;
      tok_next = bind_tok;
    end else if (tok_free && sd_v_q && (sd_st_q == SD_EMIT) &&
                 !((sd_kind_q == TG_ARRAY) && rep_busy)) begin
      tok_load = 1'b1;
      sd_load  = 1'b1;
      tok_next = sd_tok_q;
      if (sd_kind_q == TG_VALID) tok_next[TVR_CHK+:VAL_CHK_W] = sd_vchk;
    end else if (tok_free && sd_v_q && (sd_st_q == SD_CLEAR) && cur_flag && !cur_lost) begin
      tok_load = 1'b1;
      sd_clear_load = 1'b1;
      tok_next[TOK_KIND_W-1:0] = TK_FLAG;
      tok_next[TF_ROW+:ROW_W] = cur_row;
      tok_next[TF_SET] = 1'b0;
      tok_next[TF_REASON+:FLAG_REASON_W] = {{(FLAG_REASON_W - JOB_W) {1'b0}}, sd_job};
    end
  end

  dw_secded_enc #(
      .DATA_W(ARR_DATA_W)
  ) u_enc (
      .data (sd_word_q),
      .check(sd_chk)
  );

  dw_secded_enc #(
      .DATA_W(VAL_DATA_W)
  ) u_venc (
      .data (sd_vdata_q),
      .check(sd_vchk)
  );

  // ==========================================================================
  // Staged target
  // ==========================================================================

  reg [VAL_DATA_W-1:0] stage_vdata;
  reg [VWORD_W-1:0] stage_vsel;
  reg [TOK_W-1:0] stage_tok;

  always @(*) begin
    stage_vsel  = (VWORDS > 1) ? sel_word[VWORD_W-1:0] : {VWORD_W{1'b0}};
    stage_vdata = sel_acc[stage_vsel*VAL_DATA_W+:VAL_DATA_W];
    stage_tok   = {TOK_W{1'b0}};
    case (sel_kind)
      TG_ARRAY: begin
        stage_tok[TOK_KIND_W-1:0] = TK_REPAIR;
        stage_tok[TR_ROW+:ROW_W] = cur_row;
        stage_tok[TR_STAGE+:STAGE_W] = sel_stage;
        stage_tok[TR_WORD+:WORD_W] = sel_word;
      end
      TG_VALID: begin
        stage_tok[TOK_KIND_W-1:0] = TK_VREPAIR;
        stage_tok[TVR_ROW+:ROW_W] = cur_row;
        stage_tok[TVR_VWORD+:VWORD_W] = sel_word[VWORD_W-1:0];
        stage_tok[TVR_DATA+:VAL_DATA_W] = stage_vdata;
      end
      default: begin
        stage_tok[TOK_KIND_W-1:0] = TK_ACT;
        stage_tok[TA_POS+:POS_W]  = sel_pos;
        stage_tok[TA_ACT+:ACT_W]  = sel_act;
        stage_tok[TA_RID+:RID_W]  = sel_rid;
      end
    endcase
  end

  // ==========================================================================
  // Sequencer
  // ==========================================================================

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sd_v_q <= 1'b0;
      sd_st_q <= SD_STAGE;
      sd_job <= {JOB_W{1'b0}};
      sd_tgt_q <= {TGT_W{1'b0}};
      sd_kind_q <= TG_ARRAY;
      sd_tok_q <= {TOK_W{1'b0}};
      sd_vdata_q <= {VAL_DATA_W{1'b0}};
      rb_tok_valid <= 1'b0;
      rb_tok_data <= {TOK_W{1'b0}};
      hold_q <= {HOLD_W{1'b0}};
    end else begin
      if (tok_load) begin
        rb_tok_valid <= 1'b1;
        rb_tok_data  <= tok_next;
      end else if (rb_tok_ready) begin
        rb_tok_valid <= 1'b0;
      end

      if (rb_tok_valid && rb_tok_ready && (rb_tok_data[TOK_KIND_W-1:0] == TK_REPAIR))
        hold_q <= HOLD_BASE + {{(HOLD_W - STAGE_W) {1'b0}}, rb_tok_data[TR_STAGE+:STAGE_W]};
      else if (hold_q != {HOLD_W{1'b0}}) hold_q <= hold_q - 1'b1;

      if (sd_take) begin
        sd_v_q   <= 1'b1;
        sd_st_q  <= SD_STAGE;
        sd_job   <= snd_job;
        sd_tgt_q <= {TGT_W{1'b0}};
      end else if (sd_v_q) begin
        case (sd_st_q)
          SD_STAGE: begin
            if (!sd_skip) begin
              sd_kind_q  <= sel_kind;
              sd_tok_q   <= stage_tok;
              sd_vdata_q <= stage_vdata;
              sd_st_q    <= SD_EMIT;
            end else if (sd_tgt_q == TGT_LAST) begin
              sd_st_q <= SD_CLEAR;
            end else begin
              sd_tgt_q <= sd_tgt_q + 1'b1;
            end
          end
          SD_EMIT: begin
            if (sd_load) begin
              if (sd_tgt_q == TGT_LAST) sd_st_q <= SD_CLEAR;
              else begin
                sd_tgt_q <= sd_tgt_q + 1'b1;
                sd_st_q  <= SD_STAGE;
              end
            end
          end
          // A job that met a lost record keeps its reason until the row's
          // lost-record reason has gone out
          SD_CLEAR: begin
            if (sd_clear_load || (!cur_flag && !cur_lost)) sd_st_q <= SD_DRAIN;
          end
          default: begin
            if (!rb_tok_valid && !cur_pend) sd_v_q <= 1'b0;
          end
        endcase
      end
    end
  end

  // The array word is staged one cycle ahead so the encoder sees a register
  always @(posedge clk) begin
    if (sd_v_q && (sd_st_q == SD_STAGE) && !sd_skip) sd_word_q <= sel_acc;
    if (sd_load && (sd_kind_q == TG_ARRAY)) rb_rep_data <= {sd_chk, sd_word_q};
  end

endmodule
