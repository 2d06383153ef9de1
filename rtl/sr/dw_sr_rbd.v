// ============================================================================
// dw_sr_rbd.v: double-bit error rebuild from the rule shadow
// ============================================================================

module dw_sr_rbd (
    clk,
    rst_n,
    pd_ded_valid,
    pd_ded_ready,
    pd_ded_table,
    pd_ded_row,
    pd_ded_stage,
    pd_ded_word,
    pd_ded_pos,
    pd_ded_age,
    rb_done_valid,
    rb_done_table,
    rb_done_row,
    rb_done_stage,
    rb_done_word,
    rb_done_pos,
    rb_tok_valid,
    rb_tok_ready,
    rb_tok_data,
    rb_rep_data,
    sr_lock_req,
    ue_lock_ack,
    ue_lost_fixed_valid,
    ue_lost_fixed_row,
    rb_sh_rd_req,
    rb_sh_rd_addr,
    sh_rb_rd_gnt,
    sh_rb_rd_valid,
    sh_rb_rd_value,
    sh_rb_rd_mask,
    sh_rb_rd_meta,
    sh_rb_rd_ded,
    sh_shadow_lost,
    rb_open,
    rb_stat_done,
    rb_stat_cycles,
    rb_shadow_lost
);

  `include "dw_acl_defs.vh"

  // Job contexts, each one row with up to TARGETS words to rebuild. The job
  // index is also the row flag reason the job sets.
  localparam integer JOBS = 4;
  localparam integer JOB_W = 2;
  localparam integer TARGETS = 4;
  localparam integer TGT_W = 2;
  localparam integer ALL_TGTS = JOBS * TARGETS;
  localparam integer BANKS = 2;

  localparam integer CNT_W = SLOT_W + 1;
  localparam [CNT_W-1:0] CNT_FULL = SLOTS[CNT_W-1:0];
  localparam [CNT_W-1:0] CNT_ONE = 1;
  localparam integer STAT_W = 16;
  localparam [STAT_W-1:0] STAT_MAX = {STAT_W{1'b1}};

  localparam integer RET_W = SLOT_W + TARGETS;

  // Target kinds
  localparam [1:0] TG_ARRAY = 2'd0;
  localparam [1:0] TG_VALID = 2'd1;
  localparam [1:0] TG_ACTION = 2'd2;

  // Job states
  localparam [2:0] JS_FREE = 3'd0;
  localparam [2:0] JS_FLAG = 3'd1;
  localparam [2:0] JS_LOCK = 3'd2;
  localparam [2:0] JS_READ = 3'd3;
  localparam [2:0] JS_SEND = 3'd4;
  localparam [2:0] JS_PARK = 3'd5;
  localparam [2:0] JS_DONE = 3'd6;

  // ==========================================================================
  // Ports
  // ==========================================================================

  input wire clk;
  input wire rst_n;

  input wire pd_ded_valid;
  output wire pd_ded_ready;
  input wire [ERR_TABLE_W-1:0] pd_ded_table;
  input wire [ROW_W-1:0] pd_ded_row;
  input wire [STAGE_W-1:0] pd_ded_stage;
  input wire [WORD_W-1:0] pd_ded_word;
  input wire [POS_W-1:0] pd_ded_pos;
  input wire [STAT_W-1:0] pd_ded_age;

  output wire rb_done_valid;
  output wire [ERR_TABLE_W-1:0] rb_done_table;
  output wire [ROW_W-1:0] rb_done_row;
  output wire [STAGE_W-1:0] rb_done_stage;
  output wire [WORD_W-1:0] rb_done_word;
  output wire [POS_W-1:0] rb_done_pos;

  output wire rb_tok_valid;
  input wire rb_tok_ready;
  output wire [TOK_W-1:0] rb_tok_data;
  output wire [ARR_CW_W-1:0] rb_rep_data;

  output wire [ROWS-1:0] sr_lock_req;
  input wire [ROWS-1:0] ue_lock_ack;
  input wire ue_lost_fixed_valid;
  input wire [ROW_W-1:0] ue_lost_fixed_row;

  output reg [BANKS-1:0] rb_sh_rd_req;
  output reg [BANKS*SH_ADDR_W-1:0] rb_sh_rd_addr;
  input wire [BANKS-1:0] sh_rb_rd_gnt;
  input wire [BANKS-1:0] sh_rb_rd_valid;
  input wire [BANKS*KEY_BITS-1:0] sh_rb_rd_value;
  input wire [BANKS*KEY_BITS-1:0] sh_rb_rd_mask;
  input wire [BANKS*SH_META_W-1:0] sh_rb_rd_meta;
  input wire [BANKS-1:0] sh_rb_rd_ded;
  input wire sh_shadow_lost;

  output wire rb_open;
  output wire rb_stat_done;
  output wire [STAT_W-1:0] rb_stat_cycles;
  output wire rb_shadow_lost;

  // ==========================================================================
  // State
  // ==========================================================================

  reg [2:0] js_q[0:JOBS-1];
  reg [ROW_W-1:0] jrow_q[0:JOBS-1];
  reg [JOBS-1:0] jflag_q;
  reg [JOBS-1:0] jfixed_q;
  reg [SLOT_W-1:0] jcur_q[0:JOBS-1];
  reg [JOBS*JOBS-1:0] older_q;

  reg [ALL_TGTS-1:0] tv_q;
  reg [1:0] tkind_q[0:ALL_TGTS-1];
  reg [STAGE_W-1:0] tstage_q[0:ALL_TGTS-1];
  reg [WORD_W-1:0] tword_q[0:ALL_TGTS-1];
  reg [POS_W-1:0] tpos_q[0:ALL_TGTS-1];
  reg [CNT_W-1:0] tcnt_q[0:ALL_TGTS-1];
  reg [ALL_TGTS-1:0] tlost_q;
  reg [ALL_TGTS-1:0] trep_q;
  reg [SLOTS-1:0] tacc_q[0:ALL_TGTS-1];
  reg [ACT_W-1:0] tact_q[0:ALL_TGTS-1];
  reg [RID_W-1:0] trid_q[0:ALL_TGTS-1];
  reg [STAT_W-1:0] tcyc_q[0:ALL_TGTS-1];

  reg [ROWS-1:0] lock_req_q;

  // ==========================================================================
  // Job summaries
  // ==========================================================================

  reg [JOBS-1:0] j_busy;
  reg [JOBS-1:0] j_locking;
  reg [JOBS-1:0] j_reading;
  reg [JOBS-1:0] j_sending;
  reg [JOBS-1:0] j_need_read;
  reg [JOBS-1:0] j_lost;
  reg [JOBS-1:0] j_has_tgt;
  reg [ROWS-1:0] lock_want;
  integer jx;
  integer kx;

  always @(*) begin
    lock_want = {ROWS{1'b0}};
    for (jx = 0; jx < JOBS; jx = jx + 1) begin
      j_busy[jx] = (js_q[jx] != JS_FREE);
      j_locking[jx] = (js_q[jx] == JS_FLAG) | (js_q[jx] == JS_LOCK) | (js_q[jx] == JS_READ) |
          (js_q[jx] == JS_SEND);
      j_reading[jx] = (js_q[jx] == JS_READ);
      j_sending[jx] = (js_q[jx] == JS_SEND);
      j_need_read[jx] = 1'b0;
      j_lost[jx] = 1'b0;
      j_has_tgt[jx] = 1'b0;
      for (kx = 0; kx < TARGETS; kx = kx + 1) begin
        if (tv_q[jx*TARGETS+kx] && (tcnt_q[jx*TARGETS+kx] != CNT_FULL)) j_need_read[jx] = 1'b1;
        if (tv_q[jx*TARGETS+kx] && tlost_q[jx*TARGETS+kx]) j_lost[jx] = 1'b1;
        if (tv_q[jx*TARGETS+kx]) j_has_tgt[jx] = 1'b1;
      end
      if (j_locking[jx]) lock_want[jrow_q[jx]] = 1'b1;
    end
  end

  // A request is raised only while the acknowledge is low, so an acknowledge
  // left over from a request that has just fallen is never taken as fresh
  assign sr_lock_req = lock_want & (lock_req_q | ~ue_lock_ack);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) lock_req_q <= {ROWS{1'b0}};
    else lock_req_q <= sr_lock_req;
  end

  // Valid word of a slot, from its top bits
  /* verilator lint_save */
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic [VWORD_W-1:0] t_vword;
    input [SLOT_W-1:0] slot;
    begin
      t_vword = slot[SLOT_W-1-:VWORD_W];
    end
  endfunction
  /* verilator lint_restore */

  // Oldest job of a set, by the age matrix
  function automatic [JOBS-1:0] oldest_of;
    input [JOBS-1:0] set;
    input [JOBS*JOBS-1:0] older;
    integer a;
    integer b;
    begin
      oldest_of = {JOBS{1'b0}};
      for (a = 0; a < JOBS; a = a + 1) begin
        oldest_of[a] = set[a];
        for (b = 0; b < JOBS; b = b + 1) begin
          if ((b != a) && set[b] && older[b*JOBS+a]) oldest_of[a] = 1'b0;
        end
      end
    end
  endfunction

  function automatic [JOB_W-1:0] index_of;
    input [JOBS-1:0] onehot;
    integer a;
    begin
      index_of = {JOB_W{1'b0}};
      for (a = JOBS - 1; a >= 0; a = a - 1) begin
        if (onehot[a]) index_of = a[JOB_W-1:0];
      end
    end
  endfunction

  // ==========================================================================
  // Intake and completion reports
  // ==========================================================================

  wire [1:0] in_kind;
  wire [ROW_W-1:0] in_row;
  wire in_join;
  wire [JOB_W-1:0] in_join_job;
  wire [TGT_W-1:0] in_join_tgt;
  wire in_open;
  wire [JOB_W-1:0] in_open_job;
  wire byp_v;
  wire [ALL_TGTS-1:0] t_reported;
  reg [JOBS-1:0] j_joinable;
  reg [JOBS-1:0] j_free;
  reg [JOBS*ROW_W-1:0] j_row_all;
  reg [ALL_TGTS*2-1:0] t_kind_all;
  reg [ALL_TGTS*STAGE_W-1:0] t_stage_all;
  reg [ALL_TGTS*WORD_W-1:0] t_word_all;
  reg [ALL_TGTS*POS_W-1:0] t_pos_all;
  reg [ALL_TGTS*STAT_W-1:0] t_cyc_all;

  always @(*) begin
    for (jx = 0; jx < JOBS; jx = jx + 1) begin
      j_joinable[jx] = (js_q[jx] == JS_FLAG) | (js_q[jx] == JS_LOCK) | (js_q[jx] == JS_READ);
      j_free[jx] = (js_q[jx] == JS_FREE);
      j_row_all[jx*ROW_W+:ROW_W] = jrow_q[jx];
    end
    for (kx = 0; kx < ALL_TGTS; kx = kx + 1) begin
      t_kind_all[kx*2+:2] = tkind_q[kx];
      t_stage_all[kx*STAGE_W+:STAGE_W] = tstage_q[kx];
      t_word_all[kx*WORD_W+:WORD_W] = tword_q[kx];
      t_pos_all[kx*POS_W+:POS_W] = tpos_q[kx];
      t_cyc_all[kx*STAT_W+:STAT_W] = tcyc_q[kx];
    end
  end

  dw_sr_rbd_pd u_pd (
      .clk           (clk),
      .rst_n         (rst_n),
      .pd_ded_valid  (pd_ded_valid),
      .pd_ded_ready  (pd_ded_ready),
      .pd_ded_table  (pd_ded_table),
      .pd_ded_row    (pd_ded_row),
      .pd_ded_stage  (pd_ded_stage),
      .pd_ded_word   (pd_ded_word),
      .pd_ded_pos    (pd_ded_pos),
      .job_joinable  (j_joinable),
      .job_free      (j_free),
      .job_flag      (jflag_q),
      .job_row       (j_row_all),
      .tgt_valid     (tv_q),
      .tgt_rep       (trep_q),
      .tgt_kind      (t_kind_all),
      .tgt_stage     (t_stage_all),
      .tgt_word      (t_word_all),
      .tgt_pos       (t_pos_all),
      .tgt_cycles    (t_cyc_all),
      .in_kind       (in_kind),
      .in_row        (in_row),
      .in_join       (in_join),
      .in_join_job   (in_join_job),
      .in_join_tgt   (in_join_tgt),
      .in_open       (in_open),
      .in_open_job   (in_open_job),
      .byp_valid     (byp_v),
      .t_reported    (t_reported),
      .sh_shadow_lost(sh_shadow_lost),
      .rb_done_valid (rb_done_valid),
      .rb_done_table (rb_done_table),
      .rb_done_row   (rb_done_row),
      .rb_done_stage (rb_done_stage),
      .rb_done_word  (rb_done_word),
      .rb_done_pos   (rb_done_pos),
      .rb_stat_done  (rb_stat_done),
      .rb_stat_cycles(rb_stat_cycles),
      .rb_shadow_lost(rb_shadow_lost)
  );

  assign rb_open = (|j_busy) | byp_v;

  // ==========================================================================
  // Shadow readers, one per bank
  // ==========================================================================

  reg [JOBS-1:0] bank_set;
  reg [BANKS-1:0] rd_any;
  reg [BANKS*JOB_W-1:0] rd_pick;
  wire [BANKS-1:0] own_v;
  wire [BANKS*JOB_W-1:0] own_job;
  reg [JOB_W-1:0] own_q[0:BANKS-1];
  reg [BANKS*ROW_W-1:0] own_row;
  reg [BANKS*SLOT_W-1:0] own_cur;
  reg [BANKS-1:0] own_need;
  reg [BANKS*TARGETS-1:0] own_mask;
  reg [BANKS-1:0] own_join;
  wire [BANKS-1:0] issue;
  wire [BANKS-1:0] own_done;
  wire [BANKS-1:0] ret_pop;
  wire [BANKS*RET_W-1:0] ret_head_all;
  reg [RET_W-1:0] ret_head[0:BANKS-1];
  reg [TARGETS-1:0] issue_mask[0:BANKS-1];
  integer bx;

  // Fields of the job that owns each reader
  always @(*) begin
    for (bx = 0; bx < BANKS; bx = bx + 1) begin
      for (jx = 0; jx < JOBS; jx = jx + 1) begin
        bank_set[jx] = j_reading[jx] & (jrow_q[jx][0] == bx[0]);
      end
      rd_any[bx] = |bank_set;
      rd_pick[bx*JOB_W+:JOB_W] = index_of(oldest_of(bank_set, older_q));
      own_q[bx] = own_job[bx*JOB_W+:JOB_W];
      ret_head[bx] = ret_head_all[bx*RET_W+:RET_W];
      own_row[bx*ROW_W+:ROW_W] = jrow_q[own_q[bx]];
      own_cur[bx*SLOT_W+:SLOT_W] = jcur_q[own_q[bx]];
      own_need[bx] = j_need_read[own_q[bx]];
      own_join[bx] = in_join & (in_join_job == own_q[bx]);
      for (kx = 0; kx < TARGETS; kx = kx + 1) begin
        issue_mask[bx][kx] = tv_q[own_q[bx]*TARGETS+kx] &
            (tcnt_q[own_q[bx]*TARGETS+kx] != CNT_FULL);
      end
      own_mask[bx*TARGETS+:TARGETS] = issue_mask[bx];
    end
  end

  dw_sr_rbd_rd u_rd (
      .clk           (clk),
      .rst_n         (rst_n),
      .rd_any        (rd_any),
      .rd_pick       (rd_pick),
      .own_v         (own_v),
      .own_job       (own_job),
      .own_row       (own_row),
      .own_cur       (own_cur),
      .own_need      (own_need),
      .own_mask      (own_mask),
      .own_join      (own_join),
      .rb_sh_rd_req  (rb_sh_rd_req),
      .rb_sh_rd_addr (rb_sh_rd_addr),
      .sh_rb_rd_gnt  (sh_rb_rd_gnt),
      .sh_rb_rd_valid(sh_rb_rd_valid),
      .issue         (issue),
      .own_done      (own_done),
      .ret_pop       (ret_pop),
      .ret_head      (ret_head_all)
  );

  // ==========================================================================
  // Sender
  // ==========================================================================

  reg snd_any;
  reg [JOB_W-1:0] snd_job;
  reg flagset_any;
  reg [JOB_W-1:0] flagset_job;
  wire flagset_sent;
  wire [JOB_W-1:0] sd_job;
  wire [TGT_W+JOB_W-1:0] sd_t;
  wire sd_end;
  reg [ALL_TGTS-1:0] sd_tgt_end;

  always @(*) begin
    snd_any = |j_sending;
    snd_job = index_of(oldest_of(j_sending, older_q));
    flagset_any = 1'b0;
    flagset_job = {JOB_W{1'b0}};
    for (jx = JOBS - 1; jx >= 0; jx = jx - 1) begin
      if ((js_q[jx] == JS_FLAG) && jflag_q[jx]) begin
        flagset_any = 1'b1;
        flagset_job = jx[JOB_W-1:0];
      end
    end
    sd_tgt_end = {ALL_TGTS{1'b0}};
    for (kx = 0; kx < TARGETS; kx = kx + 1) sd_tgt_end[sd_job*TARGETS+kx] = sd_end;
  end

  dw_sr_rbd_snd u_snd (
      .clk         (clk),
      .rst_n       (rst_n),
      .snd_any     (snd_any),
      .snd_job     (snd_job),
      .fset_any    (flagset_any),
      .fset_job    (flagset_job),
      .fset_row    (jrow_q[flagset_job]),
      .fset_sent   (flagset_sent),
      .sd_job      (sd_job),
      .sd_sel      (sd_t),
      .sd_end      (sd_end),
      .cur_flag    (jflag_q[sd_job]),
      .cur_lost    (j_lost[sd_job]),
      .cur_row     (jrow_q[sd_job]),
      .sel_valid   (tv_q[sd_t]),
      .sel_rep     (trep_q[sd_t]),
      .sel_lost    (tlost_q[sd_t]),
      .sel_kind    (tkind_q[sd_t]),
      .sel_stage   (tstage_q[sd_t]),
      .sel_word    (tword_q[sd_t]),
      .sel_pos     (tpos_q[sd_t]),
      .sel_acc     (tacc_q[sd_t]),
      .sel_act     (tact_q[sd_t]),
      .sel_rid     (trid_q[sd_t]),
      .rb_tok_valid(rb_tok_valid),
      .rb_tok_ready(rb_tok_ready),
      .rb_tok_data (rb_tok_data),
      .rb_rep_data (rb_rep_data)
  );

  // ==========================================================================
  // Jobs
  // ==========================================================================

  wire [JOBS-1:0] lock_ok;
  reg  [JOBS-1:0] job_read_end;
  reg  [JOBS-1:0] fixed_now;

  genvar jg;
  generate
    for (jg = 0; jg < JOBS; jg = jg + 1) begin : g_lock_ok
      assign lock_ok[jg] = sr_lock_req[jrow_q[jg]] & ue_lock_ack[jrow_q[jg]];
    end
  endgenerate

  always @(*) begin
    for (jx = 0; jx < JOBS; jx = jx + 1) begin
      job_read_end[jx] = 1'b0;
      for (bx = 0; bx < BANKS; bx = bx + 1) begin
        if (own_done[bx] && (own_q[bx] == jx[JOB_W-1:0])) job_read_end[jx] = 1'b1;
      end
      fixed_now[jx] = ue_lost_fixed_valid & (ue_lost_fixed_row == jrow_q[jx]);
    end
  end

  // Jobs whose slot pointer a read issued this cycle advances
  reg [JOBS-1:0] jcur_inc;

  always @(*) begin
    jcur_inc = {JOBS{1'b0}};
    for (bx = 0; bx < BANKS; bx = bx + 1) begin
      if (issue[bx]) jcur_inc[own_q[bx]] = 1'b1;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      jflag_q  <= {JOBS{1'b0}};
      jfixed_q <= {JOBS{1'b0}};
      for (jx = 0; jx < JOBS; jx = jx + 1) begin
        for (kx = 0; kx < JOBS; kx = kx + 1) older_q[jx*JOBS+kx] <= 1'b0;
        js_q[jx]   <= JS_FREE;
        jrow_q[jx] <= {ROW_W{1'b0}};
        jcur_q[jx] <= {SLOT_W{1'b0}};
      end
    end else begin
      for (jx = 0; jx < JOBS; jx = jx + 1) begin
        if (jcur_inc[jx]) jcur_q[jx] <= jcur_q[jx] + 1'b1;

        if ((js_q[jx] == JS_SEND) || (js_q[jx] == JS_PARK)) begin
          if (fixed_now[jx]) jfixed_q[jx] <= 1'b1;
        end

        case (js_q[jx])
          JS_FREE: begin
            if (in_open && (in_open_job == jx[JOB_W-1:0])) begin
              js_q[jx] <= JS_FLAG;
              jrow_q[jx] <= in_row;
              jflag_q[jx] <= (in_kind != TG_ACTION);
              jfixed_q[jx] <= 1'b0;
              for (kx = 0; kx < JOBS; kx = kx + 1) begin
                older_q[kx*JOBS+jx] <= (kx != jx) & j_busy[kx];
                older_q[jx*JOBS+kx] <= 1'b0;
              end
            end
          end
          JS_FLAG: begin
            if (!jflag_q[jx] || (flagset_sent && (flagset_job == jx[JOB_W-1:0])))
              js_q[jx] <= JS_LOCK;
          end
          JS_LOCK: begin
            if (lock_ok[jx]) js_q[jx] <= JS_READ;
          end
          JS_READ: begin
            if (job_read_end[jx]) js_q[jx] <= JS_SEND;
          end
          JS_SEND: begin
            if (sd_tgt_end[jx*TARGETS]) js_q[jx] <= j_lost[jx] ? JS_PARK : JS_DONE;
          end
          JS_PARK: begin
            // A retry starts a fresh pass under the reason still set
            if (jfixed_q[jx] || fixed_now[jx]) begin
              js_q[jx] <= JS_LOCK;
              jfixed_q[jx] <= 1'b0;
            end
          end
          default: begin
            if (!j_has_tgt[jx]) js_q[jx] <= JS_FREE;
          end
        endcase
      end
    end
  end

  // ==========================================================================
  // Targets
  // ==========================================================================

  reg [BANKS*KEY_BITS-1:0] rd_value;
  reg [BANKS*KEY_BITS-1:0] rd_mask;
  reg [BANKS*SH_META_W-1:0] rd_meta;
  reg [ALL_TGTS-1:0] t_capture;
  reg [SLOT_W-1:0] t_slot[0:ALL_TGTS-1];
  reg [ALL_TGTS-1:0] t_bit;
  reg [ALL_TGTS-1:0] t_lost_hit;
  reg [ALL_TGTS-1:0] t_issue;
  reg [ALL_TGTS-1:0] t_retry;
  reg [ALL_TGTS-1:0] t_open;
  reg [ACT_W-1:0] t_act[0:ALL_TGTS-1];
  reg [RID_W-1:0] t_rid[0:ALL_TGTS-1];
  integer tx;
  integer tb;
  reg [JOB_W-1:0] tj;
  reg [TARGETS-1:0] ret_mask;
  reg [TGT_W-1:0] tk;
  reg [STRIDE-1:0] nib_value;
  reg [STRIDE-1:0] nib_mask;
  // Only the state, action and rule ID of a record are used here
  /* verilator lint_save */
  /* verilator lint_off UNUSEDSIGNAL */
  reg [SH_META_W-1:0] meta_b;
  /* verilator lint_restore */
  reg live_b;
  reg valid_b;

  always @(*) begin
    rd_value = sh_rb_rd_value;
    rd_mask  = sh_rb_rd_mask;
    rd_meta  = sh_rb_rd_meta;
    for (tx = 0; tx < ALL_TGTS; tx = tx + 1) begin
      tj = tx[TGT_W+JOB_W-1:TGT_W];
      tk = tx[TGT_W-1:0];
      tb = {31'd0, jrow_q[tj][0]};
      ret_mask = ret_head[tb][SLOT_W+:TARGETS];
      t_capture[tx] = ret_pop[tb] & own_v[tb] & (own_q[tb] == tj) & ret_mask[tk] & tv_q[tx];
      t_slot[tx] = ret_head[tb][SLOT_W-1:0];
      nib_value = rd_value[tb*KEY_BITS+tstage_q[tx]*STRIDE+:STRIDE];
      nib_mask = rd_mask[tb*KEY_BITS+tstage_q[tx]*STRIDE+:STRIDE];
      meta_b = rd_meta[tb*SH_META_W+:SH_META_W];
      t_act[tx] = meta_b[SH_ACT_LSB+:ACT_W];
      t_rid[tx] = meta_b[SH_RID_LSB+:RID_W];
      live_b = (meta_b[SH_STATE_LSB+:SH_STATE_W] != SH_EMPTY);
      valid_b = (meta_b[SH_STATE_LSB+:SH_STATE_W] == SH_VALID);
      t_bit[tx] = 1'b0;
      t_lost_hit[tx] = 1'b0;
      case (tkind_q[tx])
        TG_ARRAY: begin
          t_bit[tx] = live_b & ~|((tword_q[tx] ^ nib_value) & nib_mask) & ~sh_rb_rd_ded[tb];
          t_lost_hit[tx] = sh_rb_rd_ded[tb];
        end
        TG_VALID: begin
          t_bit[tx] = valid_b & ~sh_rb_rd_ded[tb];
          t_lost_hit[tx] = sh_rb_rd_ded[tb] &
              ((VWORDS == 1) | (t_vword(t_slot[tx]) == tword_q[tx][VWORD_W-1:0]));
        end
        default: begin
          t_lost_hit[tx] = sh_rb_rd_ded[tb] & (t_slot[tx] == tpos_q[tx][SLOT_W-1:0]);
        end
      endcase
      t_issue[tx] = issue[tb] & (own_q[tb] == tj) & issue_mask[tb][tk];
      t_retry[tx] = (js_q[tj] == JS_PARK) & tlost_q[tx] & (jfixed_q[tj] | fixed_now[tj]);
      t_open[tx] = (in_join & (in_join_job == tj) & (in_join_tgt == tk)) |
          (in_open & (in_open_job == tj) & (tk == {TGT_W{1'b0}}));
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tv_q <= {ALL_TGTS{1'b0}};
      tlost_q <= {ALL_TGTS{1'b0}};
      trep_q <= {ALL_TGTS{1'b0}};
      for (tx = 0; tx < ALL_TGTS; tx = tx + 1) begin
        tkind_q[tx]  <= TG_ARRAY;
        tstage_q[tx] <= {STAGE_W{1'b0}};
        tword_q[tx]  <= {WORD_W{1'b0}};
        tpos_q[tx]   <= {POS_W{1'b0}};
        tcnt_q[tx]   <= {CNT_W{1'b0}};
        tcyc_q[tx]   <= {STAT_W{1'b0}};
      end
    end else begin
      for (tx = 0; tx < ALL_TGTS; tx = tx + 1) begin
        if (tv_q[tx] && (tcyc_q[tx] != STAT_MAX)) tcyc_q[tx] <= tcyc_q[tx] + 1'b1;
        if (t_issue[tx]) tcnt_q[tx] <= tcnt_q[tx] + CNT_ONE;
        if (t_capture[tx] && t_lost_hit[tx]) tlost_q[tx] <= 1'b1;

        if (t_open[tx]) begin
          tv_q[tx] <= 1'b1;
          tkind_q[tx] <= in_kind;
          tstage_q[tx] <= pd_ded_stage;
          tword_q[tx] <= pd_ded_word;
          tpos_q[tx] <= pd_ded_pos;
          tcnt_q[tx] <= {CNT_W{1'b0}};
          tlost_q[tx] <= 1'b0;
          trep_q[tx] <= 1'b0;
          tcyc_q[tx] <= (pd_ded_age == STAT_MAX) ? STAT_MAX : pd_ded_age + 1'b1;
        end else if (t_retry[tx]) begin
          tcnt_q[tx]  <= {CNT_W{1'b0}};
          tlost_q[tx] <= 1'b0;
        end else if (sd_tgt_end[tx]) begin
          trep_q[tx] <= tv_q[tx] & ~tlost_q[tx];
        end else if (t_reported[tx]) begin
          tv_q[tx]   <= 1'b0;
          trep_q[tx] <= 1'b0;
        end
      end
    end
  end

  // Collected bits, action and rule ID
  always @(posedge clk) begin
    for (tx = 0; tx < ALL_TGTS; tx = tx + 1) begin
      if (t_open[tx] || t_retry[tx]) tacc_q[tx] <= {SLOTS{1'b0}};
      else if (t_capture[tx]) tacc_q[tx][t_slot[tx]] <= t_bit[tx];
      if (t_capture[tx] && (t_slot[tx] == tpos_q[tx][SLOT_W-1:0])) begin
        tact_q[tx] <= t_act[tx];
        trid_q[tx] <= t_rid[tx];
      end
    end
  end

endmodule
