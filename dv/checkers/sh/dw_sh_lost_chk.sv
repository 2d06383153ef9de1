// ============================================================================
// dw_sh_lost_chk.sv: lost record, unknown bound and map sweep checks
// ============================================================================

module dw_sh_lost_chk (
    clk,
    rst_n,
    uk_new,
    rd_addr,
    rd_mded,
    rd_meta,
    mt_ret,
    mt_owner,
    fix_idle,
    fix_restart,
    occ_bits,
    occ_ded,
    pb_wr_en,
    pb_wr_row,
    pb_wr_unk,
    pb_fx_en,
    pb_fx_row,
    pb_ded,
    pi_fx_wr,
    occ_fx_en,
    occ_fx_word,
    occ_fx_data,
    occ_wr_en,
    occ_wr_pos,
    occ_wr_value,
    sweep_state,
    sweep_word,
    map_wr_en,
    map_wr_raw,
    map_wr_rid,
    map_wr_entry
);

  `include "dw_acl_defs.vh"

  localparam int BANKS = SH_PBANKS;
  localparam int OCC_WORDS = POSITIONS / VAL_DATA_W;
  localparam int OCC_WORD_W = (OCC_WORDS > 1) ? $clog2(OCC_WORDS) : 1;
  localparam logic [1:0] SWEEP_IDLE = 2'd0;
  localparam logic [1:0] SWEEP_WRITE = 2'd2;
  localparam logic [1:0] OWNER_FIX = 2'd1;

  input logic clk;
  input logic rst_n;
  input logic [BANKS-1:0] uk_new;
  input logic [BANKS*SH_ADDR_W-1:0] rd_addr;
  input logic [BANKS-1:0] rd_mded;
  input logic [BANKS*SH_META_W-1:0] rd_meta;
  input logic [BANKS-1:0] mt_ret;
  input logic [3:0] mt_owner;
  input logic fix_idle;
  input logic fix_restart;
  input logic [POSITIONS-1:0] occ_bits;
  input logic [OCC_WORDS-1:0] occ_ded;
  input logic pb_wr_en;
  input logic [ROW_W-1:0] pb_wr_row;
  input logic pb_wr_unk;
  input logic pb_fx_en;
  input logic [ROW_W-1:0] pb_fx_row;
  input logic [ROWS-1:0] pb_ded;
  input logic pi_fx_wr;
  input logic occ_fx_en;
  input logic [OCC_WORD_W-1:0] occ_fx_word;
  input logic [VAL_DATA_W-1:0] occ_fx_data;
  input logic occ_wr_en;
  input logic [POS_W-1:0] occ_wr_pos;
  input logic occ_wr_value;
  input logic [1:0] sweep_state;
  input logic [OCC_WORD_W-1:0] sweep_word;
  input logic map_wr_en;
  input logic map_wr_raw;
  input logic [RID_W-1:0] map_wr_rid;
  input logic [RM_DATA_W-1:0] map_wr_entry;

  // ==========================================================================
  // Position of a returned record and its freedom
  // ==========================================================================

  function automatic int position_of(int bank, logic [SH_ADDR_W-1:0] addr);
    int record;
    int row;
    record = int'(sh_paddr(addr));
    row = bank + BANKS * (record / SLOTS);
    return row * SLOTS + record % SLOTS;
  endfunction

  // No valid rule: a clean meta word in another state, or clear and clean
  // occupancy at the position and at the even row of its pair
  function automatic bit holds_no_rule(int bank);
    int pos;
    int even;
    logic [SH_META_W-1:0] meta;
    pos  = position_of(bank, rd_addr[bank*SH_ADDR_W+:SH_ADDR_W]);
    even = pos - ((pos / SLOTS) % 2) * SLOTS;
    meta = rd_meta[bank*SH_META_W+:SH_META_W];
    if (!rd_mded[bank]) return meta[SH_STATE_LSB+:SH_STATE_W] != SH_VALID;
    return !occ_bits[pos] && !occ_bits[even] && !occ_ded[pos/VAL_DATA_W] &&
        !occ_ded[even/VAL_DATA_W];
  endfunction

  for (genvar bank = 0; bank < BANKS; bank++) begin : g_bank
    a_mark_free :
    assert property (@(posedge clk) disable iff (!rst_n) uk_new[bank] |-> holds_no_rule(bank))
    else $error("lost record marked unknown at a position that may hold a valid rule");
  end

  // ==========================================================================
  // Unknown bounds
  // ==========================================================================

  logic [ROWS-1:0] unknown_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      unknown_q <= '0;
    end else begin
      if (pb_fx_en) unknown_q[pb_fx_row] <= 1'b0;
      if (pb_wr_en) unknown_q[pb_wr_row] <= pb_wr_unk;
    end
  end

  a_unknown_damaged :
  assert property (@(posedge clk) disable iff (!rst_n) (unknown_q & ~pb_ded) == '0)
  else $error("row bound written as unknown reads whole before it is written again");

  c_unknown :
  cover property (@(posedge clk) disable iff (!rst_n) pb_wr_en && pb_wr_unk);

  // ==========================================================================
  // Placement-word jobs
  // ==========================================================================

  // A job that read a lost meta word of a position that may hold a valid
  // rule writes nothing
  logic gone_q;
  logic gone_now;

  always_comb begin
    gone_now = 1'b0;
    for (int bank = 0; bank < BANKS; bank++)
    if (mt_ret[bank] && mt_owner[(bank%2)*2+:2] == OWNER_FIX && rd_mded[bank] && !holds_no_rule(
            bank
        ))
      gone_now = 1'b1;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) gone_q <= 1'b0;
    else if (fix_idle || fix_restart) gone_q <= 1'b0;
    else if (gone_now) gone_q <= 1'b1;
  end

  a_no_write_gone :
  assert property (@(posedge clk) disable iff (!rst_n) pi_fx_wr |-> !gone_q)
  else $error("index entry rebuilt from a lost meta word of a valid rule");

  a_no_bound_gone :
  assert property (@(posedge clk) disable iff (!rst_n) pb_fx_en |-> !$past(gone_q))
  else $error("row bound rebuilt from a lost meta word of a valid rule");

  a_no_word_gone :
  assert property (@(posedge clk) disable iff (!rst_n) occ_fx_en && $past(
      sweep_state
  ) != SWEEP_WRITE |-> !$past(
      gone_q
  ))
  else $error("free bitmap word rebuilt from a lost meta word of a valid rule");

  c_gone :
  cover property (@(posedge clk) disable iff (!rst_n) gone_now);

  // ==========================================================================
  // Map sweep
  // ==========================================================================

  // The map as written, the bits the engine wrote during the sweep, and the
  // bits whose map entry changed during the sweep with no engine write of
  // the bit since
  logic [RM_DATA_W-1:0] map_model[RULE_IDS];
  logic [VAL_DATA_W-1:0] sweep_mask_q;
  logic [VAL_DATA_W-1:0] sweep_value_q;
  logic [VAL_DATA_W-1:0] sweep_open_q;

  function automatic bit in_word(logic [RM_DATA_W-1:0] entry, logic [OCC_WORD_W-1:0] word);
    return entry[RM_INUSE] && (int'(entry[RM_POS_LSB+:POS_W]) / VAL_DATA_W == int'(word));
  endfunction

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int rid = 0; rid < RULE_IDS; rid++) map_model[rid] <= '0;
      sweep_mask_q  <= '0;
      sweep_value_q <= '0;
      sweep_open_q  <= '0;
    end else begin
      if (map_wr_en && !map_wr_raw) map_model[map_wr_rid] <= map_wr_entry;
      if (sweep_state == SWEEP_IDLE) begin
        sweep_mask_q <= '0;
        sweep_open_q <= '0;
      end else begin
        if (map_wr_en && !map_wr_raw) begin
          if (in_word(map_model[map_wr_rid], sweep_word))
            sweep_open_q[int'(map_model[map_wr_rid][RM_POS_LSB+:POS_W])%VAL_DATA_W] <= 1'b1;
          if (in_word(map_wr_entry, sweep_word))
            sweep_open_q[int'(map_wr_entry[RM_POS_LSB+:POS_W])%VAL_DATA_W] <= 1'b1;
        end
        if (occ_wr_en && (int'(occ_wr_pos) / VAL_DATA_W == int'(sweep_word))) begin
          sweep_open_q[int'(occ_wr_pos)%VAL_DATA_W]  <= 1'b0;
          sweep_mask_q[int'(occ_wr_pos)%VAL_DATA_W]  <= 1'b1;
          sweep_value_q[int'(occ_wr_pos)%VAL_DATA_W] <= occ_wr_value;
        end
      end
    end
  end

  function automatic bit sweep_exact();
    logic [VAL_DATA_W-1:0] expect_bits;
    expect_bits = '0;
    for (int rid = 0; rid < RULE_IDS; rid++)
    if (in_word(map_model[rid], occ_fx_word))
      expect_bits[int'(map_model[rid][RM_POS_LSB+:POS_W])%VAL_DATA_W] = 1'b1;
    expect_bits = (expect_bits & ~sweep_mask_q) | (sweep_value_q & sweep_mask_q);
    return ((expect_bits ^ occ_fx_data) & ~sweep_open_q) == '0;
  endfunction

  a_sweep_exact :
  assert property (@(posedge clk) disable iff (!rst_n) occ_fx_en && $past(
      sweep_state
  ) == SWEEP_WRITE && sweep_state != SWEEP_WRITE |-> sweep_exact())
  else $error("swept free bitmap word differs from the in-use map entries of its positions");

  c_sweep_write :
  cover property (@(posedge clk) disable iff (!rst_n) occ_fx_en && $past(
      sweep_state
  ) == SWEEP_WRITE && sweep_state != SWEEP_WRITE);

endmodule
