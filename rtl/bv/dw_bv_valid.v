// ============================================================================
// dw_bv_valid.v: valid matrix of one array row
// ============================================================================

module dw_bv_valid (
    clk,
    rst_n,
    bv_lk_s0,
    bv_vop_s0,
    bv_vset_en_s0,
    bv_vset_slot_s0,
    bv_vclr_en_s0,
    bv_vclr_slot_s0,
    bv_vword_s0,
    bv_vbit0_s0,
    bv_vbit1_s0,
    bv_vflag_s0,
    bv_vrep_s0,
    bv_vec_s1,
    bv_ded_s1,
    bv_vev_valid_s1,
    bv_vev_ded_s1,
    bv_vev_word_s1,
    bv_vev_syn_s1,
    bv_vev_value_s1
);

  `include "dw_acl_defs.vh"
  `include "dw_bv_ops.vh"

  // ==========================================================================
  // Ports
  // ==========================================================================

  input wire clk;
  input wire rst_n;

  input wire bv_lk_s0;
  input wire [BV_OP_W-1:0] bv_vop_s0;
  input wire bv_vset_en_s0;
  input wire [SLOT_W-1:0] bv_vset_slot_s0;
  input wire bv_vclr_en_s0;
  input wire [SLOT_W-1:0] bv_vclr_slot_s0;
  input wire [VWORD_W-1:0] bv_vword_s0;
  input wire [WB_BIT_W-1:0] bv_vbit0_s0;
  input wire [WB_BIT_W-1:0] bv_vbit1_s0;
  input wire bv_vflag_s0;
  input wire [VAL_CW_W-1:0] bv_vrep_s0;

  output reg [SLOTS-1:0] bv_vec_s1;
  output reg bv_ded_s1;
  output reg bv_vev_valid_s1;
  output reg bv_vev_ded_s1;
  output reg [VWORD_W-1:0] bv_vev_word_s1;
  output reg [VAL_CHK_W-1:0] bv_vev_syn_s1;
  output reg bv_vev_value_s1;

  localparam [VAL_DATA_W-1:0] BV_DATA_ONE = 1;
  localparam [VAL_CW_W-1:0] BV_CW_ONE = 1;
  localparam integer BV_HAMMING_W = VAL_CHK_W - 1;

  wire [SLOTS-1:0] bv_fixed;
  wire [VWORDS-1:0] bv_word_ded;
  wire [VWORDS-1:0] bv_report;
  wire [VWORDS-1:0] bv_report_ded;
  wire [VWORDS*VAL_CHK_W-1:0] bv_report_syn;
  wire [VWORDS-1:0] bv_report_value;

  wire [VAL_CW_W-1:0] bv_bit0_hot;
  wire [VAL_CW_W-1:0] bv_inj_flip;

  assign bv_bit0_hot = BV_CW_ONE << bv_vbit0_s0;
  assign bv_inj_flip = bv_bit0_hot ^ ({VAL_CW_W{bv_vflag_s0}} & (BV_CW_ONE << bv_vbit1_s0));

  // ==========================================================================
  // Valid words
  // ==========================================================================

  genvar word;
  generate
    for (word = 0; word < VWORDS; word = word + 1) begin : g_word
      localparam [VWORD_W-1:0] WORD_INDEX = word;

      reg [VAL_DATA_W-1:0] bv_vdata_q;
      reg [VAL_CHK_W-1:0] bv_vcheck_q;
      reg [VAL_DATA_W-1:0] bv_vdata_next;
      reg [VAL_CHK_W-1:0] bv_vcheck_next;

      wire [VAL_DATA_W-1:0] bv_word_fixed;
      wire [VAL_CHK_W-1:0] bv_syndrome;
      wire bv_sec;
      wire bv_ded;
      wire bv_hit;
      wire bv_set_here;
      wire bv_clr_here;
      wire [VAL_DATA_W-1:0] bv_set_mask;
      wire [VAL_DATA_W-1:0] bv_clr_mask;
      wire [VAL_DATA_W-1:0] bv_new_fixed;
      wire [VAL_CHK_W-1:0] bv_delta_check;
      wire [VAL_CW_W-1:0] bv_cw;
      wire [VAL_CW_W-1:0] bv_cw_wb;
      wire [VAL_CHK_W-1:0] bv_check_fix;

      dw_secded_dec #(
          .DATA_W(VAL_DATA_W)
      ) u_dec (
          .data_in     (bv_vdata_q),
          .check_in    (bv_vcheck_q),
          .data_out    (bv_word_fixed),
          .syndrome    (bv_syndrome),
          .single_error(bv_sec),
          .double_error(bv_ded)
      );

      assign bv_fixed[word*VAL_DATA_W+:VAL_DATA_W] = bv_word_fixed;
      assign bv_word_ded[word] = bv_ded;

      // Set and clear. A set wins over a clear of the same slot. The
      // check bits move by the code of the change in the corrected word, so
      // an error elsewhere in the word stays as it was and is never encoded
      // into valid check bits.
      if (VWORDS > 1) begin : g_slot_word
        assign bv_set_here = bv_vset_en_s0 & (bv_vset_slot_s0[SLOT_W-1:VAL_BIT_W] == WORD_INDEX);
        assign bv_clr_here = bv_vclr_en_s0 & (bv_vclr_slot_s0[SLOT_W-1:VAL_BIT_W] == WORD_INDEX);
      end else begin : g_one_word
        assign bv_set_here = bv_vset_en_s0;
        assign bv_clr_here = bv_vclr_en_s0;
      end

      assign bv_set_mask = {VAL_DATA_W{bv_set_here}} &
          (BV_DATA_ONE << bv_vset_slot_s0[VAL_BIT_W-1:0]);
      assign bv_clr_mask = {VAL_DATA_W{bv_clr_here}} &
          (BV_DATA_ONE << bv_vclr_slot_s0[VAL_BIT_W-1:0]) & ~bv_set_mask;
      assign bv_new_fixed = (bv_word_fixed | bv_set_mask) & ~bv_clr_mask;

      dw_secded_enc #(
          .DATA_W(VAL_DATA_W)
      ) u_enc (
          .data (bv_new_fixed ^ bv_word_fixed),
          .check(bv_delta_check)
      );

      // Repair, write-back and injection
      assign bv_hit = (bv_vword_s0 == WORD_INDEX);
      assign bv_cw = {bv_vcheck_q, bv_vdata_q};
      assign bv_cw_wb = (bv_cw & ~bv_bit0_hot) | ({VAL_CW_W{bv_vflag_s0}} & bv_bit0_hot);

      always @(*) begin
        bv_vdata_next  = (bv_vdata_q | bv_set_mask) & ~bv_clr_mask;
        bv_vcheck_next = bv_vcheck_q ^ bv_delta_check;
        if (bv_hit) begin
          case (bv_vop_s0)
            BV_VOP_REPAIR: {bv_vcheck_next, bv_vdata_next} = bv_vrep_s0;
            BV_VOP_SECWB:  {bv_vcheck_next, bv_vdata_next} = bv_cw_wb;
            BV_VOP_INJ:    {bv_vcheck_next, bv_vdata_next} = bv_cw ^ bv_inj_flip;
            default:       ;
          endcase
        end
      end

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          bv_vdata_q  <= {VAL_DATA_W{1'b0}};
          bv_vcheck_q <= {VAL_CHK_W{1'b0}};
        end else begin
          bv_vdata_q  <= bv_vdata_next;
          bv_vcheck_q <= bv_vcheck_next;
        end
      end

      // Error report of a lookup read or a scrub read of this word
      genvar check;
      for (check = 0; check < BV_HAMMING_W; check = check + 1) begin : g_check_fix
        localparam [BV_HAMMING_W-1:0] POWER = 1 << check;
        assign bv_check_fix[check] = bv_sec & (bv_syndrome[BV_HAMMING_W-1:0] == POWER);
      end
      assign bv_check_fix[BV_HAMMING_W] = bv_sec &
          (bv_syndrome[BV_HAMMING_W-1:0] == {BV_HAMMING_W{1'b0}});

      assign bv_report[word] = (bv_lk_s0 | ((bv_vop_s0 == BV_VOP_SCRUB) & bv_hit)) &
          (bv_sec | bv_ded);
      assign bv_report_ded[word] = bv_ded;
      assign bv_report_syn[word*VAL_CHK_W+:VAL_CHK_W] = bv_syndrome;
      assign bv_report_value[word] = (|(bv_word_fixed & ~bv_vdata_q)) |
          (|(bv_check_fix & ~bv_vcheck_q));
    end
  endgenerate

  // ==========================================================================
  // Vector and event, lowest word first
  // ==========================================================================

  reg bv_pick_ded;
  reg [VWORD_W-1:0] bv_pick_word;
  reg [VAL_CHK_W-1:0] bv_pick_syn;
  reg bv_pick_value;
  integer pick;

  always @(*) begin
    bv_pick_ded   = 1'b0;
    bv_pick_word  = {VWORD_W{1'b0}};
    bv_pick_syn   = {VAL_CHK_W{1'b0}};
    bv_pick_value = 1'b0;
    for (pick = VWORDS - 1; pick >= 0; pick = pick - 1) begin
      if (bv_report[pick]) begin
        bv_pick_ded   = bv_report_ded[pick];
        bv_pick_word  = pick[VWORD_W-1:0];
        bv_pick_syn   = bv_report_syn[pick*VAL_CHK_W+:VAL_CHK_W];
        bv_pick_value = bv_report_value[pick];
      end
    end
  end

  always @(posedge clk) begin
    bv_vec_s1       <= bv_fixed;
    bv_vev_ded_s1   <= bv_pick_ded;
    bv_vev_word_s1  <= bv_pick_word;
    bv_vev_syn_s1   <= bv_pick_syn;
    bv_vev_value_s1 <= bv_pick_value;
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bv_ded_s1       <= 1'b0;
      bv_vev_valid_s1 <= 1'b0;
    end else begin
      bv_ded_s1       <= bv_lk_s0 & (|bv_word_ded);
      bv_vev_valid_s1 <= |bv_report;
    end
  end

endmodule
