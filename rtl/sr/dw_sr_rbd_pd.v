// ============================================================================
// dw_sr_rbd_pd.v: rebuild hand-off intake and completion reports
// ============================================================================

module dw_sr_rbd_pd (
    clk,
    rst_n,
    pd_ded_valid,
    pd_ded_ready,
    pd_ded_table,
    pd_ded_row,
    pd_ded_stage,
    pd_ded_word,
    pd_ded_pos,
    job_joinable,
    job_early,
    job_free,
    job_flag,
    job_row,
    tgt_valid,
    tgt_rep,
    tgt_kind,
    tgt_stage,
    tgt_word,
    tgt_pos,
    tgt_cycles,
    in_kind,
    in_row,
    in_join,
    in_join_job,
    in_join_tgt,
    in_open,
    in_open_job,
    byp_valid,
    t_reported,
    sh_shadow_lost,
    rb_done_valid,
    rb_done_table,
    rb_done_row,
    rb_done_stage,
    rb_done_word,
    rb_done_pos,
    rb_stat_done,
    rb_stat_cycles,
    rb_shadow_lost
);

  `include "dw_acl_defs.vh"

  localparam integer JOBS = 4;
  localparam integer JOB_W = 2;
  localparam integer TARGETS = 4;
  localparam integer TGT_W = 2;
  localparam integer ALL_TGTS = JOBS * TARGETS;
  localparam integer ALL_TGT_W = JOB_W + TGT_W;
  localparam integer STAT_W = 16;

  // Target kinds
  localparam [1:0] TG_ARRAY = 2'd0;
  localparam [1:0] TG_VALID = 2'd1;
  localparam [1:0] TG_ACTION = 2'd2;

  // ==========================================================================
  // Ports
  // ==========================================================================

  input wire clk;
  input wire rst_n;

  input wire pd_ded_valid;
  output reg pd_ded_ready;
  input wire [ERR_TABLE_W-1:0] pd_ded_table;
  input wire [ROW_W-1:0] pd_ded_row;
  input wire [STAGE_W-1:0] pd_ded_stage;
  input wire [WORD_W-1:0] pd_ded_word;
  input wire [POS_W-1:0] pd_ded_pos;

  // Jobs that take another word of their row, free jobs, row flags and rows
  input wire [JOBS-1:0] job_joinable;
  input wire [JOBS-1:0] job_early;
  input wire [JOBS-1:0] job_free;
  input wire [JOBS-1:0] job_flag;
  input wire [JOBS*ROW_W-1:0] job_row;

  // Targets, one field of each after the other
  input wire [ALL_TGTS-1:0] tgt_valid;
  input wire [ALL_TGTS-1:0] tgt_rep;
  input wire [ALL_TGTS*2-1:0] tgt_kind;
  input wire [ALL_TGTS*STAGE_W-1:0] tgt_stage;
  input wire [ALL_TGTS*WORD_W-1:0] tgt_word;
  input wire [ALL_TGTS*POS_W-1:0] tgt_pos;
  input wire [ALL_TGTS*STAT_W-1:0] tgt_cycles;

  output reg [1:0] in_kind;
  output reg [ROW_W-1:0] in_row;
  output wire in_join;
  output reg [JOB_W-1:0] in_join_job;
  output reg [TGT_W-1:0] in_join_tgt;
  output wire in_open;
  output reg [JOB_W-1:0] in_open_job;
  output reg byp_valid;
  output wire [ALL_TGTS-1:0] t_reported;

  input wire sh_shadow_lost;
  output reg rb_done_valid;
  output reg [ERR_TABLE_W-1:0] rb_done_table;
  output reg [ROW_W-1:0] rb_done_row;
  output reg [STAGE_W-1:0] rb_done_stage;
  output reg [WORD_W-1:0] rb_done_word;
  output reg [POS_W-1:0] rb_done_pos;
  output reg rb_stat_done;
  output reg [STAT_W-1:0] rb_stat_cycles;
  output reg rb_shadow_lost;

  // ==========================================================================
  // Intake
  // ==========================================================================

  // A word of another table is not rebuilt here. It is answered at once.
  reg in_bypass;
  reg in_join_ok;
  reg in_open_ok;
  reg [TGT_W-1:0] free_tgt;
  reg free_any;
  wire in_take;
  integer jx;
  integer kx;

  always @(*) begin
    in_bypass = 1'b0;
    in_kind   = TG_ARRAY;
    case (pd_ded_table)
      ET_ARRAY:  in_kind = TG_ARRAY;
      ET_VALID:  in_kind = TG_VALID;
      ET_ACTION: in_kind = TG_ACTION;
      default:   in_bypass = 1'b1;
    endcase
    in_row = (in_kind == TG_ACTION) ? pd_ded_pos[POS_W-1:SLOT_W] : pd_ded_row;

    // A word joins a job of its row that has a free target. An array or
    // valid word joins only before the job's reads start, and an action
    // word until it begins sending. A late array word opens a job of its own
    // instead, which shares the reads of the row, so that it never holds back
    // the words found before it. Only an action word joins a job that set no
    // row flag.
    in_join_ok = 1'b0;
    in_join_job = {JOB_W{1'b0}};
    in_join_tgt = {TGT_W{1'b0}};
    in_open_ok = 1'b0;
    in_open_job = {JOB_W{1'b0}};
    for (jx = JOBS - 1; jx >= 0; jx = jx - 1) begin
      free_any = 1'b0;
      free_tgt = {TGT_W{1'b0}};
      for (kx = TARGETS - 1; kx >= 0; kx = kx - 1) begin
        if (!tgt_valid[jx*TARGETS+kx]) begin
          free_any = 1'b1;
          free_tgt = kx[TGT_W-1:0];
        end
      end
      if ((job_early[jx] || (job_joinable[jx] && (in_kind == TG_ACTION))) &&
          (job_row[jx*ROW_W+:ROW_W] == in_row) &&
          (job_flag[jx] || (in_kind == TG_ACTION)) && free_any) begin
        in_join_ok  = 1'b1;
        in_join_job = jx[JOB_W-1:0];
        in_join_tgt = free_tgt;
      end
      if (job_free[jx]) begin
        in_open_ok  = 1'b1;
        in_open_job = jx[JOB_W-1:0];
      end
    end
    pd_ded_ready = in_bypass ? ~byp_valid : (in_join_ok | in_open_ok);
  end

  assign in_take = pd_ded_valid & pd_ded_ready & ~in_bypass;
  assign in_join = in_take & in_join_ok;
  assign in_open = in_take & ~in_join_ok;

  reg [ERR_TABLE_W-1:0] byp_table_q;
  reg [ROW_W-1:0] byp_row_q;
  reg [STAGE_W-1:0] byp_stage_q;
  reg [WORD_W-1:0] byp_word_q;
  reg [POS_W-1:0] byp_pos_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      byp_valid   <= 1'b0;
      byp_table_q <= {ERR_TABLE_W{1'b0}};
      byp_row_q   <= {ROW_W{1'b0}};
      byp_stage_q <= {STAGE_W{1'b0}};
      byp_word_q  <= {WORD_W{1'b0}};
      byp_pos_q   <= {POS_W{1'b0}};
    end else if (pd_ded_valid && pd_ded_ready && in_bypass) begin
      byp_valid   <= 1'b1;
      byp_table_q <= pd_ded_table;
      byp_row_q   <= pd_ded_row;
      byp_stage_q <= pd_ded_stage;
      byp_word_q  <= pd_ded_word;
      byp_pos_q   <= pd_ded_pos;
    end else if (byp_valid) begin
      byp_valid <= 1'b0;
    end
  end

  // ==========================================================================
  // Completion reports
  // ==========================================================================

  // One report per cycle, the lowest target first, after a bypassed word
  reg rep_any;
  reg [ALL_TGT_W-1:0] rep_t;
  reg [ALL_TGTS-1:0] rep_onehot;
  integer tx;

  always @(*) begin
    rep_any = 1'b0;
    rep_t   = {ALL_TGT_W{1'b0}};
    for (tx = ALL_TGTS - 1; tx >= 0; tx = tx - 1) begin
      if (tgt_rep[tx]) begin
        rep_any = 1'b1;
        rep_t   = tx[ALL_TGT_W-1:0];
      end
    end
    rep_onehot = {ALL_TGTS{1'b0}};
    if (rep_any && !byp_valid) rep_onehot[rep_t] = 1'b1;
  end

  assign t_reported = rep_onehot;

  wire [1:0] rep_kind;
  wire [JOB_W-1:0] rep_job;

  assign rep_kind = tgt_kind[rep_t*2+:2];
  assign rep_job  = rep_t[ALL_TGT_W-1:TGT_W];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rb_done_valid <= 1'b0;
      rb_done_table <= {ERR_TABLE_W{1'b0}};
      rb_done_row <= {ROW_W{1'b0}};
      rb_done_stage <= {STAGE_W{1'b0}};
      rb_done_word <= {WORD_W{1'b0}};
      rb_done_pos <= {POS_W{1'b0}};
      rb_stat_done <= 1'b0;
      rb_stat_cycles <= {STAT_W{1'b0}};
      rb_shadow_lost <= 1'b0;
    end else begin
      rb_shadow_lost <= sh_shadow_lost;
      rb_done_valid  <= byp_valid | rep_any;
      rb_stat_done   <= ~byp_valid & rep_any;
      if (byp_valid) begin
        rb_done_table <= byp_table_q;
        rb_done_row   <= byp_row_q;
        rb_done_stage <= byp_stage_q;
        rb_done_word  <= byp_word_q;
        rb_done_pos   <= byp_pos_q;
      end else if (rep_any) begin
        rb_done_table <= (rep_kind == TG_ARRAY) ? ET_ARRAY :
            ((rep_kind == TG_VALID) ? ET_VALID : ET_ACTION);
        rb_done_row <= job_row[rep_job*ROW_W+:ROW_W];
        rb_done_stage <= tgt_stage[rep_t*STAGE_W+:STAGE_W];
        rb_done_word <= tgt_word[rep_t*WORD_W+:WORD_W];
        rb_done_pos <= tgt_pos[rep_t*POS_W+:POS_W];
        rb_stat_cycles <= tgt_cycles[rep_t*STAT_W+:STAT_W];
      end
    end
  end

endmodule
