// ============================================================================
// dw_bv.v: bit-vector array, token decode and error gathering
// ============================================================================

module dw_bv (
    clk,
    rst_n,
    ss_slot_row_key,
    ss_slot_tok,
    ss_slot_side,
    sr_rep_data,
    bv_init_done,
    bv_out_vec,
    bv_out_ded,
    bv_out_side,
    bv_err_valid,
    bv_err_ded,
    bv_err_table,
    bv_err_row,
    bv_err_stage,
    bv_err_word,
    bv_err_bit,
    bv_err_value,
    bv_err_syndrome
);

  `include "dw_acl_defs.vh"
  `include "dw_bv_ops.vh"

  // ==========================================================================
  // Ports
  // ==========================================================================

  input wire clk;
  input wire rst_n;

  input wire [ROWS*KEY_BITS-1:0] ss_slot_row_key;
  input wire [TOK_W-1:0] ss_slot_tok;
  input wire [SIDE_W-1:0] ss_slot_side;
  input wire [ARR_CW_W-1:0] sr_rep_data;

  output reg bv_init_done;

  output wire [ROWS*SLOTS-1:0] bv_out_vec;
  output wire [ROWS-1:0] bv_out_ded;
  output wire [SIDE_W-1:0] bv_out_side;

  output reg bv_err_valid;
  output reg bv_err_ded;
  output reg [ERR_TABLE_W-1:0] bv_err_table;
  output reg [ROW_W-1:0] bv_err_row;
  output reg [STAGE_W-1:0] bv_err_stage;
  output reg [WORD_W-1:0] bv_err_word;
  output reg [WB_BIT_W-1:0] bv_err_bit;
  output reg bv_err_value;
  output reg [ARR_CHK_W-1:0] bv_err_syndrome;

  // ==========================================================================
  // Init sequencer
  // ==========================================================================

  // Zero one word address of every stage per cycle, then wait for the last
  // zero write to pass the last stage.
  localparam integer BV_INIT_END = WORDS + BV_LATENCY;
  localparam integer BV_INIT_W = $clog2(BV_INIT_END + 1);
  localparam [BV_INIT_W-1:0] BV_INIT_LAST = BV_INIT_END[BV_INIT_W-1:0];
  localparam [BV_INIT_W-1:0] BV_INIT_WORDS = WORDS[BV_INIT_W-1:0];
  localparam [BV_INIT_W-1:0] BV_INIT_STEP = 1;

  reg [BV_INIT_W-1:0] bv_init_count_q;
  wire bv_init_write;

  assign bv_init_write = (bv_init_count_q < BV_INIT_WORDS);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bv_init_count_q <= {BV_INIT_W{1'b0}};
      bv_init_done    <= 1'b0;
    end else begin
      if (bv_init_count_q != BV_INIT_LAST) bv_init_count_q <= bv_init_count_q + BV_INIT_STEP;
      bv_init_done <= (bv_init_count_q == BV_INIT_LAST);
    end
  end

  // ==========================================================================
  // Token fields
  // ==========================================================================

  wire [TOK_KIND_W-1:0] bv_kind;
  wire bv_kind_col;
  wire bv_kind_colrv;
  wire bv_kind_valid;
  wire bv_kind_repair;
  wire bv_kind_vrepair;
  wire bv_kind_secwb;
  wire bv_kind_scrub;
  wire bv_kind_inj;
  wire [ERR_TABLE_W-1:0] bv_secwb_table;
  wire [ERR_TABLE_W-1:0] bv_inj_table;
  wire [SLOT_W-1:0] bv_col_slot;

  assign bv_kind = ss_slot_tok[TOK_KIND_W-1:0];
  assign bv_kind_col = (bv_kind == TK_COL);
  assign bv_kind_colrv = (bv_kind == TK_COLRV);
  assign bv_kind_valid = (bv_kind == TK_VALID);
  assign bv_kind_repair = (bv_kind == TK_REPAIR);
  assign bv_kind_vrepair = (bv_kind == TK_VREPAIR);
  assign bv_kind_secwb = (bv_kind == TK_SECWB);
  assign bv_kind_scrub = (bv_kind == TK_SCRUB);
  assign bv_kind_inj = (bv_kind == TK_INJ);
  assign bv_secwb_table = ss_slot_tok[TW_TABLE+:ERR_TABLE_W];
  assign bv_inj_table = ss_slot_tok[TI_TABLE+:ERR_TABLE_W];
  assign bv_col_slot = ss_slot_tok[TC_SLOT+:SLOT_W];

  // Fields every row sees alike
  reg [STAGE_W-1:0] bv_tgt;
  reg [WORD_W-1:0] bv_word;
  reg [WB_BIT_W-1:0] bv_bit0;
  reg [WB_BIT_W-1:0] bv_bit1;
  reg bv_flag;
  wire [ARR_CHK_W-1:0] bv_column;

  always @(*) begin
    bv_tgt  = {STAGE_W{1'b0}};
    bv_word = {WORD_W{1'b0}};
    bv_bit0 = {WB_BIT_W{1'b0}};
    bv_bit1 = {WB_BIT_W{1'b0}};
    bv_flag = 1'b0;
    case (bv_kind)
      TK_COL: bv_bit0[SLOT_W-1:0] = bv_col_slot;
      TK_COLRV: begin
        bv_word = ss_slot_tok[TC_WORD+:WORD_W];
        bv_bit0[SLOT_W-1:0] = bv_col_slot;
      end
      TK_REPAIR: begin
        bv_tgt  = ss_slot_tok[TR_STAGE+:STAGE_W];
        bv_word = ss_slot_tok[TR_WORD+:WORD_W];
      end
      TK_VREPAIR: bv_word[VWORD_W-1:0] = ss_slot_tok[TVR_VWORD+:VWORD_W];
      TK_SECWB: begin
        bv_tgt  = ss_slot_tok[TW_STAGE+:STAGE_W];
        bv_word = ss_slot_tok[TW_WORD+:WORD_W];
        bv_bit0 = ss_slot_tok[TW_BIT+:WB_BIT_W];
        bv_flag = ss_slot_tok[TW_VALUE];
      end
      TK_SCRUB: bv_word = ss_slot_tok[TS_WORD+:WORD_W];
      TK_INJ: begin
        bv_tgt  = ss_slot_tok[TI_STAGE+:STAGE_W];
        bv_word = ss_slot_tok[TI_WORD+:WORD_W];
        bv_bit0 = ss_slot_tok[TI_BIT0+:WB_BIT_W];
        bv_bit1 = ss_slot_tok[TI_BIT1+:WB_BIT_W];
        bv_flag = ss_slot_tok[TI_TWO];
      end
      default: ;
    endcase
    if (bv_init_write) bv_word = bv_init_count_q[WORD_W-1:0];
  end

  dw_secded_col #(
      .DATA_W(SLOTS)
  ) u_column (
      .bit_index(bv_col_slot),
      .column   (bv_column)
  );

  // ==========================================================================
  // Row entry registers
  // ==========================================================================

  reg [STAGE_W-1:0] bv_tgt_q;
  reg [WORD_W-1:0] bv_word_q;
  reg [WB_BIT_W-1:0] bv_bit0_q;
  reg [WB_BIT_W-1:0] bv_bit1_q;
  reg [ARR_CHK_W-1:0] bv_column_q;
  reg [SLOT_W-1:0] bv_vset_slot_q;
  reg [SLOT_W-1:0] bv_vclr_slot_q;
  reg [VAL_CW_W-1:0] bv_vrep_q;

  always @(posedge clk) begin
    bv_tgt_q       <= bv_tgt;
    bv_word_q      <= bv_word;
    bv_bit0_q      <= bv_bit0;
    bv_bit1_q      <= bv_bit1;
    bv_column_q    <= bv_column;
    bv_vset_slot_q <= ss_slot_tok[TV_SET_SLOT+:SLOT_W];
    bv_vclr_slot_q <= ss_slot_tok[TV_CLR_SLOT+:SLOT_W];
    bv_vrep_q      <= {ss_slot_tok[TVR_CHK+:VAL_CHK_W], ss_slot_tok[TVR_DATA+:VAL_DATA_W]};
  end

  wire [ROWS*SLOTS-1:0] bv_row_vec;
  wire [ROWS-1:0] bv_row_ded;
  wire [ROWS-1:0] bv_row_ev_valid;
  wire [ROWS-1:0] bv_row_ev_table;
  wire [ROWS-1:0] bv_row_ev_ded;
  wire [ROWS*STAGE_W-1:0] bv_row_ev_stage;
  wire [ROWS*WORD_W-1:0] bv_row_ev_word;
  wire [ROWS*ARR_CHK_W-1:0] bv_row_ev_syn;
  wire [ROWS-1:0] bv_row_ev_value;

  genvar row;
  genvar stage;
  generate
    for (row = 0; row < ROWS; row = row + 1) begin : g_row
      localparam [ROW_W-1:0] ROW_INDEX = row;
      localparam integer PAIR_NUMBER = row / 2;
      localparam [PAIR_W-1:0] PAIR_INDEX = PAIR_NUMBER[PAIR_W-1:0];
      localparam integer ODD = row % 2;

      wire bv_col_here;
      wire bv_set_here;
      wire bv_clr_here;
      reg [BV_OP_W-1:0] bv_op;
      reg [BV_OP_W-1:0] bv_vop;

      reg bv_lk_q;
      reg [BV_OP_W-1:0] bv_op_q;
      reg [BV_OP_W-1:0] bv_vop_q;
      reg bv_vset_en_q;
      reg bv_vclr_en_q;
      reg [KEY_BITS-1:0] bv_key_q;
      reg [STAGES*TC_STR_W-1:0] bv_stride_q;
      reg bv_flag_q;
      wire [STAGES*TC_STR_W-1:0] bv_stride;

      // A read-verified write carries its new bit as the lowest bit of the
      // new value, which TC_STR_NV places at bit 0
      for (stage = 0; stage < STAGES; stage = stage + 1) begin : g_stride
        localparam integer FIELD = TC_STR + (ODD * STAGES + stage) * TC_STR_W;
        localparam integer NEW_BIT = ((ODD != 0) ? TC_NEW1 : TC_NEW0) + stage;

        assign bv_stride[stage*TC_STR_W+:TC_STR_W] = bv_kind_colrv ?
            {{(TC_STR_W - 1) {1'b0}}, ss_slot_tok[NEW_BIT]} : ss_slot_tok[FIELD+:TC_STR_W];
      end

      wire bv_set_pair;
      wire bv_clr_pair;

      // Row select of each token kind
      assign bv_col_here = (ss_slot_tok[TC_PAIR+:PAIR_W] == PAIR_INDEX) & ss_slot_tok[TC_ROWEN+ODD];

      // A wide set or clear takes both rows of the named row's pair
      if (ROWS > 2) begin : g_pair_field
        assign bv_set_pair = (ss_slot_tok[TV_SET_ROW+1+:PAIR_W] == PAIR_INDEX);
        assign bv_clr_pair = (ss_slot_tok[TV_CLR_ROW+1+:PAIR_W] == PAIR_INDEX);
      end else begin : g_one_pair
        assign bv_set_pair = 1'b1;
        assign bv_clr_pair = 1'b1;
      end

      assign bv_set_here = ss_slot_tok[TV_SET_EN] &
          ((ss_slot_tok[TV_SET_ROW+:ROW_W] == ROW_INDEX) | (ss_slot_tok[TV_SET_WIDE] & bv_set_pair));
      assign bv_clr_here = ss_slot_tok[TV_CLR_EN] &
          ((ss_slot_tok[TV_CLR_ROW+:ROW_W] == ROW_INDEX) | (ss_slot_tok[TV_CLR_WIDE] & bv_clr_pair));

      always @(*) begin
        bv_op = BV_OP_NONE;
        if (bv_init_write) bv_op = BV_OP_INIT;
        else if (bv_kind_col & bv_col_here) bv_op = BV_OP_COL;
        else if (bv_kind_colrv & bv_col_here) bv_op = BV_OP_COLRV;
        else if (bv_kind_scrub) bv_op = BV_OP_SCRUB;
        else if (bv_kind_repair & (ss_slot_tok[TR_ROW+:ROW_W] == ROW_INDEX)) bv_op = BV_OP_REPAIR;
        else if (bv_kind_secwb & (bv_secwb_table == ET_ARRAY) &
                 (ss_slot_tok[TW_ROW+:ROW_W] == ROW_INDEX))
          bv_op = BV_OP_SECWB;
        else if (bv_kind_inj & (bv_inj_table == ET_ARRAY) &
                 (ss_slot_tok[TI_ROW+:ROW_W] == ROW_INDEX))
          bv_op = BV_OP_INJ;
      end

      always @(*) begin
        bv_vop = BV_VOP_NONE;
        if (bv_init_write) bv_vop = BV_VOP_NONE;
        else if (bv_kind_scrub) bv_vop = BV_VOP_SCRUB;
        else if (bv_kind_vrepair & (ss_slot_tok[TVR_ROW+:ROW_W] == ROW_INDEX))
          bv_vop = BV_VOP_REPAIR;
        else if (bv_kind_secwb & (bv_secwb_table == ET_VALID) &
                 (ss_slot_tok[TW_ROW+:ROW_W] == ROW_INDEX))
          bv_vop = BV_VOP_SECWB;
        else if (bv_kind_inj & (bv_inj_table == ET_VALID) &
                 (ss_slot_tok[TI_ROW+:ROW_W] == ROW_INDEX))
          bv_vop = BV_VOP_INJ;
      end

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          bv_lk_q      <= 1'b0;
          bv_op_q      <= BV_OP_NONE;
          bv_vop_q     <= BV_VOP_NONE;
          bv_vset_en_q <= 1'b0;
          bv_vclr_en_q <= 1'b0;
        end else begin
          bv_lk_q      <= ss_slot_side[SD_LK] & ~bv_init_write;
          bv_op_q      <= bv_op;
          bv_vop_q     <= bv_vop;
          bv_vset_en_q <= bv_kind_valid & bv_set_here & ~bv_init_write;
          bv_vclr_en_q <= bv_kind_valid & bv_clr_here & ~bv_init_write;
        end
      end

      always @(posedge clk) begin
        bv_key_q <= ss_slot_row_key[row*KEY_BITS+:KEY_BITS];
        bv_stride_q <= bv_stride;
        bv_flag_q <= bv_kind_col ? ss_slot_tok[TC_OLIVE+ODD] : bv_flag;
      end

      dw_bv_row u_row (
          .clk                    (clk),
          .rst_n                  (rst_n),
          .bv_lk_s0               (bv_lk_q),
          .bv_key_s0              (bv_key_q),
          .bv_op_s0               (bv_op_q),
          .bv_tgt_s0              (bv_tgt_q),
          .bv_word_s0             (bv_word_q),
          .bv_bit0_s0             (bv_bit0_q),
          .bv_bit1_s0             (bv_bit1_q),
          .bv_flag_s0             (bv_flag_q),
          .bv_column_s0           (bv_column_q),
          .bv_stride_s0           (bv_stride_q),
          .bv_vop_s0              (bv_vop_q),
          .bv_vset_en_s0          (bv_vset_en_q),
          .bv_vset_slot_s0        (bv_vset_slot_q),
          .bv_vclr_en_s0          (bv_vclr_en_q),
          .bv_vclr_slot_s0        (bv_vclr_slot_q),
          .bv_vrep_s0             (bv_vrep_q),
          .sr_rep_data            (sr_rep_data),
          .bv_row_vec             (bv_row_vec[row*SLOTS+:SLOTS]),
          .bv_row_ded             (bv_row_ded[row]),
          .bv_row_ev_valid_q      (bv_row_ev_valid[row]),
          .bv_row_ev_valid_table_q(bv_row_ev_table[row]),
          .bv_row_ev_ded_q        (bv_row_ev_ded[row]),
          .bv_row_ev_stage_q      (bv_row_ev_stage[row*STAGE_W+:STAGE_W]),
          .bv_row_ev_word_q       (bv_row_ev_word[row*WORD_W+:WORD_W]),
          .bv_row_ev_syn_q        (bv_row_ev_syn[row*ARR_CHK_W+:ARR_CHK_W]),
          .bv_row_ev_value_q      (bv_row_ev_value[row])
      );
    end
  endgenerate

  assign bv_out_vec = bv_row_vec;
  assign bv_out_ded = bv_row_ded;

  // ==========================================================================
  // Sideband delay
  // ==========================================================================

  reg [SIDE_W-1:0] bv_side_q[0:BV_LATENCY-1];
  integer delay;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (delay = 0; delay < BV_LATENCY; delay = delay + 1) bv_side_q[delay] <= {SIDE_W{1'b0}};
    end else begin
      bv_side_q[0] <= ss_slot_side;
      for (delay = 1; delay < BV_LATENCY; delay = delay + 1) bv_side_q[delay] <= bv_side_q[delay-1];
    end
  end

  assign bv_out_side = bv_side_q[BV_LATENCY-1];

  // ==========================================================================
  // Error events, rows taken in round-robin order
  // ==========================================================================

  localparam integer BV_REC_W = 1 + 1 + STAGE_W + WORD_W + ARR_CHK_W + 1;
  localparam [ROWS-1:0] BV_ROW_ONE = 1;
  localparam integer BV_HAMMING_W = ARR_CHK_W - 1;
  localparam integer BV_VHAMMING_W = VAL_CHK_W - 1;
  localparam [BV_HAMMING_W-1:0] BV_HAMMING_ONE = 1;

  wire [ROWS-1:0] bv_first;
  wire [ROWS*BV_REC_W-1:0] bv_rec;
  wire [BV_REC_W-1:0] bv_pick;
  wire [ROW_W-1:0] bv_pick_row;

  reg [ROWS-1:0] bv_after_q;
  wire [ROWS-1:0] bv_cand_after;
  wire [ROWS-1:0] bv_first_after;
  wire [ROWS-1:0] bv_first_any;

  assign bv_cand_after = bv_row_ev_valid & bv_after_q;
  assign bv_first_after = bv_cand_after & (~bv_cand_after + BV_ROW_ONE);
  assign bv_first_any = bv_row_ev_valid & (~bv_row_ev_valid + BV_ROW_ONE);
  assign bv_first = (|bv_cand_after) ? bv_first_after : bv_first_any;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) bv_after_q <= {ROWS{1'b1}};
    else if (|bv_row_ev_valid) bv_after_q <= ~(bv_first | (bv_first - BV_ROW_ONE));
  end

  genvar field;
  genvar bit_index;
  generate
    for (row = 0; row < ROWS; row = row + 1) begin : g_rec
      assign bv_rec[row*BV_REC_W+:BV_REC_W] = {
        bv_row_ev_table[row],
        bv_row_ev_ded[row],
        bv_row_ev_stage[row*STAGE_W+:STAGE_W],
        bv_row_ev_word[row*WORD_W+:WORD_W],
        bv_row_ev_syn[row*ARR_CHK_W+:ARR_CHK_W],
        bv_row_ev_value[row]
      };
    end

    for (field = 0; field < BV_REC_W; field = field + 1) begin : g_pick
      wire [ROWS-1:0] bv_column_bits;
      for (row = 0; row < ROWS; row = row + 1) begin : g_bit
        assign bv_column_bits[row] = bv_rec[row*BV_REC_W+field];
      end
      assign bv_pick[field] = |(bv_column_bits & bv_first);
    end

    for (bit_index = 0; bit_index < ROW_W; bit_index = bit_index + 1) begin : g_row_code
      wire [ROWS-1:0] bv_row_bits;
      for (row = 0; row < ROWS; row = row + 1) begin : g_bit
        localparam [ROW_W-1:0] ROW_INDEX = row;
        assign bv_row_bits[row] = ROW_INDEX[bit_index];
      end
      assign bv_pick_row[bit_index] = |(bv_row_bits & bv_first);
    end
  endgenerate

  // Code word bit of a corrected error: data bits first, then the Hamming
  // check bits, then the overall parity bit
  function automatic [WB_BIT_W-1:0] code_bit;
    input [BV_HAMMING_W-1:0] hamming;
    input integer data_w;
    input integer hamming_w;
    integer index;
    integer msb;
    integer position;
    begin
      msb = 0;
      for (index = 0; index < BV_HAMMING_W; index = index + 1) if (hamming[index]) msb = index;
      position = 0;
      position[BV_HAMMING_W-1:0] = hamming;
      if (hamming == {BV_HAMMING_W{1'b0}}) position = data_w + hamming_w;
      else if ((hamming & (hamming - BV_HAMMING_ONE)) == {BV_HAMMING_W{1'b0}})
        position = data_w + msb;
      else position = position - 2 - msb;
      code_bit = position[WB_BIT_W-1:0];
    end
  endfunction

  wire bv_pick_table;
  wire bv_pick_ded;
  wire [STAGE_W-1:0] bv_pick_stage;
  wire [WORD_W-1:0] bv_pick_word;
  wire [ARR_CHK_W-1:0] bv_pick_syn;
  wire bv_pick_value;
  wire [BV_HAMMING_W-1:0] bv_pick_vhamming;

  assign {bv_pick_table, bv_pick_ded, bv_pick_stage, bv_pick_word, bv_pick_syn, bv_pick_value} =
      bv_pick;

  generate
    if (BV_HAMMING_W > BV_VHAMMING_W) begin : g_vhamming_pad
      assign bv_pick_vhamming = {
        {(BV_HAMMING_W - BV_VHAMMING_W) {1'b0}}, bv_pick_syn[BV_VHAMMING_W-1:0]
      };
    end else begin : g_vhamming_same
      assign bv_pick_vhamming = bv_pick_syn[BV_VHAMMING_W-1:0];
    end
  endgenerate

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) bv_err_valid <= 1'b0;
    else bv_err_valid <= |bv_row_ev_valid;
  end

  always @(posedge clk) begin
    bv_err_ded      <= bv_pick_ded;
    bv_err_table    <= bv_pick_table ? ET_VALID : ET_ARRAY;
    bv_err_row      <= bv_pick_row;
    bv_err_stage    <= bv_pick_stage;
    bv_err_word     <= bv_pick_word;
    bv_err_value    <= bv_pick_value & ~bv_pick_ded;
    bv_err_syndrome <= bv_pick_syn;
    if (bv_pick_ded) bv_err_bit <= {WB_BIT_W{1'b0}};
    else if (bv_pick_table) bv_err_bit <= code_bit(bv_pick_vhamming, VAL_DATA_W, BV_VHAMMING_W);
    else bv_err_bit <= code_bit(bv_pick_syn[BV_HAMMING_W-1:0], SLOTS, BV_HAMMING_W);
  end

endmodule
