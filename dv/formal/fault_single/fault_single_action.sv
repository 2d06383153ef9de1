// ============================================================================
// fault_single_action.sv: single-bit action fault never changes a result
// ============================================================================

module fault_single_action (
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

  dw_fault_action_miter #(
      .DOUBLE(0)
  ) u_miter (
      .clk        (clk),
      .gold_valid (gold_valid),
      .gold_data  (gold_data),
      .fault_valid(fault_valid),
      .fault_data (fault_data),
      .fail_act   (fail_act),
      .must_flag  (must_flag)
  );

  // Same results in the same cycles, failing exactly when the inputs say so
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

endmodule
