// ============================================================================
// fault_single_cfg.sv: single-bit register fault changes no value read
// ============================================================================

module fault_single_cfg (
    clk
);

  `include "dw_acl_defs.vh"

  input wire clk;

  wire [PROFILES*PROF_CTRL_W-1:0] gold_ctrl;
  wire [PROFILES*ACT_W-1:0] gold_miss;
  wire [PROFILES*ACT_W-1:0] gold_fail;
  wire [RANGES*RANGE_W-1:0] gold_range;
  wire [PROFILES-1:0] gold_bad;
  wire [PROFILES*PROF_CTRL_W-1:0] fault_ctrl;
  wire [PROFILES*ACT_W-1:0] fault_miss;
  wire [PROFILES*ACT_W-1:0] fault_fail;
  wire [RANGES*RANGE_W-1:0] fault_range;
  wire [PROFILES-1:0] fault_bad;
  wire fault_in_fail_reg;

  dw_fault_cfg_miter #(
      .DOUBLE(0)
  ) u_miter (
      .clk              (clk),
      .gold_ctrl        (gold_ctrl),
      .gold_miss        (gold_miss),
      .gold_fail        (gold_fail),
      .gold_range       (gold_range),
      .gold_bad         (gold_bad),
      .fault_ctrl       (fault_ctrl),
      .fault_miss       (fault_miss),
      .fault_fail       (fault_fail),
      .fault_range      (fault_range),
      .fault_bad        (fault_bad),
      .fault_in_fail_reg(fault_in_fail_reg)
  );

  // Lookups read these outputs only, so equal outputs give equal results
  always @(*) begin
    assert (fault_ctrl == gold_ctrl);
    assert (fault_miss == gold_miss);
    assert (fault_fail == gold_fail);
    assert (fault_range == gold_range);
    assert (fault_bad == gold_bad);
    assert (gold_bad == 0);
  end

  // Reach: a fail-safe register holds a changed bit
  always @(*) begin
    cover (u_miter.g_copy[0].u_cfg.g_prof[0].u_fail.word_data_q !=
           u_miter.g_copy[1].u_cfg.g_prof[0].u_fail.word_data_q);
  end

endmodule
