// ============================================================================
// dw_ct_pipe.v: counter read-modify-write pipeline with forwarding
// ============================================================================

module dw_ct_pipe (
    clk,
    rst_n,
    ct_init_done,
    ct_init_rid,
    ct_hit,
    ct_hit_rid,
    ct_hit_len,
    ct_issue_snap,
    ct_snap_clear,
    ct_issue_inj,
    ct_snap_pend,
    ct_inj_pend,
    ct_snap_rid,
    ct_inj_rid,
    ct_scrub_rid,
    ct_clr,
    ct_clr_rid,
    ct_pend,
    ct_inj_mask,
    ct_used_s2,
    ct_rid_s2,
    ct_cnt_s2,
    ct_pkt_syn_s2,
    ct_byte_syn_s2,
    ct_pkt_sec_s2,
    ct_pkt_ded_s2,
    ct_byte_sec_s2,
    ct_byte_ded_s2,
    ct_v_s4,
    ct_store_s4,
    ct_cap_s4,
    ct_zero_s4,
    ct_inj_s4,
    ct_rid_s4,
    ct_cnt_s4,
    ct_pkt_sum_s4,
    ct_byte_sum_s4
);

  // Each module uses a part of the shared definitions
  /* verilator lint_off UNUSEDPARAM */
  `include "dw_acl_defs.vh"
  /* verilator lint_on UNUSEDPARAM */
  `include "dw_ct_defs.vh"

  // ==========================================================================
  // Ports
  // ==========================================================================

  input wire clk;
  input wire rst_n;

  // initialization and issue
  input wire ct_init_done;
  input wire [RID_W-1:0] ct_init_rid;
  input wire ct_hit;
  input wire [RID_W-1:0] ct_hit_rid;
  input wire [LEN_W-1:0] ct_hit_len;
  input wire ct_issue_snap;
  input wire ct_snap_clear;
  input wire ct_issue_inj;
  input wire ct_snap_pend;
  input wire ct_inj_pend;
  input wire [RID_W-1:0] ct_snap_rid;
  input wire [RID_W-1:0] ct_inj_rid;
  input wire [RID_W-1:0] ct_scrub_rid;

  // counter clears and injection
  input wire ct_clr;
  input wire [RID_W-1:0] ct_clr_rid;
  input wire [RULE_IDS-1:0] ct_pend;
  input wire [CT_ROW_W-1:0] ct_inj_mask;

  // stage fields for the clear, snapshot and error side
  output wire ct_used_s2;
  output reg [RID_W-1:0] ct_rid_s2;
  output reg [CLR_CNT_W-1:0] ct_cnt_s2;
  output reg [CT_CHK_W-1:0] ct_pkt_syn_s2;
  output reg [CT_CHK_W-1:0] ct_byte_syn_s2;
  output reg ct_pkt_sec_s2;
  output reg ct_pkt_ded_s2;
  output reg ct_byte_sec_s2;
  output reg ct_byte_ded_s2;
  output reg ct_v_s4;
  output reg ct_store_s4;
  output reg ct_cap_s4;
  output reg ct_zero_s4;
  output reg ct_inj_s4;
  output reg [RID_W-1:0] ct_rid_s4;
  output reg [CLR_CNT_W-1:0] ct_cnt_s4;
  output reg [CT_W-1:0] ct_pkt_sum_s4;
  output reg [CT_W-1:0] ct_byte_sum_s4;

  // ==========================================================================
  // Stage 0: issue and counter read
  // ==========================================================================

  // Each operation carries the number of counter clears of its rule ID seen
  // since it was issued. Two operations on one rule ID forward only when the
  // counts match, so no clear lies between them.
  reg ct_v_s0;
  reg ct_inc_s0;
  reg [RID_W-1:0] ct_rid_s0;
  reg [LEN_W-1:0] ct_len_s0;
  reg ct_zero_s0;
  reg ct_cap_s0;
  reg ct_inj_s0;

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
      ct_zero_s0 <= ct_issue_snap & ct_snap_clear;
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
      if (ct_snap_pend) ct_rid_s0 <= ct_snap_rid;
      else if (ct_inj_pend) ct_rid_s0 <= ct_inj_rid;
      else ct_rid_s0 <= ct_scrub_rid;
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
  assign ct_clr_s0 = ct_clr & (ct_clr_rid == ct_rid_s0);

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
    ct_pend_s1 <= ct_pend[ct_rid_s0];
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
  reg ct_inc_s2;
  reg [LEN_W-1:0] ct_len_s2;
  reg ct_zero_s2;
  reg ct_cap_s2;
  reg ct_inj_s2;
  reg ct_pend_s2;
  reg [CT_W-1:0] ct_pkt_s2;
  reg [CT_W-1:0] ct_byte_s2;

  wire ct_store_s2;

  reg ct_v_s3;
  reg ct_store_s3;
  reg [RID_W-1:0] ct_rid_s3;
  reg ct_zero_s3;
  reg ct_cap_s3;
  reg ct_inj_s3;
  reg [CLR_CNT_W-1:0] ct_cnt_s3;
  reg [FWD-1:0] ct_fsel_s2;
  reg [FWD-1:0] ct_fsel_s3;
  reg [HALF_W-1:0] ct_pkt_lo_s3;
  reg [HALF_W-1:0] ct_byte_lo_s3;
  reg ct_pkt_carry_s3;
  reg ct_byte_carry_s3;
  reg [HALF_W-1:0] ct_pkt_hi_base_s3;
  reg [HALF_W-1:0] ct_byte_hi_base_s3;

  reg ct_v_s5;
  reg ct_store_s5;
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
  assign ct_clr_s1 = ct_clr & (ct_clr_rid == ct_rid_s1);
  assign ct_clr_s2 = ct_clr & (ct_clr_rid == ct_rid_s2);
  assign ct_clr_s3 = ct_clr & (ct_clr_rid == ct_rid_s3);
  assign ct_clr_s4 = ct_clr & (ct_clr_rid == ct_rid_s4);

  // Forwarding choice, nearest older stored operation first. An operation
  // that does not store its count is skipped, so a hit behind it reads the
  // memory word and reports an error injected there.
  wire [FWD-1:0] ct_fwd_match;
  reg [FWD-1:0] ct_fsel_next;
  integer fwd_index;

  assign ct_fwd_match[0] = ct_v_s2 & ct_store_s2 & (ct_rid_s2 == ct_rid_s1) &
      (ct_cnt_s2 == ct_cnt_s1);
  assign ct_fwd_match[1] = ct_v_s3 & ct_store_s3 & (ct_rid_s3 == ct_rid_s1) &
      (ct_cnt_s3 == ct_cnt_s1);
  assign ct_fwd_match[2] = ct_v_s4 & ct_store_s4 & (ct_rid_s4 == ct_rid_s1) &
      (ct_cnt_s4 == ct_cnt_s1);
  assign ct_fwd_match[3] = ct_v_s5 & ct_store_s5 & (ct_rid_s5 == ct_rid_s1) &
      (ct_cnt_s5 == ct_cnt_s1);

  always @(*) begin
    ct_fsel_next = {FWD{1'b0}};
    for (fwd_index = FWD - 1; fwd_index >= 0; fwd_index = fwd_index - 1) begin
      if (ct_fwd_match[fwd_index]) ct_fsel_next = {{(FWD - 1) {1'b0}}, 1'b1} << fwd_index;
    end
  end

  // Stage 2 base: forwarded value, or zero for a pending clear or a DED
  wire [HALF_W-1:0] ct_pkt_fwd_lo;
  wire [HALF_W-1:0] ct_byte_fwd_lo;
  wire [  CT_W-1:0] ct_pkt_wr_s4;
  wire [  CT_W-1:0] ct_byte_wr_s4;
  wire [  CT_W-1:0] ct_pkt_base_s2;
  wire [  CT_W-1:0] ct_byte_base_s2;
  wire [  HALF_W:0] ct_pkt_lo_sum;
  wire [  HALF_W:0] ct_byte_lo_sum;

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

  // A background read or a snapshot without clear that takes its count
  // from an older operation does not store it. That operation stores the
  // same count, and an injection behind it keeps its flipped word for the
  // next read to report.
  assign ct_store_s2 = ct_inc_s2 | ct_zero_s2 | ct_inj_s2 | ~|ct_fsel_s2;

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
      ct_store_s3 <= 1'b0;
      ct_zero_s3 <= 1'b0;
      ct_cap_s3 <= 1'b0;
      ct_inj_s3 <= 1'b0;
      ct_v_s4 <= 1'b0;
      ct_store_s4 <= 1'b0;
      ct_zero_s4 <= 1'b0;
      ct_cap_s4 <= 1'b0;
      ct_inj_s4 <= 1'b0;
      ct_v_s5 <= 1'b0;
      ct_store_s5 <= 1'b0;
    end else begin
      ct_v_s2 <= ct_v_s1;
      ct_inc_s2 <= ct_inc_s1;
      ct_zero_s2 <= ct_zero_s1;
      ct_cap_s2 <= ct_cap_s1;
      ct_inj_s2 <= ct_inj_s1;
      ct_v_s3 <= ct_v_s2;
      ct_store_s3 <= ct_store_s2;
      ct_zero_s3 <= ct_zero_s2;
      ct_cap_s3 <= ct_cap_s2;
      ct_inj_s3 <= ct_inj_s2;
      ct_v_s4 <= ct_v_s3;
      ct_store_s4 <= ct_store_s3;
      ct_zero_s4 <= ct_zero_s3;
      ct_cap_s4 <= ct_cap_s3;
      ct_inj_s4 <= ct_inj_s3;
      ct_v_s5 <= ct_v_s4;
      ct_store_s5 <= ct_store_s4;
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
  assign ct_wr_en = (ct_v_s4 & ct_store_s4) | ~ct_init_done;
  assign ct_wr_rid = ct_init_done ? ct_rid_s4 : ct_init_rid;
  assign ct_wr_row = ct_init_done ?
      ({ct_byte_chk, ct_byte_wr_s4, ct_pkt_chk, ct_pkt_wr_s4} ^
       (ct_inj_s4 ? ct_inj_mask : {CT_ROW_W{1'b0}})) : {CT_ROW_W{1'b0}};

endmodule
