// ============================================================================
// fault_single_array.sv: single-bit array fault leaves the resolver alone
// ============================================================================

module fault_single_array (
    clk
);

  `include "dw_acl_defs.vh"

  input wire clk;

  wire gold_hit;
  wire [POS_W-1:0] gold_pos;
  wire gold_ded;
  wire [SIDE_W-1:0] gold_side;
  wire fault_hit;
  wire [POS_W-1:0] fault_pos;
  wire fault_ded;
  wire [SIDE_W-1:0] fault_side;

  dw_fault_array_miter #(
      .DOUBLE(0)
  ) u_miter (
      .clk       (clk),
      .gold_hit  (gold_hit),
      .gold_pos  (gold_pos),
      .gold_ded  (gold_ded),
      .gold_side (gold_side),
      .fault_hit (fault_hit),
      .fault_pos (fault_pos),
      .fault_ded (fault_ded),
      .fault_side(fault_side)
  );

  // Every lookup leaves the resolver with the fault-free hit, position and
  // flag, and the fault-free copy never flags
  always @(*) begin
    assert (fault_side == gold_side);
    if (gold_side[SD_LK]) begin
      assert (fault_hit == gold_hit);
      assert (!gold_hit || (fault_pos == gold_pos));
      assert (fault_ded == gold_ded);
      assert (!gold_ded);
    end
  end

endmodule
