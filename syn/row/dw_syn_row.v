// ============================================================================
// dw_syn_row.v: one array row and its encoder for synthesis
// ============================================================================

module dw_syn_row (
    clk,
    rst_n,
    syn_lk,
    syn_key,
    syn_op,
    syn_tgt,
    syn_word,
    syn_bit0,
    syn_bit1,
    syn_flag,
    syn_column,
    syn_stride,
    syn_vop,
    syn_vset_en,
    syn_vset_slot,
    syn_vclr_en,
    syn_vclr_slot,
    syn_vrep,
    syn_rep_data,
    syn_hit_q,
    syn_slot_q,
    syn_ded_q,
    syn_ev_valid_q,
    syn_ev_table_q,
    syn_ev_ded_q,
    syn_ev_stage_q,
    syn_ev_word_q,
    syn_ev_syn_q,
    syn_ev_value_q
);

  // The wrapper reads a few of the shared and array localparams
  /* verilator lint_off UNUSEDPARAM */
  `include "dw_acl_defs.vh"
  `include "dw_bv_ops.vh"
  /* verilator lint_on UNUSEDPARAM */

  // ==========================================================================
  // Ports
  // ==========================================================================

  input wire clk;
  input wire rst_n;

  input wire syn_lk;
  input wire [KEY_BITS-1:0] syn_key;
  input wire [BV_OP_W-1:0] syn_op;
  input wire [STAGE_W-1:0] syn_tgt;
  input wire [WORD_W-1:0] syn_word;
  input wire [WB_BIT_W-1:0] syn_bit0;
  input wire [WB_BIT_W-1:0] syn_bit1;
  input wire syn_flag;
  input wire [ARR_CHK_W-1:0] syn_column;
  input wire [STAGES*TC_STR_W-1:0] syn_stride;
  input wire [BV_OP_W-1:0] syn_vop;
  input wire syn_vset_en;
  input wire [SLOT_W-1:0] syn_vset_slot;
  input wire syn_vclr_en;
  input wire [SLOT_W-1:0] syn_vclr_slot;
  input wire [VAL_CW_W-1:0] syn_vrep;
  input wire [ARR_CW_W-1:0] syn_rep_data;

  output reg syn_hit_q;
  output reg [SLOT_W-1:0] syn_slot_q;
  output reg syn_ded_q;
  output reg syn_ev_valid_q;
  output reg syn_ev_table_q;
  output reg syn_ev_ded_q;
  output reg [STAGE_W-1:0] syn_ev_stage_q;
  output reg [WORD_W-1:0] syn_ev_word_q;
  output reg [ARR_CHK_W-1:0] syn_ev_syn_q;
  output reg syn_ev_value_q;

  // ==========================================================================
  // Input registers
  // ==========================================================================

  reg syn_lk_q;
  reg [KEY_BITS-1:0] syn_key_q;
  reg [BV_OP_W-1:0] syn_op_q;
  reg [STAGE_W-1:0] syn_tgt_q;
  reg [WORD_W-1:0] syn_word_q;
  reg [WB_BIT_W-1:0] syn_bit0_q;
  reg [WB_BIT_W-1:0] syn_bit1_q;
  reg syn_flag_q;
  reg [ARR_CHK_W-1:0] syn_column_q;
  reg [STAGES*TC_STR_W-1:0] syn_stride_q;
  reg [BV_OP_W-1:0] syn_vop_q;
  reg syn_vset_en_q;
  reg [SLOT_W-1:0] syn_vset_slot_q;
  reg syn_vclr_en_q;
  reg [SLOT_W-1:0] syn_vclr_slot_q;
  reg [VAL_CW_W-1:0] syn_vrep_q;
  reg [ARR_CW_W-1:0] syn_rep_data_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      syn_lk_q      <= 1'b0;
      syn_op_q      <= BV_OP_NONE;
      syn_vop_q     <= BV_VOP_NONE;
      syn_vset_en_q <= 1'b0;
      syn_vclr_en_q <= 1'b0;
    end else begin
      syn_lk_q      <= syn_lk;
      syn_op_q      <= syn_op;
      syn_vop_q     <= syn_vop;
      syn_vset_en_q <= syn_vset_en;
      syn_vclr_en_q <= syn_vclr_en;
    end
  end

  always @(posedge clk) begin
    syn_key_q       <= syn_key;
    syn_tgt_q       <= syn_tgt;
    syn_word_q      <= syn_word;
    syn_bit0_q      <= syn_bit0;
    syn_bit1_q      <= syn_bit1;
    syn_flag_q      <= syn_flag;
    syn_column_q    <= syn_column;
    syn_stride_q    <= syn_stride;
    syn_vset_slot_q <= syn_vset_slot;
    syn_vclr_slot_q <= syn_vclr_slot;
    syn_vrep_q      <= syn_vrep;
    syn_rep_data_q  <= syn_rep_data;
  end

  // ==========================================================================
  // Row
  // ==========================================================================

  wire [SLOTS-1:0] syn_row_vec;
  wire syn_row_ded;
  wire syn_row_ev_valid;
  wire syn_row_ev_table;
  wire syn_row_ev_ded;
  wire [STAGE_W-1:0] syn_row_ev_stage;
  wire [WORD_W-1:0] syn_row_ev_word;
  wire [ARR_CHK_W-1:0] syn_row_ev_syn;
  wire syn_row_ev_value;

  dw_bv_row u_row (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .bv_lk_s0               (syn_lk_q),
      .bv_key_s0              (syn_key_q),
      .bv_op_s0               (syn_op_q),
      .bv_tgt_s0              (syn_tgt_q),
      .bv_word_s0             (syn_word_q),
      .bv_bit0_s0             (syn_bit0_q),
      .bv_bit1_s0             (syn_bit1_q),
      .bv_flag_s0             (syn_flag_q),
      .bv_column_s0           (syn_column_q),
      .bv_stride_s0           (syn_stride_q),
      .bv_vop_s0              (syn_vop_q),
      .bv_vset_en_s0          (syn_vset_en_q),
      .bv_vset_slot_s0        (syn_vset_slot_q),
      .bv_vclr_en_s0          (syn_vclr_en_q),
      .bv_vclr_slot_s0        (syn_vclr_slot_q),
      .bv_vrep_s0             (syn_vrep_q),
      .sr_rep_data            (syn_rep_data_q),
      .bv_row_vec             (syn_row_vec),
      .bv_row_ded             (syn_row_ded),
      .bv_row_ev_valid_q      (syn_row_ev_valid),
      .bv_row_ev_valid_table_q(syn_row_ev_table),
      .bv_row_ev_ded_q        (syn_row_ev_ded),
      .bv_row_ev_stage_q      (syn_row_ev_stage),
      .bv_row_ev_word_q       (syn_row_ev_word),
      .bv_row_ev_syn_q        (syn_row_ev_syn),
      .bv_row_ev_value_q      (syn_row_ev_value)
  );

  // ==========================================================================
  // Resolver
  // ==========================================================================

  // The other rows are tied to zero and row 0 is enabled as a narrow row, so
  // synthesis keeps only the row 0 encoder and folds the pair and cross-row
  // merges into wires.
  localparam [SIDE_W-1:0] SYN_SIDE_ONE = 1;
  localparam [SIDE_W-1:0] SYN_SIDE = SYN_SIDE_ONE << SD_ROWMASK;

  wire pr_hit;
  wire pr_ded;

  // The row field of the position is always 0 and the sideband is constant
  /* verilator lint_off UNUSEDSIGNAL */
  wire [POS_W-1:0] pr_pos;
  wire [SIDE_W-1:0] pr_side;
  /* verilator lint_on UNUSEDSIGNAL */

  dw_pr u_pr (
      .clk        (clk),
      .rst_n      (rst_n),
      .bv_out_vec ({{((ROWS - 1) * SLOTS) {1'b0}}, syn_row_vec}),
      .bv_out_ded ({{(ROWS - 1) {1'b0}}, syn_row_ded}),
      .bv_out_side(SYN_SIDE),
      .pr_out_hit (pr_hit),
      .pr_out_pos (pr_pos),
      .pr_out_ded (pr_ded),
      .pr_out_side(pr_side)
  );

  // ==========================================================================
  // Output registers
  // ==========================================================================

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      syn_hit_q      <= 1'b0;
      syn_ded_q      <= 1'b0;
      syn_ev_valid_q <= 1'b0;
    end else begin
      syn_hit_q      <= pr_hit;
      syn_ded_q      <= pr_ded;
      syn_ev_valid_q <= syn_row_ev_valid;
    end
  end

  always @(posedge clk) begin
    syn_slot_q     <= pr_pos[SLOT_W-1:0];
    syn_ev_table_q <= syn_row_ev_table;
    syn_ev_ded_q   <= syn_row_ev_ded;
    syn_ev_stage_q <= syn_row_ev_stage;
    syn_ev_word_q  <= syn_row_ev_word;
    syn_ev_syn_q   <= syn_row_ev_syn;
    syn_ev_value_q <= syn_row_ev_value;
  end

endmodule
