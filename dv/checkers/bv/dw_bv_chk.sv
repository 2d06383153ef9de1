// ============================================================================
// dw_bv_chk.sv: array slot rules, latency and error events
// ============================================================================

module dw_bv_chk (
    clk,
    rst_n,
    ss_slot_tok,
    ss_slot_side,
    sr_rep_data,
    bv_init_done,
    bv_out_side,
    bv_row_ev_valid,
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

  // Slot entry to bv_out_*
  localparam int LATENCY = STAGES + 2;
  localparam int VAL_CW_W = VAL_DATA_W + VAL_CHK_W;

  input logic clk;
  input logic rst_n;
  input logic [TOK_W-1:0] ss_slot_tok;
  input logic [SIDE_W-1:0] ss_slot_side;
  input logic [ARR_CW_W-1:0] sr_rep_data;
  input logic bv_init_done;
  input logic [SIDE_W-1:0] bv_out_side;
  input logic [ROWS-1:0] bv_row_ev_valid;
  input logic bv_err_valid;
  input logic bv_err_ded;
  input logic [ERR_TABLE_W-1:0] bv_err_table;
  input logic [ROW_W-1:0] bv_err_row;
  input logic [STAGE_W-1:0] bv_err_stage;
  input logic [WORD_W-1:0] bv_err_word;
  input logic [WB_BIT_W-1:0] bv_err_bit;
  input logic bv_err_value;
  input logic [ARR_CHK_W-1:0] bv_err_syndrome;

  // ==========================================================================
  // Slot contents
  // ==========================================================================

  logic [TOK_KIND_W-1:0] kind;
  logic lookup;
  logic array_inj;
  logic needs_bubble;
  logic writes_array;
  logic array_inj_q;

  assign kind = ss_slot_tok[TOK_KIND_W-1:0];
  assign lookup = ss_slot_side[SD_LK];
  assign array_inj = (kind == TK_INJ) && (ss_slot_tok[TI_TABLE+:ERR_TABLE_W] == ET_ARRAY);
  assign needs_bubble = (kind == TK_SCRUB) || (kind == TK_COLRV) || array_inj;
  assign writes_array = (kind == TK_COL) || (kind == TK_COLRV) || (kind == TK_REPAIR) ||
      array_inj || ((kind == TK_SECWB) && (ss_slot_tok[TW_TABLE+:ERR_TABLE_W] == ET_ARRAY));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) array_inj_q <= 1'b0;
    else array_inj_q <= array_inj;
  end

  a_bubble :
  assert property (@(posedge clk) disable iff (!rst_n) needs_bubble |-> !lookup)
  else $error("token kind %0d that reads the array arrived beside a lookup", kind);

  // Writes may follow an injection at once
  c_inj_then_write :
  cover property (@(posedge clk) disable iff (!rst_n) array_inj_q && writes_array);

  a_idle_in_init :
  assert property (@(posedge clk) disable iff (!rst_n) !bv_init_done |-> !lookup && kind == TK_NONE)
  else $error("slot traffic before the array finished initialization");

  a_init_holds :
  assert property (@(posedge clk) disable iff (!rst_n) bv_init_done |=> bv_init_done)
  else $error("bv_init_done fell");

  // ==========================================================================
  // Fixed latency
  // ==========================================================================

  logic [SIDE_W-1:0] side_q[LATENCY];
  int unsigned filled;

  always_ff @(posedge clk) begin
    side_q[0] <= ss_slot_side;
    for (int i = 1; i < LATENCY; i++) side_q[i] <= side_q[i-1];
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) filled <= 0;
    else if (filled < LATENCY) filled <= filled + 1;
  end

  a_latency :
  assert property (@(posedge clk) disable iff (!rst_n) lookup |-> ##LATENCY bv_out_side[SD_LK])
  else $error("lookup did not leave the array %0d cycles after entry", LATENCY);

  a_side_delay :
  assert property (@(posedge clk) disable iff (!rst_n)
      filled == LATENCY |-> bv_out_side == side_q[LATENCY-1])
  else $error("sideband is not the entry sideband delayed by %0d cycles", LATENCY);

  // ==========================================================================
  // Repair word held until its token has written its stage
  // ==========================================================================

  // The token reaches stage s s+1 cycles after entry and writes the row's
  // copy of the word, taken one cycle before. The hold asked of the sender
  // is kept at three cycles past that stage.
  localparam int RepPastStage = 3;

  logic [ARR_CW_W-1:0] rep_data_q;
  int unsigned rep_left;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) rep_left <= 0;
    else if (kind == TK_REPAIR) rep_left <= int'(ss_slot_tok[TR_STAGE+:STAGE_W]) + RepPastStage;
    else if (rep_left != 0) rep_left <= rep_left - 1;
  end

  always_ff @(posedge clk) if (kind == TK_REPAIR) rep_data_q <= sr_rep_data;

  a_rep_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      rep_left != 0 |-> sr_rep_data == rep_data_q && kind != TK_REPAIR)
  else $error("repair word changed while its token was in the array");

  // ==========================================================================
  // Error events: one per cycle, rows taken in round-robin order
  // ==========================================================================

  // Consecutive cycles in which a row offered an event and another row was
  // taken. Round robin bounds the run below the row count.
  int unsigned lost_run[ROWS];
  logic [ROWS-1:0] row_ev_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) row_ev_q <= '0;
    else row_ev_q <= bv_row_ev_valid;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int r = 0; r < ROWS; r++) lost_run[r] <= 0;
    end else begin
      for (int r = 0; r < ROWS; r++) begin
        if (bv_err_valid && row_ev_q[r] && int'(bv_err_row) != r) lost_run[r] <= lost_run[r] + 1;
        else lost_run[r] <= 0;
      end
    end
  end

  a_event_kept :
  assert property (@(posedge clk) disable iff (!rst_n) bv_err_valid == $past(|bv_row_ev_valid))
  else $error("a cycle with row events gave no array event, or the reverse");

  a_event_row :
  assert property (@(posedge clk) disable iff (!rst_n) bv_err_valid |-> row_ev_q[bv_err_row])
  else $error("array event taken from a row that offered none");

  generate
    for (genvar r = 0; r < ROWS; r++) begin : g_fair
      a_event_fair :
      assert property (@(posedge clk) disable iff (!rst_n) lost_run[r] < ROWS)
      else $error("row %0d offered an event in %0d cycles in a row without being taken", r, ROWS);
    end
  endgenerate

  a_event_fields :
  assert property (@(posedge clk) disable iff (!rst_n)
      bv_err_valid |->
      (bv_err_table == ET_ARRAY || bv_err_table == ET_VALID) && bv_err_syndrome != '0 &&
      int'(bv_err_stage) < STAGES &&
      (bv_err_table == ET_ARRAY || (bv_err_stage == '0 && int'(bv_err_word) < VWORDS)) &&
      (!bv_err_ded || (bv_err_bit == '0 && !bv_err_value)) &&
      (bv_err_ded || int'(bv_err_bit) < (bv_err_table == ET_ARRAY ? ARR_CW_W : VAL_CW_W)))
  else $error("array event fields out of range");

  a_event_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      bv_err_valid
  ) && (!bv_err_valid || !$isunknown(
      {bv_err_ded, bv_err_table, bv_err_row, bv_err_stage, bv_err_word, bv_err_bit, bv_err_value,
       bv_err_syndrome}
  )))
  else $error("array event has unknown bits");

endmodule
