// ============================================================================
// fault_double_array.sv: double-bit array fault is flagged or harmless
// ============================================================================

module fault_double_array (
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
      .DOUBLE(1)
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

  // Every lookup leaves the resolver either flagged or with the fault-free
  // hit and position
  always @(*) begin
    assert (fault_side == gold_side);
    if (gold_side[SD_LK]) begin
      assert (!gold_ded);
      assert (fault_ded || (fault_hit == gold_hit));
      assert (fault_ded || !gold_hit || (fault_pos == gold_pos));
    end
  end

  // Reach: a lookup is flagged by a double fault
  always @(*) begin
    cover (gold_side[SD_LK] && fault_ded);
  end

endmodule
