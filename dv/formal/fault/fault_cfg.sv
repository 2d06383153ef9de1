// ============================================================================
// fault_cfg.sv: register fault is harmless or marks its profiles
// ============================================================================

module fault_cfg #(
    parameter integer DOUBLE = 0
) (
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
      .DOUBLE(DOUBLE)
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

  always @(*) assert (gold_bad == 0);

  genvar profile;
  generate
    if (DOUBLE == 0) begin : g_single
      // Lookups read these outputs only, so equal outputs give equal results
      always @(*) begin
        assert (fault_ctrl == gold_ctrl);
        assert (fault_miss == gold_miss);
        assert (fault_fail == gold_fail);
        assert (fault_range == gold_range);
        assert (fault_bad == gold_bad);
      end

      // Reach: a fail-safe register holds a changed bit
      always @(*) begin
        cover (u_miter.g_copy[0].u_cfg.g_prof[0].u_fail.word_data_q !=
               u_miter.g_copy[1].u_cfg.g_prof[0].u_fail.word_data_q);
      end
    end else begin : g_double
      // A profile whose values a lookup reads differ from the fault-free
      // ones is marked damaged in the same cycle. Its fail-safe action
      // differs only when the fault hit that register itself.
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

      // Reach: a double fault marks a profile damaged
      always @(*) begin
        cover (fault_bad != 0);
      end
    end
  endgenerate

endmodule
