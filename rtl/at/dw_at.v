// ============================================================================
// dw_at.v: action table, late tokens and result assembly
// ============================================================================

module dw_at (
    clk,
    rst_n,
    rg_prof_miss,
    rg_prof_fail,
    rg_cfg_bad,
    pr_out_hit,
    pr_out_pos,
    pr_out_ded,
    pr_out_side,
    at_init_done,
    at_res_valid,
    at_res_data,
    at_ctr_clr_valid,
    at_ctr_clr_rid,
    at_err_valid,
    at_err_ded,
    at_err_pos,
    at_err_syndrome,
    at_err_bit,
    at_err_value
);

  `include "dw_acl_defs.vh"

  // ==========================================================================
  // Local sizes
  // ==========================================================================

  localparam integer AT_REASONS = 1 << FLAG_REASON_W;
  localparam integer AT_INIT_LAST = POSITIONS - 1;
  localparam [POS_W-1:0] AT_INIT_LAST_POS = AT_INIT_LAST[POS_W-1:0];
  localparam [AT_CW_W-1:0] AT_CW_ONE = 1;

  // ==========================================================================
  // Ports
  // ==========================================================================

  input wire clk;
  input wire rst_n;

  input wire [PROFILES*ACT_W-1:0] rg_prof_miss;
  input wire [PROFILES*ACT_W-1:0] rg_prof_fail;
  input wire [PROFILES-1:0] rg_cfg_bad;

  input wire pr_out_hit;
  input wire [POS_W-1:0] pr_out_pos;
  input wire pr_out_ded;
  input wire [SIDE_W-1:0] pr_out_side;

  output wire at_init_done;
  output reg at_res_valid;
  output reg [RS_DATA_W-1:0] at_res_data;

  output reg at_ctr_clr_valid;
  output reg [RID_W-1:0] at_ctr_clr_rid;

  output reg at_err_valid;
  output reg at_err_ded;
  output reg [POS_W-1:0] at_err_pos;
  output reg [AT_CHK_W-1:0] at_err_syndrome;
  output reg [WB_BIT_W-1:0] at_err_bit;
  output reg at_err_value;

  // ==========================================================================
  // Stage 0: late token decode
  // ==========================================================================

  wire [LTOK_W-1:0] at_ltok;
  wire [TOK_KIND_W-1:0] at_kind;
  wire at_lk;
  wire at_tok_act;
  wire at_tok_flag;
  wire at_tok_secwb;
  wire at_tok_inj;
  wire at_tok_scrub;
  wire [POS_W-1:0] at_tok_pos;

  assign at_ltok = pr_out_side[SD_LTOK+:LTOK_W];
  assign at_kind = at_ltok[TOK_KIND_W-1:0];
  assign at_lk = pr_out_side[SD_LK];

  assign at_tok_act = (at_kind == TK_ACT);
  assign at_tok_flag = (at_kind == TK_FLAG);
  assign at_tok_secwb = (at_kind == TK_SECWB) && (at_ltok[TW_TABLE+:ERR_TABLE_W] == ET_ACTION);
  assign at_tok_inj = (at_kind == TK_INJ) && (at_ltok[TI_TABLE+:ERR_TABLE_W] == ET_ACTION);
  assign at_tok_scrub = (at_kind == TK_ASCRUB);

  // Injection and scrub reads ride empty slots, so they own the read port
  assign at_tok_pos = at_tok_scrub ? at_ltok[TAS_POS+:POS_W] : at_ltok[TI_POS+:POS_W];

  // ==========================================================================
  // Row repair flags
  // ==========================================================================

  reg [ROWS*AT_REASONS-1:0] at_flag_q;
  wire [ROWS-1:0] at_row_flagged;
  wire [ROW_W-1:0] at_flag_row;
  wire [FLAG_REASON_W-1:0] at_flag_reason;

  assign at_flag_row = at_ltok[TF_ROW+:ROW_W];
  assign at_flag_reason = at_ltok[TF_REASON+:FLAG_REASON_W];

  genvar row;
  generate
    for (row = 0; row < ROWS; row = row + 1) begin : g_row_flag
      assign at_row_flagged[row] = |at_flag_q[row*AT_REASONS+:AT_REASONS];
    end
  endgenerate

  // A lookup samples the flags before its own slot's token changes them
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      at_flag_q <= {(ROWS * AT_REASONS) {1'b0}};
    end else if (at_tok_flag) begin
      at_flag_q[{at_flag_row, at_flag_reason}] <= at_ltok[TF_SET];
    end
  end

  // ==========================================================================
  // Stage 1: table read
  // ==========================================================================

  reg at_lk_s1;
  reg at_hit_s1;
  reg at_ded_s1;
  reg at_flagged_s1;
  reg at_scrub_s1;
  reg at_act_s1;
  reg at_secwb_s1;
  reg at_inj_s1;
  reg at_clr_s1;
  reg [PROF_W-1:0] at_prof_s1;
  reg [LEN_W-1:0] at_len_s1;
  reg [POS_W-1:0] at_rd_addr_s1;
  reg [LTOK_W-1:0] at_ltok_s1;

  wire at_rd_en;
  wire [POS_W-1:0] at_rd_addr;
  wire [AT_CW_W-1:0] at_rd_word;

  assign at_rd_en   = (at_lk & pr_out_hit) | at_tok_scrub | at_tok_inj;
  assign at_rd_addr = at_lk ? pr_out_pos : at_tok_pos;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      at_lk_s1 <= 1'b0;
      at_hit_s1 <= 1'b0;
      at_ded_s1 <= 1'b0;
      at_flagged_s1 <= 1'b0;
      at_scrub_s1 <= 1'b0;
      at_act_s1 <= 1'b0;
      at_secwb_s1 <= 1'b0;
      at_inj_s1 <= 1'b0;
      at_clr_s1 <= 1'b0;
    end else begin
      at_lk_s1 <= at_lk;
      at_hit_s1 <= pr_out_hit;
      at_ded_s1 <= pr_out_ded;
      at_flagged_s1 <= |(at_row_flagged & pr_out_side[SD_ROWMASK+:ROWS]);
      at_scrub_s1 <= at_tok_scrub;
      at_act_s1 <= at_tok_act;
      at_secwb_s1 <= at_tok_secwb;
      at_inj_s1 <= at_tok_inj;
      at_clr_s1 <= (at_kind == TK_VALID) && at_ltok[TV_CTR_CLR];
    end
  end

  always @(posedge clk) begin
    at_prof_s1 <= pr_out_side[SD_PROF+:PROF_W];
    at_len_s1 <= pr_out_side[SD_LEN+:LEN_W];
    at_rd_addr_s1 <= at_rd_addr;
    at_ltok_s1 <= at_ltok;
  end

  // ==========================================================================
  // Stage 1: write port
  // ==========================================================================

  // Every table write happens here, one cycle after the read of its slot, so
  // the next slot's read misses it and takes it from the forward path below.

  reg at_init_busy_q;
  reg [POS_W-1:0] at_init_addr_q;
  reg at_wr_en;
  reg [POS_W-1:0] at_wr_addr;
  reg [AT_CW_W-1:0] at_wr_data;
  reg [AT_CW_W-1:0] at_wr_mask;
  reg at_fwd_en_q;
  reg [POS_W-1:0] at_fwd_addr_q;
  reg [AT_CW_W-1:0] at_fwd_data_q;
  reg [AT_CW_W-1:0] at_fwd_mask_q;

  wire [AT_DATA_W-1:0] at_new_data;
  wire [AT_CHK_W-1:0] at_new_check;
  wire [AT_CW_W-1:0] at_word_s1;
  wire [AT_CW_W-1:0] at_inj_flip;
  wire [WB_BIT_W-1:0] at_secwb_bit;
  wire [AT_CW_W-1:0] at_secwb_mask;

  assign at_new_data = {at_ltok_s1[TA_RID+:RID_W], at_ltok_s1[TA_ACT+:ACT_W]};

  dw_secded_enc #(
      .DATA_W(AT_DATA_W)
  ) u_enc (
      .data (at_new_data),
      .check(at_new_check)
  );

  // Bit positions past the code word select nothing
  assign at_secwb_bit = at_ltok_s1[TW_BIT+:WB_BIT_W];
  assign at_secwb_mask = AT_CW_ONE << at_secwb_bit;
  assign at_inj_flip = (AT_CW_ONE << at_ltok_s1[TI_BIT0+:WB_BIT_W]) |
      ({AT_CW_W{at_ltok_s1[TI_TWO]}} & (AT_CW_ONE << at_ltok_s1[TI_BIT1+:WB_BIT_W]));

  always @(*) begin
    at_wr_en   = 1'b0;
    at_wr_addr = at_ltok_s1[TA_POS+:POS_W];
    at_wr_data = {at_new_check, at_new_data};
    at_wr_mask = {AT_CW_W{1'b1}};
    if (at_init_busy_q) begin
      at_wr_en   = 1'b1;
      at_wr_addr = at_init_addr_q;
      at_wr_data = {AT_CW_W{1'b0}};
    end else if (at_act_s1) begin
      at_wr_en = 1'b1;
    end else if (at_secwb_s1) begin
      at_wr_en   = 1'b1;
      at_wr_addr = at_ltok_s1[TW_POS+:POS_W];
      at_wr_data = {AT_CW_W{at_ltok_s1[TW_VALUE]}};
      at_wr_mask = at_secwb_mask;
    end else if (at_inj_s1) begin
      at_wr_en   = 1'b1;
      at_wr_addr = at_rd_addr_s1;
      at_wr_data = at_word_s1 ^ at_inj_flip;
    end
  end

  dw_ram_1r1w #(
      .DEPTH(POSITIONS),
      .WIDTH(AT_CW_W)
  ) u_ram (
      .clk    (clk),
      .rst_n  (rst_n),
      .rd_en  (at_rd_en),
      .rd_addr(at_rd_addr),
      .rd_data(at_rd_word),
      .wr_en  (at_wr_en),
      .wr_addr(at_wr_addr),
      .wr_data(at_wr_data),
      .wr_mask(at_wr_mask)
  );

  // Forward the previous cycle's write into this cycle's read
  assign at_word_s1 = (at_fwd_en_q && (at_fwd_addr_q == at_rd_addr_s1)) ?
      ((at_rd_word & ~at_fwd_mask_q) | (at_fwd_data_q & at_fwd_mask_q)) : at_rd_word;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      at_init_busy_q <= 1'b1;
      at_init_addr_q <= {POS_W{1'b0}};
      at_fwd_en_q <= 1'b0;
    end else begin
      if (at_init_busy_q) begin
        at_init_addr_q <= at_init_addr_q + 1'b1;
        if (at_init_addr_q == AT_INIT_LAST_POS) at_init_busy_q <= 1'b0;
      end
      at_fwd_en_q <= at_wr_en;
    end
  end

  always @(posedge clk) begin
    at_fwd_addr_q <= at_wr_addr;
    at_fwd_data_q <= at_wr_data;
    at_fwd_mask_q <= at_wr_mask;
  end

  assign at_init_done = ~at_init_busy_q;

  // ==========================================================================
  // Stage 2: profile actions and corrected word
  // ==========================================================================

  reg at_lk_s2;
  reg at_hit_s2;
  reg at_fail_s2;
  reg at_scrub_s2;
  reg at_clr_s2;
  reg [RID_W-1:0] at_clr_rid_s2;
  reg [PROF_W-1:0] at_prof_s2;
  reg [LEN_W-1:0] at_len_s2;
  reg [AT_CW_W-1:0] at_word_s2;
  reg [ACT_W-1:0] at_miss_act_s2;
  reg [ACT_W-1:0] at_fail_act_s2;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      at_lk_s2 <= 1'b0;
      at_hit_s2 <= 1'b0;
      at_fail_s2 <= 1'b0;
      at_scrub_s2 <= 1'b0;
      at_clr_s2 <= 1'b0;
    end else begin
      at_lk_s2 <= at_lk_s1;
      at_hit_s2 <= at_hit_s1;
      at_fail_s2 <= at_ded_s1 | at_flagged_s1 | rg_cfg_bad[at_prof_s1];
      at_scrub_s2 <= at_scrub_s1;
      at_clr_s2 <= at_clr_s1;
    end
  end

  always @(posedge clk) begin
    at_prof_s2 <= at_prof_s1;
    at_clr_rid_s2 <= at_ltok_s1[TV_RID+:RID_W];
    at_len_s2 <= at_len_s1;
    at_word_s2 <= at_word_s1;
    at_miss_act_s2 <= rg_prof_miss[at_prof_s1*ACT_W+:ACT_W];
    at_fail_act_s2 <= rg_prof_fail[at_prof_s1*ACT_W+:ACT_W];
  end

  // ==========================================================================
  // Stage 2: decode and result assembly
  // ==========================================================================

  wire [AT_DATA_W-1:0] at_dec_data;
  wire at_dec_ded;
  wire at_dec_sec;
  wire [AT_CHK_W-1:0] at_dec_syndrome;
  wire at_read_s2;
  wire at_failsafe;
  wire at_hit_ok;
  reg [RS_DATA_W-1:0] at_res_next;
  reg [POS_W-1:0] at_pos_s2;

  always @(posedge clk) begin
    at_pos_s2 <= at_rd_addr_s1;
  end

  dw_secded_dec #(
      .DATA_W(AT_DATA_W)
  ) u_dec (
      .data_in     (at_word_s2[AT_DATA_W-1:0]),
      .check_in    (at_word_s2[AT_CW_W-1:AT_DATA_W]),
      .data_out    (at_dec_data),
      .syndrome    (at_dec_syndrome),
      .single_error(at_dec_sec),
      .double_error(at_dec_ded)
  );

  assign at_read_s2  = (at_lk_s2 & at_hit_s2) | at_scrub_s2;

  assign at_failsafe = at_fail_s2 | (at_hit_s2 & at_dec_ded);
  assign at_hit_ok   = at_hit_s2 & ~at_failsafe;

  always @(*) begin
    at_res_next = {RS_DATA_W{1'b0}};
    if (at_failsafe) at_res_next[RS_ACT_LSB+:ACT_W] = at_fail_act_s2;
    else if (at_hit_s2) at_res_next[RS_ACT_LSB+:ACT_W] = at_dec_data[ACT_W-1:0];
    else at_res_next[RS_ACT_LSB+:ACT_W] = at_miss_act_s2;
    if (at_hit_ok) at_res_next[RS_RID_LSB+:RID_W] = at_dec_data[ACT_W+:RID_W];
    at_res_next[RS_PROF_LSB+:PROF_W] = at_prof_s2;
    at_res_next[RS_HIT] = at_hit_ok;
    at_res_next[RS_MISS] = ~at_hit_s2 & ~at_failsafe;
    at_res_next[RS_FAILSAFE] = at_failsafe;
    at_res_next[RS_ERROR] = at_failsafe;
    at_res_next[RS_LEN_LSB+:LEN_W] = at_len_s2;
  end

  // ==========================================================================
  // Stage 3: error event
  // ==========================================================================

  localparam integer AT_HAMMING_W = AT_CHK_W - 1;
  localparam [AT_HAMMING_W-1:0] AT_HAMMING_ONE = 1;

  // Code word bit of a corrected error: data bits first, then the Hamming
  // check bits, then the overall parity bit
  function automatic [WB_BIT_W-1:0] code_bit;
    input [AT_HAMMING_W-1:0] hamming;
    integer index;
    integer msb;
    integer position;
    begin
      msb = 0;
      for (index = 0; index < AT_HAMMING_W; index = index + 1) if (hamming[index]) msb = index;
      position = 0;
      position[AT_HAMMING_W-1:0] = hamming;
      if (hamming == {AT_HAMMING_W{1'b0}}) position = AT_DATA_W + AT_HAMMING_W;
      else if ((hamming & (hamming - AT_HAMMING_ONE)) == {AT_HAMMING_W{1'b0}})
        position = AT_DATA_W + msb;
      else position = position - 2 - msb;
      code_bit = position[WB_BIT_W-1:0];
    end
  endfunction

  wire [WB_BIT_W-1:0] at_sec_bit;

  assign at_sec_bit = code_bit(at_dec_syndrome[AT_HAMMING_W-1:0]);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) at_err_valid <= 1'b0;
    else at_err_valid <= at_read_s2 & (at_dec_sec | at_dec_ded);
  end

  // The corrected value of a single flipped bit is the inverse of the bit read
  always @(posedge clk) begin
    at_err_ded      <= at_dec_ded;
    at_err_pos      <= at_pos_s2;
    at_err_syndrome <= at_dec_syndrome;
    at_err_bit      <= at_dec_ded ? {WB_BIT_W{1'b0}} : at_sec_bit;
    at_err_value    <= ~at_dec_ded & ~|(at_word_s2 & (AT_CW_ONE << at_sec_bit));
  end

  // ==========================================================================
  // Stage 3: result
  // ==========================================================================

  // Counter clears leave beside the result of their own slot, which is
  // counted first
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      at_res_valid <= 1'b0;
      at_ctr_clr_valid <= 1'b0;
    end else begin
      at_res_valid <= at_lk_s2;
      at_ctr_clr_valid <= at_clr_s2;
    end
  end

  always @(posedge clk) begin
    at_res_data <= at_res_next;
    at_ctr_clr_rid <= at_clr_rid_s2;
  end

endmodule
