// ============================================================================
// dw_acl_top_fault_chk.sv: single and double faults against every lookup
// ============================================================================

// Bound into dw_acl_top. Reads the array, valid matrix and action table
// through hierarchical names and decodes every word a lookup reads with the
// reference code, independent of the RTL decoders.
module dw_acl_top_fault_chk (
    clk,
    rst_n,
    ss_slot_side,
    rg_prof_fail,
    rg_cfg_bad,
    at_res_valid,
    at_res_data
);

  `include "dw_acl_defs.vh"
  `include "dw_fault_code.svh"

  // ==========================================================================
  // Slot positions, counted in cycles from array entry
  // ==========================================================================

  localparam int ARRAY_OUT = STAGES + 2;
  localparam int RESOLVER_OUT = ARRAY_OUT + 3;
  localparam int TABLE_S1 = RESOLVER_OUT + 1;
  localparam int RESULT = RESOLVER_OUT + 3;

  input logic clk;
  input logic rst_n;
  input logic [SIDE_W-1:0] ss_slot_side;
  input logic [PROFILES*ACT_W-1:0] rg_prof_fail;
  input logic [PROFILES-1:0] rg_cfg_bad;
  input logic at_res_valid;
  input logic [RS_DATA_W-1:0] at_res_data;

  // ==========================================================================
  // Lookup reads of the array
  // ==========================================================================

  // An uncorrectable word seen by the lookup at each position of each row
  logic [ROWS-1:0] valid_bad;
  logic [ROWS*STAGES-1:0] stage_bad;

  genvar row;
  genvar stage;
  genvar word;
  generate
    for (row = 0; row < ROWS; row = row + 1) begin : g_row
      for (stage = 0; stage < STAGES; stage = stage + 1) begin : g_stage
        logic lookup;
        logic [SLOTS-1:0] read_data;
        logic [ARR_CHK_W-1:0] read_check;
        logic [SLOTS-1:0] fixed;
        logic rtl_double;
        logic [FC_DATA_MAX:0] decoded;
        logic uncorrectable;
        logic agrees;

        assign lookup = u_bv.g_row[row].u_row.g_stage[stage].u_stage.bv_lk_s1;
        assign read_data = u_bv.g_row[row].u_row.g_stage[stage].u_stage.bv_read_s1;
        assign read_check = u_bv.g_row[row].u_row.g_stage[stage].u_stage.bv_check_rd_s1;
        assign fixed = u_bv.g_row[row].u_row.g_stage[stage].u_stage.bv_fixed_s1;
        assign rtl_double = u_bv.g_row[row].u_row.g_stage[stage].u_stage.bv_ded_err_s1;

        // Decode only for lookups, to keep the simulation fast
        always_comb begin
          decoded = {(FC_DATA_MAX + 1) {1'b0}};
          uncorrectable = 1'b0;
          agrees = 1'b1;
          if (lookup) begin
            decoded = fc_decode(
              {
                {(FC_DATA_MAX - SLOTS) {1'b0}}, read_data
              },
              {
                {(FC_CHECK_MAX - ARR_CHK_W) {1'b0}}, read_check
              },
              SLOTS
            );
            uncorrectable = decoded[FC_DATA_MAX];
            agrees = (rtl_double == uncorrectable) &&
                (uncorrectable || (fixed == decoded[SLOTS-1:0]));
          end
        end

        assign stage_bad[row*STAGES+stage] = uncorrectable;

        // A word with at most one flipped bit is read as written
        a_array_read :
        assert property (@(posedge clk) disable iff (!rst_n) lookup |-> agrees)
        else $error("row %0d stage %0d: lookup read decoded unlike the reference code", row, stage);
      end

      logic [VWORDS-1:0] vword_bad;

      for (word = 0; word < VWORDS; word = word + 1) begin : g_vword
        logic lookup;
        logic [VAL_DATA_W-1:0] read_data;
        logic [VAL_CHK_W-1:0] read_check;
        logic [VAL_DATA_W-1:0] fixed;
        logic rtl_double;
        logic [FC_DATA_MAX:0] decoded;
        logic uncorrectable;
        logic agrees;

        assign lookup = u_bv.g_row[row].u_row.u_valid.bv_lk_s0;
        assign read_data = u_bv.g_row[row].u_row.u_valid.g_word[word].bv_vdata_q;
        assign read_check = u_bv.g_row[row].u_row.u_valid.g_word[word].bv_vcheck_q;
        assign fixed = u_bv.g_row[row].u_row.u_valid.g_word[word].bv_word_fixed;
        assign rtl_double = u_bv.g_row[row].u_row.u_valid.g_word[word].bv_ded;

        always_comb begin
          decoded = {(FC_DATA_MAX + 1) {1'b0}};
          uncorrectable = 1'b0;
          agrees = 1'b1;
          if (lookup) begin
            decoded = fc_decode(
              {
                {(FC_DATA_MAX - VAL_DATA_W) {1'b0}}, read_data
              },
              {
                {(FC_CHECK_MAX - VAL_CHK_W) {1'b0}}, read_check
              },
              VAL_DATA_W
            );
            uncorrectable = decoded[FC_DATA_MAX];
            agrees = (rtl_double == uncorrectable) &&
                (uncorrectable || (fixed == decoded[VAL_DATA_W-1:0]));
          end
        end

        assign vword_bad[word] = uncorrectable;

        a_valid_read :
        assert property (@(posedge clk) disable iff (!rst_n) lookup |-> agrees)
        else
          $error(
              "row %0d valid word %0d: lookup read decoded unlike the reference code", row, word
          );
      end

      assign valid_bad[row] = |vword_bad;
    end
  endgenerate

  // ==========================================================================
  // Lookup read of the action table
  // ==========================================================================

  logic action_lookup;
  logic [AT_CW_W-1:0] action_word;
  logic [FC_DATA_MAX:0] action_decoded;
  logic action_bad;
  logic action_agrees;

  assign action_lookup = u_at.at_lk_s2 & u_at.at_hit_s2;
  assign action_word   = u_at.at_word_s2;

  always_comb begin
    action_decoded = {(FC_DATA_MAX + 1) {1'b0}};
    action_bad = 1'b0;
    action_agrees = 1'b1;
    if (action_lookup) begin
      action_decoded = fc_decode(
        {
          {(FC_DATA_MAX - AT_DATA_W) {1'b0}}, action_word[AT_DATA_W-1:0]
        },
        {
          {(FC_CHECK_MAX - AT_CHK_W) {1'b0}}, action_word[AT_CW_W-1:AT_DATA_W]
        },
        AT_DATA_W
      );
      action_bad = action_decoded[FC_DATA_MAX];
      action_agrees = (u_at.at_dec_ded == action_bad) &&
          (action_bad || (u_at.at_dec_data == action_decoded[AT_DATA_W-1:0]));
    end
  end

  a_action_read :
  assert property (@(posedge clk) disable iff (!rst_n) action_lookup |-> action_agrees)
  else $error("action word %0d: lookup read decoded unlike the reference code", u_at.at_pos_s2);

  // ==========================================================================
  // Per-lookup error state, carried beside the slot
  // ==========================================================================

  // Position p of each row holds the uncorrectable reads of the slot that
  // entered the array p cycles ago. Position 1 reads the valid matrix and
  // position s + 2 reads stage s.
  logic [ROWS-1:0] seen_q  [  2:ARRAY_OUT];
  logic [ROWS-1:0] seen_now[1:ARRAY_OUT-1];

  always_comb begin
    seen_now[1] = valid_bad;
    for (int position = 2; position < ARRAY_OUT; position++) begin
      for (int r = 0; r < ROWS; r++) begin
        seen_now[position][r] = seen_q[position][r] | stage_bad[r*STAGES+position-2];
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int position = 2; position <= ARRAY_OUT; position++) seen_q[position] <= '0;
    end else begin
      for (int position = 2; position <= ARRAY_OUT; position++) begin
        seen_q[position] <= seen_now[position-1];
      end
    end
  end

  // Lookup, rows and profile of each position, from the array entry
  logic lk_q[1:RESULT];
  logic [ROWS-1:0] rows_q[1:RESULT];
  logic [PROF_W-1:0] prof_q[1:RESULT];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int position = 1; position <= RESULT; position++) begin
        lk_q[position]   <= 1'b0;
        rows_q[position] <= '0;
        prof_q[position] <= '0;
      end
    end else begin
      lk_q[1]   <= ss_slot_side[SD_LK];
      rows_q[1] <= ss_slot_side[SD_ROWMASK+:ROWS];
      prof_q[1] <= ss_slot_side[SD_PROF+:PROF_W];
      for (int position = 2; position <= RESULT; position++) begin
        lk_q[position]   <= lk_q[position-1];
        rows_q[position] <= rows_q[position-1];
        prof_q[position] <= prof_q[position-1];
      end
    end
  end

  // Causes of a fail-safe result, gathered as the slot passes
  logic array_bad_q[ARRAY_OUT+1:RESULT];
  logic action_bad_q;
  logic flagged_q[TABLE_S1:RESULT];
  logic damaged_q[TABLE_S1+1:RESULT];
  logic [ACT_W-1:0] fail_act_q[TABLE_S1+1:RESULT];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int position = ARRAY_OUT + 1; position <= RESULT; position++)
      array_bad_q[position] <= 1'b0;
      for (int position = TABLE_S1; position <= RESULT; position++) flagged_q[position] <= 1'b0;
      for (int position = TABLE_S1 + 1; position <= RESULT; position++) begin
        damaged_q[position]  <= 1'b0;
        fail_act_q[position] <= '0;
      end
      action_bad_q <= 1'b0;
    end else begin
      array_bad_q[ARRAY_OUT+1] <= |(seen_q[ARRAY_OUT] & rows_q[ARRAY_OUT]);
      for (int position = ARRAY_OUT + 2; position <= RESULT; position++) begin
        array_bad_q[position] <= array_bad_q[position-1];
      end

      flagged_q[TABLE_S1] <= |(u_at.at_row_flagged & rows_q[RESOLVER_OUT]);
      damaged_q[TABLE_S1+1] <= rg_cfg_bad[prof_q[TABLE_S1]];
      fail_act_q[TABLE_S1+1] <= rg_prof_fail[prof_q[TABLE_S1]*ACT_W+:ACT_W];
      for (int position = TABLE_S1 + 1; position <= RESULT; position++) begin
        flagged_q[position] <= flagged_q[position-1];
      end
      for (int position = TABLE_S1 + 2; position <= RESULT; position++) begin
        damaged_q[position]  <= damaged_q[position-1];
        fail_act_q[position] <= fail_act_q[position-1];
      end

      action_bad_q <= action_bad;
    end
  end

  // ==========================================================================
  // Results
  // ==========================================================================

  logic read_bad;
  logic may_fail;
  logic flagged_result;

  assign read_bad = array_bad_q[RESULT] | action_bad_q;
  assign may_fail = read_bad | flagged_q[RESULT] | damaged_q[RESULT];
  assign flagged_result = at_res_data[RS_FAILSAFE] && at_res_data[RS_ERROR] &&
      !at_res_data[RS_HIT] && !at_res_data[RS_MISS] &&
      (at_res_data[RS_RID_LSB+:RS_RID_W] == '0) &&
      (at_res_data[RS_ACT_LSB+:ACT_W] == fail_act_q[RESULT]);

  // The slot positions above track the block's own result timing
  a_result_timing :
  assert property (@(posedge clk) disable iff (!rst_n) at_res_valid == lk_q[RESULT])
  else $error("result valid out of step with the lookup %0d cycles earlier", RESULT);

  // A lookup that read an uncorrectable word is answered with the fail-safe
  // action and the error flag
  a_double_flagged :
  assert property (@(posedge clk) disable iff (!rst_n) (at_res_valid && read_bad) |-> flagged_result)
  else $error("lookup read an uncorrectable word but its result is not flagged");

  // With no uncorrectable read, no row under repair and no damaged register,
  // single-bit errors never turn a result into a fail-safe one
  a_single_unflagged :
  assert property (@(posedge clk) disable iff (!rst_n)
      (at_res_valid && !may_fail) |-> (!at_res_data[RS_FAILSAFE] && !at_res_data[RS_ERROR]))
  else $error("lookup with only correctable reads returned the fail-safe action");

endmodule
