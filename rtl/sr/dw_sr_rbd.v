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
    ss_bind_copy_ok,
    ue_bind_lost,
    rb_sh_rd_req,
    rb_sh_rd_addr,
    sh_rb_rd_gnt,
    sh_rb_rd_valid,
    sh_rb_rd_value,
    sh_rb_rd_mask,
    sh_rb_rd_meta,
    sh_rb_rd_ded,
    sh_rb_rd_free,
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
  localparam integer BANKS = SH_PBANKS;

  localparam integer CNT_W = SLOT_W + 1;
  localparam [CNT_W-1:0] CNT_FULL = SLOTS[CNT_W-1:0];
  localparam [CNT_W-1:0] CNT_ONE = 1;
  localparam integer STAT_W = 16;
  localparam [STAT_W-1:0] STAT_MAX = {STAT_W{1'b1}};

  localparam integer RET_W = SLOT_W + ALL_TGTS;
  localparam integer VAL_SPAN = VAL_DATA_W;
  localparam [CNT_W-1:0] CNT_VALID = VAL_SPAN[CNT_W-1:0];

  // Target kinds
  localparam [1:0] TG_ARRAY = 2'd0;
  localparam [1:0] TG_VALID = 2'd1;
  localparam [1:0] TG_ACTION = 2'd2;
  localparam [1:0] TG_CHECK = 2'd3;

  // Job states
  localparam [2:0] JS_FREE = 3'd0;
  localparam [2:0] JS_FLAG = 3'd1;
  localparam [2:0] JS_LOCK = 3'd2;
  localparam [2:0] JS_READ = 3'd3;
  localparam [2:0] JS_SEND = 3'd4;
  localparam [2:0] JS_DONE = 3'd5;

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
  input wire [PAIRS-1:0] ss_bind_copy_ok;
  input wire [PAIRS-1:0] ue_bind_lost;

  output reg [BANKS-1:0] rb_sh_rd_req;
  output reg [BANKS*SH_ADDR_W-1:0] rb_sh_rd_addr;
  input wire [BANKS-1:0] sh_rb_rd_gnt;
  input wire [BANKS-1:0] sh_rb_rd_valid;
  input wire [BANKS*KEY_BITS-1:0] sh_rb_rd_value;
  input wire [BANKS*KEY_BITS-1:0] sh_rb_rd_mask;
  input wire [BANKS*SH_META_W-1:0] sh_rb_rd_meta;
  input wire [BANKS-1:0] sh_rb_rd_ded;
  input wire [BANKS-1:0] sh_rb_rd_free;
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
  reg [ALL_TGTS-1:0] cnt_inc_q;

  // ==========================================================================
  // Job summaries
  // ==========================================================================

  reg [JOBS-1:0] j_busy;
  reg [JOBS-1:0] j_locking;
  reg [JOBS-1:0] j_reading;
  reg [JOBS-1:0] j_sending;
  reg [JOBS-1:0] j_need_read;
  reg [JOBS-1:0] j_lost;
  reg [JOBS-1:0] j_clean;
  reg [JOBS-1:0] j_set;
  reg [JOBS-1:0] j_has_tgt;
  reg [ROWS-1:0] lock_want;
  wire [ROWS-1:0] bs_lock_want;
  wire [BANKS-1:0] bs_rd_want;
  wire [BANKS*SH_ADDR_W-1:0] bs_rd_addr;
  wire [BANKS-1:0] bs_issue;
  wire [BANKS-1:0] bs_ret;
  wire bs_tok_valid;
  wire [TOK_W-1:0] bs_tok_data;
  wire bs_tok_sent;
  wire bs_tok_taken;
  wire bs_busy;
  wire [ROWS-1:0] lost_on;
  wire [ROWS-1:0] row_pend;
  wire rs_busy;
  wire rs_tok_any;
  wire rs_tok_lost;
  wire [ROW_W-1:0] rs_tok_row;
  wire rs_tok_sent;
  wire rs_tok_set;
  reg [ALL_TGTS-1:0] t_need;
  reg [CNT_W-1:0] t_span;
  integer jx;
  integer kx;

  // Reads a word needs: every slot for an array word, the slots of its valid
  // word, and its own slot for an action word
  function automatic [CNT_W-1:0] span_of;
    input [1:0] kind;
    begin
      case (kind)
        TG_ARRAY:  span_of = CNT_FULL;
        TG_VALID:  span_of = CNT_VALID;
        TG_ACTION: span_of = CNT_ONE;
        default:   span_of = CNT_FULL;
      endcase
    end
  endfunction

  // A count lags its reads by one cycle, so a read issued in the last cycle
  // is counted here already
  always @(*) begin
    for (kx = 0; kx < ALL_TGTS; kx = kx + 1) begin
      t_span = span_of(tkind_q[kx]);
      t_need[kx] = tv_q[kx] & (tcnt_q[kx] != t_span) &
          ~(cnt_inc_q[kx] & (tcnt_q[kx] == t_span - CNT_ONE));
    end
  end

  always @(*) begin
    lock_want = {ROWS{1'b0}};
    for (jx = 0; jx < JOBS; jx = jx + 1) begin
      j_busy[jx] = (js_q[jx] != JS_FREE);
      j_locking[jx] = (js_q[jx] == JS_FLAG) | (js_q[jx] == JS_LOCK) | (js_q[jx] == JS_READ) |
          (js_q[jx] == JS_SEND);
      j_reading[jx] = (js_q[jx] == JS_READ);
      j_sending[jx] = (js_q[jx] == JS_SEND);
      j_set[jx] = jflag_q[jx] & ((js_q[jx] == JS_LOCK) | (js_q[jx] == JS_READ) |
          (js_q[jx] == JS_SEND));
      j_need_read[jx] = 1'b0;
      j_lost[jx] = 1'b0;
      j_clean[jx] = 1'b0;
      j_has_tgt[jx] = 1'b0;
      // A lost record met by an array, valid or check word flags the row. A
      // whole-row word that met none shows that the row holds no lost record.
      for (kx = 0; kx < TARGETS; kx = kx + 1) begin
        if (t_need[jx*TARGETS+kx]) j_need_read[jx] = 1'b1;
        if (tv_q[jx*TARGETS+kx] && tlost_q[jx*TARGETS+kx] && (tkind_q[jx*TARGETS+kx] != TG_ACTION))
          j_lost[jx] = 1'b1;
        if (tv_q[jx*TARGETS+kx] && !tlost_q[jx*TARGETS+kx] &&
            ((tkind_q[jx*TARGETS+kx] == TG_ARRAY) || (tkind_q[jx*TARGETS+kx] == TG_CHECK)))
          j_clean[jx] = 1'b1;
        if (tv_q[jx*TARGETS+kx]) j_has_tgt[jx] = 1'b1;
      end
      if (j_locking[jx]) lock_want[jrow_q[jx]] = 1'b1;
    end
  end

  // A request is raised only while the acknowledge is low, so an acknowledge
  // left over from a request that has just fallen is never taken as fresh
  assign sr_lock_req = (lock_want | bs_lock_want) & (lock_req_q | ~ue_lock_ack);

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
  reg [JOBS-1:0] j_early;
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
      j_early[jx] = j_joinable[jx];
      for (kx = 0; kx < TARGETS; kx = kx + 1) begin
        if ((tcnt_q[jx*TARGETS+kx] != {CNT_W{1'b0}}) || cnt_inc_q[jx*TARGETS+kx])
          j_early[jx] = 1'b0;
      end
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
      .job_early     (j_early),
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

  assign rb_open = (|j_busy) | byp_v | bs_busy | rs_busy;

  // ==========================================================================
  // Shadow readers, one per bank
  // ==========================================================================

  // Read return register. The shadow port's read data and valid are taken
  // into a register here before the word select and compare, because the
  // path from the shadow port through the capture logic did not meet the
  // clock in one cycle.
  integer bx;
  integer ox;
  integer obank;
  reg [BANKS-1:0] ret_valid_q;
  reg [BANKS*KEY_BITS-1:0] rd_value_q;
  reg [BANKS*KEY_BITS-1:0] rd_mask_q;
  reg [BANKS*SH_META_W-1:0] rd_meta_q;
  reg [BANKS-1:0] rd_ded_q;
  reg [BANKS-1:0] rd_free_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) ret_valid_q <= {BANKS{1'b0}};
    else ret_valid_q <= sh_rb_rd_valid;
  end

  always @(posedge clk) begin
    for (bx = 0; bx < BANKS; bx = bx + 1) begin
      if (sh_rb_rd_valid[bx]) begin
        rd_value_q[bx*KEY_BITS+:KEY_BITS] <= sh_rb_rd_value[bx*KEY_BITS+:KEY_BITS];
        rd_mask_q[bx*KEY_BITS+:KEY_BITS] <= sh_rb_rd_mask[bx*KEY_BITS+:KEY_BITS];
        rd_meta_q[bx*SH_META_W+:SH_META_W] <= sh_rb_rd_meta[bx*SH_META_W+:SH_META_W];
        rd_ded_q[bx] <= sh_rb_rd_ded[bx];
        rd_free_q[bx] <= sh_rb_rd_free[bx];
      end
    end
  end

  // Every reading job of the row under a bank's pointer shares its reads, so
  // one record read serves every open word of that row
  reg [JOBS-1:0] bank_set;
  reg [JOBS-1:0] bank_other;
  reg [BANKS-1:0] other_wait;
  wire [BANKS-1:0] own_yielded;
  reg [BANKS-1:0] rd_any;
  reg [BANKS*ROW_W-1:0] rd_row;
  wire [BANKS-1:0] own_v;
  wire [BANKS*ROW_W-1:0] own_row;
  wire [BANKS*SLOT_W-1:0] own_cur;
  reg [BANKS-1:0] row_need;
  reg [BANKS-1:0] want_any;
  reg [BANKS*SLOT_W-1:0] jump_slot;
  reg [BANKS-1:0] jump_found;
  reg [BANKS-1:0] own_join;
  reg [BANKS*ALL_TGTS-1:0] take_mask;
  wire [BANKS-1:0] issue;
  wire [BANKS-1:0] ret_pop;
  wire [BANKS*RET_W-1:0] ret_head_all;
  wire [ALL_TGTS-1:0] ret_busy;
  reg [RET_W-1:0] ret_head[0:BANKS-1];
  reg [ALL_TGTS-1:0] t_on;
  reg [ALL_TGTS-1:0] t_want;
  reg [SLOT_W-1:0] t_start[0:ALL_TGTS-1];
  reg [SLOT_W-1:0] t_cur;
  reg [JOB_W-1:0] oj;
  reg [ALL_TGTS-1:0] cnt_inc_d;

  // Targets on each bank's row and the slots they take
  always @(*) begin
    for (ox = 0; ox < ALL_TGTS; ox = ox + 1) begin
      oj = ox[TGT_W+JOB_W-1:TGT_W];
      obank = {{(32 - SH_PBANK_W) {1'b0}}, jrow_q[oj][SH_PBANK_W-1:0]};
      t_cur = own_cur[obank*SLOT_W+:SLOT_W];
      t_on[ox] = own_v[obank] & j_reading[oj] & (jrow_q[oj] == own_row[obank*ROW_W+:ROW_W]);
      case (tkind_q[ox])
        TG_VALID: begin
          t_want[ox] = (VWORDS == 1) | (t_vword(t_cur) == tword_q[ox][VWORD_W-1:0]);
          t_start[ox] = (VWORDS == 1) ? {SLOT_W{1'b0}} :
              {tword_q[ox][VWORD_W-1:0], {(SLOT_W - VWORD_W) {1'b0}}};
        end
        TG_ACTION: begin
          t_want[ox]  = (t_cur == tpos_q[ox][SLOT_W-1:0]);
          t_start[ox] = tpos_q[ox][SLOT_W-1:0];
        end
        default: begin
          t_want[ox]  = 1'b1;
          t_start[ox] = t_cur;
        end
      endcase
    end

    // After a reader leaves a row at the end of a pass, the other row of its
    // bank goes next, so that a word that joins late cannot keep the bank
    for (bx = 0; bx < BANKS; bx = bx + 1) begin
      for (jx = 0; jx < JOBS; jx = jx + 1) begin
        bank_set[jx] = j_reading[jx] & j_need_read[jx] &
            (jrow_q[jx][SH_PBANK_W-1:0] == bx[SH_PBANK_W-1:0]);
        bank_other[jx] = bank_set[jx] & (jrow_q[jx] != own_row[bx*ROW_W+:ROW_W]);
      end
      rd_any[bx] = |bank_set;
      other_wait[bx] = |bank_other;
      if (own_yielded[bx] && other_wait[bx])
        rd_row[bx*ROW_W+:ROW_W] = jrow_q[index_of(oldest_of(bank_other, older_q))];
      else rd_row[bx*ROW_W+:ROW_W] = jrow_q[index_of(oldest_of(bank_set, older_q))];
      ret_head[bx] = ret_head_all[bx*RET_W+:RET_W];
      own_join[bx] = in_join & (jrow_q[in_join_job] == own_row[bx*ROW_W+:ROW_W]);
      row_need[bx] = 1'b0;
      want_any[bx] = 1'b0;
      jump_found[bx] = 1'b0;
      jump_slot[bx*SLOT_W+:SLOT_W] = {SLOT_W{1'b0}};
      for (ox = 0; ox < ALL_TGTS; ox = ox + 1) begin
        oj = ox[TGT_W+JOB_W-1:TGT_W];
        take_mask[bx*ALL_TGTS+ox] = 1'b0;
        if (t_on[ox] && t_need[ox] && (jrow_q[oj][SH_PBANK_W-1:0] == bx[SH_PBANK_W-1:0])) begin
          row_need[bx] = 1'b1;
          take_mask[bx*ALL_TGTS+ox] = t_want[ox];
          if (t_want[ox]) want_any[bx] = 1'b1;
          if (!jump_found[bx]) begin
            jump_found[bx] = 1'b1;
            jump_slot[bx*SLOT_W+:SLOT_W] = t_start[ox];
          end
        end
      end
    end
  end

  // Binding scan
  dw_sr_rbd_bind u_bind (
      .clk            (clk),
      .rst_n          (rst_n),
      .ss_bind_copy_ok(ss_bind_copy_ok),
      .ue_bind_lost   (ue_bind_lost),
      .bs_lock_want   (bs_lock_want),
      .sr_lock_req    (sr_lock_req),
      .ue_lock_ack    (ue_lock_ack),
      .bs_rd_want     (bs_rd_want),
      .bs_rd_addr     (bs_rd_addr),
      .bs_issue       (bs_issue),
      .bs_ret         (bs_ret),
      .rd_meta        (rd_meta_q),
      .rd_ded         (rd_ded_q),
      .bs_tok_valid   (bs_tok_valid),
      .bs_tok_data    (bs_tok_data),
      .bs_tok_sent    (bs_tok_sent),
      .bs_tok_taken   (bs_tok_taken),
      .bs_busy        (bs_busy)
  );

  dw_sr_rbd_rd u_rd (
      .clk          (clk),
      .rst_n        (rst_n),
      .rd_any       (rd_any),
      .rd_row       (rd_row),
      .own_v        (own_v),
      .own_row      (own_row),
      .own_cur      (own_cur),
      .other_wait   (other_wait),
      .own_yielded  (own_yielded),
      .row_need     (row_need),
      .want_any     (want_any),
      .jump_slot    (jump_slot),
      .own_join     (own_join),
      .take_mask    (take_mask),
      .bs_rd_want   (bs_rd_want),
      .bs_rd_addr   (bs_rd_addr),
      .bs_issue     (bs_issue),
      .bs_ret       (bs_ret),
      .rb_sh_rd_req (rb_sh_rd_req),
      .rb_sh_rd_addr(rb_sh_rd_addr),
      .sh_rb_rd_gnt (sh_rb_rd_gnt),
      .ret_valid    (ret_valid_q),
      .issue        (issue),
      .ret_pop      (ret_pop),
      .ret_head     (ret_head_all),
      .ret_busy     (ret_busy)
  );

  // Counts follow the reads one cycle late, off the grant path
  always @(*) begin
    cnt_inc_d = {ALL_TGTS{1'b0}};
    for (bx = 0; bx < BANKS; bx = bx + 1) begin
      if (issue[bx]) cnt_inc_d = cnt_inc_d | take_mask[bx*ALL_TGTS+:ALL_TGTS];
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) cnt_inc_q <= {ALL_TGTS{1'b0}};
    else cnt_inc_q <= cnt_inc_d;
  end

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
      .rs_any      (rs_tok_any),
      .rs_row      (rs_tok_row),
      .rs_lost     (rs_tok_lost),
      .rs_set      (rs_tok_set),
      .rs_sent     (rs_tok_sent),
      .bind_any    (bs_tok_valid),
      .bind_tok    (bs_tok_data),
      .bind_sent   (bs_tok_sent),
      .bind_taken  (bs_tok_taken),
      .sd_job      (sd_job),
      .sd_sel      (sd_t),
      .sd_end      (sd_end),
      .cur_flag    (jflag_q[sd_job]),
      .cur_lost    (j_lost[sd_job] & ~lost_on[jrow_q[sd_job]]),
      .cur_pend    (row_pend[jrow_q[sd_job]]),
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
  reg  [ROWS-1:0] lost_raise;
  reg  [ROWS-1:0] lost_clear;

  genvar jg;
  generate
    for (jg = 0; jg < JOBS; jg = jg + 1) begin : g_lock_ok
      assign lock_ok[jg] = sr_lock_req[jrow_q[jg]] & ue_lock_ack[jrow_q[jg]];
    end
  endgenerate

  // A pass ends once every word of the job has seen its slots and no read
  // for them is in flight. A word joining in this cycle keeps it open.
  always @(*) begin
    lost_raise = {ROWS{1'b0}};
    lost_clear = {ROWS{1'b0}};
    for (jx = 0; jx < JOBS; jx = jx + 1) begin
      job_read_end[jx] = j_reading[jx] & ~j_need_read[jx] &
          ~|ret_busy[jx*TARGETS+:TARGETS] & ~(in_join & (in_join_job == jx[JOB_W-1:0]));
      if (job_read_end[jx] && j_lost[jx]) lost_raise[jrow_q[jx]] = 1'b1;
      if (job_read_end[jx] && j_clean[jx] && !j_lost[jx]) lost_clear[jrow_q[jx]] = 1'b1;
    end
  end

  // Rows waiting for a place and rows left with a lost record
  wire wait_seen;
  wire wait_take;
  wire check_any;
  wire [ROW_W-1:0] check_row;
  wire check_open;
  reg check_free_any;
  reg [JOB_W-1:0] check_job;

  assign wait_seen = pd_ded_valid & ~pd_ded_ready & (in_kind != TG_ACTION) &
      ((pd_ded_table == ET_ARRAY) | (pd_ded_table == ET_VALID));
  assign wait_take = (in_join | in_open) & (in_kind != TG_ACTION);

  always @(*) begin
    check_free_any = 1'b0;
    check_job = {JOB_W{1'b0}};
    for (jx = JOBS - 1; jx >= 0; jx = jx - 1) begin
      if (js_q[jx] == JS_FREE) begin
        check_free_any = 1'b1;
        check_job = jx[JOB_W-1:0];
      end
    end
  end

  // A check pass takes a free place only in a cycle that takes no error
  assign check_open = check_any & check_free_any & ~(in_join | in_open);

  dw_sr_rbd_row u_row (
      .clk        (clk),
      .rst_n      (rst_n),
      .wait_seen  (wait_seen),
      .wait_row   (in_row),
      .wait_take  (wait_take),
      .wait_job   (in_join ? in_join_job : in_open_job),
      .job_set    (j_set),
      .lost_raise (lost_raise),
      .lost_clear (lost_clear),
      .fixed_valid(ue_lost_fixed_valid),
      .fixed_row  (ue_lost_fixed_row),
      .check_take (check_open),
      .check_any  (check_any),
      .check_row  (check_row),
      .lost_on    (lost_on),
      .row_pend   (row_pend),
      .rs_tok_any (rs_tok_any),
      .rs_tok_row (rs_tok_row),
      .rs_tok_lost(rs_tok_lost),
      .rs_tok_set (rs_tok_set),
      .rs_tok_sent(rs_tok_sent),
      .rs_busy    (rs_busy)
  );

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      jflag_q <= {JOBS{1'b0}};
      for (jx = 0; jx < JOBS; jx = jx + 1) begin
        for (kx = 0; kx < JOBS; kx = kx + 1) older_q[jx*JOBS+kx] <= 1'b0;
        js_q[jx]   <= JS_FREE;
        jrow_q[jx] <= {ROW_W{1'b0}};
      end
    end else begin
      for (jx = 0; jx < JOBS; jx = jx + 1) begin
        case (js_q[jx])
          JS_FREE: begin
            if ((in_open && (in_open_job == jx[JOB_W-1:0])) ||
                (check_open && (check_job == jx[JOB_W-1:0]))) begin
              js_q[jx] <= JS_FLAG;
              jrow_q[jx] <= in_open ? in_row : check_row;
              jflag_q[jx] <= in_open & (in_kind != TG_ACTION);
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
            if (sd_tgt_end[jx*TARGETS]) js_q[jx] <= JS_DONE;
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
  reg [ALL_TGTS-1:0] t_open;
  reg [ALL_TGTS-1:0] t_check;
  reg [ACT_W-1:0] t_act[0:ALL_TGTS-1];
  reg [RID_W-1:0] t_rid[0:ALL_TGTS-1];
  integer tx;
  integer tb;
  reg [JOB_W-1:0] tj;
  reg [ALL_TGTS-1:0] ret_mask;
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
    rd_value = rd_value_q;
    rd_mask  = rd_mask_q;
    rd_meta  = rd_meta_q;
    for (tx = 0; tx < ALL_TGTS; tx = tx + 1) begin
      tj = tx[TGT_W+JOB_W-1:TGT_W];
      tk = tx[TGT_W-1:0];
      tb = {{(32 - SH_PBANK_W) {1'b0}}, jrow_q[tj][SH_PBANK_W-1:0]};
      ret_mask = ret_head[tb][SLOT_W+:ALL_TGTS];
      t_capture[tx] = ret_pop[tb] & ret_mask[tx] & tv_q[tx];
      t_slot[tx] = ret_head[tb][SLOT_W-1:0];
      nib_value = rd_value[tb*KEY_BITS+tstage_q[tx]*STRIDE+:STRIDE];
      nib_mask = rd_mask[tb*KEY_BITS+tstage_q[tx]*STRIDE+:STRIDE];
      meta_b = rd_meta[tb*SH_META_W+:SH_META_W];
      t_act[tx] = meta_b[SH_ACT_LSB+:ACT_W];
      t_rid[tx] = meta_b[SH_RID_LSB+:RID_W];
      // An empty or unknown record stands for zero bits
      live_b = (meta_b[SH_STATE_LSB+:SH_STATE_W] == SH_VALID) |
          (meta_b[SH_STATE_LSB+:SH_STATE_W] == SH_STALE);
      valid_b = (meta_b[SH_STATE_LSB+:SH_STATE_W] == SH_VALID);
      t_bit[tx] = 1'b0;
      t_lost_hit[tx] = 1'b0;
      case (tkind_q[tx])
        TG_ARRAY: begin
          t_bit[tx] = live_b & ~|((tword_q[tx] ^ nib_value) & nib_mask) & ~rd_ded_q[tb];
          t_lost_hit[tx] = rd_ded_q[tb] & ~rd_free_q[tb];
        end
        TG_VALID: begin
          t_bit[tx] = valid_b & ~rd_ded_q[tb];
          t_lost_hit[tx] = rd_ded_q[tb] & ~rd_free_q[tb] &
              ((VWORDS == 1) | (t_vword(t_slot[tx]) == tword_q[tx][VWORD_W-1:0]));
        end
        TG_ACTION: begin
          t_lost_hit[tx] = rd_ded_q[tb] & (t_slot[tx] == tpos_q[tx][SLOT_W-1:0]);
        end
        default: begin
          t_lost_hit[tx] = rd_ded_q[tb] & ~rd_free_q[tb];
        end
      endcase
      t_issue[tx] = cnt_inc_q[tx];
      t_open[tx] = (in_join & (in_join_job == tj) & (in_join_tgt == tk)) |
          (in_open & (in_open_job == tj) & (tk == {TGT_W{1'b0}}));
      t_check[tx] = check_open & (check_job == tj) & (tk == {TGT_W{1'b0}});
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
        end else if (t_check[tx]) begin
          tv_q[tx] <= 1'b1;
          tkind_q[tx] <= TG_CHECK;
          tcnt_q[tx] <= {CNT_W{1'b0}};
          tlost_q[tx] <= 1'b0;
          trep_q[tx] <= 1'b0;
          tcyc_q[tx] <= {STAT_W{1'b0}};
        end else if (sd_tgt_end[tx]) begin
          // Words that met a lost record are reported too, and the row
          // keeps its lost-record reason instead
          trep_q[tx] <= tv_q[tx] & (tkind_q[tx] != TG_CHECK);
          if (tkind_q[tx] == TG_CHECK) tv_q[tx] <= 1'b0;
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
      if (t_open[tx] || t_check[tx]) tacc_q[tx] <= {SLOTS{1'b0}};
      else if (t_capture[tx]) tacc_q[tx][t_slot[tx]] <= t_bit[tx];
      if (t_capture[tx] && (t_slot[tx] == tpos_q[tx][SLOT_W-1:0])) begin
        tact_q[tx] <= t_act[tx];
        trid_q[tx] <= t_rid[tx];
      end
    end
  end

endmodule
