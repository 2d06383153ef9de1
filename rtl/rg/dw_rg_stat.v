// ============================================================================
// dw_rg_stat.v: engine and lookup statistics counters
// ============================================================================

module dw_rg_stat (
    clk,
    rst_n,
    stat_clear,
    ue_cpl_event,
    ue_cpl_refused,
    ue_cpl_moves,
    ue_cpl_latency,
    kb_accept,
    ss_forced_bubble,
    ue_cpl_restore,
    sr_rbd_done,
    sr_rbd_cycles,
    sr_scrub_pass,
    stat_rd_addr,
    stat_rd_data
);

  // Each module uses a part of the shared definitions
  /* verilator lint_off UNUSEDPARAM */
  `include "dw_acl_defs.vh"
  `include "dw_rg_regs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer STAT_W = 32;
  localparam HAS_SCRUB = RG_FEATURES[FT_SCRUB];
  localparam integer LATENCY_W = 16;

  input wire clk;
  input wire rst_n;
  input wire stat_clear;
  input wire ue_cpl_event;
  input wire ue_cpl_refused;
  input wire [CPL_MOVES_W-1:0] ue_cpl_moves;
  input wire [LATENCY_W-1:0] ue_cpl_latency;
  input wire kb_accept;
  input wire ss_forced_bubble;
  input wire ue_cpl_restore;
  input wire sr_rbd_done;
  input wire [LATENCY_W-1:0] sr_rbd_cycles;
  input wire sr_scrub_pass;
  input wire [AXIL_ADDR_W-1:0] stat_rd_addr;
  output reg [AXIL_DATA_W-1:0] stat_rd_data;

  reg stat_cpl_q;
  reg stat_refused_q;
  reg [CPL_MOVES_W-1:0] stat_moves_in_q;
  reg [LATENCY_W-1:0] stat_latency_in_q;
  reg stat_lookup_q;
  reg stat_bubble_q;
  reg stat_restore_in_q;
  reg stat_rbd_q;
  reg [LATENCY_W-1:0] stat_rbd_cycles_in_q;
  reg stat_pass_q;

  reg [STAT_W-1:0] stat_cmds_q;
  reg [STAT_W-1:0] stat_refused_count_q;
  reg [STAT_W-1:0] stat_moves_q;
  reg [LATENCY_W-1:0] stat_upd_max_q;
  reg [STAT_W-1:0] stat_bubbles_q;
  reg [STAT_W-1:0] stat_lookups_q;
  reg [STAT_W-1:0] stat_restore_q;
  reg [STAT_W-1:0] stat_rebuilds_q;
  reg [LATENCY_W-1:0] stat_rbd_max_q;
  reg [STAT_W-1:0] stat_passes_q;

  wire [STAT_W-1:0] stat_moves_add;
  wire stat_new_max;
  wire stat_new_rbd_max;

  // ==========================================================================
  // Event capture
  // ==========================================================================

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stat_cpl_q <= 1'b0;
      stat_refused_q <= 1'b0;
      stat_moves_in_q <= {CPL_MOVES_W{1'b0}};
      stat_latency_in_q <= {LATENCY_W{1'b0}};
      stat_lookup_q <= 1'b0;
      stat_bubble_q <= 1'b0;
      stat_restore_in_q <= 1'b0;
      stat_rbd_q <= 1'b0;
      stat_rbd_cycles_in_q <= {LATENCY_W{1'b0}};
      stat_pass_q <= 1'b0;
    end else begin
      stat_cpl_q <= ue_cpl_event;
      stat_refused_q <= ue_cpl_event & ue_cpl_refused;
      stat_moves_in_q <= ue_cpl_event ? ue_cpl_moves : {CPL_MOVES_W{1'b0}};
      stat_latency_in_q <= ue_cpl_latency;
      stat_lookup_q <= kb_accept;
      stat_bubble_q <= ss_forced_bubble;
      stat_restore_in_q <= ue_cpl_restore;
      stat_rbd_q <= sr_rbd_done;
      stat_rbd_cycles_in_q <= sr_rbd_cycles;
      stat_pass_q <= sr_scrub_pass;
    end
  end

  // ==========================================================================
  // Counters
  // ==========================================================================

  // A clear counts the events of its own cycle from zero
  assign stat_moves_add = {{(STAT_W - CPL_MOVES_W) {1'b0}}, stat_moves_in_q};
  assign stat_new_max = stat_cpl_q & (stat_latency_in_q > stat_upd_max_q);
  assign stat_new_rbd_max = stat_rbd_q & (stat_rbd_cycles_in_q > stat_rbd_max_q);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stat_cmds_q <= {STAT_W{1'b0}};
      stat_refused_count_q <= {STAT_W{1'b0}};
      stat_moves_q <= {STAT_W{1'b0}};
      stat_upd_max_q <= {LATENCY_W{1'b0}};
      stat_bubbles_q <= {STAT_W{1'b0}};
      stat_lookups_q <= {STAT_W{1'b0}};
      stat_restore_q <= {STAT_W{1'b0}};
      stat_rebuilds_q <= {STAT_W{1'b0}};
      stat_rbd_max_q <= {LATENCY_W{1'b0}};
      stat_passes_q <= {STAT_W{1'b0}};
    end else if (stat_clear) begin
      stat_cmds_q <= {{(STAT_W - 1) {1'b0}}, stat_cpl_q};
      stat_refused_count_q <= {{(STAT_W - 1) {1'b0}}, stat_refused_q};
      stat_moves_q <= stat_moves_add;
      stat_upd_max_q <= stat_cpl_q ? stat_latency_in_q : {LATENCY_W{1'b0}};
      stat_bubbles_q <= {{(STAT_W - 1) {1'b0}}, stat_bubble_q};
      stat_lookups_q <= {{(STAT_W - 1) {1'b0}}, stat_lookup_q};
      stat_restore_q <= {{(STAT_W - 1) {1'b0}}, stat_restore_in_q};
      stat_rebuilds_q <= {{(STAT_W - 1) {1'b0}}, stat_rbd_q};
      stat_rbd_max_q <= stat_rbd_q ? stat_rbd_cycles_in_q : {LATENCY_W{1'b0}};
      stat_passes_q <= {{(STAT_W - 1) {1'b0}}, stat_pass_q};
    end else begin
      stat_cmds_q <= stat_cmds_q + {{(STAT_W - 1) {1'b0}}, stat_cpl_q};
      stat_refused_count_q <= stat_refused_count_q + {{(STAT_W - 1) {1'b0}}, stat_refused_q};
      stat_moves_q <= stat_moves_q + stat_moves_add;
      if (stat_new_max) stat_upd_max_q <= stat_latency_in_q;
      stat_bubbles_q  <= stat_bubbles_q + {{(STAT_W - 1) {1'b0}}, stat_bubble_q};
      stat_lookups_q  <= stat_lookups_q + {{(STAT_W - 1) {1'b0}}, stat_lookup_q};
      stat_restore_q  <= stat_restore_q + {{(STAT_W - 1) {1'b0}}, stat_restore_in_q};
      stat_rebuilds_q <= stat_rebuilds_q + {{(STAT_W - 1) {1'b0}}, stat_rbd_q};
      if (stat_new_rbd_max) stat_rbd_max_q <= stat_rbd_cycles_in_q;
      stat_passes_q <= stat_passes_q + {{(STAT_W - 1) {1'b0}}, stat_pass_q};
    end
  end

  // ==========================================================================
  // Read data
  // ==========================================================================

  always @(*) begin
    stat_rd_data = {AXIL_DATA_W{1'b0}};
    case (stat_rd_addr >> 2)
      REG_STAT_CMDS >> 2:     stat_rd_data = stat_cmds_q;
      REG_STAT_REFUSED >> 2:  stat_rd_data = stat_refused_count_q;
      REG_STAT_MOVES >> 2:    stat_rd_data = stat_moves_q;
      REG_STAT_UPD_MAX >> 2:  stat_rd_data[LATENCY_W-1:0] = stat_upd_max_q;
      REG_STAT_BUBBLES >> 2:  stat_rd_data = stat_bubbles_q;
      REG_STAT_LOOKUPS >> 2:  stat_rd_data = stat_lookups_q;
      REG_STAT_RESTORE >> 2:  stat_rd_data = stat_restore_q;
      REG_STAT_REBUILDS >> 2: if (HAS_SCRUB) stat_rd_data = stat_rebuilds_q;
      REG_STAT_RBD_MAX >> 2:  if (HAS_SCRUB) stat_rd_data[LATENCY_W-1:0] = stat_rbd_max_q;
      REG_SCRUB_PASSES >> 2:  if (HAS_SCRUB) stat_rd_data = stat_passes_q;
      default:                stat_rd_data = {AXIL_DATA_W{1'b0}};
    endcase
  end

endmodule
