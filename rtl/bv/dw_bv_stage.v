// ============================================================================
// dw_bv_stage.v: one stride stage of an array row
// ============================================================================

module dw_bv_stage (
    clk,
    rst_n,
    bv_stage_index,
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
    bv_rep_data,
    bv_vec_s1,
    bv_ded_s1,
    bv_lk_s1,
    bv_op_s1,
    bv_tgt_s1,
    bv_word_s1,
    bv_bit0_s1,
    bv_bit1_s1,
    bv_flag_s1,
    bv_column_s1,
    bv_vec_s2,
    bv_ded_s2,
    bv_ev_valid_s2,
    bv_ev_ded_s2,
    bv_ev_word_s2,
    bv_ev_syn_s2,
    bv_ev_value_s2
);

  `include "dw_acl_defs.vh"
  `include "dw_bv_ops.vh"

  // ==========================================================================
  // Ports
  // ==========================================================================

  input wire clk;
  input wire rst_n;
  input wire [STAGE_W-1:0] bv_stage_index;

  // slot at the read address
  input wire bv_lk_s0;
  input wire [WORD_W-1:0] bv_key_s0;
  input wire [BV_OP_W-1:0] bv_op_s0;
  input wire [STAGE_W-1:0] bv_tgt_s0;
  input wire [WORD_W-1:0] bv_word_s0;
  input wire [WB_BIT_W-1:0] bv_bit0_s0;
  input wire [WB_BIT_W-1:0] bv_bit1_s0;
  input wire bv_flag_s0;
  input wire [ARR_CHK_W-1:0] bv_column_s0;
  input wire [TC_STR_W-1:0] bv_stride_s0;
  input wire [ARR_CW_W-1:0] bv_rep_data;

  // slot at the read data
  input wire [SLOTS-1:0] bv_vec_s1;
  input wire bv_ded_s1;
  output reg bv_lk_s1;
  output reg [BV_OP_W-1:0] bv_op_s1;
  output reg [STAGE_W-1:0] bv_tgt_s1;
  output reg [WORD_W-1:0] bv_word_s1;
  output reg [WB_BIT_W-1:0] bv_bit0_s1;
  output reg [WB_BIT_W-1:0] bv_bit1_s1;
  output reg bv_flag_s1;
  output reg [ARR_CHK_W-1:0] bv_column_s1;

  // slot leaving the stage
  output reg [SLOTS-1:0] bv_vec_s2;
  output reg bv_ded_s2;
  output reg bv_ev_valid_s2;
  output reg bv_ev_ded_s2;
  output reg [WORD_W-1:0] bv_ev_word_s2;
  output reg [ARR_CHK_W-1:0] bv_ev_syn_s2;
  output reg bv_ev_value_s2;

  localparam integer BV_HAMMING_W = ARR_CHK_W - 1;
  localparam [WB_BIT_W-1:0] BV_FIRST_CHECK_BIT = SLOTS[WB_BIT_W-1:0];

  reg bv_new_s1;
  reg [WORD_W-1:0] bv_addr_s1;
  reg [ARR_CHK_W-1:0] bv_check_rd_s1;

  wire [SLOTS-1:0] bv_read_s1;
  wire [SLOTS-1:0] bv_fixed_s1;
  wire [ARR_CHK_W-1:0] bv_syndrome_s1;
  wire bv_sec_s1;
  wire bv_ded_err_s1;

  // ==========================================================================
  // Operation decode, read address
  // ==========================================================================

  wire bv_tgt_hit_s0;
  wire bv_col_op_s0;
  wire bv_colrv_op_s0;
  wire bv_rep_op_s0;
  wire bv_secwb_op_s0;
  wire bv_inj_op_s0;
  wire bv_init_op_s0;
  wire bv_rd_en_s0;
  wire [WORD_W-1:0] bv_rd_addr_s0;

  assign bv_tgt_hit_s0 = (bv_tgt_s0 == bv_stage_index);
  assign bv_col_op_s0 = (bv_op_s0 == BV_OP_COL);
  assign bv_colrv_op_s0 = (bv_op_s0 == BV_OP_COLRV);
  assign bv_rep_op_s0 = (bv_op_s0 == BV_OP_REPAIR) & bv_tgt_hit_s0;
  assign bv_secwb_op_s0 = (bv_op_s0 == BV_OP_SECWB) & bv_tgt_hit_s0;
  assign bv_inj_op_s0 = (bv_op_s0 == BV_OP_INJ) & bv_tgt_hit_s0;
  assign bv_init_op_s0 = (bv_op_s0 == BV_OP_INIT);

  // Token reads use the port only in an empty slot
  assign bv_rd_en_s0 = bv_lk_s0 | bv_colrv_op_s0 | (bv_op_s0 == BV_OP_SCRUB);
  assign bv_rd_addr_s0 = bv_lk_s0 ? bv_key_s0 : bv_word_s0;

  // ==========================================================================
  // Column expansion
  // ==========================================================================

  // Word w holds a 1 where the stride matches nibble w. The old bits are zero
  // for a slot whose record was empty (old-live low).
  wire [STRIDE-1:0] bv_new_value_s0;
  wire [STRIDE-1:0] bv_new_mask_s0;
  wire [STRIDE-1:0] bv_old_value_s0;
  wire [STRIDE-1:0] bv_old_mask_s0;
  wire [ WORDS-1:0] bv_col_new_s0;
  wire [ WORDS-1:0] bv_col_flip_s0;

  assign bv_new_value_s0 = bv_stride_s0[TC_STR_NV+:STRIDE];
  assign bv_new_mask_s0  = bv_stride_s0[TC_STR_NM+:STRIDE];
  assign bv_old_value_s0 = bv_stride_s0[TC_STR_OV+:STRIDE];
  assign bv_old_mask_s0  = bv_stride_s0[TC_STR_OM+:STRIDE];

  genvar word;
  generate
    for (word = 0; word < WORDS; word = word + 1) begin : g_expand
      localparam [STRIDE-1:0] NIBBLE = word;
      wire bv_old_bit;

      assign bv_col_new_s0[word] = ~|((NIBBLE ^ bv_new_value_s0) & bv_new_mask_s0);
      assign bv_old_bit = bv_flag_s0 & ~|((NIBBLE ^ bv_old_value_s0) & bv_old_mask_s0);
      assign bv_col_flip_s0[word] = bv_col_new_s0[word] ^ bv_old_bit;
    end
  endgenerate

  // ==========================================================================
  // Word port
  // ==========================================================================

  // Single-bit writes and injection flips are expanded from predecoded slot
  // index halves, as in the storage column select
  localparam integer BV_LOW_W = (SLOT_W + 1) / 2;
  localparam integer BV_HIGH_W = SLOT_W - BV_LOW_W;
  localparam integer BV_LOW_N = 1 << BV_LOW_W;
  localparam integer BV_HIGH_N = 1 << BV_HIGH_W;
  localparam [BV_LOW_N-1:0] BV_LOW_ONE = 1;
  localparam [BV_HIGH_N-1:0] BV_HIGH_ONE = 1;

  wire bv_data0_s0;
  wire bv_data1_s0;
  wire bv_bit_wr_s0;
  wire bv_bit_value_s0;
  wire bv_word_en_s0;
  wire [BV_LOW_N-1:0] bv_low0_hot;
  wire [BV_HIGH_N-1:0] bv_high0_hot;
  wire [BV_LOW_N-1:0] bv_low1_hot;
  wire [BV_HIGH_N-1:0] bv_high1_hot;
  wire [SLOTS-1:0] bv_hot0_s0;
  wire [SLOTS-1:0] bv_hot1_s0;
  wire [SLOTS-1:0] bv_word_mask_s0;
  wire [SLOTS-1:0] bv_word_data_s0;
  wire [SLOTS-1:0] bv_word_flip_s0;

  assign bv_data0_s0  = (bv_bit0_s0 < BV_FIRST_CHECK_BIT);
  assign bv_data1_s0  = (bv_bit1_s0 < BV_FIRST_CHECK_BIT) & bv_flag_s0;

  assign bv_low0_hot  = BV_LOW_ONE << bv_bit0_s0[BV_LOW_W-1:0];
  assign bv_high0_hot = {BV_HIGH_N{bv_data0_s0}} & (BV_HIGH_ONE << bv_bit0_s0[SLOT_W-1:BV_LOW_W]);
  assign bv_low1_hot  = BV_LOW_ONE << bv_bit1_s0[BV_LOW_W-1:0];
  assign bv_high1_hot = {BV_HIGH_N{bv_data1_s0}} & (BV_HIGH_ONE << bv_bit1_s0[SLOT_W-1:BV_LOW_W]);

  // Slot s sits on low line s % BV_LOW_N and high line s / BV_LOW_N
  genvar high;
  generate
    for (high = 0; high < BV_HIGH_N; high = high + 1) begin : g_hot
      assign bv_hot0_s0[high*BV_LOW_N+:BV_LOW_N] = bv_low0_hot & {BV_LOW_N{bv_high0_hot[high]}};
      assign bv_hot1_s0[high*BV_LOW_N+:BV_LOW_N] = bv_low1_hot & {BV_LOW_N{bv_high1_hot[high]}};
    end
  endgenerate

  // A write-back of a data bit takes the token value, a read-verified write
  // its new bit. Two equal injection bits cancel.
  assign bv_bit_wr_s0 = bv_colrv_op_s0 | bv_secwb_op_s0;
  assign bv_bit_value_s0 = bv_colrv_op_s0 ? bv_stride_s0[TC_STR_NV] : bv_flag_s0;
  assign bv_word_en_s0 = bv_bit_wr_s0 | bv_inj_op_s0 | bv_rep_op_s0 | bv_init_op_s0;

  assign bv_word_mask_s0 = {SLOTS{bv_rep_op_s0 | bv_init_op_s0}} |
      ({SLOTS{bv_bit_wr_s0}} & bv_hot0_s0);
  assign bv_word_data_s0 = ({SLOTS{bv_rep_op_s0}} & bv_rep_data[SLOTS-1:0]) |
      {SLOTS{bv_bit_wr_s0 & bv_bit_value_s0}};
  assign bv_word_flip_s0 = {SLOTS{bv_inj_op_s0}} & (bv_hot0_s0 ^ bv_hot1_s0);

  // ==========================================================================
  // Stage words
  // ==========================================================================

  // Every write lands at the end of its slot's cycle, after that slot's own
  // read, so a lookup beside a write of its word sees the old word.
  dw_ram_col #(
      .DEPTH(WORDS),
      .WIDTH(SLOTS)
  ) u_ram (
      .clk      (clk),
      .rd_en    (bv_rd_en_s0),
      .rd_addr  (bv_rd_addr_s0),
      .rd_data  (bv_read_s1),
      .col_en   (bv_col_op_s0),
      .col_index(bv_bit0_s0[SLOT_W-1:0]),
      .col_bits (bv_col_new_s0),
      .word_en  (bv_word_en_s0),
      .word_addr(bv_word_s0),
      .word_mask(bv_word_mask_s0),
      .word_data(bv_word_data_s0),
      .word_flip(bv_word_flip_s0)
  );

  // ==========================================================================
  // Check bits
  // ==========================================================================

  // A read-verified column write knows its check-bit change only once its
  // read is decoded. The change is applied one cycle late and forwarded to
  // the check-bit read of the next slot, so that slot still sees every
  // earlier token.
  wire bv_colrv_op_s1;
  wire bv_old_bit_s1;
  wire bv_pend_en_s1;
  wire [ARR_CHK_W-1:0] bv_check_hot0_s0;
  wire [ARR_CHK_W-1:0] bv_check_hot1_s0;
  wire [ARR_CHK_W-1:0] bv_inj_check_s0;
  wire [WORDS*ARR_CHK_W-1:0] bv_check_base;

  assign bv_colrv_op_s1 = (bv_op_s1 == BV_OP_COLRV);
  assign bv_old_bit_s1  = bv_fixed_s1[bv_bit0_s1[SLOT_W-1:0]];
  assign bv_pend_en_s1  = bv_colrv_op_s1 & (bv_new_s1 ^ bv_old_bit_s1);

  genvar check_bit;
  generate
    for (check_bit = 0; check_bit < ARR_CHK_W; check_bit = check_bit + 1) begin : g_inj_check
      localparam integer CODE_INDEX = SLOTS + check_bit;
      localparam [WB_BIT_W-1:0] CODE_BIT = CODE_INDEX[WB_BIT_W-1:0];
      assign bv_check_hot0_s0[check_bit] = (bv_bit0_s0 == CODE_BIT);
      assign bv_check_hot1_s0[check_bit] = (bv_bit1_s0 == CODE_BIT);
    end
  endgenerate

  assign bv_inj_check_s0 = bv_check_hot0_s0 ^ ({ARR_CHK_W{bv_flag_s0}} & bv_check_hot1_s0);

  generate
    for (word = 0; word < WORDS; word = word + 1) begin : g_check
      localparam [WORD_W-1:0] WORD_INDEX = word;

      reg [ARR_CHK_W-1:0] bv_check_q;
      wire [ARR_CHK_W-1:0] bv_base;
      wire bv_hit_s0;
      reg [ARR_CHK_W-1:0] bv_check_next;

      assign bv_base = bv_check_q ^
          ({ARR_CHK_W{bv_pend_en_s1 & (bv_word_s1 == WORD_INDEX)}} & bv_column_s1);
      assign bv_hit_s0 = (bv_word_s0 == WORD_INDEX);
      assign bv_check_base[word*ARR_CHK_W+:ARR_CHK_W] = bv_base;

      always @(*) begin
        bv_check_next = bv_base;
        if (bv_col_op_s0) begin
          if (bv_col_flip_s0[word]) bv_check_next = bv_base ^ bv_column_s0;
        end else if (bv_hit_s0) begin
          if (bv_init_op_s0) bv_check_next = {ARR_CHK_W{1'b0}};
          else if (bv_rep_op_s0) bv_check_next = bv_rep_data[ARR_CW_W-1:SLOTS];
          else if (bv_inj_op_s0) bv_check_next = bv_base ^ bv_inj_check_s0;
          else if (bv_secwb_op_s0)
            bv_check_next = (bv_base & ~bv_check_hot0_s0) |
                ({ARR_CHK_W{bv_flag_s0}} & bv_check_hot0_s0);
        end
      end

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) bv_check_q <= {ARR_CHK_W{1'b0}};
        else bv_check_q <= bv_check_next;
      end
    end
  endgenerate

  // ==========================================================================
  // Slot registers
  // ==========================================================================

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bv_lk_s1 <= 1'b0;
      bv_op_s1 <= BV_OP_NONE;
    end else begin
      bv_lk_s1 <= bv_lk_s0;
      bv_op_s1 <= bv_op_s0;
    end
  end

  always @(posedge clk) begin
    bv_tgt_s1 <= bv_tgt_s0;
    bv_word_s1 <= bv_word_s0;
    bv_bit0_s1 <= bv_bit0_s0;
    bv_bit1_s1 <= bv_bit1_s0;
    bv_flag_s1 <= bv_flag_s0;
    bv_column_s1 <= bv_column_s0;
    bv_new_s1 <= bv_stride_s0[TC_STR_NV];
    bv_addr_s1 <= bv_rd_addr_s0;
    if (bv_rd_en_s0) bv_check_rd_s1 <= bv_check_base[bv_rd_addr_s0*ARR_CHK_W+:ARR_CHK_W];
  end

  // ==========================================================================
  // Correction and vector
  // ==========================================================================

  dw_secded_dec #(
      .DATA_W(SLOTS)
  ) u_dec (
      .data_in     (bv_read_s1),
      .check_in    (bv_check_rd_s1),
      .data_out    (bv_fixed_s1),
      .syndrome    (bv_syndrome_s1),
      .single_error(bv_sec_s1),
      .double_error(bv_ded_err_s1)
  );

  always @(posedge clk) begin
    bv_vec_s2 <= bv_vec_s1 & bv_fixed_s1;
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) bv_ded_s2 <= 1'b0;
    else bv_ded_s2 <= bv_ded_s1 | (bv_lk_s1 & bv_ded_err_s1);
  end

  // ==========================================================================
  // Error event
  // ==========================================================================

  // Corrected check bit, found from the syndrome
  wire [ARR_CHK_W-1:0] bv_check_fix_s1;
  wire bv_report_s1;
  wire bv_value_s1;

  genvar check;
  generate
    for (check = 0; check < BV_HAMMING_W; check = check + 1) begin : g_check_fix
      localparam [BV_HAMMING_W-1:0] POWER = 1 << check;
      assign bv_check_fix_s1[check] = bv_sec_s1 & (bv_syndrome_s1[BV_HAMMING_W-1:0] == POWER);
    end
  endgenerate

  assign bv_check_fix_s1[BV_HAMMING_W] = bv_sec_s1 &
      (bv_syndrome_s1[BV_HAMMING_W-1:0] == {BV_HAMMING_W{1'b0}});

  assign bv_report_s1 = bv_lk_s1 | (bv_op_s1 == BV_OP_SCRUB) | bv_colrv_op_s1;
  assign bv_value_s1 = (|(bv_fixed_s1 & ~bv_read_s1)) | (|(bv_check_fix_s1 & ~bv_check_rd_s1));

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) bv_ev_valid_s2 <= 1'b0;
    else bv_ev_valid_s2 <= bv_report_s1 & (bv_sec_s1 | bv_ded_err_s1);
  end

  always @(posedge clk) begin
    bv_ev_ded_s2   <= bv_ded_err_s1;
    bv_ev_word_s2  <= bv_addr_s1;
    bv_ev_syn_s2   <= bv_syndrome_s1;
    bv_ev_value_s2 <= bv_value_s1;
  end

endmodule
