// ============================================================================
// fault_action.sv: action table fault is harmless or flagged
// ============================================================================

module fault_action #(
    parameter integer DOUBLE = 0
) (
    clk
);

  `include "dw_acl_defs.vh"

  input wire clk;

  wire gold_valid;
  wire [RS_DATA_W-1:0] gold_data;
  wire fault_valid;
  wire [RS_DATA_W-1:0] fault_data;
  wire [ACT_W-1:0] fail_act;
  wire must_flag;
  wire flagged;

  dw_fault_action_miter #(
      .DOUBLE(DOUBLE)
  ) u_miter (
      .clk        (clk),
      .gold_valid (gold_valid),
      .gold_data  (gold_data),
      .fault_valid(fault_valid),
      .fault_data (fault_data),
      .fail_act   (fail_act),
      .must_flag  (must_flag)
  );

  // Fail-safe result of the lookup, as the result selection rules give it
  assign flagged = fault_data[RS_FAILSAFE] && fault_data[RS_ERROR] && !fault_data[RS_HIT] &&
      !fault_data[RS_MISS] && (fault_data[RS_RID_LSB+:RS_RID_W] == 0) &&
      (fault_data[RS_ACT_LSB+:ACT_W] == fail_act) &&
      (fault_data[RS_PROF_LSB+:PROF_W] == gold_data[RS_PROF_LSB+:PROF_W]) &&
      (fault_data[RS_LEN_LSB+:LEN_W] == gold_data[RS_LEN_LSB+:LEN_W]) &&
      (fault_data[RS_DATA_W-1:RS_LEN_LSB+LEN_W] == 0);

  generate
    if (DOUBLE == 0) begin : g_single
      // Same results in the same cycles, failing exactly when the inputs
      // say so
      always @(*) begin
        assert (fault_valid == gold_valid);
        if (gold_valid) begin
          assert (fault_data == gold_data);
          assert (gold_data[RS_FAILSAFE] == must_flag);
        end
      end

      // Reach: a lookup reads a word the fault has changed
      always @(*) begin
        cover (u_miter.g_copy[0].u_at.at_lk_s2 && u_miter.g_copy[0].u_at.at_hit_s2 &&
               (u_miter.g_copy[1].u_at.at_word_s2 != u_miter.g_copy[0].u_at.at_word_s2));
      end
    end else begin : g_double
      // Each result is the fault-free one or flagged, and a lookup the
      // resolver or a damaged profile marked is always flagged
      always @(*) begin
        assert (fault_valid == gold_valid);
        if (gold_valid) begin
          assert ((fault_data == gold_data) || flagged);
          assert (!must_flag || flagged);
          assert (gold_data[RS_FAILSAFE] == must_flag);
        end
      end

      // Reach: a lookup reads a word with two changed bits and fails
      always @(*) begin
        cover (gold_valid && gold_data[RS_HIT] && fault_data[RS_FAILSAFE]);
      end
    end
  endgenerate

endmodule
