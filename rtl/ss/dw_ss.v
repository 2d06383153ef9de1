// ============================================================================
// dw_ss.v: slot scheduler, token merge and key fan-out
// ============================================================================

module dw_ss (
    clk,
    rst_n,
    acl_init_done,
    ro_credit_ok,
    ss_lk_ready,
    kb_accept,
    re_valid,
    re_key,
    re_wide,
    re_prof,
    re_len,
    ue_tok_valid,
    ue_tok_ready,
    ue_tok_data,
    sr_tok_pri_valid,
    sr_tok_pri_ready,
    sr_tok_pri_data,
    sr_tok_bub_valid,
    sr_tok_bub_ready,
    sr_tok_bub_data,
    ss_slot_row_key,
    ss_slot_tok,
    ss_slot_side,
    ss_forced_bubble,
    ss_bind_bad,
    ss_bind_lost,
    ss_bind_err_valid,
    ss_bind_err_ded,
    ss_bind_err_syndrome,
    ss_bind_err_addr,
    ss_bind_pick,
    ss_bind_copy,
    ss_bind_copy_ok,
    ss_bind_written,
    ue_bind_lost,
    rg_bind_inj_ss,
    rg_inj_addr,
    rg_inj_bit0,
    rg_inj_bit1,
    rg_inj_two
);

  `include "dw_acl_defs.vh"

  localparam integer UE_WAIT_W = 4;
  localparam integer BUB_WAIT_W = 4;
  localparam integer FORCE_GAP_W = 4;
  localparam integer LK_AHEAD = 3;
  localparam integer INJ_POS_W = 16;

  localparam [UE_WAIT_W-1:0] UE_WAIT_MAX = 4'd4;
  localparam [BUB_WAIT_W-1:0] BUB_WAIT_MAX = 4'd8;
  localparam [BUB_WAIT_W-1:0] BUB_FORCE_AT = BUB_WAIT_MAX - 4'd1;
  localparam [FORCE_GAP_W-1:0] FORCE_HOLD = 4'd15;
  localparam [FORCE_GAP_W-1:0] FORCE_SINGLE_OPEN = 4'd8;

  // Binding copy code and damage hold
  localparam integer BIND_CHK_W = dw_chk_w(BIND_W);
  localparam integer BIND_CW_W = BIND_W + BIND_CHK_W;
  localparam integer BIND_HOLD_W = $clog2(LATENCY_MAX + 1);
  localparam [BIND_HOLD_W-1:0] BIND_HOLD_LOAD = LATENCY_MAX[BIND_HOLD_W-1:0];
  localparam [BIND_CW_W-1:0] BIND_CW_ONE = 1;
  localparam [LOG_ADDR_W-1:0] BIND_EVENT_BASE = {
    {(LOG_ADDR_W - AXIL_ADDR_W) {1'b0}}, REG_BIND_BASE
  };

  // ==========================================================================
  // Ports
  // ==========================================================================

  input wire clk;
  input wire rst_n;

  input wire acl_init_done;
  input wire ro_credit_ok;
  output wire ss_lk_ready;
  input wire kb_accept;

  input wire re_valid;
  /* verilator lint_off UNUSEDSIGNAL */
  // rows take only the low KEY_BITS of each key half
  input wire [KEY_WIDE_W-1:0] re_key;
  // the pair wide bits, not the key type, choose the odd-row half
  input wire re_wide;
  /* verilator lint_on UNUSEDSIGNAL */
  input wire [PROF_W-1:0] re_prof;
  input wire [LEN_W-1:0] re_len;

  input wire ue_tok_valid;
  output wire ue_tok_ready;
  input wire [TOK_W-1:0] ue_tok_data;
  input wire sr_tok_pri_valid;
  output wire sr_tok_pri_ready;
  input wire [TOK_W-1:0] sr_tok_pri_data;
  input wire sr_tok_bub_valid;
  output wire sr_tok_bub_ready;
  input wire [TOK_W-1:0] sr_tok_bub_data;

  output wire [ROWS*KEY_BITS-1:0] ss_slot_row_key;
  output wire [TOK_W-1:0] ss_slot_tok;
  output wire [SIDE_W-1:0] ss_slot_side;
  output wire ss_forced_bubble;

  output wire ss_bind_bad;
  output wire [PAIRS-1:0] ss_bind_lost;
  output wire ss_bind_err_valid;
  output wire ss_bind_err_ded;
  output wire [LOG_SYN_W-1:0] ss_bind_err_syndrome;
  output wire [LOG_ADDR_W-1:0] ss_bind_err_addr;

  output wire ss_bind_pick;
  output wire [PAIRS*BIND_W-1:0] ss_bind_copy;
  output wire [PAIRS-1:0] ss_bind_copy_ok;
  output wire [PAIRS-1:0] ss_bind_written;
  input wire [PAIRS-1:0] ue_bind_lost;

  input wire rg_bind_inj_ss;
  /* verilator lint_off UNUSEDSIGNAL */
  // only the pair field of the BIND offset is read
  input wire [LOG_ADDR_W-1:0] rg_inj_addr;
  /* verilator lint_on UNUSEDSIGNAL */
  input wire [INJ_POS_W-1:0] rg_inj_bit0;
  input wire [INJ_POS_W-1:0] rg_inj_bit1;
  input wire rg_inj_two;

  // ==========================================================================
  // Lookup look-ahead
  // ==========================================================================

  // A lookup accepted in cycle t is on re_valid in cycle t+4, so the accept
  // three cycles back tells whether the next slot holds a lookup.
  reg [LK_AHEAD-1:0] ss_lk_ahead_q;
  wire ss_lk_next;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ss_lk_ahead_q <= {LK_AHEAD{1'b0}};
    end else begin
      ss_lk_ahead_q <= {ss_lk_ahead_q[LK_AHEAD-2:0], kb_accept};
    end
  end

  assign ss_lk_next = ss_lk_ahead_q[LK_AHEAD-1];

  // ==========================================================================
  // Token arbitration
  // ==========================================================================

  reg ss_run_q;
  reg ss_hold_q;
  reg ss_turn_q;
  reg [UE_WAIT_W-1:0] ss_ue_wait_q;
  reg [BUB_WAIT_W-1:0] ss_bub_wait_q;

  wire ss_pair_tok;
  wire ss_bub_fit;
  wire ss_ue_verify;
  wire ss_ue_fit;
  wire ss_open;
  wire ss_ue_due;
  wire ss_bub_over;
  wire ss_contest;
  wire ss_bub_due;
  wire ss_pri_go;
  wire ss_ue_go;
  wire ss_bub_go;

  // An array injection writes its flipped bits in the next slot's cycle, so
  // it needs an empty slot whose successor has no lookup, and that successor
  // is then held free of tokens too.
  assign ss_pair_tok = (sr_tok_bub_data[0+:TOK_KIND_W] == TK_INJ) &&
      (sr_tok_bub_data[TI_TABLE+:ERR_TABLE_W] == ET_ARRAY);
  assign ss_bub_fit = ~re_valid & ~(ss_pair_tok & ss_lk_next);
  assign ss_open = ss_run_q & ~ss_hold_q;

  // A read-verified column write reads the word it writes, so it takes only
  // a slot with no lookup
  assign ss_ue_verify = (ue_tok_data[0+:TOK_KIND_W] == TK_COLRV);
  assign ss_ue_fit = ~ss_ue_verify | ~re_valid;

  // An update token that has waited its limit goes first. A bubble token
  // that has waited its limit takes the next fitting slot ahead of the other
  // sources, so a forced bubble is not spent on a token that needs none. An
  // overdue array injection also goes ahead of an overdue update, because
  // its forced slots cannot be made again for 16 cycles. An overdue
  // read-verified write and an overdue bubble token take contested empty
  // slots in turn.
  assign ss_ue_due = ue_tok_valid & ss_ue_fit & (ss_ue_wait_q >= UE_WAIT_MAX);
  assign ss_bub_over = sr_tok_bub_valid & ss_bub_fit & (ss_bub_wait_q >= BUB_WAIT_MAX);
  assign ss_contest = ss_bub_over & ~ss_pair_tok & ss_ue_due & ss_ue_verify;
  assign ss_bub_due = ss_bub_over & (ss_pair_tok | ~ss_ue_due | (ss_contest & ss_turn_q));

  assign sr_tok_pri_ready = ss_open & ~ss_ue_due & ~ss_bub_due;
  assign ue_tok_ready = ss_open & ss_ue_fit & ~ss_bub_due & (ss_ue_due | ~sr_tok_pri_valid);
  assign ss_pri_go = sr_tok_pri_valid & sr_tok_pri_ready;
  assign ss_ue_go = ue_tok_valid & ue_tok_ready;
  assign sr_tok_bub_ready = ss_open & ss_bub_fit & ~ss_pri_go & ~ss_ue_go;
  assign ss_bub_go = sr_tok_bub_valid & sr_tok_bub_ready;

  // run flag, held slot, contest turn and wait counts
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ss_run_q      <= 1'b0;
      ss_hold_q     <= 1'b0;
      ss_turn_q     <= 1'b0;
      ss_ue_wait_q  <= {UE_WAIT_W{1'b0}};
      ss_bub_wait_q <= {BUB_WAIT_W{1'b0}};
    end else begin
      ss_run_q  <= 1'b1;
      ss_hold_q <= ss_bub_go & ss_pair_tok;
      if (ss_contest && ss_open) ss_turn_q <= ~ss_turn_q;

      if (!ue_tok_valid || ss_ue_go) begin
        ss_ue_wait_q <= {UE_WAIT_W{1'b0}};
      end else if (ss_ue_wait_q < BUB_WAIT_MAX) begin
        ss_ue_wait_q <= ss_ue_wait_q + 1'b1;
      end

      if (!sr_tok_bub_valid || ss_bub_go) begin
        ss_bub_wait_q <= {BUB_WAIT_W{1'b0}};
      end else if (ss_bub_wait_q < BUB_WAIT_MAX) begin
        ss_bub_wait_q <= ss_bub_wait_q + 1'b1;
      end
    end
  end

  // ==========================================================================
  // Forced bubble
  // ==========================================================================

  reg ss_force_q;
  reg ss_force_next_q;
  reg ss_force_pair_q;
  reg [FORCE_GAP_W-1:0] ss_force_gap_q;
  wire ss_bub_want;
  wire ss_verify_want;
  wire ss_force_single_open;
  wire ss_force_pair_d;
  wire ss_force_single_d;
  wire ss_force_d;

  // A single forced cycle may follow the last one after 8 cycles. An array
  // injection forces two adjacent cycles, and only 16 cycles after the last
  // forced one and 16 before the next, so no 16 cycles hold more than two.
  // A waiting read-verified write forces single cycles like a scrub read.
  assign ss_bub_want = sr_tok_bub_valid & ~ss_bub_go & ~ss_force_next_q &
      (ss_bub_wait_q >= BUB_FORCE_AT);
  assign ss_verify_want = ue_tok_valid & ss_ue_verify & ~ss_ue_go & ~ss_force_next_q &
      (ss_ue_wait_q >= BUB_FORCE_AT);
  assign ss_force_single_open = (ss_force_gap_q == {FORCE_GAP_W{1'b0}}) |
      (~ss_force_pair_q & (ss_force_gap_q <= FORCE_SINGLE_OPEN));
  assign ss_force_pair_d = ss_bub_want & ss_pair_tok & (ss_force_gap_q == {FORCE_GAP_W{1'b0}});
  assign ss_force_single_d = ~ss_force_pair_d & ss_force_single_open &
      (ss_verify_want | (ss_bub_want & ~ss_pair_tok));
  assign ss_force_d = ss_force_pair_d | ss_force_single_d;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ss_force_q      <= 1'b0;
      ss_force_next_q <= 1'b0;
      ss_force_pair_q <= 1'b0;
      ss_force_gap_q  <= {FORCE_GAP_W{1'b0}};
    end else begin
      ss_force_q      <= ss_force_d | ss_force_next_q;
      ss_force_next_q <= ss_force_pair_d;
      if (ss_force_d) begin
        ss_force_pair_q <= ss_force_pair_d;
        ss_force_gap_q  <= FORCE_HOLD;
      end else if (ss_force_gap_q != {FORCE_GAP_W{1'b0}}) begin
        ss_force_gap_q <= ss_force_gap_q - 1'b1;
      end
    end
  end

  assign ss_lk_ready = ss_run_q & acl_init_done & ro_credit_ok & ~ss_force_q;
  assign ss_forced_bubble = ss_force_q;

  // ==========================================================================
  // Merge register
  // ==========================================================================

  // A lookup accepted in cycle t is on re_valid in cycle t+4 and enters the
  // slot stream in cycle t+6. A token handshaken in cycle t enters in cycle
  // t+2, in the same slot as the lookup on re_valid in cycle t.
  reg ss_lk_s1;
  reg [PROF_W-1:0] ss_prof_s1;
  reg [LEN_W-1:0] ss_len_s1;
  reg [KEY_BITS-1:0] ss_key_low_s1;
  reg [KEY_BITS-1:0] ss_key_high_s1;
  reg [TOK_W-1:0] ss_tok_s1;

  wire [TOK_W-1:0] ss_tok_s0;

  assign ss_tok_s0 = ({TOK_W{ss_pri_go}} & sr_tok_pri_data) |
      ({TOK_W{ss_ue_go}} & ue_tok_data) | ({TOK_W{ss_bub_go}} & sr_tok_bub_data);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ss_lk_s1  <= 1'b0;
      ss_tok_s1 <= {TOK_W{1'b0}};
    end else begin
      ss_lk_s1  <= re_valid;
      ss_tok_s1 <= ss_tok_s0;
    end
  end

  always @(posedge clk) begin
    if (re_valid) begin
      ss_prof_s1 <= re_prof;
      ss_len_s1  <= re_len;
    end
  end

  // The row keys are reset because the array reads its stages with them in
  // every slot, lookup or not.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ss_key_low_s1  <= {KEY_BITS{1'b0}};
      ss_key_high_s1 <= {KEY_BITS{1'b0}};
    end else if (re_valid) begin
      ss_key_low_s1  <= re_key[0+:KEY_BITS];
      ss_key_high_s1 <= re_key[KEY_NARROW_W+:KEY_BITS];
    end
  end

  // ==========================================================================
  // Pair binding copy
  // ==========================================================================

  wire [TOK_KIND_W-1:0] ss_kind_s1;
  wire ss_bind_s1;
  wire [PAIR_W-1:0] ss_tok_pair_s1;
  wire [PAIR_W-1:0] ss_inj_pair;
  wire [BIND_W-1:0] ss_bind_new_s1;
  wire [BIND_CHK_W-1:0] ss_bind_new_chk_s1;
  wire [BIND_CW_W-1:0] ss_inj_flip;
  wire [ROWS-1:0] ss_rowmask_s1;
  wire [PAIRS-1:0] ss_wide_s1;

  wire [PAIRS-1:0] ss_bind_written_s1;
  wire [PAIRS-1:0] ss_bind_inj;
  wire [PAIRS-1:0] ss_bind_touch;
  wire [PAIRS-1:0] ss_bind_single;
  wire [PAIRS-1:0] ss_bind_double;
  wire [PAIRS*BIND_CHK_W-1:0] ss_bind_syndrome;
  wire [PAIRS-1:0] ss_bind_due;
  wire [PAIRS-1:0] ss_bind_sec_req;
  wire [PAIRS-1:0] ss_bind_repaired;
  reg [PAIRS-1:0] ss_bind_bad_q;
  reg [PAIRS-1:0] ss_bind_reported_q;
  reg [BIND_HOLD_W-1:0] ss_bind_hold_q;
  wire [PAIRS-1:0] ss_bind_wb;
  wire [PAIRS-1:0] ss_bind_ded_pick;

  assign ss_kind_s1 = ss_tok_s1[0+:TOK_KIND_W];
  assign ss_bind_s1 = (ss_kind_s1 == TK_BIND);
  assign ss_tok_pair_s1 = ss_tok_s1[TB_PAIR+:PAIR_W];

  assign ss_bind_new_s1[BD_PROF_LSB+:PROF_W] = ss_tok_s1[TB_PROF+:PROF_W];
  assign ss_bind_new_s1[BD_BOUND] = ss_tok_s1[TB_BOUND];
  assign ss_bind_new_s1[BD_WIDE] = ss_tok_s1[TB_WIDE];

  dw_secded_enc #(
      .DATA_W(BIND_W)
  ) u_bind_enc (
      .data (ss_bind_new_s1),
      .check(ss_bind_new_chk_s1)
  );

  // Injection from the register block, applied to the slot entering now.
  // The address is the pair's BIND offset. A bit named twice flips nothing,
  // and positions past the code word flip nothing.
  assign ss_inj_pair = rg_inj_addr[2+:PAIR_W];
  assign ss_inj_flip = (BIND_CW_ONE << rg_inj_bit0) ^
      ({BIND_CW_W{rg_inj_two}} & (BIND_CW_ONE << rg_inj_bit1));

  genvar p;
  generate
    for (p = 0; p < PAIRS; p = p + 1) begin : g_pair
      localparam [PAIR_W-1:0] PAIR_ID = p;

      reg [BIND_W-1:0] ss_bind_q;
      reg [BIND_CHK_W-1:0] ss_bind_chk_q;
      wire [BIND_W-1:0] ss_bind_value;
      wire [BIND_CHK_W-1:0] ss_bind_value_chk;
      wire [BIND_CW_W-1:0] ss_bind_base;
      wire ss_hit_s1;

      assign ss_bind_written_s1[p] = ss_bind_s1 & (ss_tok_pair_s1 == PAIR_ID);
      assign ss_bind_inj[p] = rg_bind_inj_ss & (ss_inj_pair == PAIR_ID);
      assign ss_bind_touch[p] = ss_bind_written_s1[p] | ss_bind_inj[p];

      dw_secded_dec #(
          .DATA_W(BIND_W)
      ) u_dec (
          .data_in     (ss_bind_q),
          .check_in    (ss_bind_chk_q),
          .data_out    (ss_bind_value),
          .syndrome    (ss_bind_syndrome[p*BIND_CHK_W+:BIND_CHK_W]),
          .single_error(ss_bind_single[p]),
          .double_error(ss_bind_double[p])
      );

      dw_secded_enc #(
          .DATA_W(BIND_W)
      ) u_wb_enc (
          .data (ss_bind_value),
          .check(ss_bind_value_chk)
      );

      // A lookup in the bind token's own slot still reads the old word. An
      // injection in the slot of a bind token flips bits of the new word.
      assign ss_bind_base = ss_bind_written_s1[p] ? {ss_bind_new_chk_s1, ss_bind_new_s1} :
          {ss_bind_chk_q, ss_bind_q};

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          ss_bind_q     <= {BIND_W{1'b0}};
          ss_bind_chk_q <= {BIND_CHK_W{1'b0}};
        end else if (ss_bind_touch[p]) begin
          {ss_bind_chk_q, ss_bind_q} <= ss_bind_base ^ (ss_bind_inj[p] ? ss_inj_flip :
              {BIND_CW_W{1'b0}});
        end else if (ss_bind_wb[p]) begin
          ss_bind_q     <= ss_bind_value;
          ss_bind_chk_q <= ss_bind_value_chk;
        end
      end

      assign ss_bind_copy[p*BIND_W+:BIND_W] = ss_bind_value;

      assign ss_hit_s1 = ss_bind_value[BD_BOUND] &
          (ss_bind_value[BD_PROF_LSB+:PROF_W] == ss_prof_s1);
      assign ss_rowmask_s1[2*p] = ss_lk_s1 & ss_hit_s1;
      assign ss_rowmask_s1[2*p+1] = ss_lk_s1 & ss_hit_s1;
      assign ss_wide_s1[p] = ss_bind_value[BD_WIDE];
    end
  endgenerate

  // ==========================================================================
  // Binding errors
  // ==========================================================================

  // A double-bit error is reported once per damage and wins the pick over a
  // single-bit error, which is written back in the cycle it is picked.
  assign ss_bind_due = ss_bind_double & ~ss_bind_reported_q;
  assign ss_bind_sec_req = ss_bind_single & ~ss_bind_touch & ~ss_bind_bad_q;

  // Events carry the byte offset of the pair's BIND register
  dw_secded_pick #(
      .WORDS    (PAIRS),
      .INDEX_W  (PAIR_W),
      .CHECK_W  (BIND_CHK_W),
      .SYN_W    (LOG_SYN_W),
      .ADDR_W   (LOG_ADDR_W),
      .ADDR_BASE(BIND_EVENT_BASE)
  ) u_pick (
      .clk         (clk),
      .rst_n       (rst_n),
      .sec_req     (ss_bind_sec_req),
      .ded_req     (ss_bind_due),
      .grant       (1'b1),
      .syndrome    (ss_bind_syndrome),
      .wb_select   (ss_bind_wb),
      .ded_select  (ss_bind_ded_pick),
      .err_valid   (ss_bind_err_valid),
      .err_ded     (ss_bind_err_ded),
      .err_syndrome(ss_bind_err_syndrome),
      .err_addr    (ss_bind_err_addr)
  );

  // The pair's rows are unknown while its word is damaged, and so is the
  // profile it is bound to, so the mark covers every lookup. A lookup that
  // sampled the damaged word can reach its result up to LATENCY_MAX cycles
  // after the bind token that repairs it, so the mark is held that long.
  assign ss_bind_repaired = ss_bind_written_s1 & (ss_bind_bad_q | ss_bind_double);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ss_bind_bad_q      <= {PAIRS{1'b0}};
      ss_bind_reported_q <= {PAIRS{1'b0}};
      ss_bind_hold_q     <= {BIND_HOLD_W{1'b0}};
    end else begin
      ss_bind_bad_q <= (ss_bind_bad_q | ss_bind_double) & ~ss_bind_written_s1;
      ss_bind_reported_q <= (ss_bind_reported_q | ss_bind_ded_pick) & ss_bind_double &
          ~ss_bind_written_s1;
      if (ss_bind_repaired != {PAIRS{1'b0}}) begin
        ss_bind_hold_q <= BIND_HOLD_LOAD;
      end else if (ss_bind_hold_q != {BIND_HOLD_W{1'b0}}) begin
        ss_bind_hold_q <= ss_bind_hold_q - 1'b1;
      end
    end
  end

  assign ss_bind_bad = (ss_bind_bad_q != {PAIRS{1'b0}}) | (ss_bind_hold_q != {BIND_HOLD_W{1'b0}});

  // The engine resends its binding of a lost pair unless its own copy of
  // that pair is lost too, so a damaged word is never sent back as good.
  assign ss_bind_lost = ss_bind_bad_q & ~ue_bind_lost;

  // The engine rebuilds a damaged word of its own copy from this one, and
  // reports its own errors only in cycles in which this copy reports none
  assign ss_bind_copy_ok = ~ss_bind_double & ~ss_bind_bad_q;
  assign ss_bind_written = ss_bind_written_s1;
  assign ss_bind_pick = (|ss_bind_sec_req) | (|ss_bind_due);

  // ==========================================================================
  // Late token
  // ==========================================================================

  wire [ERR_TABLE_W-1:0] ss_table_s1;
  reg ss_late_s1;

  // SEC write-back and injection share the table field position
  assign ss_table_s1 = ss_tok_s1[TW_TABLE+:ERR_TABLE_W];

  always @(*) begin
    case (ss_kind_s1)
      TK_ACT, TK_VALID, TK_FLAG, TK_ASCRUB: ss_late_s1 = 1'b1;
      TK_SECWB, TK_INJ: ss_late_s1 = (ss_table_s1 == ET_ACTION);
      default: ss_late_s1 = 1'b0;
    endcase
  end

  // ==========================================================================
  // Slot register and key fan-out
  // ==========================================================================

  reg [ TOK_W-1:0] ss_tok_s2;
  reg [SIDE_W-1:0] ss_side_s2;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ss_tok_s2  <= {TOK_W{1'b0}};
      ss_side_s2 <= {SIDE_W{1'b0}};
    end else begin
      ss_tok_s2 <= ss_tok_s1;
      ss_side_s2[SD_LK] <= ss_lk_s1;
      ss_side_s2[SD_PROF+:PROF_W] <= ss_lk_s1 ? ss_prof_s1 : {PROF_W{1'b0}};
      ss_side_s2[SD_LEN+:LEN_W] <= ss_lk_s1 ? ss_len_s1 : {LEN_W{1'b0}};
      ss_side_s2[SD_ROWMASK+:ROWS] <= ss_rowmask_s1;
      ss_side_s2[SD_WIDE+:PAIRS] <= ss_wide_s1;
      ss_side_s2[SD_LTOK+:LTOK_W] <= ss_late_s1 ? ss_tok_s1[0+:LTOK_W] : {LTOK_W{1'b0}};
    end
  end

  genvar r;
  generate
    for (r = 0; r < ROWS; r = r + 1) begin : g_row
      wire [KEY_BITS-1:0] ss_row_key_s1;
      reg  [KEY_BITS-1:0] ss_row_key_s2;

      if (r % 2 == 1) begin : g_odd
        assign ss_row_key_s1 = ss_wide_s1[r/2] ? ss_key_high_s1 : ss_key_low_s1;
      end else begin : g_even
        assign ss_row_key_s1 = ss_key_low_s1;
      end

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          ss_row_key_s2 <= {KEY_BITS{1'b0}};
        end else if (ss_lk_s1) begin
          ss_row_key_s2 <= ss_row_key_s1;
        end
      end

      assign ss_slot_row_key[r*KEY_BITS+:KEY_BITS] = ss_row_key_s2;
    end
  endgenerate

  assign ss_slot_tok  = ss_tok_s2;
  assign ss_slot_side = ss_side_s2;

endmodule
