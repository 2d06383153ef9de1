// ============================================================================
// dw_pnr_stage.v: one full-width array stage for layout
// ============================================================================

module dw_pnr_stage (
    clk,
    rst_n,
    pnr_lk,
    pnr_key,
    pnr_op,
    pnr_tgt,
    pnr_word,
    pnr_bit0,
    pnr_bit1,
    pnr_flag,
    pnr_column,
    pnr_stride,
    pnr_rep_data,
    pnr_vec,
    pnr_ded,
    pnr_lk_s1,
    pnr_op_s1,
    pnr_tgt_s1,
    pnr_word_s1,
    pnr_bit0_s1,
    pnr_bit1_s1,
    pnr_flag_s1,
    pnr_column_s1,
    pnr_vec_s2,
    pnr_ded_s2,
    pnr_ev_valid_s2,
    pnr_ev_ded_s2,
    pnr_ev_word_s2,
    pnr_ev_syn_s2,
    pnr_ev_value_s2
);

  // The wrapper reads a few of the shared and array localparams
  /* verilator lint_off UNUSEDPARAM */
  `include "dw_acl_defs.vh"
  `include "dw_bv_ops.vh"
  /* verilator lint_on UNUSEDPARAM */

  // A middle stage, so that the target compare is not folded to a wire
  localparam [STAGE_W-1:0] PNR_STAGE_INDEX = STAGES / 2;

  // ==========================================================================
  // Ports
  // ==========================================================================

  input wire clk;
  input wire rst_n;

  input wire pnr_lk;
  input wire [WORD_W-1:0] pnr_key;
  input wire [BV_OP_W-1:0] pnr_op;
  input wire [STAGE_W-1:0] pnr_tgt;
  input wire [WORD_W-1:0] pnr_word;
  input wire [WB_BIT_W-1:0] pnr_bit0;
  input wire [WB_BIT_W-1:0] pnr_bit1;
  input wire pnr_flag;
  input wire [ARR_CHK_W-1:0] pnr_column;
  input wire [TC_STR_W-1:0] pnr_stride;
  input wire [ARR_CW_W-1:0] pnr_rep_data;
  input wire [SLOTS-1:0] pnr_vec;
  input wire pnr_ded;

  output wire pnr_lk_s1;
  output wire [BV_OP_W-1:0] pnr_op_s1;
  output wire [STAGE_W-1:0] pnr_tgt_s1;
  output wire [WORD_W-1:0] pnr_word_s1;
  output wire [WB_BIT_W-1:0] pnr_bit0_s1;
  output wire [WB_BIT_W-1:0] pnr_bit1_s1;
  output wire pnr_flag_s1;
  output wire [ARR_CHK_W-1:0] pnr_column_s1;
  output wire [SLOTS-1:0] pnr_vec_s2;
  output wire pnr_ded_s2;
  output wire pnr_ev_valid_s2;
  output wire pnr_ev_ded_s2;
  output wire [WORD_W-1:0] pnr_ev_word_s2;
  output wire [ARR_CHK_W-1:0] pnr_ev_syn_s2;
  output wire pnr_ev_value_s2;

  // ==========================================================================
  // Input registers
  // ==========================================================================

  // These stand in for the output registers of the stage in front and of
  // the row, so every path into the stage starts at a flop as in the row.
  reg pnr_lk_q;
  reg [WORD_W-1:0] pnr_key_q;
  reg [BV_OP_W-1:0] pnr_op_q;
  reg [STAGE_W-1:0] pnr_tgt_q;
  reg [WORD_W-1:0] pnr_word_q;
  reg [WB_BIT_W-1:0] pnr_bit0_q;
  reg [WB_BIT_W-1:0] pnr_bit1_q;
  reg pnr_flag_q;
  reg [ARR_CHK_W-1:0] pnr_column_q;
  reg [TC_STR_W-1:0] pnr_stride_q;
  reg [ARR_CW_W-1:0] pnr_rep_data_q;
  reg [SLOTS-1:0] pnr_vec_q;
  reg pnr_ded_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pnr_lk_q  <= 1'b0;
      pnr_op_q  <= BV_OP_NONE;
      pnr_ded_q <= 1'b0;
    end else begin
      pnr_lk_q  <= pnr_lk;
      pnr_op_q  <= pnr_op;
      pnr_ded_q <= pnr_ded;
    end
  end

  always @(posedge clk) begin
    pnr_key_q      <= pnr_key;
    pnr_tgt_q      <= pnr_tgt;
    pnr_word_q     <= pnr_word;
    pnr_bit0_q     <= pnr_bit0;
    pnr_bit1_q     <= pnr_bit1;
    pnr_flag_q     <= pnr_flag;
    pnr_column_q   <= pnr_column;
    pnr_stride_q   <= pnr_stride;
    pnr_rep_data_q <= pnr_rep_data;
    pnr_vec_q      <= pnr_vec;
  end

  // ==========================================================================
  // Stage
  // ==========================================================================

  dw_bv_stage u_stage (
      .clk           (clk),
      .rst_n         (rst_n),
      .bv_stage_index(PNR_STAGE_INDEX),
      .bv_lk_s0      (pnr_lk_q),
      .bv_key_s0     (pnr_key_q),
      .bv_op_s0      (pnr_op_q),
      .bv_tgt_s0     (pnr_tgt_q),
      .bv_word_s0    (pnr_word_q),
      .bv_bit0_s0    (pnr_bit0_q),
      .bv_bit1_s0    (pnr_bit1_q),
      .bv_flag_s0    (pnr_flag_q),
      .bv_column_s0  (pnr_column_q),
      .bv_stride_s0  (pnr_stride_q),
      .bv_rep_data   (pnr_rep_data_q),
      .bv_vec_s1     (pnr_vec_q),
      .bv_ded_s1     (pnr_ded_q),
      .bv_lk_s1      (pnr_lk_s1),
      .bv_op_s1      (pnr_op_s1),
      .bv_tgt_s1     (pnr_tgt_s1),
      .bv_word_s1    (pnr_word_s1),
      .bv_bit0_s1    (pnr_bit0_s1),
      .bv_bit1_s1    (pnr_bit1_s1),
      .bv_flag_s1    (pnr_flag_s1),
      .bv_column_s1  (pnr_column_s1),
      .bv_vec_s2     (pnr_vec_s2),
      .bv_ded_s2     (pnr_ded_s2),
      .bv_ev_valid_s2(pnr_ev_valid_s2),
      .bv_ev_ded_s2  (pnr_ev_ded_s2),
      .bv_ev_word_s2 (pnr_ev_word_s2),
      .bv_ev_syn_s2  (pnr_ev_syn_s2),
      .bv_ev_value_s2(pnr_ev_value_s2)
  );

endmodule
