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
    bv_new_s0,
    bv_flip_s0,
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
  input wire bv_new_s0;
  input wire bv_flip_s0;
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

  localparam [ARR_CW_W-1:0] BV_CW_ONE = 1;
  localparam integer BV_HAMMING_W = ARR_CHK_W - 1;

  reg bv_new_s1;
  reg [WORD_W-1:0] bv_addr_s1;
  reg [ARR_CHK_W-1:0] bv_check_rd_s1;

  wire [SLOTS-1:0] bv_raw_s1;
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
  wire [ARR_CW_W-1:0] bv_bit0_hot_s0;

  assign bv_tgt_hit_s0 = (bv_tgt_s0 == bv_stage_index);
  assign bv_col_op_s0 = (bv_op_s0 == BV_OP_COL);
  assign bv_colrv_op_s0 = (bv_op_s0 == BV_OP_COLRV);
  assign bv_rep_op_s0 = (bv_op_s0 == BV_OP_REPAIR) & bv_tgt_hit_s0;
  assign bv_secwb_op_s0 = (bv_op_s0 == BV_OP_SECWB) & bv_tgt_hit_s0;
  assign bv_inj_op_s0 = (bv_op_s0 == BV_OP_INJ) & bv_tgt_hit_s0;
  assign bv_init_op_s0 = (bv_op_s0 == BV_OP_INIT);
  assign bv_bit0_hot_s0 = BV_CW_ONE << bv_bit0_s0;

  // Token reads use the port only in an empty slot
  assign bv_rd_en_s0 = bv_lk_s0 | bv_colrv_op_s0 | bv_inj_op_s0 | (bv_op_s0 == BV_OP_SCRUB);
  assign bv_rd_addr_s0 = bv_lk_s0 ? bv_key_s0 : bv_word_s0;

  // ==========================================================================
  // Write port
  // ==========================================================================

  wire bv_wr_bit_s0;
  wire bv_wr_word_s0;
  wire bv_bit_value_s0;
  wire bv_port_busy_s0;
  wire [SLOT_W-1:0] bv_wr_slot_s0;

  assign bv_wr_bit_s0 = bv_col_op_s0 | bv_colrv_op_s0 |
      (bv_secwb_op_s0 & (|bv_bit0_hot_s0[SLOTS-1:0]));
  assign bv_wr_word_s0 = bv_rep_op_s0 | bv_init_op_s0;
  assign bv_bit_value_s0 = (bv_col_op_s0 | bv_colrv_op_s0) ? bv_new_s0 : bv_flag_s0;
  assign bv_port_busy_s0 = bv_wr_bit_s0 | bv_wr_word_s0;
  assign bv_wr_slot_s0 = bv_bit0_s0[SLOT_W-1:0];

  // Injection flips, two equal bits cancelling
  localparam [WB_BIT_W-1:0] BV_FIRST_CHECK_BIT = SLOTS[WB_BIT_W-1:0];

  wire bv_inj_op_s1;
  wire [ARR_CHK_W-1:0] bv_inj_check_s1;
  wire bv_inj_en0_s1;
  wire bv_inj_en1_s1;
  wire bv_inj_data_s1;
  wire [SLOT_W-1:0] bv_inj_slot0_s1;
  wire [SLOT_W-1:0] bv_inj_slot1_s1;
  wire bv_inj_value0_s1;
  wire bv_inj_value1_s1;

  assign bv_inj_op_s1 = (bv_op_s1 == BV_OP_INJ) & (bv_tgt_s1 == bv_stage_index);
  genvar check_bit;
  generate
    for (check_bit = 0; check_bit < ARR_CHK_W; check_bit = check_bit + 1) begin : g_inj_check
      localparam integer CODE_INDEX = SLOTS + check_bit;
      localparam [WB_BIT_W-1:0] CODE_BIT = CODE_INDEX[WB_BIT_W-1:0];
      assign bv_inj_check_s1[check_bit] = (bv_bit0_s1 == CODE_BIT) ^
          (bv_flag_s1 & (bv_bit1_s1 == CODE_BIT));
    end
  endgenerate
  assign bv_inj_en0_s1 = bv_inj_op_s1 & (bv_bit0_s1 < BV_FIRST_CHECK_BIT) &
      ~(bv_flag_s1 & (bv_bit1_s1 == bv_bit0_s1));
  assign bv_inj_en1_s1 = bv_inj_op_s1 & bv_flag_s1 & (bv_bit1_s1 < BV_FIRST_CHECK_BIT) &
      (bv_bit1_s1 != bv_bit0_s1);
  assign bv_inj_data_s1 = bv_inj_en0_s1 | bv_inj_en1_s1;
  assign bv_inj_slot0_s1 = bv_bit0_s1[SLOT_W-1:0];
  assign bv_inj_slot1_s1 = bv_bit1_s1[SLOT_W-1:0];
  assign bv_inj_value0_s1 = ~bv_read_s1[bv_inj_slot0_s1];
  assign bv_inj_value1_s1 = ~bv_read_s1[bv_inj_slot1_s1];

  // Deferred injection. An injection writes its data flips one cycle after
  // its read. When a write of a later slot holds the port in that cycle, the
  // flips wait here for the first free cycle, and reads of the word take
  // them from here. A later write of a flipped bit or of the whole word
  // replaces them, as slot order requires.
  reg bv_def_valid_q;
  reg [WORD_W-1:0] bv_def_word_q;
  reg [SLOT_W-1:0] bv_def_slot0_q;
  reg bv_def_en0_q;
  reg bv_def_value0_q;
  reg [SLOT_W-1:0] bv_def_slot1_q;
  reg bv_def_en1_q;
  reg bv_def_value1_q;

  wire bv_def_go;
  wire bv_inj_go;
  wire bv_inj_defer;
  wire bv_def_keep;
  wire bv_def_src_inj;
  wire [WORD_W-1:0] bv_def_word_in;
  wire [SLOT_W-1:0] bv_def_slot0_in;
  wire bv_def_en0_in;
  wire bv_def_value0_in;
  wire [SLOT_W-1:0] bv_def_slot1_in;
  wire bv_def_en1_in;
  wire bv_def_value1_in;
  wire bv_later_word;
  wire bv_def_en0_next;
  wire bv_def_en1_next;

  // Port order: this slot's write, then the deferred flips, then the
  // injection of the slot before
  assign bv_def_go = bv_def_valid_q & ~bv_port_busy_s0;
  assign bv_inj_go = bv_inj_data_s1 & ~bv_port_busy_s0 & ~bv_def_valid_q;
  assign bv_inj_defer = bv_inj_data_s1 & ~bv_inj_go & (~bv_def_valid_q | bv_def_go);
  assign bv_def_keep = bv_def_valid_q & ~bv_def_go;

  assign bv_def_src_inj = bv_inj_defer;
  assign bv_def_word_in = bv_def_src_inj ? bv_word_s1 : bv_def_word_q;
  assign bv_def_slot0_in = bv_def_src_inj ? bv_inj_slot0_s1 : bv_def_slot0_q;
  assign bv_def_en0_in = bv_def_src_inj ? bv_inj_en0_s1 : bv_def_en0_q;
  assign bv_def_value0_in = bv_def_src_inj ? bv_inj_value0_s1 : bv_def_value0_q;
  assign bv_def_slot1_in = bv_def_src_inj ? bv_inj_slot1_s1 : bv_def_slot1_q;
  assign bv_def_en1_in = bv_def_src_inj ? bv_inj_en1_s1 : bv_def_en1_q;
  assign bv_def_value1_in = bv_def_src_inj ? bv_inj_value1_s1 : bv_def_value1_q;

  assign bv_later_word = bv_word_s0 == bv_def_word_in;
  assign bv_def_en0_next = bv_def_en0_in & ~(bv_later_word &
      (bv_wr_word_s0 | (bv_wr_bit_s0 & (bv_wr_slot_s0 == bv_def_slot0_in))));
  assign bv_def_en1_next = bv_def_en1_in & ~(bv_later_word &
      (bv_wr_word_s0 | (bv_wr_bit_s0 & (bv_wr_slot_s0 == bv_def_slot1_in))));

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) bv_def_valid_q <= 1'b0;
    else bv_def_valid_q <= (bv_def_src_inj | bv_def_keep) & (bv_def_en0_next | bv_def_en1_next);
  end

  always @(posedge clk) begin
    bv_def_word_q   <= bv_def_word_in;
    bv_def_slot0_q  <= bv_def_slot0_in;
    bv_def_en0_q    <= bv_def_en0_next;
    bv_def_value0_q <= bv_def_value0_in;
    bv_def_slot1_q  <= bv_def_slot1_in;
    bv_def_en1_q    <= bv_def_en1_next;
    bv_def_value1_q <= bv_def_value1_in;
  end

  // Write mux
  wire bv_wr_en;
  wire [WORD_W-1:0] bv_wr_addr;
  wire [SLOT_W-1:0] bv_wr_index0;
  wire bv_wr_en0;
  wire bv_wr_value0;
  wire [SLOT_W-1:0] bv_wr_index1;
  wire bv_wr_en1;
  wire bv_wr_value1;

  assign bv_wr_en = bv_port_busy_s0 | bv_def_go | bv_inj_go;
  assign bv_wr_addr = bv_def_go ? bv_def_word_q : (bv_inj_go ? bv_word_s1 : bv_word_s0);
  assign bv_wr_index0 = bv_def_go ? bv_def_slot0_q : (bv_inj_go ? bv_inj_slot0_s1 : bv_wr_slot_s0);
  assign bv_wr_en0 = bv_def_go ? bv_def_en0_q : (bv_inj_go ? bv_inj_en0_s1 : bv_wr_bit_s0);
  assign bv_wr_value0 = bv_def_go ? bv_def_value0_q :
      (bv_inj_go ? bv_inj_value0_s1 : bv_bit_value_s0);
  assign bv_wr_index1 = bv_def_go ? bv_def_slot1_q : bv_inj_slot1_s1;
  assign bv_wr_en1 = bv_def_go ? bv_def_en1_q : (bv_inj_go & bv_inj_en1_s1);
  assign bv_wr_value1 = bv_def_go ? bv_def_value1_q : bv_inj_value1_s1;

  // Flips a read of this slot must see: those of the injection in the slot
  // before, which are not yet in the macro, or else the deferred ones
  reg bv_patch_en0_s1;
  reg [SLOT_W-1:0] bv_patch_slot0_s1;
  reg bv_patch_value0_s1;
  reg bv_patch_en1_s1;
  reg [SLOT_W-1:0] bv_patch_slot1_s1;
  reg bv_patch_value1_s1;

  wire bv_patch_inj_s0;
  wire bv_patch_def_s0;

  assign bv_patch_inj_s0 = bv_inj_data_s1 & (bv_word_s1 == bv_rd_addr_s0);
  assign bv_patch_def_s0 = bv_def_valid_q & (bv_def_word_q == bv_rd_addr_s0);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bv_patch_en0_s1 <= 1'b0;
      bv_patch_en1_s1 <= 1'b0;
    end else if (bv_rd_en_s0) begin
      bv_patch_en0_s1 <= bv_patch_inj_s0 ? bv_inj_en0_s1 : (bv_patch_def_s0 & bv_def_en0_q);
      bv_patch_en1_s1 <= bv_patch_inj_s0 ? bv_inj_en1_s1 : (bv_patch_def_s0 & bv_def_en1_q);
    end
  end

  always @(posedge clk) begin
    if (bv_rd_en_s0) begin
      bv_patch_slot0_s1  <= bv_patch_inj_s0 ? bv_inj_slot0_s1 : bv_def_slot0_q;
      bv_patch_value0_s1 <= bv_patch_inj_s0 ? bv_inj_value0_s1 : bv_def_value0_q;
      bv_patch_slot1_s1  <= bv_patch_inj_s0 ? bv_inj_slot1_s1 : bv_def_slot1_q;
      bv_patch_value1_s1 <= bv_patch_inj_s0 ? bv_inj_value1_s1 : bv_def_value1_q;
    end
  end

  // Compact write registers. A whole-word write takes the repair word, which
  // the sender still holds, or zero.
  reg bv_wr_en_q;
  reg [WORD_W-1:0] bv_wr_addr_q;
  reg bv_wr_all_q;
  reg bv_wr_rep_q;
  reg [SLOT_W-1:0] bv_wr_index0_q;
  reg bv_wr_en0_q;
  reg bv_wr_value0_q;
  reg [SLOT_W-1:0] bv_wr_index1_q;
  reg bv_wr_en1_q;
  reg bv_wr_value1_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) bv_wr_en_q <= 1'b0;
    else bv_wr_en_q <= bv_wr_en;
  end

  always @(posedge clk) begin
    bv_wr_addr_q   <= bv_wr_addr;
    bv_wr_all_q    <= bv_wr_word_s0;
    bv_wr_rep_q    <= bv_rep_op_s0;
    bv_wr_index0_q <= bv_wr_index0;
    bv_wr_en0_q    <= bv_wr_en0;
    bv_wr_value0_q <= bv_wr_value0;
    bv_wr_index1_q <= bv_wr_index1;
    bv_wr_en1_q    <= bv_wr_en1;
    bv_wr_value1_q <= bv_wr_value1;
  end

  // Mask and data expansion on the macro side, from predecoded index halves
  localparam integer BV_LOW_W = (SLOT_W + 1) / 2;
  localparam integer BV_HIGH_W = SLOT_W - BV_LOW_W;
  localparam integer BV_LOW_N = 1 << BV_LOW_W;
  localparam integer BV_HIGH_N = 1 << BV_HIGH_W;
  localparam [BV_LOW_N-1:0] BV_LOW_ONE = 1;
  localparam [BV_HIGH_N-1:0] BV_HIGH_ONE = 1;

  wire [BV_LOW_N-1:0] bv_low0_hot;
  wire [BV_HIGH_N-1:0] bv_high0_hot;
  wire [BV_LOW_N-1:0] bv_low1_hot;
  wire [BV_HIGH_N-1:0] bv_high1_hot;
  wire [SLOTS-1:0] bv_wr_mask;
  wire [SLOTS-1:0] bv_wr_data;

  assign bv_low0_hot = BV_LOW_ONE << bv_wr_index0_q[BV_LOW_W-1:0];
  assign bv_high0_hot = {BV_HIGH_N{bv_wr_en0_q}} &
      (BV_HIGH_ONE << bv_wr_index0_q[SLOT_W-1:BV_LOW_W]);
  assign bv_low1_hot = BV_LOW_ONE << bv_wr_index1_q[BV_LOW_W-1:0];
  assign bv_high1_hot = {BV_HIGH_N{bv_wr_en1_q}} &
      (BV_HIGH_ONE << bv_wr_index1_q[SLOT_W-1:BV_LOW_W]);

  // One group of low lines per high line. Slot s sits on low line s % BV_LOW_N
  // and high line s / BV_LOW_N.
  genvar high;
  generate
    for (high = 0; high < BV_HIGH_N; high = high + 1) begin : g_wr_group
      wire [BV_LOW_N-1:0] bv_hit0;
      wire [BV_LOW_N-1:0] bv_hit1;

      assign bv_hit0 = bv_low0_hot & {BV_LOW_N{bv_high0_hot[high]}};
      assign bv_hit1 = bv_low1_hot & {BV_LOW_N{bv_high1_hot[high]}};
      assign bv_wr_mask[high*BV_LOW_N+:BV_LOW_N] = {BV_LOW_N{bv_wr_all_q}} | bv_hit0 | bv_hit1;
      assign bv_wr_data[high*BV_LOW_N+:BV_LOW_N] =
          ({BV_LOW_N{bv_wr_rep_q}} & bv_rep_data[high*BV_LOW_N+:BV_LOW_N]) |
          (bv_hit0 & {BV_LOW_N{bv_wr_value0_q}}) | (bv_hit1 & {BV_LOW_N{bv_wr_value1_q}});
    end
  endgenerate

  // Stage words go to register-file macros in the macro build even though
  // one stage holds only 4,096 bits, under the wrapper's default threshold.
  dw_ram_1r1w #(
      .DEPTH         (WORDS),
      .WIDTH         (SLOTS),
      .MACRO_MIN_BITS(1),
      .WR_REGISTERED (1)
  ) u_ram (
      .clk    (clk),
      .rst_n  (rst_n),
      .rd_en  (bv_rd_en_s0),
      .rd_addr(bv_rd_addr_s0),
      .rd_data(bv_raw_s1),
      .wr_en  (bv_wr_en_q),
      .wr_addr(bv_wr_addr_q),
      .wr_data(bv_wr_data),
      .wr_mask(bv_wr_mask)
  );

  // Read patch from the same predecoded halves
  wire [ BV_LOW_N-1:0] bv_patch_low0_hot;
  wire [BV_HIGH_N-1:0] bv_patch_high0_hot;
  wire [ BV_LOW_N-1:0] bv_patch_low1_hot;
  wire [BV_HIGH_N-1:0] bv_patch_high1_hot;

  assign bv_patch_low0_hot = BV_LOW_ONE << bv_patch_slot0_s1[BV_LOW_W-1:0];
  assign bv_patch_high0_hot = {BV_HIGH_N{bv_patch_en0_s1}} &
      (BV_HIGH_ONE << bv_patch_slot0_s1[SLOT_W-1:BV_LOW_W]);
  assign bv_patch_low1_hot = BV_LOW_ONE << bv_patch_slot1_s1[BV_LOW_W-1:0];
  assign bv_patch_high1_hot = {BV_HIGH_N{bv_patch_en1_s1}} &
      (BV_HIGH_ONE << bv_patch_slot1_s1[SLOT_W-1:BV_LOW_W]);

  generate
    for (high = 0; high < BV_HIGH_N; high = high + 1) begin : g_patch_group
      wire [BV_LOW_N-1:0] bv_hit0;
      wire [BV_LOW_N-1:0] bv_hit1;
      wire [BV_LOW_N-1:0] bv_raw;

      assign bv_hit0 = bv_patch_low0_hot & {BV_LOW_N{bv_patch_high0_hot[high]}};
      assign bv_hit1 = bv_patch_low1_hot & {BV_LOW_N{bv_patch_high1_hot[high]}};
      assign bv_raw = bv_raw_s1[high*BV_LOW_N+:BV_LOW_N];
      assign bv_read_s1[high*BV_LOW_N+:BV_LOW_N] = (bv_hit0 & {BV_LOW_N{bv_patch_value0_s1}}) |
          (~bv_hit0 & bv_hit1 & {BV_LOW_N{bv_patch_value1_s1}}) | (~bv_hit0 & ~bv_hit1 & bv_raw);
    end
  endgenerate

  // ==========================================================================
  // Check bits
  // ==========================================================================

  // A read-verified column write and an injection know their check-bit change
  // only once their read is decoded. The change is applied in the next cycle
  // and forwarded to the check-bit read of the next slot, so that slot still
  // sees every earlier token.
  wire bv_colrv_op_s1;
  wire bv_old_bit_s1;
  wire bv_pend_en_s1;
  wire [ARR_CHK_W-1:0] bv_pend_delta_s1;
  wire [WORDS*ARR_CHK_W-1:0] bv_check_base;

  assign bv_colrv_op_s1 = (bv_op_s1 == BV_OP_COLRV);
  assign bv_old_bit_s1 = bv_fixed_s1[bv_bit0_s1[SLOT_W-1:0]];
  assign bv_pend_en_s1 = (bv_colrv_op_s1 & (bv_new_s1 ^ bv_old_bit_s1)) | bv_inj_op_s1;
  assign bv_pend_delta_s1 = bv_colrv_op_s1 ? bv_column_s1 : bv_inj_check_s1;

  genvar word;
  generate
    for (word = 0; word < WORDS; word = word + 1) begin : g_check
      localparam [WORD_W-1:0] WORD_INDEX = word;

      reg [ARR_CHK_W-1:0] bv_check_q;
      wire [ARR_CHK_W-1:0] bv_base;
      wire bv_hit_s0;
      reg [ARR_CHK_W-1:0] bv_check_next;

      assign bv_base = bv_check_q ^
          ({ARR_CHK_W{bv_pend_en_s1 & (bv_word_s1 == WORD_INDEX)}} & bv_pend_delta_s1);
      assign bv_hit_s0 = (bv_word_s0 == WORD_INDEX);
      assign bv_check_base[word*ARR_CHK_W+:ARR_CHK_W] = bv_base;

      always @(*) begin
        bv_check_next = bv_base;
        if (bv_hit_s0) begin
          if (bv_init_op_s0) bv_check_next = {ARR_CHK_W{1'b0}};
          else if (bv_rep_op_s0) bv_check_next = bv_rep_data[ARR_CW_W-1:SLOTS];
          else if (bv_col_op_s0 & bv_flip_s0) bv_check_next = bv_base ^ bv_column_s0;
          else if (bv_secwb_op_s0)
            bv_check_next = (bv_base & ~bv_bit0_hot_s0[ARR_CW_W-1:SLOTS]) |
                ({ARR_CHK_W{bv_flag_s0}} & bv_bit0_hot_s0[ARR_CW_W-1:SLOTS]);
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
    bv_new_s1 <= bv_new_s0;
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
