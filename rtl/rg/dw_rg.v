// ============================================================================
// dw_rg.v: register block with AXI4-Lite slave
// ============================================================================

module dw_rg (
    clk,
    rst_n,
    s_axil_awvalid,
    s_axil_awready,
    s_axil_awaddr,
    s_axil_awprot,
    s_axil_wvalid,
    s_axil_wready,
    s_axil_wdata,
    s_axil_wstrb,
    s_axil_bvalid,
    s_axil_bready,
    s_axil_bresp,
    s_axil_arvalid,
    s_axil_arready,
    s_axil_araddr,
    s_axil_arprot,
    s_axil_rvalid,
    s_axil_rready,
    s_axil_rdata,
    s_axil_rresp,
    irq,
    acl_init_done,
    rg_prof_ctrl,
    rg_prof_miss,
    rg_prof_fail,
    rg_range,
    rg_cfg_bad,
    ue_bind_state,
    ue_prof_bound,
    s_cmd_tvalid,
    s_cmd_tready,
    s_cmd_tdata,
    s_cmd_tlast,
    m_cpl_tvalid,
    m_cpl_tready,
    m_cpl_tdata,
    m_cpl_tlast,
    ue_cpl_event,
    ue_cpl_refused,
    ue_cpl_moves,
    ue_cpl_latency,
    ue_busy,
    kb_accept,
    ss_forced_bubble,
    ss_bind_bad,
    ss_bind_err_valid,
    ss_bind_err_ded,
    ss_bind_err_syndrome,
    ss_bind_err_addr,
    ue_bind_err_valid,
    ue_bind_err_ded,
    ue_bind_err_syndrome,
    ue_bind_err_addr,
    ue_cpl_restore,
    rg_scrub_en,
    rg_scrub_ivl,
    rg_inj_go,
    rg_inj_table,
    rg_inj_addr,
    rg_inj_bit0,
    rg_inj_bit1,
    rg_inj_two,
    rg_bind_inj_ss,
    rg_bind_inj_ue,
    sr_inj_done,
    ct_inj_done,
    sr_err_valid,
    sr_err_ded,
    sr_err_table,
    sr_err_syndrome,
    sr_err_addr,
    sr_drop_valid,
    sr_shadow_lost,
    sr_scrub_pass,
    sr_rbd_done,
    sr_rbd_cycles,
    sr_repair_open,
    ct_err_valid,
    ct_err_ded,
    ct_err_syndrome,
    ct_err_addr,
    ct_drop_valid,
    ct_drop_ded,
    ct_ctr_err,
    rg_snap_go,
    rg_snap_rid,
    rg_snap_clear,
    ct_snap_done,
    ct_snap_pkt,
    ct_snap_byte,
    ct_snap_err
);

  // Each module uses a part of the shared definitions
  /* verilator lint_off UNUSEDPARAM */
  `include "dw_acl_defs.vh"
  `include "dw_rg_regs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer STRB_W = AXIL_DATA_W / 8;
  localparam integer CT_WORD_W = 64;
  localparam integer RBD_CYCLES_W = 16;
  localparam integer BIND_REGION_LSB = 2 + ((PAIRS > 1) ? $clog2(PAIRS) : 0);
  localparam [AXIL_ADDR_W-1:0] BIND_REGION = REG_BIND_BASE >> BIND_REGION_LSB;

  // Identity values
  localparam integer CONFIG_VALUE_INT = (KEY_BITS << 24) | (STRIDE << 16) | (SLOT_W << 8) | ROWS;
  localparam [AXIL_DATA_W-1:0] CONFIG_VALUE = CONFIG_VALUE_INT[AXIL_DATA_W-1:0];
  localparam [AXIL_DATA_W-1:0] FEATURES_VALUE = RG_FEATURES;
  localparam HAS_SCRUB = RG_FEATURES[FT_SCRUB];
  localparam HAS_COUNTERS = RG_FEATURES[FT_COUNTERS];
  localparam HAS_INJECT = RG_FEATURES[FT_INJECT];

  // Field positions
  localparam integer BIND_PROF_LSB = 0;
  localparam integer BIND_BOUND = 8;
  localparam integer BIND_WIDE = 9;

  input wire clk;
  input wire rst_n;

  input wire s_axil_awvalid;
  output wire s_axil_awready;
  input wire [AXIL_ADDR_W-1:0] s_axil_awaddr;
  /* verilator lint_off UNUSEDSIGNAL */
  // Protection attributes are accepted and not checked
  input wire [2:0] s_axil_awprot;
  input wire [2:0] s_axil_arprot;
  /* verilator lint_on UNUSEDSIGNAL */
  input wire s_axil_wvalid;
  output wire s_axil_wready;
  input wire [AXIL_DATA_W-1:0] s_axil_wdata;
  input wire [STRB_W-1:0] s_axil_wstrb;
  output wire s_axil_bvalid;
  input wire s_axil_bready;
  output wire [1:0] s_axil_bresp;
  input wire s_axil_arvalid;
  output wire s_axil_arready;
  input wire [AXIL_ADDR_W-1:0] s_axil_araddr;
  output wire s_axil_rvalid;
  input wire s_axil_rready;
  output wire [AXIL_DATA_W-1:0] s_axil_rdata;
  output wire [1:0] s_axil_rresp;

  output wire irq;

  input wire acl_init_done;
  output wire [PROFILES*PROF_CTRL_W-1:0] rg_prof_ctrl;
  output wire [PROFILES*ACT_W-1:0] rg_prof_miss;
  output wire [PROFILES*ACT_W-1:0] rg_prof_fail;
  output wire [RANGES*RANGE_W-1:0] rg_range;
  output wire [PROFILES-1:0] rg_cfg_bad;

  input wire [PAIRS*BIND_W-1:0] ue_bind_state;
  input wire [PROFILES-1:0] ue_prof_bound;
  input wire s_cmd_tvalid;
  input wire s_cmd_tready;
  input wire [CMD_DATA_W-1:0] s_cmd_tdata;
  input wire s_cmd_tlast;
  input wire m_cpl_tvalid;
  input wire m_cpl_tready;
  input wire [CMD_DATA_W-1:0] m_cpl_tdata;
  input wire m_cpl_tlast;
  input wire ue_cpl_event;
  input wire ue_cpl_refused;
  input wire [CPL_MOVES_W-1:0] ue_cpl_moves;
  input wire [15:0] ue_cpl_latency;
  input wire ue_busy;
  input wire kb_accept;
  input wire ss_forced_bubble;
  input wire ss_bind_bad;
  input wire ss_bind_err_valid;
  input wire ss_bind_err_ded;
  input wire [LOG_SYN_W-1:0] ss_bind_err_syndrome;
  input wire [LOG_ADDR_W-1:0] ss_bind_err_addr;
  input wire ue_bind_err_valid;
  input wire ue_bind_err_ded;
  input wire [LOG_SYN_W-1:0] ue_bind_err_syndrome;
  input wire [LOG_ADDR_W-1:0] ue_bind_err_addr;
  input wire ue_cpl_restore;

  // scrubber and injection requests
  output wire rg_scrub_en;
  output wire [AXIL_DATA_W-1:0] rg_scrub_ivl;
  output wire rg_inj_go;
  output wire [ERR_TABLE_W-1:0] rg_inj_table;
  output wire [LOG_ADDR_W-1:0] rg_inj_addr;
  output wire [INJ_BIT_W-1:0] rg_inj_bit0;
  output wire [INJ_BIT_W-1:0] rg_inj_bit1;
  output wire rg_inj_two;
  output wire rg_bind_inj_ss;
  output wire rg_bind_inj_ue;
  input wire sr_inj_done;
  input wire ct_inj_done;

  // scrubber and repair events
  input wire sr_err_valid;
  input wire sr_err_ded;
  input wire [ERR_TABLE_W-1:0] sr_err_table;
  input wire [LOG_SYN_W-1:0] sr_err_syndrome;
  input wire [LOG_ADDR_W-1:0] sr_err_addr;
  input wire sr_drop_valid;
  input wire sr_shadow_lost;
  input wire sr_scrub_pass;
  input wire sr_rbd_done;
  input wire [RBD_CYCLES_W-1:0] sr_rbd_cycles;
  input wire sr_repair_open;

  // counters
  input wire ct_err_valid;
  input wire ct_err_ded;
  input wire [LOG_SYN_W-1:0] ct_err_syndrome;
  input wire [LOG_ADDR_W-1:0] ct_err_addr;
  input wire [1:0] ct_drop_valid;
  input wire [1:0] ct_drop_ded;
  input wire ct_ctr_err;
  output wire rg_snap_go;
  output wire [RID_W-1:0] rg_snap_rid;
  output wire rg_snap_clear;
  input wire ct_snap_done;
  input wire [CT_WORD_W-1:0] ct_snap_pkt;
  input wire [CT_WORD_W-1:0] ct_snap_byte;
  input wire ct_snap_err;

  function automatic [AXIL_DATA_W-1:0] rg_merge;
    input [AXIL_DATA_W-1:0] old_value;
    input [AXIL_DATA_W-1:0] new_value;
    input [STRB_W-1:0] strobe;
    integer byte_index;
    begin
      for (byte_index = 0; byte_index < STRB_W; byte_index = byte_index + 1) begin
        rg_merge[byte_index*8+:8] = strobe[byte_index] ? new_value[byte_index*8+:8] :
            old_value[byte_index*8+:8];
      end
    end
  endfunction

  // ==========================================================================
  // AXI4-Lite slave
  // ==========================================================================

  wire rg_wr_en;
  wire [AXIL_ADDR_W-1:0] rg_wr_addr;
  wire [AXIL_DATA_W-1:0] rg_wr_data;
  wire [STRB_W-1:0] rg_wr_strb;
  wire rg_wr_error;
  wire rg_wr_hold;
  wire [AXIL_ADDR_W-1:0] rg_rd_addr;
  wire [AXIL_DATA_W-1:0] rg_rd_data;

  dw_rg_axil u_axil (
      .clk           (clk),
      .rst_n         (rst_n),
      .s_axil_awvalid(s_axil_awvalid),
      .s_axil_awready(s_axil_awready),
      .s_axil_awaddr (s_axil_awaddr),
      .s_axil_wvalid (s_axil_wvalid),
      .s_axil_wready (s_axil_wready),
      .s_axil_wdata  (s_axil_wdata),
      .s_axil_wstrb  (s_axil_wstrb),
      .s_axil_bvalid (s_axil_bvalid),
      .s_axil_bready (s_axil_bready),
      .s_axil_bresp  (s_axil_bresp),
      .s_axil_arvalid(s_axil_arvalid),
      .s_axil_arready(s_axil_arready),
      .s_axil_araddr (s_axil_araddr),
      .s_axil_rvalid (s_axil_rvalid),
      .s_axil_rready (s_axil_rready),
      .s_axil_rdata  (s_axil_rdata),
      .s_axil_rresp  (s_axil_rresp),
      .ax_wr_en      (rg_wr_en),
      .ax_wr_addr    (rg_wr_addr),
      .ax_wr_data    (rg_wr_data),
      .ax_wr_strb    (rg_wr_strb),
      .ax_wr_error   (rg_wr_error),
      .ax_wr_hold    (rg_wr_hold),
      .ax_rd_addr    (rg_rd_addr),
      .ax_rd_data    (rg_rd_data)
  );

  // ==========================================================================
  // Control, interrupts and injection registers
  // ==========================================================================

  wire [AXIL_ADDR_W-3:0] rg_wr_word;
  wire rg_wr_ctrl;
  wire rg_wr_irq_raw;
  wire rg_wr_irq_enable;
  wire rg_wr_inj_ctrl;
  wire rg_wr_inj_addr;
  wire rg_wr_inj_bits;
  wire rg_wr_scrub_ivl;
  wire rg_stats_clear;
  wire [AXIL_DATA_W-1:0] rg_wr_mask;
  wire [AXIL_DATA_W-1:0] rg_inj_ctrl_merged;
  wire [ERR_TABLE_W-1:0] rg_inj_new_table;
  reg rg_inj_present;
  wire rg_inj_idle;
  wire rg_inj_start;
  wire rg_inj_done;

  reg rg_scrub_en_q;
  reg [AXIL_DATA_W-1:0] rg_scrub_ivl_q;
  reg [IRQ_W-1:0] rg_irq_raw_q;
  reg [IRQ_W-1:0] rg_irq_enable_q;
  reg rg_irq_q;
  reg [ERR_TABLE_W-1:0] rg_inj_table_q;
  reg rg_inj_two_q;
  reg rg_inj_go_q;
  reg rg_inj_busy_q;
  reg [LOG_ADDR_W-1:0] rg_inj_addr_q;
  reg [2*INJ_BIT_W-1:0] rg_inj_bits_q;

  wire [IRQ_W-1:0] rg_irq_events;
  wire [IRQ_W-1:0] rg_irq_clear;
  wire [IRQ_W-1:0] rg_irq_pending;
  wire rg_err_irq_sec;
  wire rg_err_irq_ded;
  wire rg_err_irq_overflow;

  assign rg_wr_word = rg_wr_addr[AXIL_ADDR_W-1:2];
  assign rg_wr_ctrl = rg_wr_en & (rg_wr_word == REG_CTRL[AXIL_ADDR_W-1:2]);
  assign rg_wr_irq_raw = rg_wr_en & (rg_wr_word == REG_IRQ_RAW[AXIL_ADDR_W-1:2]);
  assign rg_wr_irq_enable = rg_wr_en & (rg_wr_word == REG_IRQ_ENABLE[AXIL_ADDR_W-1:2]);
  assign rg_wr_inj_ctrl = rg_wr_en & (rg_wr_word == REG_INJ_CTRL[AXIL_ADDR_W-1:2]) & rg_inj_idle;
  assign rg_wr_inj_addr = rg_wr_en & (rg_wr_word == REG_INJ_ADDR[AXIL_ADDR_W-1:2]) & rg_inj_idle;
  assign rg_wr_inj_bits = rg_wr_en & (rg_wr_word == REG_INJ_BITS[AXIL_ADDR_W-1:2]) & rg_inj_idle;
  assign rg_wr_scrub_ivl = rg_wr_en & (rg_wr_word == REG_SCRUB_IVL[AXIL_ADDR_W-1:2]) & HAS_SCRUB;

  assign rg_wr_mask = rg_merge({AXIL_DATA_W{1'b0}}, {AXIL_DATA_W{1'b1}}, rg_wr_strb);
  assign rg_stats_clear = rg_wr_ctrl & rg_wr_strb[CTRL_STATS_CLEAR/8] &
      rg_wr_data[CTRL_STATS_CLEAR];

  // Injection request
  assign rg_inj_ctrl_merged = rg_merge(
      {
        {(AXIL_DATA_W - INJ_TWO - 1) {1'b0}}, rg_inj_two_q, 1'b0, rg_inj_table_q
      },
      rg_wr_data,
      rg_wr_strb
  );
  assign rg_inj_new_table = rg_inj_ctrl_merged[INJ_TABLE_LSB+:ERR_TABLE_W];

  always @(*) begin
    case (rg_inj_new_table)
      ET_ARRAY, ET_VALID, ET_ACTION: rg_inj_present = HAS_INJECT;
      ET_SHADOW, ET_RIDMAP, ET_PRIO: rg_inj_present = HAS_SCRUB;
      ET_COUNTER:                    rg_inj_present = HAS_COUNTERS;
      default:                       rg_inj_present = 1'b1;
    endcase
  end

  // The fields are held while GO reads 1, so writes to them are dropped then
  assign rg_inj_idle = ~rg_inj_go_q & ~rg_inj_busy_q;
  assign rg_inj_start = rg_wr_inj_ctrl & rg_wr_strb[INJ_GO/8] & rg_wr_data[INJ_GO] & rg_inj_present;
  assign rg_inj_done = (rg_inj_table_q == ET_COUNTER) ? ct_inj_done : sr_inj_done;

  assign rg_inj_go = rg_inj_go_q & (rg_inj_table_q != ET_CONFIG);
  assign rg_inj_table = rg_inj_table_q;
  assign rg_inj_addr = rg_inj_addr_q;
  assign rg_inj_bit0 = rg_inj_bits_q[0+:INJ_BIT_W];
  assign rg_inj_bit1 = rg_inj_bits_q[INJ_BIT_W+:INJ_BIT_W];
  assign rg_inj_two = rg_inj_two_q;

  // A configuration injection at a BIND offset goes to the lookup copy of
  // that pair's binding, and with the engine bit set to the engine's copy
  wire rg_inj_cfg;
  wire rg_inj_at_bind;

  assign rg_inj_cfg = rg_inj_go_q & (rg_inj_table_q == ET_CONFIG);
  assign rg_inj_at_bind = (rg_inj_addr_q[LOG_ADDR_W-1:CFG_ADDR_ENGINE+1] ==
                           {(LOG_ADDR_W - CFG_ADDR_ENGINE - 1) {1'b0}}) &
      ((rg_inj_addr_q[AXIL_ADDR_W-1:0] >> BIND_REGION_LSB) == BIND_REGION) &
      (rg_inj_addr_q[1:0] == 2'b00);
  assign rg_bind_inj_ss = rg_inj_cfg & rg_inj_at_bind & ~rg_inj_addr_q[CFG_ADDR_ENGINE];
  assign rg_bind_inj_ue = rg_inj_cfg & rg_inj_at_bind & rg_inj_addr_q[CFG_ADDR_ENGINE];

  assign rg_scrub_en = rg_scrub_en_q;
  assign rg_scrub_ivl = rg_scrub_ivl_q;

  // Interrupt events
  assign rg_irq_events[IRQ_SEC] = rg_err_irq_sec;
  assign rg_irq_events[IRQ_DED] = rg_err_irq_ded;
  assign rg_irq_events[IRQ_SHADOW_LOST] = sr_shadow_lost;
  assign rg_irq_events[IRQ_LOG_OVERFLOW] = rg_err_irq_overflow;
  assign rg_irq_events[IRQ_CMD_REFUSED] = ue_cpl_event & ue_cpl_refused;
  assign rg_irq_events[IRQ_COUNTER_ERR] = ct_ctr_err;

  assign rg_irq_clear = rg_wr_irq_raw ? (rg_wr_data[IRQ_W-1:0] & rg_wr_mask[IRQ_W-1:0]) :
      {IRQ_W{1'b0}};
  assign rg_irq_pending = rg_irq_raw_q & rg_irq_enable_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rg_scrub_en_q <= 1'b1;
      rg_scrub_ivl_q <= SCRUB_IVL_RESET;
      rg_irq_raw_q <= {IRQ_W{1'b0}};
      rg_irq_enable_q <= {IRQ_W{1'b0}};
      rg_irq_q <= 1'b0;
      rg_inj_table_q <= {ERR_TABLE_W{1'b0}};
      rg_inj_two_q <= 1'b0;
      rg_inj_go_q <= 1'b0;
      rg_inj_busy_q <= 1'b0;
      rg_inj_addr_q <= {LOG_ADDR_W{1'b0}};
      rg_inj_bits_q <= {(2 * INJ_BIT_W) {1'b0}};
    end else begin
      if (rg_wr_ctrl && rg_wr_strb[CTRL_SCRUB_EN/8]) rg_scrub_en_q <= rg_wr_data[CTRL_SCRUB_EN];
      if (rg_wr_scrub_ivl)
        rg_scrub_ivl_q <= (rg_scrub_ivl_q & ~rg_wr_mask) | (rg_wr_data & rg_wr_mask);

      // A new event wins over a clear of the same bit
      rg_irq_raw_q <= (rg_irq_raw_q & ~rg_irq_clear) | rg_irq_events;
      if (rg_wr_irq_enable)
        rg_irq_enable_q <= (rg_irq_enable_q & ~rg_wr_mask[IRQ_W-1:0]) |
            (rg_wr_data[IRQ_W-1:0] & rg_wr_mask[IRQ_W-1:0]);
      rg_irq_q <= |rg_irq_pending;

      // GO on the configuration table is done in the cycle after the write.
      // Every other table holds GO until its unit reports the injection done.
      if (rg_wr_inj_ctrl) begin
        rg_inj_table_q <= rg_inj_new_table;
        rg_inj_two_q   <= rg_inj_ctrl_merged[INJ_TWO];
      end
      rg_inj_go_q <= rg_inj_start;
      if (rg_inj_go_q && (rg_inj_table_q != ET_CONFIG)) rg_inj_busy_q <= 1'b1;
      else if (rg_inj_done) rg_inj_busy_q <= 1'b0;
      if (rg_wr_inj_addr)
        rg_inj_addr_q <= (rg_inj_addr_q & ~rg_wr_mask[LOG_ADDR_W-1:0]) |
            (rg_wr_data[LOG_ADDR_W-1:0] & rg_wr_mask[LOG_ADDR_W-1:0]);
      if (rg_wr_inj_bits)
        rg_inj_bits_q <= (rg_inj_bits_q & ~rg_wr_mask) | (rg_wr_data & rg_wr_mask);
    end
  end

  assign irq = rg_irq_q;

  // ==========================================================================
  // Configuration registers
  // ==========================================================================

  wire [AXIL_DATA_W-1:0] rg_cfg_rd_data;
  wire [PROFILES-1:0] rg_cfg_prof_bad;
  wire rg_bind_ev_valid;
  wire rg_bind_ev_ded;
  wire [LOG_SYN_W-1:0] rg_bind_ev_syndrome;
  wire [LOG_ADDR_W-1:0] rg_bind_ev_addr;
  wire rg_cfg_ev_valid;
  wire rg_cfg_ev_ded;
  wire [LOG_SYN_W-1:0] rg_cfg_ev_syndrome;
  wire [LOG_ADDR_W-1:0] rg_cfg_ev_addr;

  // Key type holds of BINDs in flight
  wire [PROFILES-1:0] rg_hold_prof;
  wire [PROFILES-1:0] rg_ktype_fixed;

  dw_rg_hold u_hold (
      .clk          (clk),
      .rst_n        (rst_n),
      .s_cmd_tvalid (s_cmd_tvalid),
      .s_cmd_tready (s_cmd_tready),
      .s_cmd_tdata  (s_cmd_tdata),
      .s_cmd_tlast  (s_cmd_tlast),
      .m_cpl_tvalid (m_cpl_tvalid),
      .m_cpl_tready (m_cpl_tready),
      .m_cpl_tdata  (m_cpl_tdata),
      .m_cpl_tlast  (m_cpl_tlast),
      .ue_bind_state(ue_bind_state),
      .hold_prof    (rg_hold_prof)
  );

  assign rg_ktype_fixed = ue_prof_bound | rg_hold_prof;

  dw_rg_cfg u_cfg (
      .clk            (clk),
      .rst_n          (rst_n),
      .cfg_wr_en      (rg_wr_en),
      .cfg_wr_addr    (rg_wr_addr),
      .cfg_wr_data    (rg_wr_data),
      .cfg_wr_strb    (rg_wr_strb),
      .cfg_wr_error   (rg_wr_error),
      .cfg_wr_hold    (rg_wr_hold),
      .cfg_rd_addr    (rg_rd_addr),
      .cfg_rd_data    (rg_cfg_rd_data),
      .cfg_inj_en     (rg_inj_go_q & (rg_inj_table_q == ET_CONFIG)),
      .cfg_inj_addr   (rg_inj_addr_q),
      .cfg_inj_bit0   (rg_inj_bits_q[0+:INJ_BIT_W]),
      .cfg_inj_bit1   (rg_inj_bits_q[INJ_BIT_W+:INJ_BIT_W]),
      .cfg_inj_two    (rg_inj_two_q),
      .cfg_ev_stall   (rg_bind_ev_valid),
      .ue_prof_bound  (rg_ktype_fixed),
      .cfg_ev_valid   (rg_cfg_ev_valid),
      .cfg_ev_ded     (rg_cfg_ev_ded),
      .cfg_ev_syndrome(rg_cfg_ev_syndrome),
      .cfg_ev_addr    (rg_cfg_ev_addr),
      .rg_prof_ctrl   (rg_prof_ctrl),
      .rg_prof_miss   (rg_prof_miss),
      .rg_prof_fail   (rg_prof_fail),
      .rg_range       (rg_range),
      .rg_cfg_bad     (rg_cfg_prof_bad)
  );

  assign rg_bind_ev_valid = ss_bind_err_valid | ue_bind_err_valid;
  assign rg_bind_ev_ded = ss_bind_err_valid ? ss_bind_err_ded : ue_bind_err_ded;
  assign rg_bind_ev_syndrome = ss_bind_err_valid ? ss_bind_err_syndrome : ue_bind_err_syndrome;
  assign rg_bind_ev_addr = ss_bind_err_valid ? ss_bind_err_addr : ue_bind_err_addr;

  // A damaged pair binding leaves every lookup's rows unknown
  assign rg_cfg_bad = rg_cfg_prof_bad | {PROFILES{ss_bind_bad}};

  // Binding errors of both copies share the configuration table. Each one
  // stalls the register pick for one cycle and is delayed to the event slot
  // it freed. The engine's copy reports only when the lookup copy does not.
  reg [1:0] rg_bind_ev_valid_q;
  reg [1:0] rg_bind_ev_ded_q;
  reg [2*LOG_SYN_W-1:0] rg_bind_ev_syndrome_q;
  reg [2*LOG_ADDR_W-1:0] rg_bind_ev_addr_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rg_bind_ev_valid_q    <= 2'b00;
      rg_bind_ev_ded_q      <= 2'b00;
      rg_bind_ev_syndrome_q <= {(2 * LOG_SYN_W) {1'b0}};
      rg_bind_ev_addr_q     <= {(2 * LOG_ADDR_W) {1'b0}};
    end else begin
      rg_bind_ev_valid_q    <= {rg_bind_ev_valid_q[0], rg_bind_ev_valid};
      rg_bind_ev_ded_q      <= {rg_bind_ev_ded_q[0], rg_bind_ev_ded};
      rg_bind_ev_syndrome_q <= {rg_bind_ev_syndrome_q[0+:LOG_SYN_W], rg_bind_ev_syndrome};
      rg_bind_ev_addr_q     <= {rg_bind_ev_addr_q[0+:LOG_ADDR_W], rg_bind_ev_addr};
    end
  end

  // ==========================================================================
  // Error counters and log
  // ==========================================================================

  // Each table has one source. The scrubber reports the tables it sweeps,
  // one new error per cycle, and the counters report their own words.
  // Errors that found no pending entry or queue place are counted but not
  // logged, up to two per table and kind in a cycle.
  wire [ERR_TABLES-1:0] rg_err_valid;
  wire [ERR_TABLES-1:0] rg_err_ded;
  wire [ERR_TABLES*2-1:0] rg_err_drop_sec;
  wire [ERR_TABLES*2-1:0] rg_err_drop_ded;
  wire [ERR_TABLES*LOG_SYN_W-1:0] rg_err_syndrome;
  wire [ERR_TABLES*LOG_ADDR_W-1:0] rg_err_addr;
  wire [AXIL_DATA_W-1:0] rg_err_rd_data;
  wire rg_log_nonempty;

  genvar table_index;
  generate
    for (table_index = 0; table_index < ERR_TABLES; table_index = table_index + 1) begin : g_err_src
      if (table_index == ET_CONFIG) begin : g_config
        wire bind_turn;
        assign bind_turn = rg_bind_ev_valid_q[1];
        assign rg_err_valid[table_index] = rg_cfg_ev_valid | bind_turn;
        assign rg_err_ded[table_index] = bind_turn ? rg_bind_ev_ded_q[1] : rg_cfg_ev_ded;
        assign rg_err_syndrome[table_index*LOG_SYN_W+:LOG_SYN_W] = bind_turn ?
            rg_bind_ev_syndrome_q[LOG_SYN_W+:LOG_SYN_W] : rg_cfg_ev_syndrome;
        assign rg_err_addr[table_index*LOG_ADDR_W+:LOG_ADDR_W] = bind_turn ?
            rg_bind_ev_addr_q[LOG_ADDR_W+:LOG_ADDR_W] : rg_cfg_ev_addr;
        assign rg_err_drop_sec[table_index*2+:2] = 2'd0;
        assign rg_err_drop_ded[table_index*2+:2] = 2'd0;
      end else if (table_index == ET_COUNTER) begin : g_counter
        assign rg_err_valid[table_index] = ct_err_valid;
        assign rg_err_ded[table_index] = ct_err_ded;
        assign rg_err_syndrome[table_index*LOG_SYN_W+:LOG_SYN_W] = ct_err_syndrome;
        assign rg_err_addr[table_index*LOG_ADDR_W+:LOG_ADDR_W] = ct_err_addr;
        assign rg_err_drop_sec[table_index*2+:2] =
            {1'b0, ct_drop_valid[0] & ~ct_drop_ded[0]} + {1'b0, ct_drop_valid[1] & ~ct_drop_ded[1]};
        assign rg_err_drop_ded[table_index*2+:2] =
            {1'b0, ct_drop_valid[0] & ct_drop_ded[0]} + {1'b0, ct_drop_valid[1] & ct_drop_ded[1]};
      end else begin : g_scrub
        assign rg_err_valid[table_index] = sr_err_valid & (sr_err_table == table_index);
        assign rg_err_ded[table_index] = sr_err_ded;
        assign rg_err_syndrome[table_index*LOG_SYN_W+:LOG_SYN_W] = sr_err_syndrome;
        assign rg_err_addr[table_index*LOG_ADDR_W+:LOG_ADDR_W] = sr_err_addr;
        assign rg_err_drop_sec[table_index*2+:2] = {
          1'b0, sr_drop_valid & (sr_err_table == table_index) & ~sr_err_ded
        };
        assign rg_err_drop_ded[table_index*2+:2] = {
          1'b0, sr_drop_valid & (sr_err_table == table_index) & sr_err_ded
        };
      end
    end
  endgenerate

  dw_rg_err u_err (
      .clk             (clk),
      .rst_n           (rst_n),
      .err_valid       (rg_err_valid),
      .err_ded         (rg_err_ded),
      .err_syndrome    (rg_err_syndrome),
      .err_addr        (rg_err_addr),
      .err_drop_sec    (rg_err_drop_sec),
      .err_drop_ded    (rg_err_drop_ded),
      .err_wr_en       (rg_wr_en),
      .err_wr_addr     (rg_wr_addr),
      .err_rd_addr     (rg_rd_addr),
      .err_rd_data     (rg_err_rd_data),
      .err_log_nonempty(rg_log_nonempty),
      .err_irq_sec     (rg_err_irq_sec),
      .err_irq_ded     (rg_err_irq_ded),
      .err_irq_overflow(rg_err_irq_overflow)
  );

  // ==========================================================================
  // Statistics
  // ==========================================================================

  wire [AXIL_DATA_W-1:0] rg_stat_rd_data;

  dw_rg_stat u_stat (
      .clk             (clk),
      .rst_n           (rst_n),
      .stat_clear      (rg_stats_clear),
      .ue_cpl_event    (ue_cpl_event),
      .ue_cpl_refused  (ue_cpl_refused),
      .ue_cpl_moves    (ue_cpl_moves),
      .ue_cpl_latency  (ue_cpl_latency),
      .kb_accept       (kb_accept),
      .ss_forced_bubble(ss_forced_bubble),
      .ue_cpl_restore  (ue_cpl_restore),
      .sr_rbd_done     (sr_rbd_done),
      .sr_rbd_cycles   (sr_rbd_cycles),
      .sr_scrub_pass   (sr_scrub_pass),
      .stat_rd_addr    (rg_rd_addr),
      .stat_rd_data    (rg_stat_rd_data)
  );

  // ==========================================================================
  // Counter snapshot
  // ==========================================================================

  wire [AXIL_DATA_W-1:0] rg_snap_rd_data;

  dw_rg_snap u_snap (
      .clk          (clk),
      .rst_n        (rst_n),
      .snap_wr_en   (rg_wr_en),
      .snap_wr_word (rg_wr_word),
      .snap_wr_data (rg_wr_data),
      .snap_wr_strb (rg_wr_strb),
      .snap_rd_word (rg_rd_addr[AXIL_ADDR_W-1:2]),
      .snap_rd_data (rg_snap_rd_data),
      .rg_snap_go   (rg_snap_go),
      .rg_snap_rid  (rg_snap_rid),
      .rg_snap_clear(rg_snap_clear),
      .ct_snap_done (ct_snap_done),
      .ct_snap_pkt  (ct_snap_pkt),
      .ct_snap_byte (ct_snap_byte),
      .ct_snap_err  (ct_snap_err)
  );

  // ==========================================================================
  // Read data
  // ==========================================================================

  wire [AXIL_ADDR_W-3:0] rg_rd_word;
  wire rg_rd_is_bind;
  wire [BIND_W-1:0] rg_rd_bind;
  reg [AXIL_DATA_W-1:0] rg_local_rd_data;

  assign rg_rd_word = rg_rd_addr[AXIL_ADDR_W-1:2];
  assign rg_rd_is_bind = (rg_rd_addr >> BIND_REGION_LSB) == BIND_REGION;

  generate
    if (PAIRS > 1) begin : g_bind_many
      assign rg_rd_bind = ue_bind_state[rg_rd_addr[BIND_REGION_LSB-1:2]*BIND_W+:BIND_W];
    end else begin : g_bind_one
      assign rg_rd_bind = ue_bind_state[BIND_W-1:0];
    end
  endgenerate

  always @(*) begin
    rg_local_rd_data = {AXIL_DATA_W{1'b0}};
    case (rg_rd_word)
      REG_ID[AXIL_ADDR_W-1:2]:          rg_local_rd_data = ACL_ID_VALUE;
      REG_VERSION[AXIL_ADDR_W-1:2]:     rg_local_rd_data = ACL_VERSION_VALUE;
      REG_CONFIG[AXIL_ADDR_W-1:2]:      rg_local_rd_data = CONFIG_VALUE;
      REG_FEATURES[AXIL_ADDR_W-1:2]:    rg_local_rd_data = FEATURES_VALUE;
      REG_CTRL[AXIL_ADDR_W-1:2]:        rg_local_rd_data[CTRL_SCRUB_EN] = rg_scrub_en_q;
      REG_STATUS[AXIL_ADDR_W-1:2]: begin
        rg_local_rd_data[STATUS_INIT_DONE] = acl_init_done;
        rg_local_rd_data[STATUS_BUSY] = ue_busy;
        rg_local_rd_data[STATUS_REPAIR] = sr_repair_open;
        rg_local_rd_data[STATUS_LOG] = rg_log_nonempty;
      end
      REG_IRQ_RAW[AXIL_ADDR_W-1:2]:     rg_local_rd_data[IRQ_W-1:0] = rg_irq_raw_q;
      REG_IRQ_ENABLE[AXIL_ADDR_W-1:2]:  rg_local_rd_data[IRQ_W-1:0] = rg_irq_enable_q;
      REG_IRQ_PENDING[AXIL_ADDR_W-1:2]: rg_local_rd_data[IRQ_W-1:0] = rg_irq_pending;
      REG_INJ_CTRL[AXIL_ADDR_W-1:2]: begin
        rg_local_rd_data[INJ_TABLE_LSB+:ERR_TABLE_W] = rg_inj_table_q;
        rg_local_rd_data[INJ_TWO] = rg_inj_two_q;
        rg_local_rd_data[INJ_GO] = rg_inj_go_q | rg_inj_busy_q;
      end
      REG_INJ_ADDR[AXIL_ADDR_W-1:2]:    rg_local_rd_data[LOG_ADDR_W-1:0] = rg_inj_addr_q;
      REG_INJ_BITS[AXIL_ADDR_W-1:2]:    rg_local_rd_data = rg_inj_bits_q;
      REG_SCRUB_IVL[AXIL_ADDR_W-1:2]:   rg_local_rd_data = HAS_SCRUB ? rg_scrub_ivl_q : 32'd0;
      default:                          rg_local_rd_data = {AXIL_DATA_W{1'b0}};
    endcase

    if (rg_rd_is_bind) begin
      rg_local_rd_data[BIND_PROF_LSB+:PROF_W] = rg_rd_bind[BD_PROF_LSB+:PROF_W];
      rg_local_rd_data[BIND_BOUND] = rg_rd_bind[BD_BOUND];
      rg_local_rd_data[BIND_WIDE] = rg_rd_bind[BD_WIDE];
    end
  end

  assign rg_rd_data = rg_local_rd_data | rg_cfg_rd_data | rg_err_rd_data | rg_stat_rd_data |
      rg_snap_rd_data;

endmodule
