// ============================================================================
// dw_rg_cfg.v: protected profile and range checker registers
// ============================================================================

module dw_rg_cfg (
    clk,
    rst_n,
    cfg_wr_en,
    cfg_wr_addr,
    cfg_wr_data,
    cfg_wr_strb,
    cfg_wr_error,
    cfg_wr_hold,
    cfg_rd_addr,
    cfg_rd_data,
    cfg_inj_en,
    cfg_inj_addr,
    cfg_inj_bit0,
    cfg_inj_bit1,
    cfg_inj_two,
    cfg_ev_stall,
    ue_prof_bound,
    cfg_ev_valid,
    cfg_ev_ded,
    cfg_ev_syndrome,
    cfg_ev_addr,
    rg_prof_ctrl,
    rg_prof_miss,
    rg_prof_fail,
    rg_range,
    rg_cfg_bad
);

  // Each module uses a part of the shared definitions
  /* verilator lint_off UNUSEDPARAM */
  `include "dw_acl_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer STRB_W = AXIL_DATA_W / 8;
  localparam integer HALF_W = ACT_W / 2;

  // Code geometry of the three register kinds
  localparam integer RANGE_CW = RANGE_W + dw_chk_w(RANGE_W);
  localparam integer CTRL_CW = PROF_CTRL_W + dw_chk_w(PROF_CTRL_W);
  localparam integer ACT_CW = ACT_W + dw_chk_w(ACT_W);
  localparam integer SYN_W = dw_chk_w(ACT_W);
  localparam integer FLIP_W = ACT_CW;
  localparam integer BIT_W = 16;

  // Word numbering for error arbitration
  localparam integer WORDS_CFG = RANGES + 3 * PROFILES;
  localparam integer FIRST_CTRL = RANGES;
  localparam integer FIRST_MISS = RANGES + PROFILES;
  localparam integer FIRST_FAIL = RANGES + 2 * PROFILES;
  localparam integer STAGE_WORD = WORDS_CFG;
  localparam integer WORDS_ALL = WORDS_CFG + 1;
  localparam integer INDEX_W = $clog2(WORDS_ALL);
  localparam integer SPAN = 1 << INDEX_W;

  // Address decode
  localparam integer RANGE_IDX_W = $clog2(RANGES);
  localparam integer RANGE_REGION_LSB = RANGE_IDX_W + 2;
  localparam integer PROF_FIELD_LSB = $clog2(REG_PROF_STRIDE);
  localparam integer PROF_REGION_LSB = PROF_FIELD_LSB + PROF_W;
  localparam [AXIL_ADDR_W-1:0] RANGE_REGION = REG_RANGE_BASE >> RANGE_REGION_LSB;
  localparam [AXIL_ADDR_W-1:0] PROF_REGION = REG_PROF_BASE >> PROF_REGION_LSB;

  // The staging register has no register of its own, so it is logged and
  // injected at the first offset past the profile table.
  localparam [AXIL_ADDR_W-1:0] STAGE_ADDR = REG_PROF_BASE + REG_PROF_STRIDE * PROFILES[AXIL_ADDR_W-1:0];
  localparam integer STAGE_CW = HALF_W + dw_chk_w(HALF_W);

  localparam [PROF_CTRL_W-1:0] CTRL_MASK = (((1 << PC_KTYPE_W) - 1) << PC_KTYPE_LSB) |
      (1 << PC_OPT_VLAN) | (1 << PC_OPT_DSCP) | (1 << PC_OPT_TCPF) | (1 << PC_OPT_INPORT);
  localparam [PC_KTYPE_W-1:0] KTYPE_BAD = 2'd3;

  // Cycles the damage mark outlives the rewrite of a damaged register
  localparam integer BAD_HOLD = LATENCY_MAX;
  localparam integer HOLD_W = $clog2(BAD_HOLD + 1);
  localparam [HOLD_W-1:0] HOLD_LOAD = BAD_HOLD[HOLD_W-1:0];

  input wire clk;
  input wire rst_n;

  input wire cfg_wr_en;
  input wire [AXIL_ADDR_W-1:0] cfg_wr_addr;
  input wire [AXIL_DATA_W-1:0] cfg_wr_data;
  input wire [STRB_W-1:0] cfg_wr_strb;
  output wire cfg_wr_error;
  output wire cfg_wr_hold;
  input wire [AXIL_ADDR_W-1:0] cfg_rd_addr;
  output reg [AXIL_DATA_W-1:0] cfg_rd_data;

  input wire cfg_inj_en;
  input wire [LOG_ADDR_W-1:0] cfg_inj_addr;
  input wire [BIT_W-1:0] cfg_inj_bit0;
  input wire [BIT_W-1:0] cfg_inj_bit1;
  input wire cfg_inj_two;
  input wire cfg_ev_stall;

  input wire [PROFILES-1:0] ue_prof_bound;

  output reg cfg_ev_valid;
  output reg cfg_ev_ded;
  output reg [LOG_SYN_W-1:0] cfg_ev_syndrome;
  output reg [LOG_ADDR_W-1:0] cfg_ev_addr;

  output wire [PROFILES*PROF_CTRL_W-1:0] rg_prof_ctrl;
  output wire [PROFILES*ACT_W-1:0] rg_prof_miss;
  output wire [PROFILES*ACT_W-1:0] rg_prof_fail;
  output wire [RANGES*RANGE_W-1:0] rg_range;
  output wire [PROFILES-1:0] rg_cfg_bad;

  // Bytewise merge under the write strobes
  function automatic [AXIL_DATA_W-1:0] cfg_merge;
    input [AXIL_DATA_W-1:0] old_value;
    input [AXIL_DATA_W-1:0] new_value;
    input [STRB_W-1:0] strobe;
    integer byte_index;
    begin
      for (byte_index = 0; byte_index < STRB_W; byte_index = byte_index + 1) begin
        cfg_merge[byte_index*8+:8] = strobe[byte_index] ? new_value[byte_index*8+:8] :
            old_value[byte_index*8+:8];
      end
    end
  endfunction

  // One-hot flip of a code bit, none for a position past the code word
  function automatic [FLIP_W-1:0] cfg_flip_of;
    input [BIT_W-1:0] position;
    integer bit_index;
    begin
      for (bit_index = 0; bit_index < FLIP_W; bit_index = bit_index + 1) begin
        cfg_flip_of[bit_index] = ({16'd0, position} == bit_index);
      end
    end
  endfunction

  // ==========================================================================
  // Address decode
  // ==========================================================================

  wire cfg_wr_is_range;
  wire cfg_wr_is_prof;
  wire [RANGE_IDX_W-1:0] cfg_wr_range_idx;
  wire [PROF_W-1:0] cfg_wr_prof_idx;
  wire [PROF_FIELD_LSB-1:0] cfg_wr_field;
  wire cfg_wr_is_ctrl;
  wire cfg_wr_is_miss_lo;
  wire cfg_wr_is_miss_hi;
  wire cfg_wr_is_fail_lo;
  wire cfg_wr_is_fail_hi;

  assign cfg_wr_is_range = (cfg_wr_addr >> RANGE_REGION_LSB) == RANGE_REGION;
  assign cfg_wr_is_prof = (cfg_wr_addr >> PROF_REGION_LSB) == PROF_REGION;
  assign cfg_wr_range_idx = cfg_wr_addr[RANGE_REGION_LSB-1:2];
  assign cfg_wr_prof_idx = cfg_wr_addr[PROF_REGION_LSB-1:PROF_FIELD_LSB];
  assign cfg_wr_field = {cfg_wr_addr[PROF_FIELD_LSB-1:2], 2'b00};

  assign cfg_wr_is_ctrl = cfg_wr_is_prof & (cfg_wr_field == REG_PROF_CTRL[PROF_FIELD_LSB-1:0]);
  assign cfg_wr_is_miss_lo = cfg_wr_is_prof &
      (cfg_wr_field == REG_PROF_MISS_LO[PROF_FIELD_LSB-1:0]);
  assign cfg_wr_is_miss_hi = cfg_wr_is_prof &
      (cfg_wr_field == REG_PROF_MISS_HI[PROF_FIELD_LSB-1:0]);
  assign cfg_wr_is_fail_lo = cfg_wr_is_prof &
      (cfg_wr_field == REG_PROF_FAIL_LO[PROF_FIELD_LSB-1:0]);
  assign cfg_wr_is_fail_hi = cfg_wr_is_prof &
      (cfg_wr_field == REG_PROF_FAIL_HI[PROF_FIELD_LSB-1:0]);

  // Injection takes the register offset exactly as the log reports it
  wire cfg_inj_is_range;
  wire cfg_inj_is_prof;
  wire [RANGE_IDX_W-1:0] cfg_inj_range_idx;
  wire [PROF_W-1:0] cfg_inj_prof_idx;
  wire [PROF_FIELD_LSB-1:0] cfg_inj_field;
  wire cfg_inj_high_zero;
  wire cfg_inj_is_stage;
  wire [FLIP_W-1:0] cfg_inj_flip;

  assign cfg_inj_high_zero = (cfg_inj_addr[LOG_ADDR_W-1:AXIL_ADDR_W] == {(LOG_ADDR_W-AXIL_ADDR_W){1'b0}}) &
      (cfg_inj_addr[1:0] == 2'b00);
  assign cfg_inj_is_range = cfg_inj_en & cfg_inj_high_zero &
      ((cfg_inj_addr[AXIL_ADDR_W-1:0] >> RANGE_REGION_LSB) == RANGE_REGION);
  assign cfg_inj_is_prof = cfg_inj_en & cfg_inj_high_zero &
      ((cfg_inj_addr[AXIL_ADDR_W-1:0] >> PROF_REGION_LSB) == PROF_REGION);
  assign cfg_inj_is_stage = cfg_inj_en & cfg_inj_high_zero &
      (cfg_inj_addr[AXIL_ADDR_W-1:0] == STAGE_ADDR);
  assign cfg_inj_range_idx = cfg_inj_addr[RANGE_REGION_LSB-1:2];
  assign cfg_inj_prof_idx = cfg_inj_addr[PROF_REGION_LSB-1:PROF_FIELD_LSB];
  assign cfg_inj_field = cfg_inj_addr[PROF_FIELD_LSB-1:0];
  assign cfg_inj_flip = cfg_flip_of(
      cfg_inj_bit0
  ) ^ (cfg_inj_two ? cfg_flip_of(
      cfg_inj_bit1
  ) : {FLIP_W{1'b0}});

  // ==========================================================================
  // Write data
  // ==========================================================================

  wire [HALF_W-1:0] cfg_stage_value;
  wire cfg_stage_bad;
  wire [dw_chk_w(HALF_W)-1:0] cfg_stage_syndrome;
  wire cfg_wr_all_bytes;
  wire cfg_hi_refused;

  wire [SPAN-1:0] cfg_word_wr;
  wire [SPAN-1:0] cfg_word_whole;
  wire [SPAN-1:0] cfg_word_inj;
  wire [SPAN-1:0] cfg_word_wb;
  wire [SPAN-1:0] cfg_word_report;
  wire [SPAN-1:0] cfg_word_single;
  wire [SPAN-1:0] cfg_word_bad;
  wire [SPAN-1:0] cfg_word_due;
  wire [SPAN*SYN_W-1:0] cfg_word_syndrome;
  wire [SPAN*AXIL_ADDR_W-1:0] cfg_word_addr;

  wire [RANGE_W-1:0] cfg_range_cur;
  wire [PROF_CTRL_W-1:0] cfg_ctrl_cur;
  wire [HALF_W-1:0] cfg_miss_hi_cur;
  wire [HALF_W-1:0] cfg_fail_hi_cur;
  wire [AXIL_DATA_W-1:0] cfg_wr_mask;
  wire [RANGE_W-1:0] cfg_range_wr_data;
  wire [PROF_CTRL_W-1:0] cfg_ctrl_wr_data;
  wire [ACT_W-1:0] cfg_miss_wr_data;
  wire [ACT_W-1:0] cfg_fail_wr_data;
  wire [PC_KTYPE_W-1:0] cfg_ktype_cur;
  wire [PC_KTYPE_W-1:0] cfg_ktype_new;
  wire [PROFILES-1:0] cfg_ctrl_word_bad;
  wire cfg_ctrl_bad;
  wire cfg_ctrl_refused;

  assign cfg_range_cur = rg_range[cfg_wr_range_idx*RANGE_W+:RANGE_W];
  assign cfg_ctrl_cur = rg_prof_ctrl[cfg_wr_prof_idx*PROF_CTRL_W+:PROF_CTRL_W];
  assign cfg_miss_hi_cur = rg_prof_miss[cfg_wr_prof_idx*ACT_W+HALF_W+:HALF_W];
  assign cfg_fail_hi_cur = rg_prof_fail[cfg_wr_prof_idx*ACT_W+HALF_W+:HALF_W];

  assign cfg_wr_mask = cfg_merge({AXIL_DATA_W{1'b0}}, {AXIL_DATA_W{1'b1}}, cfg_wr_strb);
  assign cfg_range_wr_data = (cfg_range_cur & ~cfg_wr_mask) | (cfg_wr_data & cfg_wr_mask);
  assign cfg_ctrl_wr_data = ((cfg_ctrl_cur & ~cfg_wr_mask[PROF_CTRL_W-1:0]) |
      (cfg_wr_data[PROF_CTRL_W-1:0] & cfg_wr_mask[PROF_CTRL_W-1:0])) & CTRL_MASK;
  assign cfg_miss_wr_data = {cfg_merge(cfg_miss_hi_cur, cfg_wr_data, cfg_wr_strb), cfg_stage_value};
  assign cfg_fail_wr_data = {cfg_merge(cfg_fail_hi_cur, cfg_wr_data, cfg_wr_strb), cfg_stage_value};
  assign cfg_wr_all_bytes = &cfg_wr_strb;

  // Key type 3, or a key type change on a bound profile, is refused. A
  // damaged control register has no trustworthy key type to compare with, so
  // its rewrite is refused only for key type 3.
  assign cfg_ctrl_word_bad = cfg_word_bad[FIRST_CTRL+:PROFILES];
  assign cfg_ktype_cur = cfg_ctrl_cur[PC_KTYPE_LSB+:PC_KTYPE_W];
  assign cfg_ktype_new = cfg_ctrl_wr_data[PC_KTYPE_LSB+:PC_KTYPE_W];
  assign cfg_ctrl_bad = cfg_ctrl_word_bad[cfg_wr_prof_idx];
  assign cfg_ctrl_refused = (cfg_ktype_new == KTYPE_BAD) |
      (ue_prof_bound[cfg_wr_prof_idx] & ~cfg_ctrl_bad & (cfg_ktype_new != cfg_ktype_cur));

  // A high half never commits a damaged staged low half. The write is
  // refused and the action keeps its old value until a low-half write with
  // every byte strobe set replaces the staged half.
  assign cfg_stage_bad = cfg_word_bad[STAGE_WORD];
  assign cfg_hi_refused = (cfg_wr_is_miss_hi | cfg_wr_is_fail_hi) & cfg_stage_bad;
  assign cfg_wr_error = cfg_wr_en & ((cfg_wr_is_ctrl & cfg_ctrl_refused) | cfg_hi_refused);

  // ==========================================================================
  // Protected registers
  // ==========================================================================

  // Low halves wait in one shared staging register for their high half
  assign cfg_word_wr[STAGE_WORD] = cfg_wr_en & (cfg_wr_is_miss_lo | cfg_wr_is_fail_lo);
  assign cfg_word_whole[STAGE_WORD] = cfg_wr_all_bytes;
  assign cfg_word_inj[STAGE_WORD] = cfg_inj_is_stage;
  assign cfg_word_addr[STAGE_WORD*AXIL_ADDR_W+:AXIL_ADDR_W] = STAGE_ADDR;
  assign cfg_word_syndrome[STAGE_WORD*SYN_W+:SYN_W] = {
    {(SYN_W - dw_chk_w(HALF_W)) {1'b0}}, cfg_stage_syndrome
  };

  dw_rg_cfg_word #(
      .DATA_W     (HALF_W),
      .RESET_VALUE({HALF_W{1'b0}})
  ) u_stage (
      .clk            (clk),
      .rst_n          (rst_n),
      .word_wr_en     (cfg_word_wr[STAGE_WORD]),
      .word_wr_data   (cfg_merge(cfg_stage_value, cfg_wr_data, cfg_wr_strb)),
      .word_wr_whole  (cfg_word_whole[STAGE_WORD]),
      .word_inj_en    (cfg_word_inj[STAGE_WORD]),
      .word_inj_flip  (cfg_inj_flip[STAGE_CW-1:0]),
      .word_wb_en     (cfg_word_wb[STAGE_WORD]),
      .word_report_set(cfg_word_report[STAGE_WORD]),
      .word_value     (cfg_stage_value),
      .word_single    (cfg_word_single[STAGE_WORD]),
      .word_syndrome  (cfg_stage_syndrome),
      .word_bad       (cfg_word_bad[STAGE_WORD]),
      .word_report_due(cfg_word_due[STAGE_WORD])
  );

  genvar word;
  generate
    for (word = 0; word < RANGES; word = word + 1) begin : g_range
      localparam [AXIL_ADDR_W-1:0] WORD_ADDR = REG_RANGE_BASE + 4 * word;
      localparam [RANGE_W-1:0] RANGE_RESET = {{(RANGE_W - 16) {1'b0}}, 16'hFFFF};
      wire [dw_chk_w(RANGE_W)-1:0] range_syndrome;

      assign cfg_word_wr[word] = cfg_wr_en & cfg_wr_is_range & (cfg_wr_range_idx == word);
      assign cfg_word_whole[word] = cfg_wr_all_bytes;
      assign cfg_word_inj[word] = cfg_inj_is_range & (cfg_inj_range_idx == word);
      assign cfg_word_addr[word*AXIL_ADDR_W+:AXIL_ADDR_W] = WORD_ADDR;
      assign cfg_word_syndrome[word*SYN_W+:SYN_W] = {
        {(SYN_W - dw_chk_w(RANGE_W)) {1'b0}}, range_syndrome
      };

      dw_rg_cfg_word #(
          .DATA_W     (RANGE_W),
          .RESET_VALUE(RANGE_RESET)
      ) u_word (
          .clk            (clk),
          .rst_n          (rst_n),
          .word_wr_en     (cfg_word_wr[word]),
          .word_wr_data   (cfg_range_wr_data),
          .word_wr_whole  (cfg_word_whole[word]),
          .word_inj_en    (cfg_word_inj[word]),
          .word_inj_flip  (cfg_inj_flip[RANGE_CW-1:0]),
          .word_wb_en     (cfg_word_wb[word]),
          .word_report_set(cfg_word_report[word]),
          .word_value     (rg_range[word*RANGE_W+:RANGE_W]),
          .word_single    (cfg_word_single[word]),
          .word_syndrome  (range_syndrome),
          .word_bad       (cfg_word_bad[word]),
          .word_report_due(cfg_word_due[word])
      );
    end

    for (word = 0; word < PROFILES; word = word + 1) begin : g_prof
      localparam integer CTRL_WORD = FIRST_CTRL + word;
      localparam integer MISS_WORD = FIRST_MISS + word;
      localparam integer FAIL_WORD = FIRST_FAIL + word;
      localparam [AXIL_ADDR_W-1:0] PROF_ADDR = REG_PROF_BASE + REG_PROF_STRIDE * word;
      wire [dw_chk_w(PROF_CTRL_W)-1:0] ctrl_syndrome;
      wire [SYN_W-1:0] miss_syndrome;
      wire [SYN_W-1:0] fail_syndrome;
      wire prof_selected;
      wire inj_selected;

      assign prof_selected = cfg_wr_en & (cfg_wr_prof_idx == word);
      assign inj_selected = cfg_inj_is_prof & (cfg_inj_prof_idx == word);

      assign cfg_word_wr[CTRL_WORD] = prof_selected & cfg_wr_is_ctrl & ~cfg_ctrl_refused;
      assign cfg_word_wr[MISS_WORD] = prof_selected & cfg_wr_is_miss_hi & ~cfg_stage_bad;
      assign cfg_word_wr[FAIL_WORD] = prof_selected & cfg_wr_is_fail_hi & ~cfg_stage_bad;

      // The control fields all sit in the low byte
      assign cfg_word_whole[CTRL_WORD] = cfg_wr_strb[0];
      assign cfg_word_whole[MISS_WORD] = cfg_wr_all_bytes;
      assign cfg_word_whole[FAIL_WORD] = cfg_wr_all_bytes;
      assign cfg_word_inj[CTRL_WORD] = inj_selected &
          (cfg_inj_field == REG_PROF_CTRL[PROF_FIELD_LSB-1:0]);
      assign cfg_word_inj[MISS_WORD] = inj_selected &
          (cfg_inj_field == REG_PROF_MISS_LO[PROF_FIELD_LSB-1:0]);
      assign cfg_word_inj[FAIL_WORD] = inj_selected &
          (cfg_inj_field == REG_PROF_FAIL_LO[PROF_FIELD_LSB-1:0]);

      assign cfg_word_addr[CTRL_WORD*AXIL_ADDR_W+:AXIL_ADDR_W] = PROF_ADDR + REG_PROF_CTRL;
      assign cfg_word_addr[MISS_WORD*AXIL_ADDR_W+:AXIL_ADDR_W] = PROF_ADDR + REG_PROF_MISS_LO;
      assign cfg_word_addr[FAIL_WORD*AXIL_ADDR_W+:AXIL_ADDR_W] = PROF_ADDR + REG_PROF_FAIL_LO;
      assign cfg_word_syndrome[CTRL_WORD*SYN_W+:SYN_W] = {
        {(SYN_W - dw_chk_w(PROF_CTRL_W)) {1'b0}}, ctrl_syndrome
      };
      assign cfg_word_syndrome[MISS_WORD*SYN_W+:SYN_W] = miss_syndrome;
      assign cfg_word_syndrome[FAIL_WORD*SYN_W+:SYN_W] = fail_syndrome;

      dw_rg_cfg_word #(
          .DATA_W     (PROF_CTRL_W),
          .RESET_VALUE({PROF_CTRL_W{1'b0}})
      ) u_ctrl (
          .clk            (clk),
          .rst_n          (rst_n),
          .word_wr_en     (cfg_word_wr[CTRL_WORD]),
          .word_wr_data   (cfg_ctrl_wr_data),
          .word_wr_whole  (cfg_word_whole[CTRL_WORD]),
          .word_inj_en    (cfg_word_inj[CTRL_WORD]),
          .word_inj_flip  (cfg_inj_flip[CTRL_CW-1:0]),
          .word_wb_en     (cfg_word_wb[CTRL_WORD]),
          .word_report_set(cfg_word_report[CTRL_WORD]),
          .word_value     (rg_prof_ctrl[word*PROF_CTRL_W+:PROF_CTRL_W]),
          .word_single    (cfg_word_single[CTRL_WORD]),
          .word_syndrome  (ctrl_syndrome),
          .word_bad       (cfg_word_bad[CTRL_WORD]),
          .word_report_due(cfg_word_due[CTRL_WORD])
      );

      dw_rg_cfg_word #(
          .DATA_W     (ACT_W),
          .RESET_VALUE({ACT_W{1'b0}})
      ) u_miss (
          .clk            (clk),
          .rst_n          (rst_n),
          .word_wr_en     (cfg_word_wr[MISS_WORD]),
          .word_wr_data   (cfg_miss_wr_data),
          .word_wr_whole  (cfg_word_whole[MISS_WORD]),
          .word_inj_en    (cfg_word_inj[MISS_WORD]),
          .word_inj_flip  (cfg_inj_flip[ACT_CW-1:0]),
          .word_wb_en     (cfg_word_wb[MISS_WORD]),
          .word_report_set(cfg_word_report[MISS_WORD]),
          .word_value     (rg_prof_miss[word*ACT_W+:ACT_W]),
          .word_single    (cfg_word_single[MISS_WORD]),
          .word_syndrome  (miss_syndrome),
          .word_bad       (cfg_word_bad[MISS_WORD]),
          .word_report_due(cfg_word_due[MISS_WORD])
      );

      dw_rg_cfg_word #(
          .DATA_W     (ACT_W),
          .RESET_VALUE({ACT_W{1'b0}})
      ) u_fail (
          .clk            (clk),
          .rst_n          (rst_n),
          .word_wr_en     (cfg_word_wr[FAIL_WORD]),
          .word_wr_data   (cfg_fail_wr_data),
          .word_wr_whole  (cfg_word_whole[FAIL_WORD]),
          .word_inj_en    (cfg_word_inj[FAIL_WORD]),
          .word_inj_flip  (cfg_inj_flip[ACT_CW-1:0]),
          .word_wb_en     (cfg_word_wb[FAIL_WORD]),
          .word_report_set(cfg_word_report[FAIL_WORD]),
          .word_value     (rg_prof_fail[word*ACT_W+:ACT_W]),
          .word_single    (cfg_word_single[FAIL_WORD]),
          .word_syndrome  (fail_syndrome),
          .word_bad       (cfg_word_bad[FAIL_WORD]),
          .word_report_due(cfg_word_due[FAIL_WORD])
      );
    end

    // Unused arbitration slots past the last register
    for (word = WORDS_ALL; word < SPAN; word = word + 1) begin : g_pad
      assign cfg_word_wr[word] = 1'b0;
      assign cfg_word_whole[word] = 1'b0;
      assign cfg_word_inj[word] = 1'b0;
      assign cfg_word_single[word] = 1'b0;
      assign cfg_word_bad[word] = 1'b0;
      assign cfg_word_due[word] = 1'b0;
      assign cfg_word_syndrome[word*SYN_W+:SYN_W] = {SYN_W{1'b0}};
      assign cfg_word_addr[word*AXIL_ADDR_W+:AXIL_ADDR_W] = {AXIL_ADDR_W{1'b0}};
    end
  endgenerate

  // ==========================================================================
  // Error arbitration and write-back
  // ==========================================================================

  // A single-bit error is picked, then written back and reported in the next
  // cycle while its word still shows the error, so the word being written back
  // is masked from the pick. A double-bit error is reported once per damage.
  // No pick is made while cfg_ev_stall is high, which leaves the event slot
  // two cycles later free for another source of the table.
  reg cfg_pick_valid_q;
  reg cfg_pick_ded_q;
  reg [INDEX_W-1:0] cfg_pick_index_q;

  wire [SPAN-1:0] cfg_sec_busy;
  wire [SPAN-1:0] cfg_sec_req;
  wire cfg_ded_found;
  wire [INDEX_W-1:0] cfg_ded_index;
  wire cfg_sec_found;
  wire [INDEX_W-1:0] cfg_sec_index;
  wire cfg_pick_sec_ok;
  wire cfg_pick_fire;

  assign cfg_sec_busy = (cfg_pick_valid_q & ~cfg_pick_ded_q) ?
      ({{(SPAN - 1) {1'b0}}, 1'b1} << cfg_pick_index_q) : {SPAN{1'b0}};
  assign cfg_sec_req = cfg_word_single & ~cfg_word_bad & ~cfg_sec_busy;

  dw_rg_first #(
      .WIDTH(SPAN)
  ) u_ded_first (
      .first_req  (cfg_word_due),
      .first_found(cfg_ded_found),
      .first_index(cfg_ded_index)
  );

  dw_rg_first #(
      .WIDTH(SPAN)
  ) u_sec_first (
      .first_req  (cfg_sec_req),
      .first_found(cfg_sec_found),
      .first_index(cfg_sec_index)
  );

  assign cfg_word_report = (cfg_ded_found && !cfg_ev_stall) ?
      ({{(SPAN - 1) {1'b0}}, 1'b1} << cfg_ded_index) : {SPAN{1'b0}};

  // A write or injection in the write-back cycle wins and drops the event
  assign cfg_pick_sec_ok = cfg_word_single[cfg_pick_index_q] & ~cfg_word_bad[cfg_pick_index_q] &
      ~cfg_word_wr[cfg_pick_index_q] & ~cfg_word_inj[cfg_pick_index_q];
  assign cfg_pick_fire = cfg_pick_valid_q & (cfg_pick_ded_q | cfg_pick_sec_ok);
  assign cfg_word_wb = (cfg_pick_valid_q & ~cfg_pick_ded_q & cfg_pick_sec_ok) ?
      ({{(SPAN - 1) {1'b0}}, 1'b1} << cfg_pick_index_q) : {SPAN{1'b0}};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cfg_pick_valid_q <= 1'b0;
      cfg_pick_ded_q <= 1'b0;
      cfg_pick_index_q <= {INDEX_W{1'b0}};
      cfg_ev_valid <= 1'b0;
      cfg_ev_ded <= 1'b0;
      cfg_ev_syndrome <= {LOG_SYN_W{1'b0}};
      cfg_ev_addr <= {LOG_ADDR_W{1'b0}};
    end else begin
      cfg_pick_valid_q <= (cfg_ded_found | cfg_sec_found) & ~cfg_ev_stall;
      cfg_pick_ded_q <= cfg_ded_found;
      cfg_pick_index_q <= cfg_ded_found ? cfg_ded_index : cfg_sec_index;

      cfg_ev_valid <= cfg_pick_fire;
      cfg_ev_ded <= cfg_pick_ded_q;
      cfg_ev_syndrome <= {
        {(LOG_SYN_W - SYN_W) {1'b0}}, cfg_word_syndrome[cfg_pick_index_q*SYN_W+:SYN_W]
      };
      cfg_ev_addr <= {
        {(LOG_ADDR_W - AXIL_ADDR_W) {1'b0}},
        cfg_word_addr[cfg_pick_index_q*AXIL_ADDR_W+:AXIL_ADDR_W]
      };
    end
  end

  // ==========================================================================
  // Damage marks
  // ==========================================================================

  // Lookups that took a damaged value before the rewrite can reach result
  // assembly up to LATENCY_MAX cycles later, so the mark of a rewritten
  // register is held that long and the write response waits for it.
  reg [HOLD_W-1:0] cfg_hold_count_q;
  reg [PROFILES-1:0] cfg_hold_prof_q;

  wire [WORDS_CFG-1:0] cfg_word_repaired;
  wire cfg_range_repaired;
  wire cfg_range_bad;
  wire [PROFILES-1:0] cfg_prof_repaired;
  wire [PROFILES-1:0] cfg_prof_bad;

  assign cfg_word_repaired = cfg_word_wr[WORDS_CFG-1:0] & cfg_word_whole[WORDS_CFG-1:0] &
      cfg_word_bad[WORDS_CFG-1:0];
  assign cfg_range_repaired = |cfg_word_repaired[RANGES-1:0];
  assign cfg_range_bad = |cfg_word_bad[RANGES-1:0];
  assign cfg_prof_repaired = cfg_word_repaired[FIRST_CTRL+:PROFILES] |
      cfg_word_repaired[FIRST_MISS+:PROFILES] | cfg_word_repaired[FIRST_FAIL+:PROFILES];
  assign cfg_prof_bad = cfg_word_bad[FIRST_CTRL+:PROFILES] | cfg_word_bad[FIRST_MISS+:PROFILES] |
      cfg_word_bad[FIRST_FAIL+:PROFILES];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cfg_hold_count_q <= {HOLD_W{1'b0}};
      cfg_hold_prof_q  <= {PROFILES{1'b0}};
    end else if (cfg_range_repaired || (cfg_prof_repaired != {PROFILES{1'b0}})) begin
      cfg_hold_count_q <= HOLD_LOAD;
      cfg_hold_prof_q  <= cfg_hold_prof_q | cfg_prof_repaired | {PROFILES{cfg_range_repaired}};
    end else if (cfg_hold_count_q != {HOLD_W{1'b0}}) begin
      cfg_hold_count_q <= cfg_hold_count_q - 1'b1;
      if (cfg_hold_count_q == {{(HOLD_W - 1) {1'b0}}, 1'b1}) cfg_hold_prof_q <= {PROFILES{1'b0}};
    end
  end

  assign rg_cfg_bad  = cfg_prof_bad | {PROFILES{cfg_range_bad}} | cfg_hold_prof_q;
  assign cfg_wr_hold = (cfg_hold_count_q != {HOLD_W{1'b0}});

  // ==========================================================================
  // Read data
  // ==========================================================================

  wire cfg_rd_is_range;
  wire cfg_rd_is_prof;
  wire [RANGE_IDX_W-1:0] cfg_rd_range_idx;
  wire [PROF_W-1:0] cfg_rd_prof_idx;
  wire [PROF_FIELD_LSB-1:0] cfg_rd_field;
  wire [ACT_W-1:0] cfg_rd_miss;
  wire [ACT_W-1:0] cfg_rd_fail;

  assign cfg_rd_is_range = (cfg_rd_addr >> RANGE_REGION_LSB) == RANGE_REGION;
  assign cfg_rd_is_prof = (cfg_rd_addr >> PROF_REGION_LSB) == PROF_REGION;
  assign cfg_rd_range_idx = cfg_rd_addr[RANGE_REGION_LSB-1:2];
  assign cfg_rd_prof_idx = cfg_rd_addr[PROF_REGION_LSB-1:PROF_FIELD_LSB];
  assign cfg_rd_field = {cfg_rd_addr[PROF_FIELD_LSB-1:2], 2'b00};
  assign cfg_rd_miss = rg_prof_miss[cfg_rd_prof_idx*ACT_W+:ACT_W];
  assign cfg_rd_fail = rg_prof_fail[cfg_rd_prof_idx*ACT_W+:ACT_W];

  always @(*) begin
    cfg_rd_data = {AXIL_DATA_W{1'b0}};
    if (cfg_rd_is_range) begin
      cfg_rd_data = rg_range[cfg_rd_range_idx*RANGE_W+:RANGE_W];
    end else if (cfg_rd_is_prof) begin
      if (cfg_rd_field == REG_PROF_CTRL[PROF_FIELD_LSB-1:0])
        cfg_rd_data[PROF_CTRL_W-1:0] = rg_prof_ctrl[cfg_rd_prof_idx*PROF_CTRL_W+:PROF_CTRL_W];
      if (cfg_rd_field == REG_PROF_MISS_LO[PROF_FIELD_LSB-1:0])
        cfg_rd_data = cfg_rd_miss[0+:HALF_W];
      if (cfg_rd_field == REG_PROF_MISS_HI[PROF_FIELD_LSB-1:0])
        cfg_rd_data = cfg_rd_miss[HALF_W+:HALF_W];
      if (cfg_rd_field == REG_PROF_FAIL_LO[PROF_FIELD_LSB-1:0])
        cfg_rd_data = cfg_rd_fail[0+:HALF_W];
      if (cfg_rd_field == REG_PROF_FAIL_HI[PROF_FIELD_LSB-1:0])
        cfg_rd_data = cfg_rd_fail[HALF_W+:HALF_W];
    end
  end

endmodule
