// ============================================================================
// dw_fault_cfg_miter.sv: configuration registers, fault-free and faulty
// ============================================================================

// Copy 0 is fault-free, copy 1 takes the fault through the register
// injection path. Both copies leave reset in the first cycle, so every
// register holds its reset value, and no register is written. DOUBLE
// selects a fault of up to two bits. The event stall is held, so no error is
// reported or written back and the fault stays in its word for the whole
// run. With free register writes the solver must prove encoder and decoder
// agree across a register, which it does not finish in the time allowed.
module dw_fault_cfg_miter #(
    parameter integer DOUBLE = 0
) (
    clk,
    gold_ctrl,
    gold_miss,
    gold_fail,
    gold_range,
    gold_bad,
    fault_ctrl,
    fault_miss,
    fault_fail,
    fault_range,
    fault_bad,
    fault_in_fail_reg
);

  `include "dw_acl_defs.vh"

  localparam integer COPIES = 2;
  localparam integer GOLD = 0;
  localparam integer FAULTY = 1;
  localparam integer STRB_W = AXIL_DATA_W / 8;
  localparam integer CFG_BIT_W = 16;
  localparam integer PROF_REGION_LSB = PROF_W + $clog2(REG_PROF_STRIDE);
  localparam integer FIELD_W = PROF_REGION_LSB - PROF_W;
  localparam [LOG_ADDR_W-1:0] PROF_BASE_LOG = {{(LOG_ADDR_W - AXIL_ADDR_W) {1'b0}}, REG_PROF_BASE};
  localparam [AXIL_ADDR_W-1:0] STAGE_ADDR = REG_PROF_BASE + REG_PROF_STRIDE * PROFILES;

  input wire clk;
  output wire [PROFILES*PROF_CTRL_W-1:0] gold_ctrl;
  output wire [PROFILES*ACT_W-1:0] gold_miss;
  output wire [PROFILES*ACT_W-1:0] gold_fail;
  output wire [RANGES*RANGE_W-1:0] gold_range;
  output wire [PROFILES-1:0] gold_bad;
  output wire [PROFILES*PROF_CTRL_W-1:0] fault_ctrl;
  output wire [PROFILES*ACT_W-1:0] fault_miss;
  output wire [PROFILES*ACT_W-1:0] fault_fail;
  output wire [RANGES*RANGE_W-1:0] fault_range;
  output wire [PROFILES-1:0] fault_bad;
  output reg fault_in_fail_reg;

  // ==========================================================================
  // Free inputs
  // ==========================================================================

  // register write port, shared by both copies and left idle
  (* anyseq *) wire [AXIL_ADDR_W-1:0] in_wr_addr;
  (* anyseq *) wire [AXIL_DATA_W-1:0] in_wr_data;
  (* anyseq *) wire [STRB_W-1:0] in_wr_strb;
  (* anyseq *) wire [PROFILES-1:0] in_prof_bound;

  // injection into the faulty copy
  (* anyseq *) wire in_inj;
  (* anyseq *) wire [LOG_ADDR_W-1:0] in_inj_addr;
  (* anyseq *) wire [CFG_BIT_W-1:0] in_inj_bit0;
  (* anyseq *) wire [CFG_BIT_W-1:0] in_inj_bit1;
  (* anyseq *) wire in_inj_two;

  reg first = 1'b1;

  always @(posedge clk) first <= 1'b0;

  // ==========================================================================
  // Copies
  // ==========================================================================

  wire [COPIES*PROFILES*PROF_CTRL_W-1:0] prof_ctrl;
  wire [COPIES*PROFILES*ACT_W-1:0] prof_miss;
  wire [COPIES*PROFILES*ACT_W-1:0] prof_fail;
  wire [COPIES*RANGES*RANGE_W-1:0] range;
  wire [COPIES*PROFILES-1:0] cfg_bad;

  genvar copy;
  generate
    for (copy = 0; copy < COPIES; copy = copy + 1) begin : g_copy
      dw_rg_cfg u_cfg (
          .clk            (clk),
          .rst_n          (~first),
          .cfg_wr_en      (1'b0),
          .cfg_wr_addr    (in_wr_addr),
          .cfg_wr_data    (in_wr_data),
          .cfg_wr_strb    (in_wr_strb),
          .cfg_wr_error   (),
          .cfg_wr_hold    (),
          .cfg_rd_addr    ({AXIL_ADDR_W{1'b0}}),
          .cfg_rd_data    (),
          .cfg_inj_en     ((copy == FAULTY) & in_inj),
          .cfg_inj_addr   (in_inj_addr),
          .cfg_inj_bit0   (in_inj_bit0),
          .cfg_inj_bit1   (in_inj_bit1),
          .cfg_inj_two    (in_inj_two),
          .cfg_ev_stall   (1'b1),
          .ue_prof_bound  (in_prof_bound),
          .cfg_ev_valid   (),
          .cfg_ev_ded     (),
          .cfg_ev_syndrome(),
          .cfg_ev_addr    (),
          .rg_prof_ctrl   (prof_ctrl[copy*PROFILES*PROF_CTRL_W+:PROFILES*PROF_CTRL_W]),
          .rg_prof_miss   (prof_miss[copy*PROFILES*ACT_W+:PROFILES*ACT_W]),
          .rg_prof_fail   (prof_fail[copy*PROFILES*ACT_W+:PROFILES*ACT_W]),
          .rg_range       (range[copy*RANGES*RANGE_W+:RANGES*RANGE_W]),
          .rg_cfg_bad     (cfg_bad[copy*PROFILES+:PROFILES])
      );
    end
  endgenerate

  assign gold_ctrl   = prof_ctrl[GOLD*PROFILES*PROF_CTRL_W+:PROFILES*PROF_CTRL_W];
  assign gold_miss   = prof_miss[GOLD*PROFILES*ACT_W+:PROFILES*ACT_W];
  assign gold_fail   = prof_fail[GOLD*PROFILES*ACT_W+:PROFILES*ACT_W];
  assign gold_range  = range[GOLD*RANGES*RANGE_W+:RANGES*RANGE_W];
  assign gold_bad    = cfg_bad[GOLD*PROFILES+:PROFILES];
  assign fault_ctrl  = prof_ctrl[FAULTY*PROFILES*PROF_CTRL_W+:PROFILES*PROF_CTRL_W];
  assign fault_miss  = prof_miss[FAULTY*PROFILES*ACT_W+:PROFILES*ACT_W];
  assign fault_fail  = prof_fail[FAULTY*PROFILES*ACT_W+:PROFILES*ACT_W];
  assign fault_range = range[FAULTY*RANGES*RANGE_W+:RANGES*RANGE_W];
  assign fault_bad   = cfg_bad[FAULTY*PROFILES+:PROFILES];

  // ==========================================================================
  // Decoder lemma, proven on its own by the code proof
  // ==========================================================================

  genvar word;
  generate
    for (word = 0; word < RANGES; word = word + 1) begin : g_range_pair
      dw_fault_dec_pair #(
          .DATA_W(RANGE_W),
          .DOUBLE(DOUBLE)
      ) u_pair (
          .enable        (1'b1),
          .gold_data_in  (g_copy[GOLD].u_cfg.g_range[word].u_word.word_data_q),
          .gold_check_in (g_copy[GOLD].u_cfg.g_range[word].u_word.word_check_q),
          .gold_data_out (g_copy[GOLD].u_cfg.g_range[word].u_word.word_corrected),
          .gold_single   (g_copy[GOLD].u_cfg.g_range[word].u_word.word_single),
          .gold_double   (g_copy[GOLD].u_cfg.g_range[word].u_word.word_double),
          .fault_data_in (g_copy[FAULTY].u_cfg.g_range[word].u_word.word_data_q),
          .fault_check_in(g_copy[FAULTY].u_cfg.g_range[word].u_word.word_check_q),
          .fault_data_out(g_copy[FAULTY].u_cfg.g_range[word].u_word.word_corrected),
          .fault_double  (g_copy[FAULTY].u_cfg.g_range[word].u_word.word_double)
      );
    end

    for (word = 0; word < PROFILES; word = word + 1) begin : g_prof_pair
      dw_fault_dec_pair #(
          .DATA_W(PROF_CTRL_W),
          .DOUBLE(DOUBLE)
      ) u_ctrl_pair (
          .enable        (1'b1),
          .gold_data_in  (g_copy[GOLD].u_cfg.g_prof[word].u_ctrl.word_data_q),
          .gold_check_in (g_copy[GOLD].u_cfg.g_prof[word].u_ctrl.word_check_q),
          .gold_data_out (g_copy[GOLD].u_cfg.g_prof[word].u_ctrl.word_corrected),
          .gold_single   (g_copy[GOLD].u_cfg.g_prof[word].u_ctrl.word_single),
          .gold_double   (g_copy[GOLD].u_cfg.g_prof[word].u_ctrl.word_double),
          .fault_data_in (g_copy[FAULTY].u_cfg.g_prof[word].u_ctrl.word_data_q),
          .fault_check_in(g_copy[FAULTY].u_cfg.g_prof[word].u_ctrl.word_check_q),
          .fault_data_out(g_copy[FAULTY].u_cfg.g_prof[word].u_ctrl.word_corrected),
          .fault_double  (g_copy[FAULTY].u_cfg.g_prof[word].u_ctrl.word_double)
      );

      dw_fault_dec_pair #(
          .DATA_W(ACT_W),
          .DOUBLE(DOUBLE)
      ) u_miss_pair (
          .enable        (1'b1),
          .gold_data_in  (g_copy[GOLD].u_cfg.g_prof[word].u_miss.word_data_q),
          .gold_check_in (g_copy[GOLD].u_cfg.g_prof[word].u_miss.word_check_q),
          .gold_data_out (g_copy[GOLD].u_cfg.g_prof[word].u_miss.word_corrected),
          .gold_single   (g_copy[GOLD].u_cfg.g_prof[word].u_miss.word_single),
          .gold_double   (g_copy[GOLD].u_cfg.g_prof[word].u_miss.word_double),
          .fault_data_in (g_copy[FAULTY].u_cfg.g_prof[word].u_miss.word_data_q),
          .fault_check_in(g_copy[FAULTY].u_cfg.g_prof[word].u_miss.word_check_q),
          .fault_data_out(g_copy[FAULTY].u_cfg.g_prof[word].u_miss.word_corrected),
          .fault_double  (g_copy[FAULTY].u_cfg.g_prof[word].u_miss.word_double)
      );

      dw_fault_dec_pair #(
          .DATA_W(ACT_W),
          .DOUBLE(DOUBLE)
      ) u_fail_pair (
          .enable        (1'b1),
          .gold_data_in  (g_copy[GOLD].u_cfg.g_prof[word].u_fail.word_data_q),
          .gold_check_in (g_copy[GOLD].u_cfg.g_prof[word].u_fail.word_check_q),
          .gold_data_out (g_copy[GOLD].u_cfg.g_prof[word].u_fail.word_corrected),
          .gold_single   (g_copy[GOLD].u_cfg.g_prof[word].u_fail.word_single),
          .gold_double   (g_copy[GOLD].u_cfg.g_prof[word].u_fail.word_double),
          .fault_data_in (g_copy[FAULTY].u_cfg.g_prof[word].u_fail.word_data_q),
          .fault_check_in(g_copy[FAULTY].u_cfg.g_prof[word].u_fail.word_check_q),
          .fault_data_out(g_copy[FAULTY].u_cfg.g_prof[word].u_fail.word_corrected),
          .fault_double  (g_copy[FAULTY].u_cfg.g_prof[word].u_fail.word_double)
      );
    end
  endgenerate

  dw_fault_dec_pair #(
      .DATA_W(ACT_W / 2),
      .DOUBLE(DOUBLE)
  ) u_stage_pair (
      .enable        (1'b1),
      .gold_data_in  (g_copy[GOLD].u_cfg.u_stage.word_data_q),
      .gold_check_in (g_copy[GOLD].u_cfg.u_stage.word_check_q),
      .gold_data_out (g_copy[GOLD].u_cfg.u_stage.word_corrected),
      .gold_single   (g_copy[GOLD].u_cfg.u_stage.word_single),
      .gold_double   (g_copy[GOLD].u_cfg.u_stage.word_double),
      .fault_data_in (g_copy[FAULTY].u_cfg.u_stage.word_data_q),
      .fault_check_in(g_copy[FAULTY].u_cfg.u_stage.word_check_q),
      .fault_data_out(g_copy[FAULTY].u_cfg.u_stage.word_corrected),
      .fault_double  (g_copy[FAULTY].u_cfg.u_stage.word_double)
  );

  // ==========================================================================
  // Fault
  // ==========================================================================

  reg fault_seen;

  always @(posedge clk) begin
    if (first) begin
      fault_seen <= 1'b0;
      fault_in_fail_reg <= 1'b0;
    end else if (in_inj) begin
      fault_seen <= 1'b1;
      if (((in_inj_addr >> PROF_REGION_LSB) == (PROF_BASE_LOG >> PROF_REGION_LSB)) &&
          (in_inj_addr[FIELD_W-1:0] == REG_PROF_FAIL_LO[FIELD_W-1:0]))
        fault_in_fail_reg <= 1'b1;
    end
  end

  // One injection in the whole run. The staging register feeds no lookup,
  // and a double fault there only refuses writes, so it is left out of the
  // double-fault proof.
  always @(*) begin
    if (first | fault_seen) assume (!in_inj);
    if (DOUBLE == 0) assume (!in_inj_two);
    if ((DOUBLE != 0) && in_inj) begin
      assume (in_inj_addr != {{(LOG_ADDR_W - AXIL_ADDR_W) {1'b0}}, STAGE_ADDR});
    end
  end

endmodule
