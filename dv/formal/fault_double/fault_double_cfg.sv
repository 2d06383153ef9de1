// ============================================================================
// fault_double_cfg.sv: double-bit register fault marks its profiles
// ============================================================================

module fault_double_cfg (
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
      .DOUBLE(1)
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

  // A profile whose values a lookup reads differ from the fault-free ones
  // is marked damaged in the same cycle. Its fail-safe action differs only
  // when the fault hit that register itself.
  genvar profile;
  generate
    for (profile = 0; profile < PROFILES; profile = profile + 1) begin : g_profile
      wire same;

      assign same = (fault_ctrl[profile*PROF_CTRL_W+:PROF_CTRL_W] ==
                     gold_ctrl[profile*PROF_CTRL_W+:PROF_CTRL_W]) &&
          (fault_miss[profile*ACT_W+:ACT_W] == gold_miss[profile*ACT_W+:ACT_W]) &&
          (fault_fail[profile*ACT_W+:ACT_W] == gold_fail[profile*ACT_W+:ACT_W]) &&
          (fault_range == gold_range);

      always @(*) begin
        assert (same || fault_bad[profile]);
        assert (fault_in_fail_reg ||
                (fault_fail[profile*ACT_W+:ACT_W] == gold_fail[profile*ACT_W+:ACT_W]));
      end
    end
  endgenerate

  always @(*) assert (gold_bad == 0);

  // Reach: a double fault marks a profile damaged
  always @(*) begin
    cover (fault_bad != 0);
  end

endmodule
