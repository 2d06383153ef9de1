// ============================================================================
// dw_ct.v: per-rule packet and byte counters
// ============================================================================

module dw_ct (
    clk,
    rst_n,
    at_res_valid,
    at_res_data,
    at_ctr_clr_valid,
    at_ctr_clr_rid,
    rg_snap_go,
    rg_snap_rid,
    rg_snap_clear,
    ct_snap_done,
    ct_snap_pkt,
    ct_snap_byte,
    ct_snap_err,
    rg_inj_go,
    rg_inj_table,
    rg_inj_addr,
    rg_inj_bit0,
    rg_inj_bit1,
    rg_inj_two,
    ct_inj_done,
    ct_err_valid,
    ct_err_ded,
    ct_err_syndrome,
    ct_err_addr,
    ct_ctr_err,
    ct_init_done
);

  // Each module uses a part of the shared definitions
  /* verilator lint_off UNUSEDPARAM */
  `include "dw_acl_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  // ==========================================================================
  // Local sizes
  // ==========================================================================

  localparam integer CT_W = 64;
  localparam integer HALF_W = CT_W / 2;
  localparam integer CT_CHK_W = dw_chk_w(CT_W);
  localparam integer CT_CW_W = CT_W + CT_CHK_W;
  localparam integer CT_ROW_W = 2 * CT_CW_W;
  localparam integer INJ_BIT_W = 16;
  localparam integer FWD = 4;
  localparam integer CLR_CNT_W = 3;
  localparam integer EV_DEPTH = 4;
  localparam integer EV_W = 1 + LOG_SYN_W + LOG_ADDR_W;
  localparam integer ADDR_WORD = 12;
  localparam integer INIT_LAST = RULE_IDS - 1;
  localparam [RID_W-1:0] INIT_LAST_RID = INIT_LAST[RID_W-1:0];
  localparam [RULE_IDS-1:0] RID_ONE = 1;
  localparam [CT_ROW_W-1:0] ROW_ONE = 1;
  localparam [CLR_CNT_W-1:0] CLR_CNT_ZERO = 0;

  // ==========================================================================
  // Ports
  // ==========================================================================

  input wire clk;
  input wire rst_n;

  input wire at_res_valid;
  /* verilator lint_off UNUSEDSIGNAL */
  // Only the hit, count enable, rule ID and length fields are counted
  input wire [RS_DATA_W-1:0] at_res_data;
  /* verilator lint_on UNUSEDSIGNAL */
  input wire at_ctr_clr_valid;
  input wire [RID_W-1:0] at_ctr_clr_rid;

  input wire rg_snap_go;
  input wire [RID_W-1:0] rg_snap_rid;
  input wire rg_snap_clear;
  output reg ct_snap_done;
  output reg [CT_W-1:0] ct_snap_pkt;
  output reg [CT_W-1:0] ct_snap_byte;
  output reg ct_snap_err;

  input wire rg_inj_go;
  input wire [ERR_TABLE_W-1:0] rg_inj_table;
  /* verilator lint_off UNUSEDSIGNAL */
  // The counter log address uses the rule ID and the word select only
  input wire [LOG_ADDR_W-1:0] rg_inj_addr;
  /* verilator lint_on UNUSEDSIGNAL */
  input wire [INJ_BIT_W-1:0] rg_inj_bit0;
  input wire [INJ_BIT_W-1:0] rg_inj_bit1;
  input wire rg_inj_two;
  output reg ct_inj_done;

  output wire ct_err_valid;
  output wire ct_err_ded;
  output wire [LOG_SYN_W-1:0] ct_err_syndrome;
  output wire [LOG_ADDR_W-1:0] ct_err_addr;
  output reg ct_ctr_err;
  output reg ct_init_done;

  // ==========================================================================
  // Initialization
  // ==========================================================================

  reg [RID_W-1:0] ct_init_rid_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ct_init_done  <= 1'b0;
      ct_init_rid_q <= {RID_W{1'b0}};
    end else if (!ct_init_done) begin
      ct_init_rid_q <= ct_init_rid_q + 1'b1;
      if (ct_init_rid_q == INIT_LAST_RID) ct_init_done <= 1'b1;
    end
  end

  // ==========================================================================
  // Requests
  // ==========================================================================

  wire ct_hit;
  wire [RID_W-1:0] ct_hit_rid;
  wire [LEN_W-1:0] ct_hit_len;
  reg ct_clr_q;
  reg [RID_W-1:0] ct_clr_rid_q;
  reg ct_snap_pend_q;
  reg [RID_W-1:0] ct_snap_rid_q;
  reg ct_snap_clear_q;
  reg ct_inj_pend_q;
  reg ct_inj_wait_q;
  reg [RID_W-1:0] ct_inj_rid_q;
  reg ct_inj_word_q;
  reg [INJ_BIT_W-1:0] ct_inj_bit0_q;
  reg [INJ_BIT_W-1:0] ct_inj_bit1_q;
  reg ct_inj_two_q;
  reg [CT_ROW_W-1:0] ct_inj_mask_q;
  reg [RID_W-1:0] ct_scrub_rid_q;

  wire ct_issue_snap;
  wire ct_issue_inj;
  wire ct_issue_scrub;
  wire ct_inj_req;
  wire ct_s4_done_inj;

  assign ct_hit = at_res_valid & at_res_data[RS_HIT] & at_res_data[RS_ACT_LSB+ACT_COUNT];
  assign ct_hit_rid = at_res_data[RS_RID_LSB+:RID_W];
  assign ct_hit_len = at_res_data[RS_LEN_LSB+:LEN_W];

  // Counted hits take every slot they need. Snapshots, injections and scrub
  // reads use the others, in that order.
  assign ct_issue_snap = ct_init_done & ~ct_hit & ct_snap_pend_q;
  assign ct_issue_inj = ct_init_done & ~ct_hit & ~ct_snap_pend_q & ct_inj_pend_q;
  assign ct_issue_scrub = ct_init_done & ~ct_hit & ~ct_snap_pend_q & ~ct_inj_pend_q;
  assign ct_inj_req = rg_inj_go & (rg_inj_table == ET_COUNTER);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ct_clr_q        <= 1'b0;
      ct_snap_pend_q  <= 1'b0;
      ct_snap_clear_q <= 1'b0;
      ct_inj_pend_q   <= 1'b0;
      ct_inj_wait_q   <= 1'b0;
      ct_scrub_rid_q  <= {RID_W{1'b0}};
    end else begin
      ct_clr_q <= at_ctr_clr_valid;

      if (rg_snap_go) begin
        ct_snap_pend_q  <= 1'b1;
        ct_snap_clear_q <= rg_snap_clear;
      end else if (ct_issue_snap) begin
        ct_snap_pend_q <= 1'b0;
      end

      // The flip mask is built in the cycle after the request
      if (ct_inj_req) ct_inj_wait_q <= 1'b1;
      else if (ct_inj_wait_q) ct_inj_wait_q <= 1'b0;
      if (ct_inj_wait_q) ct_inj_pend_q <= 1'b1;
      else if (ct_issue_inj) ct_inj_pend_q <= 1'b0;

      if (ct_issue_scrub) ct_scrub_rid_q <= ct_scrub_rid_q + 1'b1;
    end
  end

  always @(posedge clk) begin
    ct_clr_rid_q <= at_ctr_clr_rid;
    if (rg_snap_go) ct_snap_rid_q <= rg_snap_rid;
    if (ct_inj_req) begin
      ct_inj_rid_q  <= rg_inj_addr[RID_W-1:0];
      ct_inj_word_q <= rg_inj_addr[ADDR_WORD];
      ct_inj_bit0_q <= rg_inj_bit0;
      ct_inj_bit1_q <= rg_inj_bit1;
      ct_inj_two_q  <= rg_inj_two;
    end
  end

  // Flip mask over both code words of the row
  localparam [INJ_BIT_W-1:0] CW_BITS = CT_CW_W[INJ_BIT_W-1:0];
  wire [INJ_BIT_W-1:0] ct_inj_base;
  reg  [ CT_ROW_W-1:0] ct_inj_mask_next;

  assign ct_inj_base = ct_inj_word_q ? CW_BITS : {INJ_BIT_W{1'b0}};

  always @(*) begin
    ct_inj_mask_next = {CT_ROW_W{1'b0}};
    if (ct_inj_bit0_q < CW_BITS)
      ct_inj_mask_next = ct_inj_mask_next | (ROW_ONE << (ct_inj_base + ct_inj_bit0_q));
    if (ct_inj_two_q && (ct_inj_bit1_q < CW_BITS))
      ct_inj_mask_next = ct_inj_mask_next | (ROW_ONE << (ct_inj_base + ct_inj_bit1_q));
  end

  always @(posedge clk) begin
    if (ct_inj_wait_q) ct_inj_mask_q <= ct_inj_mask_next;
  end

  // ==========================================================================
  // Stage 0: issue and counter read
  // ==========================================================================

  // Each operation carries the number of counter clears of its rule ID seen
  // since it was issued. Two operations on one rule ID forward only when the
  // counts match, so no clear lies between them.
  reg ct_v_s0;
  reg [RID_W-1:0] ct_rid_s0;
  reg ct_inc_s0;
  reg [LEN_W-1:0] ct_len_s0;
  reg ct_zero_s0;
  reg ct_cap_s0;
  reg ct_inj_s0;

  reg [RULE_IDS-1:0] ct_pend_q;
  reg [RULE_IDS-1:0] ct_sticky_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ct_v_s0 <= 1'b0;
      ct_inc_s0 <= 1'b0;
      ct_zero_s0 <= 1'b0;
      ct_cap_s0 <= 1'b0;
      ct_inj_s0 <= 1'b0;
    end else begin
      ct_v_s0 <= ct_init_done;
      ct_inc_s0 <= ct_init_done & ct_hit;
      ct_zero_s0 <= ct_issue_snap & ct_snap_clear_q;
      ct_cap_s0 <= ct_issue_snap;
      ct_inj_s0 <= ct_issue_inj;
    end
  end

  always @(posedge clk) begin
    if (ct_hit) begin
      ct_rid_s0 <= ct_hit_rid;
      ct_len_s0 <= ct_hit_len;
    end else begin
      ct_len_s0 <= {LEN_W{1'b0}};
      if (ct_snap_pend_q) ct_rid_s0 <= ct_snap_rid_q;
      else if (ct_inj_pend_q) ct_rid_s0 <= ct_inj_rid_q;
      else ct_rid_s0 <= ct_scrub_rid_q;
    end
  end

  wire [CT_ROW_W-1:0] ct_rd_row;
  wire ct_wr_en;
  wire [RID_W-1:0] ct_wr_rid;
  wire [CT_ROW_W-1:0] ct_wr_row;

  dw_ram_1r1w #(
      .DEPTH(RULE_IDS),
      .WIDTH(CT_ROW_W)
  ) u_ram (
      .clk    (clk),
      .rst_n  (rst_n),
      .rd_en  (ct_v_s0),
      .rd_addr(ct_rid_s0),
      .rd_data(ct_rd_row),
      .wr_en  (ct_wr_en),
      .wr_addr(ct_wr_rid),
      .wr_data(ct_wr_row),
      .wr_mask({CT_ROW_W{1'b1}})
  );

  // Clear seen by an operation in each stage
  wire ct_clr_s0;
  assign ct_clr_s0 = ct_clr_q & (ct_clr_rid_q == ct_rid_s0);

  // ==========================================================================
  // Stage 1: decode and forwarding choice
  // ==========================================================================

  reg ct_v_s1;
  reg [RID_W-1:0] ct_rid_s1;
  reg ct_inc_s1;
  reg [LEN_W-1:0] ct_len_s1;
  reg ct_zero_s1;
  reg ct_cap_s1;
  reg ct_inj_s1;
  reg [CLR_CNT_W-1:0] ct_cnt_s1;
  reg ct_pend_s1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ct_v_s1 <= 1'b0;
      ct_inc_s1 <= 1'b0;
      ct_zero_s1 <= 1'b0;
      ct_cap_s1 <= 1'b0;
      ct_inj_s1 <= 1'b0;
    end else begin
      ct_v_s1 <= ct_v_s0;
      ct_inc_s1 <= ct_inc_s0;
      ct_zero_s1 <= ct_zero_s0;
      ct_cap_s1 <= ct_cap_s0;
      ct_inj_s1 <= ct_inj_s0;
    end
  end

  always @(posedge clk) begin
    ct_rid_s1  <= ct_rid_s0;
    ct_len_s1  <= ct_len_s0;
    ct_cnt_s1  <= {{(CLR_CNT_W - 1) {1'b0}}, ct_clr_s0};
    ct_pend_s1 <= ct_pend_q[ct_rid_s0];
  end

  wire [CT_W-1:0] ct_pkt_dec;
  wire [CT_W-1:0] ct_byte_dec;
  wire [CT_CHK_W-1:0] ct_pkt_syn;
  wire [CT_CHK_W-1:0] ct_byte_syn;
  wire ct_pkt_sec;
  wire ct_pkt_ded;
  wire ct_byte_sec;
  wire ct_byte_ded;

  dw_secded_dec #(
      .DATA_W(CT_W)
  ) u_pkt_dec (
      .data_in     (ct_rd_row[0+:CT_W]),
      .check_in    (ct_rd_row[CT_W+:CT_CHK_W]),
      .data_out    (ct_pkt_dec),
      .syndrome    (ct_pkt_syn),
      .single_error(ct_pkt_sec),
      .double_error(ct_pkt_ded)
  );

  dw_secded_dec #(
      .DATA_W(CT_W)
  ) u_byte_dec (
      .data_in     (ct_rd_row[CT_CW_W+:CT_W]),
      .check_in    (ct_rd_row[CT_CW_W+CT_W+:CT_CHK_W]),
      .data_out    (ct_byte_dec),
      .syndrome    (ct_byte_syn),
      .single_error(ct_byte_sec),
      .double_error(ct_byte_ded)
  );

  // ==========================================================================
  // Stages 2 to 7: add, write and forwarding registers
  // ==========================================================================

  reg ct_v_s2;
  reg [RID_W-1:0] ct_rid_s2;
  reg ct_inc_s2;
  reg [LEN_W-1:0] ct_len_s2;
  reg ct_zero_s2;
  reg ct_cap_s2;
  reg ct_inj_s2;
  reg [CLR_CNT_W-1:0] ct_cnt_s2;
  reg ct_pend_s2;
  reg [FWD-1:0] ct_fsel_s2;
  reg [CT_W-1:0] ct_pkt_s2;
  reg [CT_W-1:0] ct_byte_s2;
  reg [CT_CHK_W-1:0] ct_pkt_syn_s2;
  reg [CT_CHK_W-1:0] ct_byte_syn_s2;
  reg ct_pkt_sec_s2;
  reg ct_pkt_ded_s2;
  reg ct_byte_sec_s2;
  reg ct_byte_ded_s2;

  reg ct_v_s3;
  reg [RID_W-1:0] ct_rid_s3;
  reg ct_zero_s3;
  reg ct_cap_s3;
  reg ct_inj_s3;
  reg [CLR_CNT_W-1:0] ct_cnt_s3;
  reg [FWD-1:0] ct_fsel_s3;
  reg [HALF_W-1:0] ct_pkt_lo_s3;
  reg [HALF_W-1:0] ct_byte_lo_s3;
  reg ct_pkt_carry_s3;
  reg ct_byte_carry_s3;
  reg [HALF_W-1:0] ct_pkt_hi_base_s3;
  reg [HALF_W-1:0] ct_byte_hi_base_s3;

  reg ct_v_s4;
  reg [RID_W-1:0] ct_rid_s4;
  reg ct_zero_s4;
  reg ct_cap_s4;
  reg ct_inj_s4;
  reg [CLR_CNT_W-1:0] ct_cnt_s4;
  reg [CT_W-1:0] ct_pkt_sum_s4;
  reg [CT_W-1:0] ct_byte_sum_s4;

  reg ct_v_s5;
  reg [RID_W-1:0] ct_rid_s5;
  reg [CLR_CNT_W-1:0] ct_cnt_s5;
  reg [CT_W-1:0] ct_pkt_s5;
  reg [CT_W-1:0] ct_byte_s5;
  reg [CT_W-1:0] ct_pkt_s6;
  reg [CT_W-1:0] ct_byte_s6;
  reg [HALF_W-1:0] ct_pkt_hi_s7;
  reg [HALF_W-1:0] ct_byte_hi_s7;

  // Clear seen in each stage this cycle
  wire ct_clr_s1;
  wire ct_clr_s2;
  wire ct_clr_s3;
  wire ct_clr_s4;
  assign ct_clr_s1 = ct_clr_q & (ct_clr_rid_q == ct_rid_s1);
  assign ct_clr_s2 = ct_clr_q & (ct_clr_rid_q == ct_rid_s2);
  assign ct_clr_s3 = ct_clr_q & (ct_clr_rid_q == ct_rid_s3);
  assign ct_clr_s4 = ct_clr_q & (ct_clr_rid_q == ct_rid_s4);

  // Forwarding choice, nearest older operation first
  wire [FWD-1:0] ct_fwd_match;
  reg [FWD-1:0] ct_fsel_next;
  integer fwd_index;

  assign ct_fwd_match[0] = ct_v_s2 & (ct_rid_s2 == ct_rid_s1) & (ct_cnt_s2 == ct_cnt_s1);
  assign ct_fwd_match[1] = ct_v_s3 & (ct_rid_s3 == ct_rid_s1) & (ct_cnt_s3 == ct_cnt_s1);
  assign ct_fwd_match[2] = ct_v_s4 & (ct_rid_s4 == ct_rid_s1) & (ct_cnt_s4 == ct_cnt_s1);
  assign ct_fwd_match[3] = ct_v_s5 & (ct_rid_s5 == ct_rid_s1) & (ct_cnt_s5 == ct_cnt_s1);

  always @(*) begin
    ct_fsel_next = {FWD{1'b0}};
    for (fwd_index = FWD - 1; fwd_index >= 0; fwd_index = fwd_index - 1) begin
      if (ct_fwd_match[fwd_index]) ct_fsel_next = {{(FWD - 1) {1'b0}}, 1'b1} << fwd_index;
    end
  end

  // Stage 2 base: forwarded value, or zero for a pending clear or a DED
  wire ct_used_s2;
  wire [HALF_W-1:0] ct_pkt_fwd_lo;
  wire [HALF_W-1:0] ct_byte_fwd_lo;
  wire [CT_W-1:0] ct_pkt_wr_s4;
  wire [CT_W-1:0] ct_byte_wr_s4;
  wire [CT_W-1:0] ct_pkt_base_s2;
  wire [CT_W-1:0] ct_byte_base_s2;
  wire [HALF_W:0] ct_pkt_lo_sum;
  wire [HALF_W:0] ct_byte_lo_sum;

  assign ct_pkt_wr_s4 = ct_zero_s4 ? {CT_W{1'b0}} : ct_pkt_sum_s4;
  assign ct_byte_wr_s4 = ct_zero_s4 ? {CT_W{1'b0}} : ct_byte_sum_s4;

  assign ct_pkt_fwd_lo =
      ({HALF_W{ct_fsel_s2[0] & ~ct_zero_s3}} & ct_pkt_lo_s3) |
      ({HALF_W{ct_fsel_s2[1]}} & ct_pkt_wr_s4[HALF_W-1:0]) |
      ({HALF_W{ct_fsel_s2[2]}} & ct_pkt_s5[HALF_W-1:0]) |
      ({HALF_W{ct_fsel_s2[3]}} & ct_pkt_s6[HALF_W-1:0]);
  assign ct_byte_fwd_lo =
      ({HALF_W{ct_fsel_s2[0] & ~ct_zero_s3}} & ct_byte_lo_s3) |
      ({HALF_W{ct_fsel_s2[1]}} & ct_byte_wr_s4[HALF_W-1:0]) |
      ({HALF_W{ct_fsel_s2[2]}} & ct_byte_s5[HALF_W-1:0]) |
      ({HALF_W{ct_fsel_s2[3]}} & ct_byte_s6[HALF_W-1:0]);

  assign ct_used_s2 = ct_v_s2 & ~ct_pend_s2 & ~|ct_fsel_s2;
  assign ct_pkt_base_s2 = (ct_pend_s2 | ct_pkt_ded_s2) ? {CT_W{1'b0}} : ct_pkt_s2;
  assign ct_byte_base_s2 = (ct_pend_s2 | ct_byte_ded_s2) ? {CT_W{1'b0}} : ct_byte_s2;

  assign ct_pkt_lo_sum = {1'b0, (|ct_fsel_s2) ? ct_pkt_fwd_lo : ct_pkt_base_s2[HALF_W-1:0]} +
      {{HALF_W{1'b0}}, ct_inc_s2};
  assign ct_byte_lo_sum = {1'b0, (|ct_fsel_s2) ? ct_byte_fwd_lo : ct_byte_base_s2[HALF_W-1:0]} +
      {{(HALF_W + 1 - LEN_W) {1'b0}}, ct_len_s2};

  // Stage 3 high half from the operation chosen in stage 2
  wire [HALF_W-1:0] ct_pkt_fwd_hi;
  wire [HALF_W-1:0] ct_byte_fwd_hi;
  wire [HALF_W-1:0] ct_pkt_hi_sum;
  wire [HALF_W-1:0] ct_byte_hi_sum;

  assign ct_pkt_fwd_hi =
      ({HALF_W{ct_fsel_s3[0]}} & ct_pkt_wr_s4[CT_W-1:HALF_W]) |
      ({HALF_W{ct_fsel_s3[1]}} & ct_pkt_s5[CT_W-1:HALF_W]) |
      ({HALF_W{ct_fsel_s3[2]}} & ct_pkt_s6[CT_W-1:HALF_W]) |
      ({HALF_W{ct_fsel_s3[3]}} & ct_pkt_hi_s7);
  assign ct_byte_fwd_hi =
      ({HALF_W{ct_fsel_s3[0]}} & ct_byte_wr_s4[CT_W-1:HALF_W]) |
      ({HALF_W{ct_fsel_s3[1]}} & ct_byte_s5[CT_W-1:HALF_W]) |
      ({HALF_W{ct_fsel_s3[2]}} & ct_byte_s6[CT_W-1:HALF_W]) |
      ({HALF_W{ct_fsel_s3[3]}} & ct_byte_hi_s7);

  assign ct_pkt_hi_sum = ((|ct_fsel_s3) ? ct_pkt_fwd_hi : ct_pkt_hi_base_s3) +
      {{(HALF_W - 1) {1'b0}}, ct_pkt_carry_s3};
  assign ct_byte_hi_sum = ((|ct_fsel_s3) ? ct_byte_fwd_hi : ct_byte_hi_base_s3) +
      {{(HALF_W - 1) {1'b0}}, ct_byte_carry_s3};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ct_v_s2 <= 1'b0;
      ct_inc_s2 <= 1'b0;
      ct_zero_s2 <= 1'b0;
      ct_cap_s2 <= 1'b0;
      ct_inj_s2 <= 1'b0;
      ct_v_s3 <= 1'b0;
      ct_zero_s3 <= 1'b0;
      ct_cap_s3 <= 1'b0;
      ct_inj_s3 <= 1'b0;
      ct_v_s4 <= 1'b0;
      ct_zero_s4 <= 1'b0;
      ct_cap_s4 <= 1'b0;
      ct_inj_s4 <= 1'b0;
      ct_v_s5 <= 1'b0;
    end else begin
      ct_v_s2 <= ct_v_s1;
      ct_inc_s2 <= ct_inc_s1;
      ct_zero_s2 <= ct_zero_s1;
      ct_cap_s2 <= ct_cap_s1;
      ct_inj_s2 <= ct_inj_s1;
      ct_v_s3 <= ct_v_s2;
      ct_zero_s3 <= ct_zero_s2;
      ct_cap_s3 <= ct_cap_s2;
      ct_inj_s3 <= ct_inj_s2;
      ct_v_s4 <= ct_v_s3;
      ct_zero_s4 <= ct_zero_s3;
      ct_cap_s4 <= ct_cap_s3;
      ct_inj_s4 <= ct_inj_s3;
      ct_v_s5 <= ct_v_s4;
    end
  end

  always @(posedge clk) begin
    ct_rid_s2 <= ct_rid_s1;
    ct_len_s2 <= ct_len_s1;
    ct_cnt_s2 <= ct_cnt_s1 + {{(CLR_CNT_W - 1) {1'b0}}, ct_clr_s1};
    ct_pend_s2 <= ct_pend_s1;
    ct_fsel_s2 <= ct_fsel_next;
    ct_pkt_s2 <= ct_pkt_dec;
    ct_byte_s2 <= ct_byte_dec;
    ct_pkt_syn_s2 <= ct_pkt_syn;
    ct_byte_syn_s2 <= ct_byte_syn;
    ct_pkt_sec_s2 <= ct_pkt_sec;
    ct_pkt_ded_s2 <= ct_pkt_ded;
    ct_byte_sec_s2 <= ct_byte_sec;
    ct_byte_ded_s2 <= ct_byte_ded;

    ct_rid_s3 <= ct_rid_s2;
    ct_cnt_s3 <= ct_cnt_s2 + {{(CLR_CNT_W - 1) {1'b0}}, ct_clr_s2};
    ct_fsel_s3 <= ct_fsel_s2;
    ct_pkt_lo_s3 <= ct_pkt_lo_sum[HALF_W-1:0];
    ct_byte_lo_s3 <= ct_byte_lo_sum[HALF_W-1:0];
    ct_pkt_carry_s3 <= ct_pkt_lo_sum[HALF_W];
    ct_byte_carry_s3 <= ct_byte_lo_sum[HALF_W];
    ct_pkt_hi_base_s3 <= ct_pkt_base_s2[CT_W-1:HALF_W];
    ct_byte_hi_base_s3 <= ct_byte_base_s2[CT_W-1:HALF_W];

    ct_rid_s4 <= ct_rid_s3;
    ct_cnt_s4 <= ct_cnt_s3 + {{(CLR_CNT_W - 1) {1'b0}}, ct_clr_s3};
    ct_pkt_sum_s4 <= {ct_pkt_hi_sum, ct_pkt_lo_s3};
    ct_byte_sum_s4 <= {ct_byte_hi_sum, ct_byte_lo_s3};

    ct_rid_s5 <= ct_rid_s4;
    ct_cnt_s5 <= ct_cnt_s4 + {{(CLR_CNT_W - 1) {1'b0}}, ct_clr_s4};
    ct_pkt_s5 <= ct_pkt_wr_s4;
    ct_byte_s5 <= ct_byte_wr_s4;
    ct_pkt_s6 <= ct_pkt_s5;
    ct_byte_s6 <= ct_byte_s5;
    ct_pkt_hi_s7 <= ct_pkt_s6[CT_W-1:HALF_W];
    ct_byte_hi_s7 <= ct_byte_s6[CT_W-1:HALF_W];
  end

  // ==========================================================================
  // Stage 4: write back
  // ==========================================================================

  wire [CT_CHK_W-1:0] ct_pkt_chk;
  wire [CT_CHK_W-1:0] ct_byte_chk;

  dw_secded_enc #(
      .DATA_W(CT_W)
  ) u_pkt_enc (
      .data (ct_pkt_wr_s4),
      .check(ct_pkt_chk)
  );

  dw_secded_enc #(
      .DATA_W(CT_W)
  ) u_byte_enc (
      .data (ct_byte_wr_s4),
      .check(ct_byte_chk)
  );

  // Initialization writes zero words, whose check bits are zero
  assign ct_wr_en = ct_v_s4 | ~ct_init_done;
  assign ct_wr_rid = ct_init_done ? ct_rid_s4 : ct_init_rid_q;
  assign ct_wr_row = ct_init_done ?
      ({ct_byte_chk, ct_byte_wr_s4, ct_pkt_chk, ct_pkt_wr_s4} ^
       (ct_inj_s4 ? ct_inj_mask_q : {CT_ROW_W{1'b0}})) : {CT_ROW_W{1'b0}};

  assign ct_s4_done_inj = ct_v_s4 & ct_inj_s4;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ct_snap_done <= 1'b0;
      ct_inj_done  <= 1'b0;
    end else begin
      ct_snap_done <= ct_v_s4 & ct_cap_s4;
      ct_inj_done  <= ct_s4_done_inj;
    end
  end

  always @(posedge clk) begin
    if (ct_v_s4 && ct_cap_s4) begin
      ct_snap_pkt  <= ct_pkt_sum_s4;
      ct_snap_byte <= ct_byte_sum_s4;
      ct_snap_err  <= ct_sticky_q[ct_rid_s4];
    end
  end

  // ==========================================================================
  // Pending clears and sticky errors
  // ==========================================================================

  // A clear sets the pending bit in its own slot and wins over a write of
  // the same cycle. The bit falls when an operation issued after the last
  // clear writes its count.
  wire [RULE_IDS-1:0] ct_clr_onehot;
  wire [RULE_IDS-1:0] ct_wr_onehot;
  wire [RULE_IDS-1:0] ct_ded_onehot;
  wire [RULE_IDS-1:0] ct_snapclr_onehot;
  wire ct_wr_fresh;
  wire ct_ded_used;

  assign ct_wr_fresh = ct_v_s4 & (ct_cnt_s4 == CLR_CNT_ZERO);
  assign ct_ded_used = ct_used_s2 & (ct_pkt_ded_s2 | ct_byte_ded_s2);
  assign ct_clr_onehot = ct_clr_q ? (RID_ONE << ct_clr_rid_q) : {RULE_IDS{1'b0}};
  assign ct_wr_onehot = ct_wr_fresh ? (RID_ONE << ct_rid_s4) : {RULE_IDS{1'b0}};
  assign ct_ded_onehot = (ct_ded_used && (ct_cnt_s2 == CLR_CNT_ZERO)) ? (RID_ONE << ct_rid_s2) :
      {RULE_IDS{1'b0}};
  assign ct_snapclr_onehot = (ct_wr_fresh && ct_cap_s4 && ct_zero_s4) ? (RID_ONE << ct_rid_s4) :
      {RULE_IDS{1'b0}};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ct_pend_q   <= {RULE_IDS{1'b0}};
      ct_sticky_q <= {RULE_IDS{1'b0}};
      ct_ctr_err  <= 1'b0;
    end else begin
      ct_pend_q   <= (ct_pend_q & ~ct_wr_onehot) | ct_clr_onehot;
      ct_sticky_q <= ((ct_sticky_q & ~ct_snapclr_onehot) | ct_ded_onehot) & ~ct_clr_onehot;
      ct_ctr_err  <= ct_ded_used;
    end
  end

  // ==========================================================================
  // Error events
  // ==========================================================================

  // A read can find errors in both words. Each word has its own queue, and
  // the packet queue drains first.
  wire ct_pkt_ev;
  wire ct_byte_ev;
  wire [EV_W-1:0] ct_pkt_ev_data;
  wire [EV_W-1:0] ct_byte_ev_data;
  wire [LOG_ADDR_W-1:0] ct_pkt_ev_addr;
  wire [LOG_ADDR_W-1:0] ct_byte_ev_addr;
  wire ct_pkt_q_valid;
  wire ct_byte_q_valid;
  wire [EV_W-1:0] ct_pkt_q_data;
  wire [EV_W-1:0] ct_byte_q_data;
  wire [EV_W-1:0] ct_ev_head;

  /* verilator lint_off UNUSEDSIGNAL */
  // Events are dropped when a queue is full, see the datasheet
  wire ct_pkt_q_ready;
  wire ct_byte_q_ready;
  wire [$clog2(EV_DEPTH+1)-1:0] ct_pkt_q_count;
  wire [$clog2(EV_DEPTH+1)-1:0] ct_byte_q_count;
  /* verilator lint_on UNUSEDSIGNAL */

  assign ct_pkt_ev = ct_used_s2 & (ct_pkt_sec_s2 | ct_pkt_ded_s2);
  assign ct_byte_ev = ct_used_s2 & (ct_byte_sec_s2 | ct_byte_ded_s2);

  assign ct_pkt_ev_addr = {{(LOG_ADDR_W - RID_W) {1'b0}}, ct_rid_s2};
  assign ct_byte_ev_addr = ct_pkt_ev_addr | ({{(LOG_ADDR_W - 1) {1'b0}}, 1'b1} << ADDR_WORD);

  assign ct_pkt_ev_data = {
    ct_pkt_ev_addr, {(LOG_SYN_W - CT_CHK_W) {1'b0}}, ct_pkt_syn_s2, ct_pkt_ded_s2
  };
  assign ct_byte_ev_data = {
    ct_byte_ev_addr, {(LOG_SYN_W - CT_CHK_W) {1'b0}}, ct_byte_syn_s2, ct_byte_ded_s2
  };

  dw_fifo_sync #(
      .DEPTH  (EV_DEPTH),
      .WIDTH  (EV_W),
      .USE_RAM(0)
  ) u_pkt_ev (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (ct_pkt_ev),
      .in_ready (ct_pkt_q_ready),
      .in_data  (ct_pkt_ev_data),
      .out_valid(ct_pkt_q_valid),
      .out_ready(1'b1),
      .out_data (ct_pkt_q_data),
      .count    (ct_pkt_q_count)
  );

  dw_fifo_sync #(
      .DEPTH  (EV_DEPTH),
      .WIDTH  (EV_W),
      .USE_RAM(0)
  ) u_byte_ev (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (ct_byte_ev),
      .in_ready (ct_byte_q_ready),
      .in_data  (ct_byte_ev_data),
      .out_valid(ct_byte_q_valid),
      .out_ready(~ct_pkt_q_valid),
      .out_data (ct_byte_q_data),
      .count    (ct_byte_q_count)
  );

  assign ct_ev_head = ct_pkt_q_valid ? ct_pkt_q_data : ct_byte_q_data;
  assign ct_err_valid = ct_pkt_q_valid | ct_byte_q_valid;
  assign ct_err_ded = ct_ev_head[0];
  assign ct_err_syndrome = ct_ev_head[1+:LOG_SYN_W];
  assign ct_err_addr = ct_ev_head[1+LOG_SYN_W+:LOG_ADDR_W];

endmodule
