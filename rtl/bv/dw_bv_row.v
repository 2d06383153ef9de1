// ============================================================================
// dw_bv_row.v: one array row, valid matrix and stride stages
// ============================================================================

module dw_bv_row (
    clk,
    rst_n,
    bv_lk_s0,
    bv_key_s0,
    bv_op_s0,
    bv_tgt_s0,
    bv_word_s0,
    bv_bit0_s0,
    bv_bit1_s0,
    bv_flag_s0,
    bv_column_s0,
    bv_stride_s0,
    bv_vop_s0,
    bv_vset_en_s0,
    bv_vset_slot_s0,
    bv_vclr_en_s0,
    bv_vclr_slot_s0,
    bv_vrep_s0,
    sr_rep_data,
    bv_row_vec,
    bv_row_ded,
    bv_row_ev_valid_q,
    bv_row_ev_valid_table_q,
    bv_row_ev_ded_q,
    bv_row_ev_stage_q,
    bv_row_ev_word_q,
    bv_row_ev_syn_q,
    bv_row_ev_value_q
);

  `include "dw_acl_defs.vh"
  `include "dw_bv_ops.vh"

  // ==========================================================================
  // Ports
  // ==========================================================================

  input wire clk;
  input wire rst_n;

  // slot at row entry
  input wire bv_lk_s0;
  input wire [KEY_BITS-1:0] bv_key_s0;
  input wire [BV_OP_W-1:0] bv_op_s0;
  input wire [STAGE_W-1:0] bv_tgt_s0;
  input wire [WORD_W-1:0] bv_word_s0;
  input wire [WB_BIT_W-1:0] bv_bit0_s0;
  input wire [WB_BIT_W-1:0] bv_bit1_s0;
  input wire bv_flag_s0;
  input wire [ARR_CHK_W-1:0] bv_column_s0;
  input wire [STAGES*TC_STR_W-1:0] bv_stride_s0;
  input wire [BV_OP_W-1:0] bv_vop_s0;
  input wire bv_vset_en_s0;
  input wire [SLOT_W-1:0] bv_vset_slot_s0;
  input wire bv_vclr_en_s0;
  input wire [SLOT_W-1:0] bv_vclr_slot_s0;
  input wire [VAL_CW_W-1:0] bv_vrep_s0;
  input wire [ARR_CW_W-1:0] sr_rep_data;

  // slot leaving the row
  output wire [SLOTS-1:0] bv_row_vec;
  output wire bv_row_ded;

  // error event of the row, stages taken in round-robin order
  output reg bv_row_ev_valid_q;
  output reg bv_row_ev_valid_table_q;
  output reg bv_row_ev_ded_q;
  output reg [STAGE_W-1:0] bv_row_ev_stage_q;
  output reg [WORD_W-1:0] bv_row_ev_word_q;
  output reg [ARR_CHK_W-1:0] bv_row_ev_syn_q;
  output reg bv_row_ev_value_q;

  // ==========================================================================
  // Repair word
  // ==========================================================================

  // The sender holds the word until its token has left the array, so one
  // register here serves every stage.
  reg [ARR_CW_W-1:0] bv_rep_q;

  always @(posedge clk) begin
    bv_rep_q <= sr_rep_data;
  end

  // ==========================================================================
  // Per-stage key nibble and column strides, skewed one cycle per stage
  // ==========================================================================

  // Level k holds the payloads of stages k and up for the slot that is at
  // the read address of stage k, so each stage drops its own payload.
  function integer level_offset;
    input integer level;
    begin
      level_offset = BV_PAY_W * (level * STAGES - (level * (level - 1)) / 2);
    end
  endfunction

  localparam integer BV_SKEW_W = BV_PAY_W * STAGES * (STAGES + 1) / 2;

  wire [BV_SKEW_W-1:0] bv_skew;

  genvar stage;
  generate
    for (stage = 0; stage < STAGES; stage = stage + 1) begin : g_entry_payload
      assign bv_skew[stage*BV_PAY_W+:BV_PAY_W] = {
        bv_stride_s0[stage*TC_STR_W+:TC_STR_W], bv_key_s0[stage*STRIDE+:STRIDE]
      };
    end

    for (stage = 1; stage < STAGES; stage = stage + 1) begin : g_skew
      localparam integer LEVEL_W = BV_PAY_W * (STAGES - stage);
      reg [LEVEL_W-1:0] bv_level_q;

      always @(posedge clk) begin
        bv_level_q <= bv_skew[level_offset(stage-1)+BV_PAY_W+:LEVEL_W];
      end

      assign bv_skew[level_offset(stage)+:LEVEL_W] = bv_level_q;
    end
  endgenerate

  // ==========================================================================
  // Valid matrix
  // ==========================================================================

  wire [SLOTS-1:0] bv_valid_vec_s1;
  wire bv_valid_ded_s1;
  wire bv_vev_valid;
  wire bv_vev_ded;
  wire [VWORD_W-1:0] bv_vev_word;
  wire [VAL_CHK_W-1:0] bv_vev_syn;
  wire bv_vev_value;

  dw_bv_valid u_valid (
      .clk            (clk),
      .rst_n          (rst_n),
      .bv_lk_s0       (bv_lk_s0),
      .bv_vop_s0      (bv_vop_s0),
      .bv_vset_en_s0  (bv_vset_en_s0),
      .bv_vset_slot_s0(bv_vset_slot_s0),
      .bv_vclr_en_s0  (bv_vclr_en_s0),
      .bv_vclr_slot_s0(bv_vclr_slot_s0),
      .bv_vword_s0    (bv_word_s0[VWORD_W-1:0]),
      .bv_vbit0_s0    (bv_bit0_s0),
      .bv_vbit1_s0    (bv_bit1_s0),
      .bv_vflag_s0    (bv_flag_s0),
      .bv_vrep_s0     (bv_vrep_s0),
      .bv_vec_s1      (bv_valid_vec_s1),
      .bv_ded_s1      (bv_valid_ded_s1),
      .bv_vev_valid_s1(bv_vev_valid),
      .bv_vev_ded_s1  (bv_vev_ded),
      .bv_vev_word_s1 (bv_vev_word),
      .bv_vev_syn_s1  (bv_vev_syn),
      .bv_vev_value_s1(bv_vev_value)
  );

  // ==========================================================================
  // Stages
  // ==========================================================================

  // Slot fields at the read address of each stage. Index STAGES holds the
  // fields the last stage passes on, which nothing reads.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [STAGES:0] bv_lk;
  wire [(STAGES+1)*BV_OP_W-1:0] bv_op;
  wire [(STAGES+1)*STAGE_W-1:0] bv_tgt;
  wire [(STAGES+1)*WORD_W-1:0] bv_word;
  wire [(STAGES+1)*WB_BIT_W-1:0] bv_bit0;
  wire [(STAGES+1)*WB_BIT_W-1:0] bv_bit1;
  wire [STAGES:0] bv_flag;
  wire [(STAGES+1)*ARR_CHK_W-1:0] bv_column;
  /* verilator lint_on UNUSEDSIGNAL */

  // Vector and flag entering each stage
  wire [(STAGES+1)*SLOTS-1:0] bv_vec;
  wire [STAGES:0] bv_ded;

  // Registered stage events
  wire [STAGES-1:0] bv_ev_valid;
  wire [STAGES-1:0] bv_ev_ded;
  wire [STAGES*WORD_W-1:0] bv_ev_word;
  wire [STAGES*ARR_CHK_W-1:0] bv_ev_syn;
  wire [STAGES-1:0] bv_ev_value;

  assign bv_lk[0] = bv_lk_s0;
  assign bv_op[0+:BV_OP_W] = bv_op_s0;
  assign bv_tgt[0+:STAGE_W] = bv_tgt_s0;
  assign bv_word[0+:WORD_W] = bv_word_s0;
  assign bv_bit0[0+:WB_BIT_W] = bv_bit0_s0;
  assign bv_bit1[0+:WB_BIT_W] = bv_bit1_s0;
  assign bv_flag[0] = bv_flag_s0;
  assign bv_column[0+:ARR_CHK_W] = bv_column_s0;
  assign bv_vec[0+:SLOTS] = bv_valid_vec_s1;
  assign bv_ded[0] = bv_valid_ded_s1;

  generate
    for (stage = 0; stage < STAGES; stage = stage + 1) begin : g_stage
      localparam [STAGE_W-1:0] STAGE_INDEX = stage;
      wire [BV_PAY_W-1:0] bv_payload;

      assign bv_payload = bv_skew[level_offset(stage)+:BV_PAY_W];

      dw_bv_stage u_stage (
          .clk           (clk),
          .rst_n         (rst_n),
          .bv_stage_index(STAGE_INDEX),
          .bv_lk_s0      (bv_lk[stage]),
          .bv_key_s0     (bv_payload[STRIDE-1:0]),
          .bv_op_s0      (bv_op[stage*BV_OP_W+:BV_OP_W]),
          .bv_tgt_s0     (bv_tgt[stage*STAGE_W+:STAGE_W]),
          .bv_word_s0    (bv_word[stage*WORD_W+:WORD_W]),
          .bv_bit0_s0    (bv_bit0[stage*WB_BIT_W+:WB_BIT_W]),
          .bv_bit1_s0    (bv_bit1[stage*WB_BIT_W+:WB_BIT_W]),
          .bv_flag_s0    (bv_flag[stage]),
          .bv_column_s0  (bv_column[stage*ARR_CHK_W+:ARR_CHK_W]),
          .bv_stride_s0  (bv_payload[STRIDE+:TC_STR_W]),
          .bv_rep_data   (bv_rep_q),
          .bv_vec_s1     (bv_vec[stage*SLOTS+:SLOTS]),
          .bv_ded_s1     (bv_ded[stage]),
          .bv_lk_s1      (bv_lk[stage+1]),
          .bv_op_s1      (bv_op[(stage+1)*BV_OP_W+:BV_OP_W]),
          .bv_tgt_s1     (bv_tgt[(stage+1)*STAGE_W+:STAGE_W]),
          .bv_word_s1    (bv_word[(stage+1)*WORD_W+:WORD_W]),
          .bv_bit0_s1    (bv_bit0[(stage+1)*WB_BIT_W+:WB_BIT_W]),
          .bv_bit1_s1    (bv_bit1[(stage+1)*WB_BIT_W+:WB_BIT_W]),
          .bv_flag_s1    (bv_flag[stage+1]),
          .bv_column_s1  (bv_column[(stage+1)*ARR_CHK_W+:ARR_CHK_W]),
          .bv_vec_s2     (bv_vec[(stage+1)*SLOTS+:SLOTS]),
          .bv_ded_s2     (bv_ded[stage+1]),
          .bv_ev_valid_s2(bv_ev_valid[stage]),
          .bv_ev_ded_s2  (bv_ev_ded[stage]),
          .bv_ev_word_s2 (bv_ev_word[stage*WORD_W+:WORD_W]),
          .bv_ev_syn_s2  (bv_ev_syn[stage*ARR_CHK_W+:ARR_CHK_W]),
          .bv_ev_value_s2(bv_ev_value[stage])
      );
    end
  endgenerate

  assign bv_row_vec = bv_vec[STAGES*SLOTS+:SLOTS];
  assign bv_row_ded = bv_ded[STAGES];

  // ==========================================================================
  // Event arbitration
  // ==========================================================================

  // Candidate 0 is the valid matrix, candidate j + 1 is stage j
  localparam integer BV_CANDIDATES = STAGES + 1;
  localparam integer BV_REC_W = 1 + STAGE_W + 1 + WORD_W + ARR_CHK_W + 1;
  localparam [BV_CANDIDATES-1:0] BV_CAND_ONE = 1;

  wire [BV_CANDIDATES-1:0] bv_cand;
  wire [BV_CANDIDATES-1:0] bv_first;
  wire [BV_CANDIDATES*BV_REC_W-1:0] bv_rec;
  reg [BV_REC_W-1:0] bv_pick;

  // Round robin: the search starts after the candidate taken last, so a
  // word that every lookup reads cannot hide the errors of other stages.
  reg [BV_CANDIDATES-1:0] bv_after_q;
  wire [BV_CANDIDATES-1:0] bv_cand_after;
  wire [BV_CANDIDATES-1:0] bv_first_after;
  wire [BV_CANDIDATES-1:0] bv_first_any;

  assign bv_cand = {bv_ev_valid, bv_vev_valid};
  assign bv_cand_after = bv_cand & bv_after_q;
  assign bv_first_after = bv_cand_after & (~bv_cand_after + BV_CAND_ONE);
  assign bv_first_any = bv_cand & (~bv_cand + BV_CAND_ONE);
  assign bv_first = (|bv_cand_after) ? bv_first_after : bv_first_any;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) bv_after_q <= {BV_CANDIDATES{1'b1}};
    else if (|bv_cand) bv_after_q <= ~(bv_first | (bv_first - BV_CAND_ONE));
  end

  wire [WORD_W-1:0] bv_vev_word_wide;
  wire [ARR_CHK_W-1:0] bv_vev_syn_wide;

  generate
    if (WORD_W > VWORD_W) begin : g_vword_pad
      assign bv_vev_word_wide = {{(WORD_W - VWORD_W) {1'b0}}, bv_vev_word};
    end else begin : g_vword_same
      assign bv_vev_word_wide = bv_vev_word;
    end

    if (ARR_CHK_W > VAL_CHK_W) begin : g_vsyn_pad
      assign bv_vev_syn_wide = {{(ARR_CHK_W - VAL_CHK_W) {1'b0}}, bv_vev_syn};
    end else begin : g_vsyn_same
      assign bv_vev_syn_wide = bv_vev_syn;
    end
  endgenerate

  assign bv_rec[0+:BV_REC_W] = {
    1'b1, {STAGE_W{1'b0}}, bv_vev_ded, bv_vev_word_wide, bv_vev_syn_wide, bv_vev_value
  };

  generate
    for (stage = 0; stage < STAGES; stage = stage + 1) begin : g_rec
      localparam [STAGE_W-1:0] STAGE_INDEX = stage;
      assign bv_rec[(stage+1)*BV_REC_W+:BV_REC_W] = {
        1'b0,
        STAGE_INDEX,
        bv_ev_ded[stage],
        bv_ev_word[stage*WORD_W+:WORD_W],
        bv_ev_syn[stage*ARR_CHK_W+:ARR_CHK_W],
        bv_ev_value[stage]
      };
    end
  endgenerate

  // one-hot select as an OR over the candidate records
  integer candidate;

  always @(*) begin
    bv_pick = {BV_REC_W{1'b0}};
    for (candidate = 0; candidate < BV_CANDIDATES; candidate = candidate + 1) begin
      bv_pick = bv_pick | (bv_rec[candidate*BV_REC_W+:BV_REC_W] & {BV_REC_W{bv_first[candidate]}});
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) bv_row_ev_valid_q <= 1'b0;
    else bv_row_ev_valid_q <= |bv_cand;
  end

  always @(posedge clk) begin
    {bv_row_ev_valid_table_q, bv_row_ev_stage_q, bv_row_ev_ded_q, bv_row_ev_word_q,
        bv_row_ev_syn_q, bv_row_ev_value_q} <= bv_pick;
  end

endmodule
