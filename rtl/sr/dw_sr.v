// ============================================================================
// dw_sr.v: scrubber and repair engine
// ============================================================================

module dw_sr (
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
    sr_shadow_lost,
    sr_scrub_pass,
    sr_rbd_done,
    sr_rbd_cycles,
    sr_repair_open,
    sr_tok_pri_valid,
    sr_tok_pri_ready,
    sr_tok_pri_data,
    sr_tok_bub_valid,
    sr_tok_bub_ready,
    sr_tok_bub_data,
    sr_rep_data,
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
    ss_slot_tok,
    sr_lock_req,
    ue_lock_ack,
    ue_lost_fixed_valid,
    ue_lost_fixed_row,
    ss_bind_copy_ok,
    ue_bind_lost,
    sr_sh_rd_req,
    sr_sh_rd_addr,
    sh_sr_rd_gnt,
    sh_sr_rd_valid,
    sh_sr_rd_value,
    sh_sr_rd_mask,
    sh_sr_rd_meta,
    sh_sr_rd_ded,
    sh_sr_rd_free,
    sh_err_valid,
    sh_err_ded,
    sh_err_table,
    sh_err_syndrome,
    sh_err_addr,
    sh_err_ready,
    sh_shadow_lost,
    sr_sh_scrub_go,
    sh_scrub_done,
    sr_sh_inj_go,
    sr_sh_inj_table,
    sr_sh_inj_addr,
    sr_sh_inj_bit0,
    sr_sh_inj_bit1,
    sr_sh_inj_two,
    sh_inj_done
);

  `include "dw_acl_defs.vh"
  `include "dw_sr_defs.vh"

  localparam integer BANKS = SH_PBANKS;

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
  output wire sr_shadow_lost;
  output wire sr_scrub_pass;
  output wire sr_rbd_done;
  output wire [15:0] sr_rbd_cycles;
  output wire sr_repair_open;

  output wire sr_tok_pri_valid;
  input wire sr_tok_pri_ready;
  output wire [TOK_W-1:0] sr_tok_pri_data;
  output wire sr_tok_bub_valid;
  input wire sr_tok_bub_ready;
  output wire [TOK_W-1:0] sr_tok_bub_data;
  output wire [ARR_CW_W-1:0] sr_rep_data;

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

  input wire [TOK_W-1:0] ss_slot_tok;

  output wire [ROWS-1:0] sr_lock_req;
  input wire [ROWS-1:0] ue_lock_ack;
  input wire ue_lost_fixed_valid;
  input wire [ROW_W-1:0] ue_lost_fixed_row;
  input wire [PAIRS-1:0] ss_bind_copy_ok;
  input wire [PAIRS-1:0] ue_bind_lost;

  output wire [BANKS-1:0] sr_sh_rd_req;
  output wire [BANKS*SH_ADDR_W-1:0] sr_sh_rd_addr;
  input wire [BANKS-1:0] sh_sr_rd_gnt;
  input wire [BANKS-1:0] sh_sr_rd_valid;
  input wire [BANKS*KEY_BITS-1:0] sh_sr_rd_value;
  input wire [BANKS*KEY_BITS-1:0] sh_sr_rd_mask;
  input wire [BANKS*SH_META_W-1:0] sh_sr_rd_meta;
  input wire [BANKS-1:0] sh_sr_rd_ded;
  input wire [BANKS-1:0] sh_sr_rd_free;

  input wire sh_err_valid;
  input wire sh_err_ded;
  input wire [ERR_TABLE_W-1:0] sh_err_table;
  input wire [LOG_SYN_W-1:0] sh_err_syndrome;
  input wire [LOG_ADDR_W-1:0] sh_err_addr;
  output wire sh_err_ready;
  input wire sh_shadow_lost;

  output wire sr_sh_scrub_go;
  input wire sh_scrub_done;
  output wire sr_sh_inj_go;
  output wire [ERR_TABLE_W-1:0] sr_sh_inj_table;
  output wire [LOG_ADDR_W-1:0] sr_sh_inj_addr;
  output wire [INJ_BIT_IN_W-1:0] sr_sh_inj_bit0;
  output wire [INJ_BIT_IN_W-1:0] sr_sh_inj_bit1;
  output wire sr_sh_inj_two;
  input wire sh_inj_done;

  // ==========================================================================
  // Error table, scrubber, injection and token ports
  // ==========================================================================

  wire pd_ded_valid;
  wire pd_ded_ready;
  wire [ERR_TABLE_W-1:0] pd_ded_table;
  wire [ROW_W-1:0] pd_ded_row;
  wire [STAGE_W-1:0] pd_ded_stage;
  wire [WORD_W-1:0] pd_ded_word;
  wire [POS_W-1:0] pd_ded_pos;
  wire [PEND_AGE_W-1:0] pd_ded_age;
  wire rb_done_valid;
  wire [ERR_TABLE_W-1:0] rb_done_table;
  wire [ROW_W-1:0] rb_done_row;
  wire [STAGE_W-1:0] rb_done_stage;
  wire [WORD_W-1:0] rb_done_word;
  wire [POS_W-1:0] rb_done_pos;
  wire rb_tok_valid;
  wire rb_tok_ready;
  wire [TOK_W-1:0] rb_tok_data;

  dw_sr_core u_core (
      .clk             (clk),
      .rst_n           (rst_n),
      .acl_init_done   (acl_init_done),
      .rg_scrub_en     (rg_scrub_en),
      .rg_scrub_ivl    (rg_scrub_ivl),
      .rg_inj_go       (rg_inj_go),
      .rg_inj_table    (rg_inj_table),
      .rg_inj_addr     (rg_inj_addr),
      .rg_inj_bit0     (rg_inj_bit0),
      .rg_inj_bit1     (rg_inj_bit1),
      .rg_inj_two      (rg_inj_two),
      .sr_inj_done     (sr_inj_done),
      .sr_err_valid    (sr_err_valid),
      .sr_err_ded      (sr_err_ded),
      .sr_err_table    (sr_err_table),
      .sr_err_syndrome (sr_err_syndrome),
      .sr_err_addr     (sr_err_addr),
      .sr_drop_valid   (sr_drop_valid),
      .sr_scrub_pass   (sr_scrub_pass),
      .sr_tok_pri_valid(sr_tok_pri_valid),
      .sr_tok_pri_ready(sr_tok_pri_ready),
      .sr_tok_pri_data (sr_tok_pri_data),
      .sr_tok_bub_valid(sr_tok_bub_valid),
      .sr_tok_bub_ready(sr_tok_bub_ready),
      .sr_tok_bub_data (sr_tok_bub_data),
      .bv_err_valid    (bv_err_valid),
      .bv_err_ded      (bv_err_ded),
      .bv_err_table    (bv_err_table),
      .bv_err_row      (bv_err_row),
      .bv_err_stage    (bv_err_stage),
      .bv_err_word     (bv_err_word),
      .bv_err_bit      (bv_err_bit),
      .bv_err_value    (bv_err_value),
      .bv_err_syndrome (bv_err_syndrome),
      .at_err_valid    (at_err_valid),
      .at_err_ded      (at_err_ded),
      .at_err_pos      (at_err_pos),
      .at_err_syndrome (at_err_syndrome),
      .at_err_bit      (at_err_bit),
      .at_err_value    (at_err_value),
      .sh_err_valid    (sh_err_valid),
      .sh_err_ded      (sh_err_ded),
      .sh_err_table    (sh_err_table),
      .sh_err_syndrome (sh_err_syndrome),
      .sh_err_addr     (sh_err_addr),
      .sh_err_ready    (sh_err_ready),
      .ss_slot_tok     (ss_slot_tok),
      .sr_sh_scrub_go  (sr_sh_scrub_go),
      .sh_scrub_done   (sh_scrub_done),
      .sr_sh_inj_go    (sr_sh_inj_go),
      .sr_sh_inj_table (sr_sh_inj_table),
      .sr_sh_inj_addr  (sr_sh_inj_addr),
      .sr_sh_inj_bit0  (sr_sh_inj_bit0),
      .sr_sh_inj_bit1  (sr_sh_inj_bit1),
      .sr_sh_inj_two   (sr_sh_inj_two),
      .sh_inj_done     (sh_inj_done),
      .pd_ded_valid    (pd_ded_valid),
      .pd_ded_ready    (pd_ded_ready),
      .pd_ded_table    (pd_ded_table),
      .pd_ded_row      (pd_ded_row),
      .pd_ded_stage    (pd_ded_stage),
      .pd_ded_word     (pd_ded_word),
      .pd_ded_pos      (pd_ded_pos),
      .pd_ded_age      (pd_ded_age),
      .rb_done_valid   (rb_done_valid),
      .rb_done_table   (rb_done_table),
      .rb_done_row     (rb_done_row),
      .rb_done_stage   (rb_done_stage),
      .rb_done_word    (rb_done_word),
      .rb_done_pos     (rb_done_pos),
      .rb_tok_valid    (rb_tok_valid),
      .rb_tok_ready    (rb_tok_ready),
      .rb_tok_data     (rb_tok_data)
  );

  // ==========================================================================
  // Rebuild engine
  // ==========================================================================

  dw_sr_rbd u_rbd (
      .clk                (clk),
      .rst_n              (rst_n),
      .pd_ded_valid       (pd_ded_valid),
      .pd_ded_ready       (pd_ded_ready),
      .pd_ded_table       (pd_ded_table),
      .pd_ded_row         (pd_ded_row),
      .pd_ded_stage       (pd_ded_stage),
      .pd_ded_word        (pd_ded_word),
      .pd_ded_pos         (pd_ded_pos),
      .pd_ded_age         (pd_ded_age),
      .rb_done_valid      (rb_done_valid),
      .rb_done_table      (rb_done_table),
      .rb_done_row        (rb_done_row),
      .rb_done_stage      (rb_done_stage),
      .rb_done_word       (rb_done_word),
      .rb_done_pos        (rb_done_pos),
      .rb_tok_valid       (rb_tok_valid),
      .rb_tok_ready       (rb_tok_ready),
      .rb_tok_data        (rb_tok_data),
      .rb_rep_data        (sr_rep_data),
      .sr_lock_req        (sr_lock_req),
      .ue_lock_ack        (ue_lock_ack),
      .ue_lost_fixed_valid(ue_lost_fixed_valid),
      .ue_lost_fixed_row  (ue_lost_fixed_row),
      .ss_bind_copy_ok    (ss_bind_copy_ok),
      .ue_bind_lost       (ue_bind_lost),
      .rb_sh_rd_req       (sr_sh_rd_req),
      .rb_sh_rd_addr      (sr_sh_rd_addr),
      .sh_rb_rd_gnt       (sh_sr_rd_gnt),
      .sh_rb_rd_valid     (sh_sr_rd_valid),
      .sh_rb_rd_value     (sh_sr_rd_value),
      .sh_rb_rd_mask      (sh_sr_rd_mask),
      .sh_rb_rd_meta      (sh_sr_rd_meta),
      .sh_rb_rd_ded       (sh_sr_rd_ded),
      .sh_rb_rd_free      (sh_sr_rd_free),
      .sh_shadow_lost     (sh_shadow_lost),
      .rb_open            (sr_repair_open),
      .rb_stat_done       (sr_rbd_done),
      .rb_stat_cycles     (sr_rbd_cycles),
      .rb_shadow_lost     (sr_shadow_lost)
  );

endmodule
