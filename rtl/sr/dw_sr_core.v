// ============================================================================
// dw_sr_core.v: error table, scrubber, injection and token ports
// ============================================================================

module dw_sr_core (
    clk,
    rst_n,
    acl_init_done,
    rg_scrub_en,
    rg_scrub_ivl,
    rg_inj_go,
    rg_inj_table,
    rg_inj_addr,
    rg_inj_bit0,
    rg_inj_bit1,
    rg_inj_two,
    sr_inj_done,
    sr_err_valid,
    sr_err_ded,
    sr_err_table,
    sr_err_syndrome,
    sr_err_addr,
    sr_drop_valid,
    sr_scrub_pass,
    sr_tok_pri_valid,
    sr_tok_pri_ready,
    sr_tok_pri_data,
    sr_tok_bub_valid,
    sr_tok_bub_ready,
    sr_tok_bub_data,
    bv_err_valid,
    bv_err_ded,
    bv_err_table,
    bv_err_row,
    bv_err_stage,
    bv_err_word,
    bv_err_bit,
    bv_err_value,
    bv_err_syndrome,
    at_err_valid,
    at_err_ded,
    at_err_pos,
    at_err_syndrome,
    at_err_bit,
    at_err_value,
    sh_err_valid,
    sh_err_ded,
    sh_err_table,
    sh_err_syndrome,
    sh_err_addr,
    sh_err_ready,
    ss_slot_tok,
    sr_sh_scrub_go,
    sh_scrub_done,
    sr_sh_inj_go,
    sr_sh_inj_table,
    sr_sh_inj_addr,
    sr_sh_inj_bit0,
    sr_sh_inj_bit1,
    sr_sh_inj_two,
    sh_inj_done,
    pd_ded_valid,
    pd_ded_ready,
    pd_ded_table,
    pd_ded_row,
    pd_ded_stage,
    pd_ded_word,
    pd_ded_pos,
    pd_ded_age,
    rb_done_valid,
    rb_done_table,
    rb_done_row,
    rb_done_stage,
    rb_done_word,
    rb_done_pos,
    rb_tok_valid,
    rb_tok_ready,
    rb_tok_data
);

  `include "dw_acl_defs.vh"
  `include "dw_sr_defs.vh"

  // ==========================================================================
  // Ports
  // ==========================================================================

  input wire clk;
  input wire rst_n;
  input wire acl_init_done;

  input wire rg_scrub_en;
  input wire [31:0] rg_scrub_ivl;
  input wire rg_inj_go;
  input wire [ERR_TABLE_W-1:0] rg_inj_table;
  input wire [LOG_ADDR_W-1:0] rg_inj_addr;
  input wire [INJ_BIT_IN_W-1:0] rg_inj_bit0;
  input wire [INJ_BIT_IN_W-1:0] rg_inj_bit1;
  input wire rg_inj_two;
  output wire sr_inj_done;

  output wire sr_err_valid;
  output wire sr_err_ded;
  output wire [ERR_TABLE_W-1:0] sr_err_table;
  output wire [LOG_SYN_W-1:0] sr_err_syndrome;
  output wire [LOG_ADDR_W-1:0] sr_err_addr;
  output wire sr_drop_valid;
  output wire sr_scrub_pass;

  output wire sr_tok_pri_valid;
  input wire sr_tok_pri_ready;
  output wire [TOK_W-1:0] sr_tok_pri_data;
  output wire sr_tok_bub_valid;
  input wire sr_tok_bub_ready;
  output wire [TOK_W-1:0] sr_tok_bub_data;

  input wire bv_err_valid;
  input wire bv_err_ded;
  input wire [ERR_TABLE_W-1:0] bv_err_table;
  input wire [ROW_W-1:0] bv_err_row;
  input wire [STAGE_W-1:0] bv_err_stage;
  input wire [WORD_W-1:0] bv_err_word;
  input wire [WB_BIT_W-1:0] bv_err_bit;
  input wire bv_err_value;
  input wire [ARR_CHK_W-1:0] bv_err_syndrome;

  input wire at_err_valid;
  input wire at_err_ded;
  input wire [POS_W-1:0] at_err_pos;
  input wire [AT_CHK_W-1:0] at_err_syndrome;
  input wire [WB_BIT_W-1:0] at_err_bit;
  input wire at_err_value;

  input wire sh_err_valid;
  input wire sh_err_ded;
  input wire [ERR_TABLE_W-1:0] sh_err_table;
  input wire [LOG_SYN_W-1:0] sh_err_syndrome;
  input wire [LOG_ADDR_W-1:0] sh_err_addr;
  output wire sh_err_ready;

  input wire [TOK_W-1:0] ss_slot_tok;

  output wire sr_sh_scrub_go;
  input wire sh_scrub_done;
  output wire sr_sh_inj_go;
  output wire [ERR_TABLE_W-1:0] sr_sh_inj_table;
  output wire [LOG_ADDR_W-1:0] sr_sh_inj_addr;
  output wire [INJ_BIT_IN_W-1:0] sr_sh_inj_bit0;
  output wire [INJ_BIT_IN_W-1:0] sr_sh_inj_bit1;
  output wire sr_sh_inj_two;
  input wire sh_inj_done;

  output wire pd_ded_valid;
  input wire pd_ded_ready;
  output wire [ERR_TABLE_W-1:0] pd_ded_table;
  output wire [ROW_W-1:0] pd_ded_row;
  output wire [STAGE_W-1:0] pd_ded_stage;
  output wire [WORD_W-1:0] pd_ded_word;
  output wire [POS_W-1:0] pd_ded_pos;
  output wire [PEND_AGE_W-1:0] pd_ded_age;

  input wire rb_done_valid;
  input wire [ERR_TABLE_W-1:0] rb_done_table;
  input wire [ROW_W-1:0] rb_done_row;
  input wire [STAGE_W-1:0] rb_done_stage;
  input wire [WORD_W-1:0] rb_done_word;
  input wire [POS_W-1:0] rb_done_pos;

  input wire rb_tok_valid;
  output wire rb_tok_ready;
  input wire [TOK_W-1:0] rb_tok_data;

  // ==========================================================================
  // Pending-error table
  // ==========================================================================

  wire pd_wb_valid;
  wire pd_wb_ready;
  wire [TOK_W-1:0] pd_wb_data;
  wire pd_wb_shown;
  wire pd_overflow;
  // Entry state is read by the bound checker only
  /* verilator lint_save */
  /* verilator lint_off UNUSEDSIGNAL */
  wire [PEND_ENTRIES*PS_W-1:0] pd_entry_state;
  wire [PEND_ENTRIES*PEND_KEY_W-1:0] pd_entry_key;
  /* verilator lint_restore */

  dw_sr_pend u_pend (
      .clk            (clk),
      .rst_n          (rst_n),
      .bv_err_valid   (bv_err_valid),
      .bv_err_ded     (bv_err_ded),
      .bv_err_table   (bv_err_table),
      .bv_err_row     (bv_err_row),
      .bv_err_stage   (bv_err_stage),
      .bv_err_word    (bv_err_word),
      .bv_err_bit     (bv_err_bit),
      .bv_err_value   (bv_err_value),
      .bv_err_syndrome(bv_err_syndrome),
      .at_err_valid   (at_err_valid),
      .at_err_ded     (at_err_ded),
      .at_err_pos     (at_err_pos),
      .at_err_syndrome(at_err_syndrome),
      .at_err_bit     (at_err_bit),
      .at_err_value   (at_err_value),
      .sh_err_valid   (sh_err_valid),
      .sh_err_ded     (sh_err_ded),
      .sh_err_table   (sh_err_table),
      .sh_err_syndrome(sh_err_syndrome),
      .sh_err_addr    (sh_err_addr),
      .sh_err_ready   (sh_err_ready),
      .ss_slot_tok    (ss_slot_tok),
      .pd_wb_valid    (pd_wb_valid),
      .pd_wb_ready    (pd_wb_ready),
      .pd_wb_data     (pd_wb_data),
      .pd_wb_shown    (pd_wb_shown),
      .pd_ded_valid   (pd_ded_valid),
      .pd_ded_ready   (pd_ded_ready),
      .pd_ded_table   (pd_ded_table),
      .pd_ded_row     (pd_ded_row),
      .pd_ded_stage   (pd_ded_stage),
      .pd_ded_word    (pd_ded_word),
      .pd_ded_pos     (pd_ded_pos),
      .pd_ded_age     (pd_ded_age),
      .rb_done_valid  (rb_done_valid),
      .rb_done_table  (rb_done_table),
      .rb_done_row    (rb_done_row),
      .rb_done_stage  (rb_done_stage),
      .rb_done_word   (rb_done_word),
      .rb_done_pos    (rb_done_pos),
      .sr_err_valid   (sr_err_valid),
      .sr_err_ded     (sr_err_ded),
      .sr_err_table   (sr_err_table),
      .sr_err_syndrome(sr_err_syndrome),
      .sr_err_addr    (sr_err_addr),
      .sr_drop_valid  (sr_drop_valid),
      .pd_overflow    (pd_overflow),
      .pd_entry_state (pd_entry_state),
      .pd_entry_key   (pd_entry_key)
  );

  // ==========================================================================
  // Scrubber
  // ==========================================================================

  wire sc_tok_valid;
  wire sc_tok_ready;
  wire [TOK_W-1:0] sc_tok_data;

  dw_sr_scrub u_scrub (
      .clk           (clk),
      .rst_n         (rst_n),
      .acl_init_done (acl_init_done),
      .rg_scrub_en   (rg_scrub_en),
      .rg_scrub_ivl  (rg_scrub_ivl),
      .pd_overflow   (pd_overflow),
      .sc_tok_valid  (sc_tok_valid),
      .sc_tok_ready  (sc_tok_ready),
      .sc_tok_data   (sc_tok_data),
      .sr_sh_scrub_go(sr_sh_scrub_go),
      .sh_scrub_done (sh_scrub_done),
      .sr_scrub_pass (sr_scrub_pass)
  );

  // ==========================================================================
  // Injection
  // ==========================================================================

  wire in_tok_valid;
  wire in_tok_ready;
  wire [TOK_W-1:0] in_tok_data;
  // The scheduler keeps the slot after an array injection free, so the gap
  // flag is read by the bound checker only
  /* verilator lint_save */
  /* verilator lint_off UNUSEDSIGNAL */
  /* verilator lint_restore */

  dw_sr_inj u_inj (
      .clk            (clk),
      .rst_n          (rst_n),
      .acl_init_done  (acl_init_done),
      .rg_inj_go      (rg_inj_go),
      .rg_inj_table   (rg_inj_table),
      .rg_inj_addr    (rg_inj_addr),
      .rg_inj_bit0    (rg_inj_bit0),
      .rg_inj_bit1    (rg_inj_bit1),
      .rg_inj_two     (rg_inj_two),
      .in_tok_valid   (in_tok_valid),
      .in_tok_ready   (in_tok_ready),
      .in_tok_data    (in_tok_data),
      .sr_sh_inj_go   (sr_sh_inj_go),
      .sr_sh_inj_table(sr_sh_inj_table),
      .sr_sh_inj_addr (sr_sh_inj_addr),
      .sr_sh_inj_bit0 (sr_sh_inj_bit0),
      .sr_sh_inj_bit1 (sr_sh_inj_bit1),
      .sr_sh_inj_two  (sr_sh_inj_two),
      .sh_inj_done    (sh_inj_done),
      .sr_inj_done    (sr_inj_done)
  );

  // ==========================================================================
  // Token ports
  // ==========================================================================

  dw_sr_mux u_mux (
      .clk             (clk),
      .rst_n           (rst_n),
      .rb_tok_valid    (rb_tok_valid),
      .rb_tok_ready    (rb_tok_ready),
      .rb_tok_data     (rb_tok_data),
      .pd_wb_valid     (pd_wb_valid),
      .pd_wb_ready     (pd_wb_ready),
      .pd_wb_data      (pd_wb_data),
      .pd_wb_shown     (pd_wb_shown),
      .in_tok_valid    (in_tok_valid),
      .in_tok_ready    (in_tok_ready),
      .in_tok_data     (in_tok_data),
      .sc_tok_valid    (sc_tok_valid),
      .sc_tok_ready    (sc_tok_ready),
      .sc_tok_data     (sc_tok_data),
      .sr_tok_pri_valid(sr_tok_pri_valid),
      .sr_tok_pri_ready(sr_tok_pri_ready),
      .sr_tok_pri_data (sr_tok_pri_data),
      .sr_tok_bub_valid(sr_tok_bub_valid),
      .sr_tok_bub_ready(sr_tok_bub_ready),
      .sr_tok_bub_data (sr_tok_bub_data)
  );

endmodule
