// ============================================================================
// tb_rg.sv: register block against a datasheet register model
// ============================================================================

// Offsets are 16-bit constants mixed freely with integer arithmetic here
/* verilator lint_off WIDTHEXPAND */
/* verilator lint_off WIDTHTRUNC */

module tb_rg;

  import acl_tb_pkg::*;

  localparam int WATCHDOG_CYCLES = 400000;
  localparam int unsigned SEED = 32'h0c0f_fee5;
  localparam int RANDOM_WRITES = 800;
  localparam int STAT_CYCLES = 3000;
  localparam int EVENT_SETTLE = 8;
  localparam int IRQ_BITS = 6;
  localparam int LATENCY_HOLD = 140;
  localparam int BIND_BURST = 12;

  // Binding port fields per pair are profile [3:0], bound [4] and wide [5]
  localparam int BIND_PORT_W = 6;
  localparam int BIND_PORT_BOUND = 4;
  localparam int BIND_PORT_WIDE = 5;

  // The shared action staging register is logged and injected at this offset
  localparam bit [15:0] STAGE_REG = 16'h0600;

  // Datasheet values of this build: features present, restoration move count
  // and scrub interval reset
  localparam bit [31:0] FEATURES_VALUE = 32'h0000_001F;
  localparam bit HAS_SCRUB = FEATURES_VALUE[1];
  localparam bit HAS_COUNTERS = FEATURES_VALUE[2];
  localparam bit HAS_INJECT = FEATURES_VALUE[3];
  localparam bit [15:0] REG_STAT_RESTORE = 16'h0960;
  localparam bit [31:0] SCRUB_IVL_RESET = 32'd360000;
  localparam int SNAP_CLEAR = 16;
  localparam int SNAP_GO = 31;
  localparam int SOURCE_CYCLES = 400;

  // ==========================================================================
  // Clock, reset and ports
  // ==========================================================================

  logic clk = 1'b0;
  logic rst_n = 1'b1;
  int unsigned cycle = 0;

  always #5 clk = ~clk;

  // A falling reset edge before the first clock edge resets every flop
  initial #1 rst_n = 1'b0;
  always @(posedge clk) cycle <= cycle + 1;

  logic s_axil_awvalid = 1'b0;
  logic s_axil_awready;
  logic [15:0] s_axil_awaddr = '0;
  logic [2:0] s_axil_awprot = '0;
  logic s_axil_wvalid = 1'b0;
  logic s_axil_wready;
  logic [31:0] s_axil_wdata = '0;
  logic [3:0] s_axil_wstrb = '0;
  logic s_axil_bvalid;
  logic s_axil_bready = 1'b0;
  logic [1:0] s_axil_bresp;
  logic s_axil_arvalid = 1'b0;
  logic s_axil_arready;
  logic [15:0] s_axil_araddr = '0;
  logic [2:0] s_axil_arprot = '0;
  logic s_axil_rvalid;
  logic s_axil_rready = 1'b0;
  logic [31:0] s_axil_rdata;
  logic [1:0] s_axil_rresp;
  logic irq;

  logic acl_init_done = 1'b0;
  logic [PROFILES*8-1:0] rg_prof_ctrl;
  logic [PROFILES*64-1:0] rg_prof_miss;
  logic [PROFILES*64-1:0] rg_prof_fail;
  logic [RANGES*32-1:0] rg_range;
  logic [PROFILES-1:0] rg_cfg_bad;
  logic [PAIRS*BIND_PORT_W-1:0] ue_bind_state = '0;
  logic [PROFILES-1:0] ue_prof_bound = '0;
  logic s_cmd_tvalid = 1'b0;
  logic s_cmd_tready = 1'b0;
  logic [255:0] s_cmd_tdata = '0;
  logic s_cmd_tlast = 1'b0;
  logic m_cpl_tvalid = 1'b0;
  logic m_cpl_tready = 1'b0;
  logic [255:0] m_cpl_tdata = '0;
  logic m_cpl_tlast = 1'b0;
  logic ue_cpl_event = 1'b0;
  logic ue_cpl_refused = 1'b0;
  logic [7:0] ue_cpl_moves = '0;
  logic [15:0] ue_cpl_latency = '0;
  logic ue_busy = 1'b0;
  logic kb_accept = 1'b0;
  logic ss_forced_bubble = 1'b0;
  logic ss_bind_bad = 1'b0;
  logic ss_bind_err_valid = 1'b0;
  logic ss_bind_err_ded = 1'b0;
  logic [11:0] ss_bind_err_syndrome = '0;
  logic [23:0] ss_bind_err_addr = '0;
  logic ue_bind_err_valid = 1'b0;
  logic ue_bind_err_ded = 1'b0;
  logic [11:0] ue_bind_err_syndrome = '0;
  logic [23:0] ue_bind_err_addr = '0;
  logic rg_bind_inj_ss;
  logic rg_bind_inj_ue;
  logic ue_cpl_restore = 1'b0;
  logic rg_scrub_en;
  logic [31:0] rg_scrub_ivl;
  logic rg_inj_go;
  logic [2:0] rg_inj_table;
  logic [23:0] rg_inj_addr;
  logic [15:0] rg_inj_bit0;
  logic [15:0] rg_inj_bit1;
  logic rg_inj_two;
  logic sr_inj_done = 1'b0;
  logic ct_inj_done = 1'b0;
  logic sr_err_valid = 1'b0;
  logic sr_err_ded = 1'b0;
  logic [2:0] sr_err_table = '0;
  logic [11:0] sr_err_syndrome = '0;
  logic [23:0] sr_err_addr = '0;
  logic sr_drop_valid = 1'b0;
  logic sr_shadow_lost = 1'b0;
  logic sr_scrub_pass = 1'b0;
  logic sr_rbd_done = 1'b0;
  logic [15:0] sr_rbd_cycles = '0;
  logic sr_repair_open = 1'b0;
  logic ct_err_valid = 1'b0;
  logic ct_err_ded = 1'b0;
  logic [11:0] ct_err_syndrome = '0;
  logic [23:0] ct_err_addr = '0;
  logic [1:0] ct_drop_valid = '0;
  logic [1:0] ct_drop_ded = '0;
  logic ct_ctr_err = 1'b0;
  logic rg_snap_go;
  logic [$clog2(RULE_IDS)-1:0] rg_snap_rid;
  logic rg_snap_clear;
  logic ct_snap_done = 1'b0;
  logic [63:0] ct_snap_pkt = '0;
  logic [63:0] ct_snap_byte = '0;
  logic ct_snap_err = 1'b0;

  dw_rg u_dut (
      .clk                 (clk),
      .rst_n               (rst_n),
      .s_axil_awvalid      (s_axil_awvalid),
      .s_axil_awready      (s_axil_awready),
      .s_axil_awaddr       (s_axil_awaddr),
      .s_axil_awprot       (s_axil_awprot),
      .s_axil_wvalid       (s_axil_wvalid),
      .s_axil_wready       (s_axil_wready),
      .s_axil_wdata        (s_axil_wdata),
      .s_axil_wstrb        (s_axil_wstrb),
      .s_axil_bvalid       (s_axil_bvalid),
      .s_axil_bready       (s_axil_bready),
      .s_axil_bresp        (s_axil_bresp),
      .s_axil_arvalid      (s_axil_arvalid),
      .s_axil_arready      (s_axil_arready),
      .s_axil_araddr       (s_axil_araddr),
      .s_axil_arprot       (s_axil_arprot),
      .s_axil_rvalid       (s_axil_rvalid),
      .s_axil_rready       (s_axil_rready),
      .s_axil_rdata        (s_axil_rdata),
      .s_axil_rresp        (s_axil_rresp),
      .irq                 (irq),
      .acl_init_done       (acl_init_done),
      .rg_prof_ctrl        (rg_prof_ctrl),
      .rg_prof_miss        (rg_prof_miss),
      .rg_prof_fail        (rg_prof_fail),
      .rg_range            (rg_range),
      .rg_cfg_bad          (rg_cfg_bad),
      .ue_bind_state       (ue_bind_state),
      .ue_prof_bound       (ue_prof_bound),
      .s_cmd_tvalid        (s_cmd_tvalid),
      .s_cmd_tready        (s_cmd_tready),
      .s_cmd_tdata         (s_cmd_tdata),
      .s_cmd_tlast         (s_cmd_tlast),
      .m_cpl_tvalid        (m_cpl_tvalid),
      .m_cpl_tready        (m_cpl_tready),
      .m_cpl_tdata         (m_cpl_tdata),
      .m_cpl_tlast         (m_cpl_tlast),
      .ue_cpl_event        (ue_cpl_event),
      .ue_cpl_refused      (ue_cpl_refused),
      .ue_cpl_moves        (ue_cpl_moves),
      .ue_cpl_latency      (ue_cpl_latency),
      .ue_busy             (ue_busy),
      .kb_accept           (kb_accept),
      .ss_forced_bubble    (ss_forced_bubble),
      .ss_bind_bad         (ss_bind_bad),
      .ss_bind_err_valid   (ss_bind_err_valid),
      .ss_bind_err_ded     (ss_bind_err_ded),
      .ss_bind_err_syndrome(ss_bind_err_syndrome),
      .ss_bind_err_addr    (ss_bind_err_addr),
      .ue_bind_err_valid   (ue_bind_err_valid),
      .ue_bind_err_ded     (ue_bind_err_ded),
      .ue_bind_err_syndrome(ue_bind_err_syndrome),
      .ue_bind_err_addr    (ue_bind_err_addr),
      .ue_cpl_restore      (ue_cpl_restore),
      .rg_scrub_en         (rg_scrub_en),
      .rg_scrub_ivl        (rg_scrub_ivl),
      .rg_inj_go           (rg_inj_go),
      .rg_inj_table        (rg_inj_table),
      .rg_inj_addr         (rg_inj_addr),
      .rg_inj_bit0         (rg_inj_bit0),
      .rg_inj_bit1         (rg_inj_bit1),
      .rg_inj_two          (rg_inj_two),
      .rg_bind_inj_ss      (rg_bind_inj_ss),
      .rg_bind_inj_ue      (rg_bind_inj_ue),
      .sr_inj_done         (sr_inj_done),
      .ct_inj_done         (ct_inj_done),
      .sr_err_valid        (sr_err_valid),
      .sr_err_ded          (sr_err_ded),
      .sr_err_table        (sr_err_table),
      .sr_err_syndrome     (sr_err_syndrome),
      .sr_err_addr         (sr_err_addr),
      .sr_drop_valid       (sr_drop_valid),
      .sr_shadow_lost      (sr_shadow_lost),
      .sr_scrub_pass       (sr_scrub_pass),
      .sr_rbd_done         (sr_rbd_done),
      .sr_rbd_cycles       (sr_rbd_cycles),
      .sr_repair_open      (sr_repair_open),
      .ct_err_valid        (ct_err_valid),
      .ct_err_ded          (ct_err_ded),
      .ct_err_syndrome     (ct_err_syndrome),
      .ct_err_addr         (ct_err_addr),
      .ct_drop_valid       (ct_drop_valid),
      .ct_drop_ded         (ct_drop_ded),
      .ct_ctr_err          (ct_ctr_err),
      .rg_snap_go          (rg_snap_go),
      .rg_snap_rid         (rg_snap_rid),
      .rg_snap_clear       (rg_snap_clear),
      .ct_snap_done        (ct_snap_done),
      .ct_snap_pkt         (ct_snap_pkt),
      .ct_snap_byte        (ct_snap_byte),
      .ct_snap_err         (ct_snap_err)
  );

  int errors = 0;
  bit verbose = $test$plusargs("verbose");
  int hdr_errors;

  rg_hdr_check u_hdr_check (.errors(hdr_errors));

  // ==========================================================================
  // Random numbers
  // ==========================================================================

  int unsigned rng_state = SEED;

  function automatic int unsigned rnd();
    rng_state = rng_state ^ (rng_state << 13);
    rng_state = rng_state ^ (rng_state >> 17);
    rng_state = rng_state ^ (rng_state << 5);
    return rng_state;
  endfunction

  function automatic int unsigned rnd_below(int unsigned limit);
    return rnd() % limit;
  endfunction

  task automatic fail(input string message);
    errors++;
    $display("ERROR (cycle %0d): %s", cycle, message);
  endtask

  // ==========================================================================
  // Register model
  // ==========================================================================

  typedef struct {
    bit [2:0]  table_id;
    bit        ded;
    bit [11:0] syndrome;
    bit [23:0] addr;
  } log_entry_t;

  bit m_scrub_en;
  bit [IRQ_BITS-1:0] m_irq_raw;
  bit [IRQ_BITS-1:0] m_irq_enable;
  bit [31:0] m_range[RANGES];
  bit [7:0] m_ctrl[PROFILES];
  bit [63:0] m_miss[PROFILES];
  bit [63:0] m_fail[PROFILES];
  bit [31:0] m_stage;
  bit [2:0] m_inj_table;
  bit m_inj_two;
  bit [23:0] m_inj_addr;
  bit [31:0] m_inj_bits;
  int unsigned m_err_sec[8];
  int unsigned m_err_ded[8];
  log_entry_t m_log[$];
  int unsigned m_dropped;
  int unsigned m_stat_cmds;
  int unsigned m_stat_refused;
  int unsigned m_stat_moves;
  int unsigned m_stat_upd_max;
  int unsigned m_stat_bubbles;
  int unsigned m_stat_lookups;
  int unsigned m_stat_restore;
  int unsigned m_stat_rebuilds;
  int unsigned m_stat_rbd_max;
  int unsigned m_scrub_passes;
  bit [31:0] m_scrub_ivl;
  bit m_inj_busy;
  bit [11:0] m_snap_rid;
  bit m_snap_clear;
  bit m_snap_busy;
  bit m_snap_done;
  bit m_snap_err;
  bit [63:0] m_snap_pkt;
  bit [63:0] m_snap_byte;
  bit [PROFILES-1:0] m_damaged;

  // Damage marks of the configuration registers
  bit [RANGES-1:0] range_damaged;
  bit [PROFILES-1:0] ctrl_damaged;
  bit [PROFILES-1:0] miss_damaged;
  bit [PROFILES-1:0] fail_damaged;
  bit stage_damaged;

  function automatic void update_damage();
    m_damaged = ctrl_damaged | miss_damaged | fail_damaged | {PROFILES{|range_damaged}} |
        {PROFILES{ss_bind_bad}};
  endfunction

  function automatic void model_reset();
    m_scrub_en = 1'b1;
    m_irq_raw = '0;
    m_irq_enable = '0;
    foreach (m_range[i]) m_range[i] = RANGE_RESET;
    foreach (m_ctrl[i]) m_ctrl[i] = '0;
    foreach (m_miss[i]) m_miss[i] = '0;
    foreach (m_fail[i]) m_fail[i] = '0;
    m_stage = '0;
    m_inj_table = '0;
    m_inj_two = 1'b0;
    m_inj_addr = '0;
    m_inj_bits = '0;
    foreach (m_err_sec[i]) m_err_sec[i] = 0;
    foreach (m_err_ded[i]) m_err_ded[i] = 0;
    m_log.delete();
    m_dropped = 0;
    m_scrub_ivl = SCRUB_IVL_RESET;
    m_inj_busy = 1'b0;
    m_snap_rid = '0;
    m_snap_clear = 1'b0;
    m_snap_busy = 1'b0;
    m_snap_done = 1'b0;
    m_snap_err = 1'b0;
    m_snap_pkt = '0;
    m_snap_byte = '0;
    model_stats_clear();
    range_damaged = '0;
    ctrl_damaged  = '0;
    miss_damaged  = '0;
    fail_damaged  = '0;
    stage_damaged = 1'b0;
    update_damage();
  endfunction

  function automatic void model_stats_clear();
    m_stat_cmds = 0;
    m_stat_refused = 0;
    m_stat_moves = 0;
    m_stat_upd_max = 0;
    m_stat_bubbles = 0;
    m_stat_lookups = 0;
    m_stat_restore = 0;
    m_stat_rebuilds = 0;
    m_stat_rbd_max = 0;
    m_scrub_passes = 0;
  endfunction

  // Injection into a table whose feature is present
  function automatic bit inj_present(bit [2:0] table_id);
    case (table_id)
      ET_ARRAY, ET_VALID, ET_ACTION: return HAS_INJECT;
      ET_SHADOW, ET_RIDMAP, ET_PRIO: return HAS_SCRUB;
      ET_COUNTER: return HAS_COUNTERS;
      default: return 1'b1;
    endcase
  endfunction

  function automatic bit [31:0] merge(bit [31:0] old_value, bit [31:0] new_value, bit [3:0] strb);
    bit [31:0] result = old_value;
    for (int b = 0; b < 4; b++) if (strb[b]) result[b*8+:8] = new_value[b*8+:8];
    return result;
  endfunction

  function automatic bit [31:0] strobe_mask(bit [3:0] strb);
    return merge(32'h0, 32'hFFFF_FFFF, strb);
  endfunction

  // Decoded access to a configuration register offset
  function automatic bit is_range(bit [15:0] addr, output int index);
    index = (addr - REG_RANGE_BASE) / 4;
    return addr >= REG_RANGE_BASE && addr < REG_RANGE_BASE + 4 * RANGES;
  endfunction

  function automatic bit is_prof(bit [15:0] addr, output int index, output bit [15:0] field);
    index = (addr - REG_PROF_BASE) / REG_PROF_STRIDE;
    field = (addr - REG_PROF_BASE) % REG_PROF_STRIDE;
    return addr >= REG_PROF_BASE && addr < REG_PROF_BASE + REG_PROF_STRIDE * PROFILES;
  endfunction

  function automatic bit is_err(bit [15:0] addr, output int table_id, output bit ded);
    table_id = (addr - REG_ERR_BASE) / ERR_STRIDE;
    ded = ((addr - REG_ERR_BASE) % ERR_STRIDE) == ERR_DED_OFFSET;
    return addr >= REG_ERR_BASE && addr < REG_ERR_BASE + ERR_STRIDE * 8;
  endfunction

  // Expected response of a write, with the model updated
  function automatic bit [1:0] model_write(bit [15:0] byte_addr, bit [31:0] data, bit [3:0] strb);
    bit [15:0] addr = byte_addr & 16'hFFFC;
    bit [31:0] mask = strobe_mask(strb);
    int index;
    int table_id;
    bit ded;
    bit [15:0] field;

    // Only a write with every byte strobe that holds register bits repairs
    if (is_range(addr, index)) begin
      m_range[index] = merge(m_range[index], data, strb);
      if (strb == 4'hF) range_damaged[index] = 1'b0;
      update_damage();
      return RESP_OKAY;
    end

    if (is_prof(addr, index, field)) begin
      case (field)
        REG_PROF_CTRL: begin
          bit [31:0] merged = merge({24'h0, m_ctrl[index]}, data, strb);
          bit [7:0] next = merged[7:0] & 8'hF3;
          bit was_damaged = ctrl_damaged[index];
          if (next[1:0] == 2'd3) return RESP_SLVERR;
          if (ue_prof_bound[index] && !was_damaged && next[1:0] != m_ctrl[index][1:0])
            return RESP_SLVERR;
          m_ctrl[index] = next;
          if (strb[0]) ctrl_damaged[index] = 1'b0;
          update_damage();
        end
        REG_PROF_MISS_LO, REG_PROF_FAIL_LO: begin
          m_stage = merge(m_stage, data, strb);
          if (strb == 4'hF) stage_damaged = 1'b0;
        end
        REG_PROF_MISS_HI: begin
          if (stage_damaged) return RESP_SLVERR;
          m_miss[index] = {merge(m_miss[index][63:32], data, strb), m_stage};
          if (strb == 4'hF) miss_damaged[index] = 1'b0;
          update_damage();
        end
        REG_PROF_FAIL_HI: begin
          if (stage_damaged) return RESP_SLVERR;
          m_fail[index] = {merge(m_fail[index][63:32], data, strb), m_stage};
          if (strb == 4'hF) fail_damaged[index] = 1'b0;
          update_damage();
        end
        default: ;
      endcase
      return RESP_OKAY;
    end

    if (is_err(addr, table_id, ded)) begin
      if (ded) m_err_ded[table_id] = 0;
      else m_err_sec[table_id] = 0;
      return RESP_OKAY;
    end

    case (addr)
      REG_CTRL: begin
        if (strb[0]) begin
          m_scrub_en = data[CTRL_SCRUB_EN];
          if (data[CTRL_STATS_CLEAR]) model_stats_clear();
        end
      end
      REG_IRQ_RAW: m_irq_raw &= ~(data[IRQ_BITS-1:0] & mask[IRQ_BITS-1:0]);
      REG_IRQ_ENABLE:
      m_irq_enable = (m_irq_enable & ~mask[IRQ_BITS-1:0]) | (data[IRQ_BITS-1:0] & mask[IRQ_BITS-1:0]);
      REG_LOG_POP: if (m_log.size() > 0) void'(m_log.pop_front());
      REG_INJ_CTRL: begin
        bit [31:0] next = merge({27'h0, m_inj_two, 1'b0, m_inj_table}, data, strb);
        if (!m_inj_busy) begin
          m_inj_table = next[2:0];
          m_inj_two   = next[INJ_TWO];
          if (strb[3] && data[INJ_GO] && inj_present(next[2:0]) && next[2:0] != ET_CONFIG)
            m_inj_busy = 1'b1;
        end
      end
      REG_INJ_ADDR: begin
        bit [31:0] next = merge({8'h0, m_inj_addr}, data, strb);
        if (!m_inj_busy) m_inj_addr = next[23:0];
      end
      REG_INJ_BITS: if (!m_inj_busy) m_inj_bits = merge(m_inj_bits, data, strb);
      REG_SCRUB_IVL: if (HAS_SCRUB) m_scrub_ivl = merge(m_scrub_ivl, data, strb);
      REG_SNAP_CTRL: begin
        if (HAS_COUNTERS && !m_snap_busy) begin
          bit [31:0] next = merge({15'h0, m_snap_clear, 4'h0, m_snap_rid}, data, strb);
          m_snap_rid   = next[11:0];
          m_snap_clear = next[SNAP_CLEAR];
          if (strb[3] && data[SNAP_GO]) begin
            m_snap_busy = 1'b1;
            m_snap_done = 1'b0;
          end
        end
      end
      default: ;
    endcase
    return RESP_OKAY;
  endfunction

  // Expected read data
  function automatic bit [31:0] model_read(bit [15:0] byte_addr);
    bit [15:0] addr = byte_addr & 16'hFFFC;
    int index;
    int table_id;
    bit ded;
    bit [15:0] field;

    if (is_range(addr, index)) return m_range[index];
    if (is_prof(addr, index, field)) begin
      case (field)
        REG_PROF_CTRL:    return {24'h0, m_ctrl[index]};
        REG_PROF_MISS_LO: return m_miss[index][31:0];
        REG_PROF_MISS_HI: return m_miss[index][63:32];
        REG_PROF_FAIL_LO: return m_fail[index][31:0];
        REG_PROF_FAIL_HI: return m_fail[index][63:32];
        default:          return '0;
      endcase
    end
    if (is_err(addr, table_id, ded)) return ded ? m_err_ded[table_id] : m_err_sec[table_id];
    if (addr >= REG_BIND_BASE && addr < REG_BIND_BASE + 4 * 8) begin
      bit [31:0] value = '0;
      index = (addr - REG_BIND_BASE) / 4;
      if (index < PAIRS) begin
        value[3:0] = ue_bind_state[index*BIND_PORT_W+:4];
        value[BD_BOUND] = ue_bind_state[index*BIND_PORT_W+BIND_PORT_BOUND];
        value[BD_WIDE] = ue_bind_state[index*BIND_PORT_W+BIND_PORT_WIDE];
      end
      return value;
    end

    case (addr)
      REG_ID: return ID_VALUE;
      REG_VERSION: return VERSION_VALUE;
      REG_CONFIG:
      return (ROWS << CF_ROWS_LSB) | ($clog2(
          SLOTS
      ) << CF_SLOTS_LOG_LSB) | (STRIDE << CF_STRIDE_LSB) | (KEY_BITS << CF_KEY_BITS_LSB);
      REG_FEATURES: return FEATURES_VALUE;
      REG_CTRL: return {31'h0, m_scrub_en};
      REG_STATUS: begin
        bit [31:0] value = '0;
        value[STATUS_INIT_DONE] = acl_init_done;
        value[STATUS_ENGINE_BUSY] = ue_busy;
        value[STATUS_LOG_NONEMPTY] = m_log.size() > 0;
        value[STATUS_REPAIR] = sr_repair_open;
        return value;
      end
      REG_IRQ_RAW: return {26'h0, m_irq_raw};
      REG_IRQ_ENABLE: return {26'h0, m_irq_enable};
      REG_IRQ_PENDING: return {26'h0, m_irq_raw & m_irq_enable};
      REG_LOG_STATUS: return (m_dropped << LS_DROPPED_LSB) | (m_log.size() << LS_COUNT_LSB);
      REG_LOG_HEAD0: begin
        if (m_log.size() == 0) return '0;
        return (m_log[0].syndrome << LH0_SYNDROME_LSB) | (m_log[0].ded << LH0_KIND) |
            (m_log[0].table_id << LH0_TABLE_LSB);
      end
      REG_LOG_HEAD1: return (m_log.size() == 0) ? '0 : {8'h0, m_log[0].addr};
      REG_INJ_CTRL: return {m_inj_busy, 26'h0, m_inj_two, 1'b0, m_inj_table};
      REG_INJ_ADDR: return {8'h0, m_inj_addr};
      REG_INJ_BITS: return m_inj_bits;
      REG_STAT_CMDS: return m_stat_cmds;
      REG_STAT_REFUSED: return m_stat_refused;
      REG_STAT_MOVES: return m_stat_moves;
      REG_STAT_UPD_MAX: return m_stat_upd_max;
      REG_STAT_BUBBLES: return m_stat_bubbles;
      REG_STAT_LOOKUPS: return m_stat_lookups;
      REG_STAT_RESTORE: return m_stat_restore;
      REG_STAT_REBUILDS: return HAS_SCRUB ? m_stat_rebuilds : 0;
      REG_STAT_RBD_MAX: return HAS_SCRUB ? m_stat_rbd_max : 0;
      REG_SCRUB_PASSES: return HAS_SCRUB ? m_scrub_passes : 0;
      REG_SCRUB_IVL: return HAS_SCRUB ? m_scrub_ivl : 0;
      REG_SNAP_CTRL: return HAS_COUNTERS ? {m_snap_busy, 14'h0, m_snap_clear, 4'h0, m_snap_rid} : 0;
      REG_SNAP_STATUS: return HAS_COUNTERS ? {30'h0, m_snap_err, m_snap_done} : 0;
      REG_SNAP_PKT_LO: return HAS_COUNTERS ? m_snap_pkt[31:0] : 0;
      REG_SNAP_PKT_HI: return HAS_COUNTERS ? m_snap_pkt[63:32] : 0;
      REG_SNAP_BYTE_LO: return HAS_COUNTERS ? m_snap_byte[31:0] : 0;
      REG_SNAP_BYTE_HI: return HAS_COUNTERS ? m_snap_byte[63:32] : 0;
      default: return '0;
    endcase
  endfunction

  // Error event seen by the register block
  function automatic void model_error(bit ded, bit [11:0] syndrome, bit [23:0] addr,
                                      bit [2:0] table_id = ET_CONFIG, bit log_it = 1'b1);
    log_entry_t entry;
    entry.table_id = table_id;
    entry.ded = ded;
    entry.syndrome = syndrome;
    entry.addr = addr;
    if (ded) begin
      if (m_err_ded[table_id] != 32'hFFFF_FFFF) m_err_ded[table_id]++;
      m_irq_raw[IRQ_DED] = 1'b1;
    end else begin
      if (m_err_sec[table_id] != 32'hFFFF_FFFF) m_err_sec[table_id]++;
      m_irq_raw[IRQ_SEC] = 1'b1;
    end
    if (log_it && m_log.size() < LOG_DEPTH) begin
      m_log.push_back(entry);
    end else begin
      if (m_dropped != 16'hFFFF) m_dropped++;
      m_irq_raw[IRQ_LOG_OVERFLOW] = 1'b1;
    end
  endfunction

  // ==========================================================================
  // Extended Hamming model
  // ==========================================================================

  // Code positions 1, 2, 4 and so on hold the Hamming bits, the data bits fill
  // the other positions in order, and the overall parity bit has position 0.
  function automatic int data_position(int data_index);
    int position = 0;
    int count = -1;
    while (count < data_index) begin
      position++;
      if ((position & (position - 1)) != 0) count++;
    end
    return position;
  endfunction

  function automatic int bit_position(int code_bit, int data_w, int check_w);
    if (code_bit < data_w) return data_position(code_bit);
    if (code_bit < data_w + check_w - 1) return 1 << (code_bit - data_w);
    return 0;
  endfunction

  function automatic bit [11:0] expected_syndrome(int data_w, int check_w, int bit0, int bit1,
                                                  bit two);
    int hamming = bit_position(bit0, data_w, check_w);
    if (two) return 12'(hamming ^ bit_position(bit1, data_w, check_w));
    return 12'((1 << (check_w - 1)) | hamming);
  endfunction

  // ==========================================================================
  // AXI4-Lite master
  // ==========================================================================

  bit max_delay_mode = 1'b1;

  function automatic int delay();
    return max_delay_mode ? int'(rnd_below(4)) : 0;
  endfunction

  // The master drives on the falling edge and samples one time unit later, so
  // each value it reads is the one the slave sees at the next rising edge.
  task automatic send_aw(input bit [15:0] addr, input int wait_cycles);
    repeat (wait_cycles + 1) @(negedge clk);
    s_axil_awvalid = 1'b1;
    s_axil_awaddr  = addr;
    s_axil_awprot  = 3'(rnd());
    #1;
    while (!s_axil_awready) begin
      @(negedge clk);
      #1;
    end
    @(negedge clk);
    s_axil_awvalid = 1'b0;
    s_axil_awaddr  = 16'(rnd());
  endtask

  task automatic send_w(input bit [31:0] data, input bit [3:0] strb, input int wait_cycles);
    repeat (wait_cycles + 1) @(negedge clk);
    s_axil_wvalid = 1'b1;
    s_axil_wdata  = data;
    s_axil_wstrb  = strb;
    #1;
    while (!s_axil_wready) begin
      @(negedge clk);
      #1;
    end
    @(negedge clk);
    s_axil_wvalid = 1'b0;
    s_axil_wdata  = rnd();
    s_axil_wstrb  = 4'(rnd());
  endtask

  task automatic recv_b(output bit [1:0] resp, input int wait_cycles);
    repeat (wait_cycles + 1) @(negedge clk);
    s_axil_bready = 1'b1;
    #1;
    while (!s_axil_bvalid) begin
      @(negedge clk);
      #1;
    end
    resp = s_axil_bresp;
    @(negedge clk);
    s_axil_bready = 1'b0;
  endtask

  task automatic send_ar(input bit [15:0] addr, input int wait_cycles);
    repeat (wait_cycles + 1) @(negedge clk);
    s_axil_arvalid = 1'b1;
    s_axil_araddr  = addr;
    s_axil_arprot  = 3'(rnd());
    #1;
    while (!s_axil_arready) begin
      @(negedge clk);
      #1;
    end
    @(negedge clk);
    s_axil_arvalid = 1'b0;
    s_axil_araddr  = 16'(rnd());
  endtask

  task automatic recv_r(output bit [31:0] data, output bit [1:0] resp, input int wait_cycles);
    repeat (wait_cycles + 1) @(negedge clk);
    s_axil_rready = 1'b1;
    #1;
    while (!s_axil_rvalid) begin
      @(negedge clk);
      #1;
    end
    data = s_axil_rdata;
    resp = s_axil_rresp;
    @(negedge clk);
    s_axil_rready = 1'b0;
  endtask

  task automatic axi_write(input bit [15:0] addr, input bit [31:0] data, input bit [3:0] strb,
                           output bit [1:0] resp);
    int aw_wait = delay();
    int w_wait = delay();
    int b_wait = delay();
    fork
      send_aw(addr, aw_wait);
      send_w(data, strb, w_wait);
      recv_b(resp, b_wait);
    join
  endtask

  task automatic axi_read(input bit [15:0] addr, output bit [31:0] data, output bit [1:0] resp);
    int ar_wait = delay();
    int r_wait = delay();
    fork
      send_ar(addr, ar_wait);
      recv_r(data, resp, r_wait);
    join
  endtask

  // Every register access runs in one process, so the timed bus tasks are
  // expanded once rather than at each call site.
  typedef struct {
    bit        write;
    bit [15:0] addr;
    bit [31:0] data;
    bit [3:0]  strb;
    bit [1:0]  expected_resp;
  } bus_req_t;

  bus_req_t bus_queue[$];
  event bus_kick;
  int unsigned bus_posted = 0;
  int unsigned bus_finished = 0;

  initial begin : bus_master
    bus_req_t req;
    bit [31:0] data;
    bit [1:0] resp;
    bit [31:0] expected;
    forever begin
      if (bus_queue.size() == 0) @(bus_kick);
      req = bus_queue.pop_front();
      if (req.write) begin
        if (verbose)
          $display("[%0d] write 0x%04h = 0x%08h strb %b", cycle, req.addr, req.data, req.strb);
        axi_write(req.addr, req.data, req.strb, resp);
        if (resp !== req.expected_resp)
          fail($sformatf(
               "write 0x%04h = 0x%08h strb %b: resp %0d, expected %0d",
               req.addr,
               req.data,
               req.strb,
               resp,
               req.expected_resp
               ));
      end else begin
        if (verbose) $display("[%0d] read 0x%04h", cycle, req.addr);
        axi_read(req.addr, data, resp);
        expected = model_read(req.addr);
        if (resp !== RESP_OKAY) fail($sformatf("read 0x%04h: resp %0d", req.addr, resp));
        if (data !== expected)
          fail($sformatf("read 0x%04h = 0x%08h, expected 0x%08h", req.addr, data, expected));
      end
      bus_finished++;
    end
  end

  task automatic bus_run(input bus_req_t req);
    int unsigned ticket;
    bus_queue.push_back(req);
    bus_posted++;
    ticket = bus_posted;
    ->bus_kick;
    wait (bus_finished == ticket);
  endtask

  // Write through the bus and the model, checking the response
  task automatic reg_write(input bit [15:0] addr, input bit [31:0] data,
                           input bit [3:0] strb = 4'hF);
    bus_req_t req;
    req.write = 1'b1;
    req.addr = addr;
    req.data = data;
    req.strb = strb;
    req.expected_resp = model_write(addr, data, strb);
    bus_run(req);
  endtask

  // Read through the bus, checking against the model
  task automatic reg_check(input bit [15:0] addr);
    bus_req_t req;
    req.write = 1'b0;
    req.addr = addr;
    req.data = '0;
    req.strb = '0;
    req.expected_resp = RESP_OKAY;
    bus_run(req);
  endtask

  // ==========================================================================
  // Output checks
  // ==========================================================================

  task automatic check_outputs(input string where);
    for (int i = 0; i < RANGES; i++) begin
      if (rg_range[i*32+:32] !== m_range[i])
        fail($sformatf(
             "%s: rg_range[%0d] = 0x%08h, expected 0x%08h", where, i, rg_range[i*32+:32], m_range[i]
             ));
    end
    for (int p = 0; p < PROFILES; p++) begin
      if (rg_prof_ctrl[p*8+:8] !== m_ctrl[p])
        fail($sformatf(
             "%s: rg_prof_ctrl[%0d] = 0x%02h, expected 0x%02h",
             where,
             p,
             rg_prof_ctrl[p*8+:8],
             m_ctrl[p]
             ));
      if (rg_prof_miss[p*64+:64] !== m_miss[p])
        fail($sformatf(
             "%s: rg_prof_miss[%0d] = 0x%016h, expected 0x%016h",
             where,
             p,
             rg_prof_miss[p*64+:64],
             m_miss[p]
             ));
      if (rg_prof_fail[p*64+:64] !== m_fail[p])
        fail($sformatf(
             "%s: rg_prof_fail[%0d] = 0x%016h, expected 0x%016h",
             where,
             p,
             rg_prof_fail[p*64+:64],
             m_fail[p]
             ));
    end
    if (rg_cfg_bad !== m_damaged)
      fail($sformatf("%s: rg_cfg_bad = %b, expected %b", where, rg_cfg_bad, m_damaged));
    if (rg_scrub_en !== m_scrub_en)
      fail($sformatf("%s: rg_scrub_en = %b, expected %b", where, rg_scrub_en, m_scrub_en));
    if (rg_scrub_ivl !== m_scrub_ivl)
      fail($sformatf("%s: rg_scrub_ivl = %0d, expected %0d", where, rg_scrub_ivl, m_scrub_ivl));
  endtask

  // Injection and snapshot requests leave only for present features, one
  // at a time, with the fields of the register
  int inj_requests = 0;
  int snap_requests = 0;
  bit inj_open = 1'b0;
  bit snap_open = 1'b0;

  always @(posedge clk) begin
    if (rst_n && rg_inj_go) begin
      inj_requests++;
      if (!inj_present(rg_inj_table) || rg_inj_table == ET_CONFIG)
        fail($sformatf("injection request for table %0d", rg_inj_table));
      if (inj_open) fail("injection request while one is open");
      if (rg_inj_table !== m_inj_table || rg_inj_addr !== m_inj_addr ||
          {rg_inj_bit1, rg_inj_bit0} !== m_inj_bits || rg_inj_two !== m_inj_two)
        fail("injection request fields differ from the registers");
      inj_open <= 1'b1;
    end
    if (rst_n && rg_snap_go) begin
      snap_requests++;
      if (!HAS_COUNTERS) fail("snapshot request with the counters absent");
      if (snap_open) fail("snapshot request while one is open");
      if (rg_snap_rid !== m_snap_rid[$bits(rg_snap_rid)-1:0] || rg_snap_clear !== m_snap_clear)
        fail("snapshot request fields differ from the registers");
      snap_open <= 1'b1;
    end
    if (!rst_n) begin
      inj_open  <= 1'b0;
      snap_open <= 1'b0;
    end
  end

  // Binding injections leave as one pulse for one copy, with the fields of
  // the registers
  int bind_inj_ss_pulses = 0;
  int bind_inj_ue_pulses = 0;

  always @(posedge clk) begin
    if (rst_n && (rg_bind_inj_ss || rg_bind_inj_ue)) begin
      if (rg_bind_inj_ss && rg_bind_inj_ue) fail("binding injection sent to both copies");
      if (rg_bind_inj_ss) bind_inj_ss_pulses++;
      if (rg_bind_inj_ue) bind_inj_ue_pulses++;
      if (m_inj_table != ET_CONFIG || rg_inj_addr !== m_inj_addr ||
          {rg_inj_bit1, rg_inj_bit0} !== m_inj_bits || rg_inj_two !== m_inj_two)
        fail("binding injection fields differ from the registers");
    end
    if (!rst_n && (rg_bind_inj_ss || rg_bind_inj_ue)) fail("binding injection in reset");
  end

  // Configuration outputs must not move while only single-bit errors occur,
  // and while a double-bit error shows, the affected profiles must be marked.
  logic watch_stable = 1'b0;
  logic [RANGES*32-1:0] watch_range;
  logic [PROFILES*8-1:0] watch_ctrl;
  logic [PROFILES*64-1:0] watch_miss;
  logic [PROFILES*64-1:0] watch_fail;
  logic watch_marked = 1'b0;
  logic [PROFILES-1:0] watch_profiles;

  task automatic watch_start(input bit damage = 1'b0, input bit [PROFILES-1:0] profiles = '0);
    watch_range = rg_range;
    watch_ctrl = rg_prof_ctrl;
    watch_miss = rg_prof_miss;
    watch_fail = rg_prof_fail;
    watch_profiles = profiles;
    watch_stable = !damage;
    watch_marked = damage;
  endtask

  task automatic watch_stop();
    watch_stable = 1'b0;
    watch_marked = 1'b0;
  endtask

  // Each watch reports its first failure only
  always @(posedge clk) begin
    if (rst_n && watch_stable) begin
      if (rg_range !== watch_range || rg_prof_ctrl !== watch_ctrl ||
          rg_prof_miss !== watch_miss || rg_prof_fail !== watch_fail) begin
        fail("configuration output changed under a single-bit error");
        watch_stable <= 1'b0;
      end
    end
    if (rst_n && watch_marked) begin
      bit changed;
      changed = rg_range !== watch_range || rg_prof_ctrl !== watch_ctrl ||
          rg_prof_miss !== watch_miss || rg_prof_fail !== watch_fail;
      if (changed && ((rg_cfg_bad & watch_profiles) !== watch_profiles)) begin
        fail($sformatf("damaged value on the outputs with rg_cfg_bad = %b", rg_cfg_bad));
        watch_marked <= 1'b0;
      end
    end
  end

  // ==========================================================================
  // Injection helpers
  // ==========================================================================

  task automatic inject(input bit [15:0] reg_addr, input int bit0, input int bit1, input bit two);
    if (m_inj_busy) fail($sformatf("injection into 0x%04h while GO reads 1", reg_addr));
    reg_write(REG_INJ_ADDR, {16'h0, reg_addr});
    reg_write(REG_INJ_BITS, {16'(bit1), 16'(bit0)});
    reg_write(REG_INJ_CTRL, (1 << INJ_GO) | (int'(two) << INJ_TWO) | ET_CONFIG);
  endtask

  // Geometry of the code word behind a configuration register offset
  function automatic void code_of(bit [15:0] reg_addr, output int data_w, output int check_w);
    int index;
    bit [15:0] field;
    if (reg_addr == STAGE_REG) begin
      data_w  = 32;
      check_w = 7;
    end else if (is_prof(reg_addr, index, field)) begin
      if (field == REG_PROF_CTRL) begin
        data_w  = CFG_CTRL_DATA_W;
        check_w = CFG_CTRL_CHK_W;
      end else begin
        data_w  = CFG_ACT_DATA_W;
        check_w = CFG_ACT_CHK_W;
      end
    end else begin
      data_w  = CFG_RANGE_DATA_W;
      check_w = CFG_RANGE_CHK_W;
    end
  endfunction

  task automatic inject_single(input bit [15:0] reg_addr, input int code_bit);
    int data_w;
    int check_w;
    code_of(reg_addr, data_w, check_w);
    inject(reg_addr, code_bit, 0, 1'b0);
    model_error(1'b0, expected_syndrome(data_w, check_w, code_bit, 0, 1'b0), {8'h0, reg_addr});
    repeat (EVENT_SETTLE) @(posedge clk);
  endtask

  task automatic inject_double(input bit [15:0] reg_addr, input int bit0, input int bit1);
    int data_w;
    int check_w;
    code_of(reg_addr, data_w, check_w);
    inject(reg_addr, bit0, bit1, 1'b1);
    model_error(1'b1, expected_syndrome(data_w, check_w, bit0, bit1, 1'b1), {8'h0, reg_addr});
    repeat (EVENT_SETTLE) @(posedge clk);
  endtask

  // ==========================================================================
  // Reset
  // ==========================================================================

  // Reset is applied between edges. The first cycle after it starts at the
  // first rising edge with rst_n high.
  task automatic apply_reset(input int cycles);
    @(negedge clk);
    rst_n = 1'b0;
    s_axil_awvalid = 1'b0;
    s_axil_wvalid = 1'b0;
    s_axil_arvalid = 1'b0;
    s_axil_bready = 1'b0;
    s_axil_rready = 1'b0;
    repeat (cycles) begin
      @(posedge clk);
      if (s_axil_awready || s_axil_wready || s_axil_arready || s_axil_bvalid || s_axil_rvalid ||
          irq)
        fail("AXI4-Lite ready, valid or irq high in reset");
    end
    @(negedge clk);
    rst_n = 1'b1;
    model_reset();
    @(posedge clk);
  endtask

  // ==========================================================================
  // Tests
  // ==========================================================================

  bit [15:0] all_regs[$];

  function automatic void list_registers();
    all_regs = '{
        REG_ID,
        REG_VERSION,
        REG_CONFIG,
        REG_FEATURES,
        REG_CTRL,
        REG_STATUS,
        REG_IRQ_RAW,
        REG_IRQ_ENABLE,
        REG_IRQ_PENDING,
        REG_LOG_STATUS,
        REG_LOG_HEAD0,
        REG_LOG_HEAD1,
        REG_LOG_POP,
        REG_INJ_CTRL,
        REG_INJ_ADDR,
        REG_INJ_BITS,
        REG_SCRUB_IVL,
        REG_SCRUB_PASSES,
        REG_STAT_CMDS,
        REG_STAT_REFUSED,
        REG_STAT_MOVES,
        REG_STAT_UPD_MAX,
        REG_STAT_REBUILDS,
        REG_STAT_RBD_MAX,
        REG_STAT_BUBBLES,
        REG_STAT_LOOKUPS,
        REG_STAT_RESTORE,
        REG_SNAP_CTRL,
        REG_SNAP_STATUS,
        REG_SNAP_PKT_LO,
        REG_SNAP_PKT_HI,
        REG_SNAP_BYTE_LO,
        REG_SNAP_BYTE_HI
    };
    for (int i = 0; i < RANGES; i++) all_regs.push_back(REG_RANGE_BASE + 16'(4 * i));
    for (int i = 0; i < 8; i++) all_regs.push_back(REG_BIND_BASE + 16'(4 * i));
    for (int p = 0; p < PROFILES; p++) begin
      for (int f = 0; f < REG_PROF_STRIDE; f += 4)
      all_regs.push_back(REG_PROF_BASE + 16'(REG_PROF_STRIDE * p + f));
    end
    for (int t = 0; t < 8; t++) begin
      all_regs.push_back(REG_ERR_BASE + 16'(ERR_STRIDE * t));
      all_regs.push_back(REG_ERR_BASE + 16'(ERR_STRIDE * t + 4));
    end
  endfunction

  task automatic check_all_registers();
    foreach (all_regs[i]) reg_check(all_regs[i]);
  endtask

  // Random unit inputs that the register block only reports
  task automatic shuffle_inputs();
    @(negedge clk);
    for (int p = 0; p < PAIRS; p++) begin
      ue_bind_state[p*BIND_PORT_W+:BIND_PORT_W] = BIND_PORT_W'(rnd());
    end
    ue_prof_bound = PROFILES'(rnd());
    ue_busy = rnd_below(2) == 1;
    acl_init_done = rnd_below(4) != 0;
  endtask

  // A read and a write offered in the first cycle after reset
  task automatic test_first_cycle(input string where);
    bit [ 1:0] wresp;
    bit [ 1:0] rresp;
    bit [31:0] rdata;
    bit [ 1:0] expected_resp;
    expected_resp = model_write(REG_RANGE_BASE + 16'h14, 32'h1234_0042, 4'hF);
    fork
      send_aw(REG_RANGE_BASE + 16'h14, 0);
      send_w(32'h1234_0042, 4'hF, 0);
      recv_b(wresp, 0);
      send_ar(REG_ID, 0);
      recv_r(rdata, rresp, 0);
    join
    if (wresp !== expected_resp || rresp !== RESP_OKAY || rdata !== ID_VALUE)
      fail($sformatf(
           "%s: first-cycle access: bresp %0d rresp %0d rdata 0x%08h", where, wresp, rresp, rdata));
    reg_check(REG_RANGE_BASE + 16'h14);
    check_outputs({where, " first cycle"});
  endtask

  task automatic test_reset_values();
    check_outputs("reset");
    if (irq !== 1'b0) fail("irq high after reset");
    shuffle_inputs();
    check_all_registers();
    for (int i = 0; i < 64; i++) reg_check(16'(rnd()));
  endtask

  task automatic test_random_access();
    for (int n = 0; n < RANDOM_WRITES; n++) begin
      bit [15:0] addr;
      bit [31:0] data = rnd();
      bit [3:0] strb = 4'(rnd());
      int pick = rnd_below(10);

      if (rnd_below(8) == 0) shuffle_inputs();
      if (pick < 7) addr = all_regs[rnd_below(all_regs.size())];
      else if (pick < 8) addr = REG_PROF_BASE + 16'(REG_PROF_STRIDE * rnd_below(PROFILES));
      else addr = 16'(rnd());
      addr = addr | 16'(rnd_below(4));

      // Injections and snapshots are driven by their own tests
      if ((addr & 16'hFFFC) == REG_INJ_CTRL) data[INJ_GO] = 1'b0;
      if ((addr & 16'hFFFC) == REG_SNAP_CTRL) data[SNAP_GO] = 1'b0;

      reg_write(addr, data, strb);
      check_outputs($sformatf("random write %0d", n));
      reg_check(all_regs[rnd_below(all_regs.size())]);
      reg_check(addr);
    end
    check_all_registers();
  endtask

  task automatic test_staging();
    bit [31:0] lo = 32'hA5A5_0001;
    reg_write(REG_PROF_BASE + REG_PROF_STRIDE * 2 + REG_PROF_MISS_LO, lo);
    check_outputs("staged low half only");
    reg_check(REG_PROF_BASE + REG_PROF_STRIDE * 2 + REG_PROF_MISS_LO);
    reg_write(REG_PROF_BASE + REG_PROF_STRIDE * 5 + REG_PROF_FAIL_HI, 32'h0BAD_F00D);
    check_outputs("high half commits the staged half");
    reg_write(REG_PROF_BASE + REG_PROF_STRIDE * 5 + REG_PROF_MISS_LO, 32'h1111_2222, 4'b0011);
    reg_write(REG_PROF_BASE + REG_PROF_STRIDE * 5 + REG_PROF_MISS_HI, 32'h3333_4444, 4'b1100);
    check_outputs("strobed halves");
    for (int p = 0; p < PROFILES; p++) begin
      for (int f = REG_PROF_MISS_LO; f <= REG_PROF_FAIL_HI; f += 4)
      reg_check(REG_PROF_BASE + 16'(REG_PROF_STRIDE * p + f));
    end
  endtask

  task automatic test_slverr();
    bit [15:0] ctrl3 = REG_PROF_BASE + REG_PROF_STRIDE * 3 + REG_PROF_CTRL;
    @(negedge clk);
    ue_prof_bound = '0;
    reg_write(ctrl3, 32'h0000_00F1);
    reg_write(ctrl3, 32'h0000_0003);
    reg_check(ctrl3);
    @(negedge clk);
    ue_prof_bound = 16'h0008;
    reg_write(ctrl3, 32'h0000_0012);
    reg_write(ctrl3, 32'h0000_0090);
    reg_write(ctrl3, 32'h0000_0001, 4'b1110);
    reg_write(ctrl3, 32'h0000_0051);
    reg_write(ctrl3, 32'h0000_0033);
    reg_check(ctrl3);
    check_outputs("key type refusals");
    @(negedge clk);
    ue_prof_bound = '0;
  endtask

  // ==========================================================================
  // Key type holds of BINDs
  // ==========================================================================

  localparam int HOLD_PROF = 5;
  localparam int HOLD_PAIR = 1;
  localparam bit [15:0] HOLD_CTRL = REG_PROF_BASE + REG_PROF_STRIDE * HOLD_PROF + REG_PROF_CTRL;

  function automatic bit [255:0] bind_header(int prof, int pair, bit unbind);
    bit [255:0] header = '0;
    header[7:0] = OP_BIND;
    header[47:44] = 4'(prof);
    header[50] = unbind;
    header[59:56] = 4'(pair);
    return header;
  endfunction

  // One step of the hold sequence: the signals set here are seen at the next
  // rising edge, and the write's address and data handshakes share that edge
  task automatic hold_step(input bit first_beat, input bit [255:0] header, input bit write,
                           input bit [7:0] ctrl);
    @(negedge clk);
    s_cmd_tvalid = first_beat;
    s_cmd_tready = first_beat;
    s_cmd_tlast = first_beat;
    s_cmd_tdata = first_beat ? header : 256'(rnd());
    s_axil_awvalid = write;
    s_axil_awaddr = write ? HOLD_CTRL : 16'(rnd());
    s_axil_wvalid = write;
    s_axil_wdata = {24'd0, ctrl};
    s_axil_wstrb = 4'hF;
    #1;
    if (write && !(s_axil_awready && s_axil_wready)) fail("hold test: write not ready");
  endtask

  task automatic hold_quiet();
    @(negedge clk);
    s_cmd_tvalid = 1'b0;
    s_cmd_tready = 1'b0;
    s_cmd_tlast = 1'b0;
    s_axil_awvalid = 1'b0;
    s_axil_wvalid = 1'b0;
  endtask

  task automatic hold_response(output bit [1:0] resp);
    hold_quiet();
    s_axil_bready = 1'b1;
    #1;
    while (!s_axil_bvalid) begin
      @(negedge clk);
      #1;
    end
    resp = s_axil_bresp;
    @(negedge clk);
    s_axil_bready = 1'b0;
  endtask

  // The completion becomes valid at the next rising edge and is taken a few
  // cycles later
  task automatic hold_completion();
    @(negedge clk);
    m_cpl_tvalid = 1'b1;
    m_cpl_tlast = 1'b1;
    m_cpl_tdata = '0;
    m_cpl_tdata[7:0] = OP_BIND;
    m_cpl_tready = 1'b0;
  endtask

  task automatic hold_take();
    @(negedge clk);
    m_cpl_tready = 1'b1;
    @(negedge clk);
    m_cpl_tvalid = 1'b0;
    m_cpl_tready = 1'b0;
    m_cpl_tdata  = 256'(rnd());
  endtask

  // A key type write whose later handshake comes at offset (cycles after the
  // first beat of a BIND of an empty pair to the profile). Writes before
  // the first beat take effect, writes from it on are refused, and the bound
  // pair keeps the profile fixed after the completion.
  task automatic hold_one(input int offset, input bit [1:0] ktype_new);
    bit [7:0] old_ctrl = m_ctrl[HOLD_PROF];
    bit [7:0] ctrl = {old_ctrl[7:2], ktype_new};
    bit [1:0] resp;
    bit [1:0] expected;
    int first = 4;

    ue_bind_state = '0;
    ue_prof_bound = '0;
    for (int step = 0; step < first + offset + 1 || step <= first; step++)
      hold_step(step == first, bind_header(HOLD_PROF, HOLD_PAIR, 1'b0), step == first + offset,
                ctrl);
    hold_response(resp);
    expected = (offset < 0) ? RESP_OKAY : RESP_SLVERR;
    if (resp !== expected)
      fail($sformatf(
           "hold: key type write %0d cycles after the BIND's first beat answered %0d, expected %0d",
           offset,
           resp,
           expected
           ));
    if (expected == RESP_OKAY) m_ctrl[HOLD_PROF] = ctrl;
    reg_check(HOLD_CTRL);

    // the engine binds the pair with the key type in force, then completes
    @(negedge clk);
    ue_bind_state[HOLD_PAIR*BIND_PORT_W+:BIND_PORT_W] = {
      m_ctrl[HOLD_PROF][1:0] == 2'd1, 1'b1, 4'(HOLD_PROF)
    };
    ue_prof_bound[HOLD_PROF] = 1'b1;
    hold_completion();
    for (int after = 0; after < 4; after++) begin
      for (int step = 0; step < after; step++) hold_step(1'b0, '0, 1'b0, '0);
      hold_step(1'b0, '0, 1'b1, {ctrl[7:2], ~m_ctrl[HOLD_PROF][1] ? 2'd2 : 2'd0});
      hold_response(resp);
      if (resp !== RESP_SLVERR)
        fail($sformatf(
             "hold: key type write %0d cycles after the bind completion answered %0d", after, resp
             ));
    end
    hold_take();
    reg_check(HOLD_CTRL);
  endtask

  // An unbind holds the profile of its pair until its completion is valid,
  // although the engine has cleared the binding before that
  task automatic hold_unbind(input int late);
    bit [7:0] ctrl;
    bit [1:0] resp;
    int first = 2;
    int cleared = 8;
    int valid_at = 14;

    for (int step = 0; step <= first; step++)
      hold_step(step == first, bind_header(0, HOLD_PAIR, 1'b1), 1'b0, '0);
    for (int step = first + 1; step < cleared; step++) hold_step(1'b0, '0, 1'b0, '0);
    @(negedge clk);
    ue_bind_state = '0;
    ue_prof_bound = '0;
    for (int step = cleared + 1; step < valid_at + late; step++) hold_step(1'b0, '0, 1'b0, '0);
    if (late >= 0) begin
      hold_completion();
      for (int step = 0; step < late; step++) hold_step(1'b0, '0, 1'b0, '0);
    end
    ctrl = {m_ctrl[HOLD_PROF][7:2], m_ctrl[HOLD_PROF][1:0] == 2'd2 ? 2'd0 : 2'd2};
    hold_step(1'b0, '0, 1'b1, ctrl);
    hold_response(resp);
    if (late < 0) begin
      if (resp !== RESP_SLVERR)
        fail($sformatf(
             "hold: key type write after the unbind cleared the pair, before its completion, answered %0d",
             resp
             ));
      hold_completion();
    end else begin
      if (resp !== RESP_OKAY)
        fail($sformatf(
             "hold: key type write %0d cycles after the unbind completion answered %0d", late, resp
             ));
      else m_ctrl[HOLD_PROF] = ctrl;
    end
    hold_take();
    reg_check(HOLD_CTRL);
  endtask

  // Three BINDs in flight at once, all refused by the engine. The profile
  // stays held until the last completion is valid, and is free after it.
  task automatic hold_three();
    bit [7:0] ctrl;
    bit [1:0] resp;

    ue_bind_state = '0;
    ue_prof_bound = '0;
    for (int pair = 0; pair < 3; pair++)
      hold_step(1'b1, bind_header(HOLD_PROF, pair, 1'b0), 1'b0, '0);
    ctrl = {m_ctrl[HOLD_PROF][7:2], (m_ctrl[HOLD_PROF][1:0] == 2'd1) ? 2'd0 : 2'd1};
    for (int done = 0; done < 3; done++) begin
      hold_step(1'b0, '0, 1'b1, ctrl);
      hold_response(resp);
      if (resp !== RESP_SLVERR)
        fail($sformatf(
             "hold: key type write with %0d of three BINDs completed answered %0d", done, resp));
      @(negedge clk);
      m_cpl_tvalid = 1'b1;
      m_cpl_tlast = 1'b1;
      m_cpl_tdata = '0;
      m_cpl_tdata[7:0] = OP_BIND;
      m_cpl_tdata[CPL_STATUS_LSB+:8] = ST_PAIR_NOT_EMPTY;
      m_cpl_tready = 1'b0;
      hold_take();
    end
    hold_step(1'b0, '0, 1'b1, ctrl);
    hold_response(resp);
    if (resp !== RESP_OKAY)
      fail($sformatf("hold: key type write after three refused BINDs answered %0d", resp));
    else m_ctrl[HOLD_PROF] = ctrl;
    reg_check(HOLD_CTRL);
  endtask

  task automatic test_bind_hold();
    @(negedge clk);
    s_axil_bready = 1'b0;
    for (int offset = -3; offset <= 8; offset++) begin
      hold_one(offset, (m_ctrl[HOLD_PROF][1:0] == 2'd1) ? 2'd0 : 2'd1);
      hold_unbind((offset % 2 == 0) ? -1 : (offset + 3) % 4);
    end
    hold_three();
    hold_quiet();
    ue_bind_state = '0;
    ue_prof_bound = '0;
    check_outputs("key type holds");
  endtask

  task automatic test_stats();
    int unsigned refused_before = m_stat_refused;
    for (int n = 0; n < STAT_CYCLES; n++) begin
      bit event_now = rnd_below(5) == 0;
      bit refused_now = rnd_below(3) == 0;
      bit [7:0] moves_now = 8'(rnd());
      bit [15:0] latency_now = 16'(rnd());
      bit lookup_now = rnd_below(4) != 0;
      bit bubble_now = rnd_below(9) == 0;
      bit restore_now = rnd_below(6) == 0;
      bit rebuild_now = rnd_below(11) == 0;
      bit [15:0] rbd_cycles_now = 16'(rnd());
      bit pass_now = rnd_below(13) == 0;
      @(negedge clk);
      ue_cpl_restore = restore_now;
      sr_rbd_done = rebuild_now;
      sr_rbd_cycles = rbd_cycles_now;
      sr_scrub_pass = pass_now;
      if (restore_now) m_stat_restore++;
      if (rebuild_now) begin
        m_stat_rebuilds++;
        if (rbd_cycles_now > m_stat_rbd_max) m_stat_rbd_max = rbd_cycles_now;
      end
      if (pass_now) m_scrub_passes++;
      ue_cpl_event = event_now;
      ue_cpl_refused = refused_now;
      ue_cpl_moves = moves_now;
      ue_cpl_latency = latency_now;
      kb_accept = lookup_now;
      ss_forced_bubble = bubble_now;
      if (event_now) begin
        m_stat_cmds++;
        m_stat_moves += moves_now;
        if (latency_now > m_stat_upd_max) m_stat_upd_max = latency_now;
        if (refused_now) begin
          m_stat_refused++;
          m_irq_raw[IRQ_CMD_REFUSED] = 1'b1;
        end
      end
      if (lookup_now) m_stat_lookups++;
      if (bubble_now) m_stat_bubbles++;
    end
    @(negedge clk);
    ue_cpl_event = 1'b0;
    kb_accept = 1'b0;
    ss_forced_bubble = 1'b0;
    ue_cpl_restore = 1'b0;
    sr_rbd_done = 1'b0;
    sr_scrub_pass = 1'b0;
    repeat (EVENT_SETTLE) @(posedge clk);
    if (m_stat_refused == refused_before) fail("stat test drove no refused completion");
    for (int a = REG_STAT_CMDS; a <= REG_STAT_RESTORE; a += 4) reg_check(16'(a));
    reg_check(REG_SCRUB_PASSES);
    reg_check(REG_IRQ_RAW);

    reg_write(REG_CTRL, 32'h0000_0003);
    for (int a = REG_STAT_CMDS; a <= REG_STAT_RESTORE; a += 4) reg_check(16'(a));
    reg_check(REG_SCRUB_PASSES);
    reg_check(REG_CTRL);

    // Clear bit without its byte strobe does nothing
    repeat (5) begin
      @(negedge clk);
      kb_accept = 1'b1;
      m_stat_lookups++;
    end
    @(negedge clk);
    kb_accept = 1'b0;
    repeat (EVENT_SETTLE) @(posedge clk);
    reg_write(REG_CTRL, 32'h0000_0002, 4'b1110);
    reg_check(REG_STAT_LOOKUPS);
    reg_write(REG_IRQ_RAW, 1 << IRQ_CMD_REFUSED);
    reg_check(REG_IRQ_RAW);
  endtask

  task automatic test_irq();
    reg_write(REG_IRQ_ENABLE, 1 << IRQ_SEC);
    inject_single(REG_RANGE_BASE + 16'h40, 3);
    reg_check(REG_IRQ_RAW);
    reg_check(REG_IRQ_PENDING);
    if (irq !== 1'b1) fail("irq low with SEC pending and enabled");
    reg_write(REG_IRQ_RAW, 1 << IRQ_SEC, 4'b0010);
    repeat (3) @(posedge clk);
    if (irq !== 1'b1) fail("irq cleared by a W1C write without its byte strobe");
    reg_write(REG_IRQ_RAW, 1 << IRQ_SEC);
    repeat (3) @(posedge clk);
    if (irq !== 1'b0) fail("irq high after its raw bit was cleared");
    reg_write(REG_IRQ_ENABLE, '0);
    reg_check(REG_IRQ_PENDING);
  endtask

  // Single-bit errors are corrected, written back, counted and logged once
  task automatic test_single_bit();
    bit [15:0] targets[$];
    targets = '{
        REG_RANGE_BASE + 16'h1C,
        REG_PROF_BASE + REG_PROF_STRIDE * 4 + REG_PROF_CTRL,
        REG_PROF_BASE + REG_PROF_STRIDE * 9 + REG_PROF_MISS_LO,
        REG_PROF_BASE + REG_PROF_STRIDE * 15 + REG_PROF_FAIL_LO
    };
    reg_write(REG_RANGE_BASE + 16'h1C, 32'h0400_0100);
    reg_write(REG_PROF_BASE + REG_PROF_STRIDE * 4 + REG_PROF_CTRL, 32'h0000_00B2);
    reg_write(REG_PROF_BASE + REG_PROF_STRIDE * 9 + REG_PROF_MISS_LO, 32'hCAFE_0001);
    reg_write(REG_PROF_BASE + REG_PROF_STRIDE * 9 + REG_PROF_MISS_HI, 32'h8000_0010);
    reg_write(REG_PROF_BASE + REG_PROF_STRIDE * 15 + REG_PROF_FAIL_LO, 32'h0000_0000);
    reg_write(REG_PROF_BASE + REG_PROF_STRIDE * 15 + REG_PROF_FAIL_HI, 32'hFFFF_FFFF);
    drain_log();
    check_outputs("before single-bit injection");

    watch_start();
    foreach (targets[i]) begin
      int data_w;
      int check_w;
      code_of(targets[i], data_w, check_w);
      // Flip a data bit, a Hamming bit and the overall parity bit. Each is
      // written back before the next, or the second flip would read as a double.
      inject_single(targets[i], rnd_below(data_w));
      inject_single(targets[i], data_w + 1);
      inject_single(targets[i], data_w + check_w - 1);
      reg_check(targets[i]);
    end
    repeat (100) @(posedge clk);
    watch_stop();
    check_outputs("after single-bit injection");
    reg_check(REG_ERR_BASE + ERR_STRIDE * ET_CONFIG);
    reg_check(REG_ERR_BASE + ERR_STRIDE * ET_CONFIG + 4);
    reg_check(REG_IRQ_RAW);
    check_log();
  endtask

  // Double-bit errors are marked, counted and logged once, and a rewrite
  // clears the mark no later than its write response
  task automatic test_double_bit();
    bit [15:0] range_reg = REG_RANGE_BASE + 16'h30;
    bit [15:0] miss_reg = REG_PROF_BASE + REG_PROF_STRIDE * 6 + REG_PROF_MISS_LO;
    bit [15:0] ctrl_reg = REG_PROF_BASE + REG_PROF_STRIDE * 11 + REG_PROF_CTRL;

    reg_write(range_reg, 32'h0050_0010);
    reg_write(miss_reg, 32'h0000_0F0F);
    reg_write(miss_reg + 16'h4, 32'h1000_0000);
    reg_write(ctrl_reg, 32'h0000_0061);
    check_outputs("before double-bit injection");

    // A damaged range checker marks every profile
    watch_start(1'b1, '1);
    inject_double(range_reg, 2, 17);
    range_damaged[12] = 1'b1;
    update_damage();
    repeat (100) @(posedge clk);
    check_damage("range checker double-bit error");
    reg_check(REG_ERR_BASE + ERR_STRIDE * ET_CONFIG + 4);
    reg_check(REG_IRQ_RAW);
    watch_stop();
    rewrite_damaged(range_reg, 32'h0060_0020);
    check_outputs("range checker rewritten");

    // A damaged miss action marks its profile, and its low half alone repairs
    // nothing
    watch_start(1'b1, 16'h0040);
    inject_double(miss_reg, 63, 64 + 3);
    miss_damaged[6] = 1'b1;
    update_damage();
    repeat (50) @(posedge clk);
    check_damage("miss action double-bit error");
    watch_stop();
    reg_write(miss_reg, 32'h0000_1234);
    check_damage("miss action after its low half");
    rewrite_damaged(miss_reg + 16'h4, 32'h2000_0000);
    check_outputs("miss action rewritten");

    // A damaged control register of a bound profile takes its key type back
    watch_start(1'b1, 16'h0800);
    @(negedge clk);
    ue_prof_bound = 16'h0800;
    inject_double(ctrl_reg, 0, 8 + 4);
    ctrl_damaged[11] = 1'b1;
    update_damage();
    repeat (50) @(posedge clk);
    check_damage("control double-bit error");
    watch_stop();
    rewrite_damaged(ctrl_reg, 32'h0000_0061);
    check_outputs("control rewritten");
    @(negedge clk);
    ue_prof_bound = '0;

    reg_check(REG_ERR_BASE + ERR_STRIDE * ET_CONFIG);
    reg_check(REG_ERR_BASE + ERR_STRIDE * ET_CONFIG + 4);
    check_log();
  endtask

  task automatic check_damage(input string where);
    if (rg_cfg_bad !== m_damaged)
      fail($sformatf("%s: rg_cfg_bad = %b, expected %b", where, rg_cfg_bad, m_damaged));
  endtask

  // The damage mark must hold through the data handshake of a rewrite and be
  // gone when its response arrives.
  task automatic rewrite_damaged(input bit [15:0] addr, input bit [31:0] data);
    bit [PROFILES-1:0] marked_before = rg_cfg_bad;
    bit held = 1'b1;
    bit watching = 1'b1;
    fork
      reg_write(addr, data);
      begin
        while (watching) begin
          @(negedge clk);
          if (!s_axil_bvalid && ((rg_cfg_bad & marked_before) !== marked_before)) held = 1'b0;
          if (s_axil_bvalid) watching = 1'b0;
        end
        if (rg_cfg_bad !== m_damaged)
          fail($sformatf(
               "rewrite of 0x%04h: rg_cfg_bad = %b at the first BVALID, expected %b",
               addr,
               rg_cfg_bad,
               m_damaged
               ));
      end
    join
    if (!held) fail($sformatf("rewrite of 0x%04h: damage mark dropped before BVALID", addr));
  endtask

  task automatic drain_log();
    repeat (EVENT_SETTLE) @(posedge clk);
    while (m_log.size() > 0) reg_write(REG_LOG_POP, rnd());
    reg_check(REG_LOG_STATUS);
  endtask

  task automatic check_log();
    reg_check(REG_LOG_STATUS);
    reg_check(REG_STATUS);
    while (m_log.size() > 0) begin
      reg_check(REG_LOG_HEAD0);
      reg_check(REG_LOG_HEAD1);
      reg_write(REG_LOG_POP, rnd());
    end
    reg_check(REG_LOG_HEAD0);
    reg_check(REG_LOG_HEAD1);
    reg_check(REG_LOG_STATUS);
    reg_check(REG_STATUS);
  endtask

  task automatic test_log_overflow();
    drain_log();
    reg_write(REG_IRQ_RAW, '1);
    for (int n = 0; n < LOG_DEPTH + 5; n++) begin
      bit [15:0] target;
      int data_w;
      int check_w;
      if (n % 2 == 0) target = REG_RANGE_BASE + 16'(4 * rnd_below(RANGES));
      else target = REG_PROF_BASE + 16'(REG_PROF_STRIDE * rnd_below(PROFILES)) + REG_PROF_FAIL_LO;
      code_of(target, data_w, check_w);
      inject_single(target, rnd_below(data_w + check_w));
    end
    reg_check(REG_LOG_STATUS);
    reg_check(REG_IRQ_RAW);
    reg_check(REG_ERR_BASE + ERR_STRIDE * ET_CONFIG);
    check_log();

    // Error counters clear on any write
    reg_write(REG_ERR_BASE + ERR_STRIDE * ET_CONFIG, 32'h0, 4'h0);
    reg_write(REG_ERR_BASE + ERR_STRIDE * ET_CONFIG + 4, 32'hFFFF_FFFF);
    reg_check(REG_ERR_BASE + ERR_STRIDE * ET_CONFIG);
    reg_check(REG_ERR_BASE + ERR_STRIDE * ET_CONFIG + 4);
    check_outputs("after log overflow");
  endtask

  // Injections into the other tables touch no configuration register. A
  // present table holds GO until its unit answers, and while GO reads 1 the
  // injection registers ignore writes, so each request is answered here.
  task automatic test_other_table_injection();
    watch_start();
    for (int t = 0; t < 7; t++) begin
      int requests_before = inj_requests;
      reg_write(REG_INJ_ADDR, 32'h0000_0000);
      reg_write(REG_INJ_CTRL, (1 << INJ_GO) | (1 << INJ_TWO) | t);
      reg_check(REG_INJ_CTRL);
      if (inj_present(3'(t))) begin
        if (inj_requests != requests_before + 1)
          fail($sformatf("no injection request for table %0d", t));
        answer_injection(1 + rnd_below(20));
        repeat (2) @(posedge clk);
        reg_check(REG_INJ_CTRL);
      end else if (inj_requests != requests_before) begin
        fail($sformatf("injection request for absent table %0d", t));
      end
    end
    // A configuration injection at an offset that holds no register
    reg_write(REG_INJ_ADDR, 32'h0000_0404);
    reg_write(REG_INJ_CTRL, (1 << INJ_GO) | ET_CONFIG);
    repeat (EVENT_SETTLE) @(posedge clk);
    watch_stop();
    reg_check(REG_ERR_BASE + ERR_STRIDE * ET_CONFIG);
    reg_check(REG_LOG_STATUS);
    check_outputs("injection into other tables");
  endtask

  // ==========================================================================
  // Action staging register
  // ==========================================================================

  // Single-bit errors in the staged low half are corrected and counted, and
  // the high half still commits the value that was written
  task automatic test_stage_single();
    bit [15:0] miss_lo = REG_PROF_BASE + REG_PROF_STRIDE * 3 + REG_PROF_MISS_LO;
    drain_log();
    reg_write(miss_lo, 32'h5A5A_C3C3);
    watch_start();
    inject_single(STAGE_REG, 17);
    inject_single(STAGE_REG, 32 + 2);
    inject_single(STAGE_REG, 32 + 6);
    watch_stop();
    check_outputs("staged half after single-bit errors");
    reg_write(miss_lo + 16'h4, 32'h0000_0101);
    check_outputs("commit after single-bit errors");
    reg_check(miss_lo);
    reg_check(REG_ERR_BASE + ERR_STRIDE * ET_CONFIG);
    check_log();
  endtask

  // A double-bit error in the staged half refuses every high-half write with
  // SLVERR and marks no profile, until a whole low-half write replaces it
  task automatic test_stage_double();
    bit [15:0] fail_lo = REG_PROF_BASE + REG_PROF_STRIDE * 4 + REG_PROF_FAIL_LO;
    bit [15:0] miss_lo = REG_PROF_BASE + REG_PROF_STRIDE * 7 + REG_PROF_MISS_LO;
    drain_log();
    reg_write(fail_lo, 32'h1234_5678);
    reg_write(fail_lo + 16'h4, 32'h9ABC_DEF0);
    reg_write(miss_lo, 32'h0F0F_0F0F);
    watch_start();
    inject_double(STAGE_REG, 3, 30);
    stage_damaged = 1'b1;
    check_damage("damaged staging register");
    reg_write(fail_lo + 16'h4, 32'hFFFF_0000);
    reg_write(miss_lo + 16'h4, 32'h0000_FFFF, 4'b0011);
    reg_write(miss_lo, 32'h0000_1111, 4'b0111);
    reg_write(miss_lo + 16'h4, 32'h0000_2222);
    watch_stop();
    check_outputs("high halves refused");
    reg_check(fail_lo);
    reg_check(miss_lo + 16'h4);

    reg_write(fail_lo, 32'h7777_8888);
    reg_write(fail_lo + 16'h4, 32'h0101_0202);
    check_outputs("commit after the staging register was rewritten");
    reg_check(fail_lo);
    reg_check(REG_ERR_BASE + ERR_STRIDE * ET_CONFIG + 4);
    reg_check(REG_IRQ_RAW);
    check_log();
  endtask

  // A write with a byte strobe low leaves a damaged register marked
  task automatic test_partial_rewrite();
    bit [15:0] range_reg = REG_RANGE_BASE + 16'h24;
    bit [15:0] ctrl_reg = REG_PROF_BASE + REG_PROF_STRIDE * 13 + REG_PROF_CTRL;
    drain_log();
    reg_write(range_reg, 32'h0200_0100);
    reg_write(ctrl_reg, 32'h0000_0042);
    inject_double(range_reg, 0, 31);
    range_damaged[9] = 1'b1;
    update_damage();
    repeat (LATENCY_HOLD) @(posedge clk);
    check_damage("range checker double-bit error");
    reg_write(range_reg, 32'h0300_0100, 4'b1110);
    repeat (LATENCY_HOLD) @(posedge clk);
    check_damage("range checker after a partial rewrite");
    rewrite_damaged(range_reg, 32'h0300_0100);
    check_outputs("range checker rewritten whole");

    inject_double(ctrl_reg, 1, 5);
    ctrl_damaged[13] = 1'b1;
    update_damage();
    repeat (EVENT_SETTLE) @(posedge clk);
    reg_write(ctrl_reg, 32'h0000_0000, 4'b1110);
    repeat (LATENCY_HOLD) @(posedge clk);
    check_damage("control after a write without its byte");
    rewrite_damaged(ctrl_reg, 32'h0000_0042);
    check_outputs("control rewritten");
    check_log();
  endtask

  // ==========================================================================
  // Pair binding errors
  // ==========================================================================

  // The engine copy reports with bit 16 of the address set
  task automatic bind_event(input bit ded, input int pair, input bit [11:0] syndrome,
                            input bit engine = 1'b0);
    bit [23:0] addr = 24'(REG_BIND_BASE + 4 * pair) | (24'(engine) << 16);
    @(negedge clk);
    if (engine) begin
      ue_bind_err_valid = 1'b1;
      ue_bind_err_ded = ded;
      ue_bind_err_syndrome = syndrome;
      ue_bind_err_addr = addr;
    end else begin
      ss_bind_err_valid = 1'b1;
      ss_bind_err_ded = ded;
      ss_bind_err_syndrome = syndrome;
      ss_bind_err_addr = addr;
    end
    model_error(ded, syndrome, addr);
    @(negedge clk);
    ss_bind_err_valid = 1'b0;
    ue_bind_err_valid = 1'b0;
  endtask

  // Binding errors are counted and logged under the configuration table, and
  // the binding damage input marks every profile
  task automatic test_bind_errors();
    drain_log();
    bind_event(1'b0, 0, 12'h013);
    bind_event(1'b1, PAIRS - 1, 12'h006);
    bind_event(1'b0, PAIRS - 1, 12'h01C, 1'b1);
    bind_event(1'b1, 0, 12'h003, 1'b1);
    repeat (EVENT_SETTLE) @(posedge clk);
    reg_check(REG_ERR_BASE + ERR_STRIDE * ET_CONFIG);
    reg_check(REG_ERR_BASE + ERR_STRIDE * ET_CONFIG + 4);
    reg_check(REG_IRQ_RAW);
    check_log();

    @(negedge clk);
    ss_bind_bad = 1'b1;
    update_damage();
    #1;
    check_damage("binding damage");
    repeat (20) @(negedge clk);
    ss_bind_bad = 1'b0;
    update_damage();
    #1;
    check_damage("binding damage gone");
  endtask

  // Binding events on every cycle hold off a register error without losing
  // either
  int unsigned stalled_picks = 0;

  always @(posedge clk) begin
    if (rst_n && (ss_bind_err_valid || ue_bind_err_valid) &&
        (u_dut.u_cfg.cfg_ded_found || u_dut.u_cfg.cfg_sec_found)) begin
      stalled_picks <= stalled_picks + 1;
    end
  end

  task automatic test_bind_collision();
    bit [15:0] target = REG_RANGE_BASE + 16'h3C;
    int unsigned stalled_before = stalled_picks;
    bit done = 1'b0;
    drain_log();
    max_delay_mode = 1'b0;
    reg_write(REG_INJ_ADDR, {16'h0, target});
    reg_write(REG_INJ_BITS, 32'h0000_0004);
    fork
      begin
        // the two copies alternate, never in the same cycle
        for (int n = 0; n < BIND_BURST; n++) begin
          @(negedge clk);
          ss_bind_err_valid = n % 2 == 0;
          ss_bind_err_ded = n % 3 == 0;
          ss_bind_err_syndrome = 12'(rnd());
          ss_bind_err_addr = 24'(REG_BIND_BASE + 4 * (n % PAIRS));
          ue_bind_err_valid = n % 2 == 1;
          ue_bind_err_ded = n % 3 == 0;
          ue_bind_err_syndrome = 12'(rnd());
          ue_bind_err_addr = 24'(REG_BIND_BASE + 4 * (n % PAIRS)) | 24'h01_0000;
          if (ss_bind_err_valid) begin
            model_error(ss_bind_err_ded, ss_bind_err_syndrome, ss_bind_err_addr);
          end else begin
            model_error(ue_bind_err_ded, ue_bind_err_syndrome, ue_bind_err_addr);
          end
        end
        @(negedge clk);
        ss_bind_err_valid = 1'b0;
        ue_bind_err_valid = 1'b0;
        done = 1'b1;
      end
      begin
        repeat (2) @(negedge clk);
        reg_write(REG_INJ_CTRL, (1 << INJ_GO) | ET_CONFIG);
      end
    join
    model_error(1'b0, expected_syndrome(32, 7, 4, 0, 1'b0), {8'h0, target});
    repeat (EVENT_SETTLE) @(posedge clk);
    max_delay_mode = 1'b1;
    if (stalled_picks == stalled_before) fail("no register error met a binding error");
    reg_check(REG_ERR_BASE + ERR_STRIDE * ET_CONFIG);
    reg_check(REG_ERR_BASE + ERR_STRIDE * ET_CONFIG + 4);
    check_log();
  endtask

  // Reset while a write and a read are in flight
  // Section 13.6: an error counted without a pending entry or a queue place
  // raises its table's count and the dropped count, sets LOG_OVERFLOW and
  // leaves the log as it is, even with the log empty
  task automatic test_unlogged();
    int unsigned dropped_before;
    drain_log();
    reg_write(REG_IRQ_RAW, '1);
    for (int t = 0; t < 8; t++) begin
      reg_write(REG_ERR_BASE + 16'(ERR_STRIDE * t), 0);
      reg_write(REG_ERR_BASE + 16'(ERR_STRIDE * t + 4), 0);
    end
    reg_check(REG_LOG_STATUS);
    dropped_before = m_dropped;
    // An array single-bit error and an action double-bit error refused by a
    // full pending table, in two cycles
    @(negedge clk);
    sr_drop_valid = 1'b1;
    sr_err_ded = 1'b0;
    sr_err_table = ET_ARRAY;
    model_error(1'b0, 12'h0, 24'h0, ET_ARRAY, 1'b0);
    @(negedge clk);
    sr_err_ded   = 1'b1;
    sr_err_table = ET_ACTION;
    model_error(1'b1, 12'h0, 24'h0, ET_ACTION, 1'b0);
    @(negedge clk);
    sr_drop_valid = 1'b0;
    repeat (EVENT_SETTLE) @(posedge clk);
    reg_check(REG_ERR_BASE + 16'(ERR_STRIDE * ET_ARRAY));
    reg_check(REG_ERR_BASE + 16'(ERR_STRIDE * ET_ACTION + 4));
    reg_check(REG_LOG_STATUS);
    reg_check(REG_IRQ_RAW);
    checks_unlogged(dropped_before + 2, "after two refused array and action errors");
    // Both counter queues full in one cycle, one single and one double, with
    // a logged counter error beside them
    reg_write(REG_IRQ_RAW, '1);
    @(negedge clk);
    ct_drop_valid = 2'b11;
    ct_drop_ded = 2'b10;
    ct_err_valid = 1'b1;
    ct_err_ded = 1'b0;
    ct_err_syndrome = 12'h05;
    ct_err_addr = 24'h17;
    model_error(1'b0, 12'h0, 24'h0, ET_COUNTER, 1'b0);
    model_error(1'b1, 12'h0, 24'h0, ET_COUNTER, 1'b0);
    model_error(1'b0, 12'h05, 24'h17, ET_COUNTER);
    @(negedge clk);
    ct_drop_valid = '0;
    ct_err_valid  = 1'b0;
    repeat (EVENT_SETTLE) @(posedge clk);
    reg_check(REG_ERR_BASE + 16'(ERR_STRIDE * ET_COUNTER));
    reg_check(REG_ERR_BASE + 16'(ERR_STRIDE * ET_COUNTER + 4));
    reg_check(REG_LOG_STATUS);
    reg_check(REG_IRQ_RAW);
    checks_unlogged(dropped_before + 4, "after two counter errors that found their queues full");
    check_log();
    reg_write(REG_IRQ_RAW, '1);
  endtask

  // The dropped count in LOG_STATUS against the figure the test expects
  task automatic checks_unlogged(input int unsigned dropped, input string where);
    if (m_dropped != dropped)
      fail($sformatf("%s: model dropped count %0d, expected %0d", where, m_dropped, dropped));
    if (!m_irq_raw[IRQ_LOG_OVERFLOW]) fail($sformatf("%s: LOG_OVERFLOW not expected", where));
  endtask

  // Error events of the scrubber and the counters, alone and colliding
  task automatic test_sources();
    drain_log();
    reg_write(REG_IRQ_RAW, '1);
    for (int t = 0; t < 8; t++) begin
      reg_write(REG_ERR_BASE + 16'(ERR_STRIDE * t), 0);
      reg_write(REG_ERR_BASE + 16'(ERR_STRIDE * t + 4), 0);
    end
    for (int n = 0; n < SOURCE_CYCLES; n++) begin
      bit sr_now = rnd_below(3) == 0;
      bit ct_now = rnd_below(4) == 0;
      bit [2:0] sr_table = 3'(rnd_below(6));
      bit sr_ded = rnd_below(2) == 1;
      bit ct_ded = rnd_below(3) == 0;
      bit [11:0] sr_syn = 12'(rnd());
      bit [11:0] ct_syn = 12'(rnd());
      bit [23:0] sr_addr = 24'(rnd());
      bit [23:0] ct_addr = 24'(rnd_below(2 * RULE_IDS));
      bit lost_now = rnd_below(40) == 0;
      bit ctr_err_now = ct_now && ct_ded;
      // Errors that found the pending table or a counter queue full are
      // counted but not logged (sections 11.3, 12.3 and 13.6)
      bit sr_unlogged = sr_now && rnd_below(3) == 0;
      bit [1:0] ct_unlogged = 2'(rnd_below(4));
      bit [1:0] ct_unlogged_ded = 2'(rnd_below(4));
      // Drain the log now and then so that both full and free cases occur
      if (n % 50 == 49) begin
        @(negedge clk);
        sr_err_valid = 1'b0;
        sr_drop_valid = 1'b0;
        ct_err_valid = 1'b0;
        ct_drop_valid = '0;
        sr_shadow_lost = 1'b0;
        ct_ctr_err = 1'b0;
        check_log();
        continue;
      end
      @(negedge clk);
      sr_err_valid = sr_now && !sr_unlogged;
      sr_drop_valid = sr_unlogged;
      ct_drop_valid = ct_unlogged;
      ct_drop_ded = ct_unlogged_ded;
      sr_err_ded = sr_ded;
      sr_err_table = sr_table;
      sr_err_syndrome = sr_syn;
      sr_err_addr = sr_addr;
      ct_err_valid = ct_now;
      ct_err_ded = ct_ded;
      ct_err_syndrome = ct_syn;
      ct_err_addr = ct_addr;
      sr_shadow_lost = lost_now;
      ct_ctr_err = ctr_err_now;
      sr_repair_open = rnd_below(2) == 1;
      if (sr_now) model_error(sr_ded, sr_syn, sr_addr, sr_table, !sr_unlogged);
      for (int q = 0; q < 2; q++)
      if (ct_unlogged[q]) model_error(ct_unlogged_ded[q], 12'h0, 24'h0, ET_COUNTER, 1'b0);
      if (ct_now) begin
        // The lower-numbered table takes the log, the other is dropped
        if (sr_now && !sr_unlogged) begin
          model_error(ct_ded, ct_syn, ct_addr, ET_COUNTER, 1'b0);
        end else begin
          model_error(ct_ded, ct_syn, ct_addr, ET_COUNTER);
        end
      end
      if (lost_now) m_irq_raw[IRQ_SHADOW_LOST] = 1'b1;
      if (ctr_err_now) m_irq_raw[IRQ_COUNTER_ERR] = 1'b1;
    end
    @(negedge clk);
    sr_err_valid = 1'b0;
    sr_drop_valid = 1'b0;
    ct_err_valid = 1'b0;
    ct_drop_valid = '0;
    sr_shadow_lost = 1'b0;
    ct_ctr_err = 1'b0;
    repeat (EVENT_SETTLE) @(posedge clk);
    for (int t = 0; t < 8; t++) begin
      reg_check(REG_ERR_BASE + 16'(ERR_STRIDE * t));
      reg_check(REG_ERR_BASE + 16'(ERR_STRIDE * t + 4));
    end
    reg_check(REG_IRQ_RAW);
    reg_check(REG_STATUS);
    @(negedge clk);
    sr_repair_open = 1'b1;
    reg_check(REG_STATUS);
    @(negedge clk);
    sr_repair_open = 1'b0;
    reg_check(REG_STATUS);
    check_log();
    reg_write(REG_IRQ_RAW, '1);
    reg_check(REG_IRQ_RAW);
  endtask

  // Answer an open injection or snapshot after a delay
  task automatic answer_injection(input int wait_cycles);
    repeat (wait_cycles) @(negedge clk);
    if (m_inj_table == ET_COUNTER) ct_inj_done = 1'b1;
    else sr_inj_done = 1'b1;
    m_inj_busy = 1'b0;
    inj_open   = 1'b0;
    @(negedge clk);
    ct_inj_done = 1'b0;
    sr_inj_done = 1'b0;
  endtask

  // A configuration injection at a BIND offset goes to the lookup copy, and
  // with bit 16 set to the engine copy, as one pulse in the cycle after the
  // GO write. Other addresses near them send nothing, and other tables never
  // reach the binding copies.
  task automatic bind_inject(input bit [23:0] addr, input bit [2:0] table_id, input int ss_want,
                             input int ue_want);
    int ss_before = bind_inj_ss_pulses;
    int ue_before = bind_inj_ue_pulses;
    reg_write(REG_INJ_ADDR, {8'h0, addr});
    reg_write(REG_INJ_BITS, rnd());
    reg_write(REG_INJ_CTRL, (1 << INJ_GO) | (rnd_below(2) << INJ_TWO) | table_id);
    repeat (EVENT_SETTLE) @(posedge clk);
    if (table_id != ET_CONFIG && inj_present(table_id)) begin
      answer_injection(1 + rnd_below(5));
      repeat (2) @(posedge clk);
    end
    reg_check(REG_INJ_CTRL);
    if (bind_inj_ss_pulses - ss_before != ss_want || bind_inj_ue_pulses - ue_before != ue_want) begin
      fail($sformatf(
           "binding injection at 0x%06h table %0d: %0d lookup and %0d engine pulses",
           addr,
           table_id,
           bind_inj_ss_pulses - ss_before,
           bind_inj_ue_pulses - ue_before
           ));
    end
  endtask

  task automatic test_bind_injection();
    watch_start();
    for (int p = 0; p < PAIRS; p++) begin
      bind_inject(24'(REG_BIND_BASE + 4 * p), ET_CONFIG, 1, 0);
      bind_inject(24'(REG_BIND_BASE + 4 * p) | 24'h01_0000, ET_CONFIG, 0, 1);
    end
    bind_inject(24'(REG_BIND_BASE + 4 * PAIRS), ET_CONFIG, 0, 0);
    bind_inject(24'(REG_BIND_BASE + 1), ET_CONFIG, 0, 0);
    bind_inject(24'(REG_BIND_BASE) | 24'h02_0000, ET_CONFIG, 0, 0);
    bind_inject(24'(REG_BIND_BASE) | 24'h03_0000, ET_CONFIG, 0, 0);
    bind_inject(24'h01_0000 | 24'(REG_RANGE_BASE), ET_CONFIG, 0, 0);
    bind_inject(24'(REG_BIND_BASE), ET_ACTION, 0, 0);
    bind_inject(24'(REG_BIND_BASE) | 24'h01_0000, ET_SHADOW, 0, 0);
    watch_stop();
    reg_check(REG_ERR_BASE + ERR_STRIDE * ET_CONFIG);
    reg_check(REG_LOG_STATUS);
    check_outputs("binding injection");
  endtask

  // GO is held until the unit answers, and the fields hold meanwhile. A table
  // whose feature is absent is not asked and GO reads 0 at once.
  task automatic test_injection_requests();
    for (int t = 0; t < 7; t++) begin
      int requests_before = inj_requests;
      reg_write(REG_INJ_ADDR, 24'(rnd()));
      reg_write(REG_INJ_BITS, rnd());
      reg_write(REG_INJ_CTRL, (1 << INJ_GO) | (rnd_below(2) << INJ_TWO) | t);
      repeat (EVENT_SETTLE) @(posedge clk);
      if (inj_present(3'(t))) begin
        if (inj_requests != requests_before + 1)
          fail($sformatf("no injection request for table %0d", t));
        reg_check(REG_INJ_CTRL);
        reg_write(REG_INJ_ADDR, 32'h00AB_CDEF);
        reg_write(REG_INJ_CTRL, (1 << INJ_GO) | ET_CONFIG);
        reg_check(REG_INJ_ADDR);
        reg_check(REG_INJ_CTRL);
        answer_injection(1 + rnd_below(20));
        repeat (2) @(posedge clk);
        reg_check(REG_INJ_CTRL);
      end else begin
        if (inj_requests != requests_before)
          fail($sformatf("injection request for absent table %0d", t));
        reg_check(REG_INJ_CTRL);
      end
    end
  endtask

  // Snapshot registers: present, a request and its answer; absent, zeros
  task automatic test_snapshot();
    for (int n = 0; n < 8; n++) begin
      bit [31:0] ctrl = (1 << SNAP_GO) | (rnd_below(2) << SNAP_CLEAR) | rnd_below(4096);
      int requests_before = snap_requests;
      reg_write(REG_SNAP_CTRL, ctrl);
      repeat (EVENT_SETTLE) @(posedge clk);
      if (!HAS_COUNTERS) begin
        if (snap_requests != requests_before) fail("snapshot request with the counters absent");
      end else begin
        if (snap_requests != requests_before + 1) fail("no snapshot request");
        reg_check(REG_SNAP_CTRL);
        reg_check(REG_SNAP_STATUS);
        repeat (1 + rnd_below(30)) @(negedge clk);
        ct_snap_done = 1'b1;
        ct_snap_pkt = {rnd(), rnd()};
        ct_snap_byte = {rnd(), rnd()};
        ct_snap_err = rnd_below(2) == 1;
        m_snap_pkt = ct_snap_pkt;
        m_snap_byte = ct_snap_byte;
        m_snap_err = ct_snap_err;
        m_snap_busy = 1'b0;
        m_snap_done = 1'b1;
        snap_open = 1'b0;
        @(negedge clk);
        ct_snap_done = 1'b0;
        repeat (2) @(posedge clk);
      end
      for (int a = REG_SNAP_CTRL; a <= REG_SNAP_BYTE_HI; a += 4) reg_check(16'(a));
    end
  endtask

  task automatic test_reset_midtraffic();
    int hold = 1 + rnd_below(3);
    reg_write(REG_IRQ_ENABLE, '1);
    @(negedge clk);
    s_axil_awvalid = 1'b1;
    s_axil_awaddr  = REG_RANGE_BASE + 16'h08;
    s_axil_wvalid  = 1'b1;
    s_axil_wdata   = 32'h7777_0001;
    s_axil_wstrb   = 4'hF;
    s_axil_arvalid = 1'b1;
    s_axil_araddr  = REG_VERSION;
    repeat (hold) @(negedge clk);
    apply_reset(3);
    check_outputs("reset in mid-traffic");
    test_first_cycle("mid-traffic reset");
    check_all_registers();
  endtask

  // ==========================================================================
  // Sequence
  // ==========================================================================

  initial begin
    list_registers();
    model_reset();

    $display("[%0d] apply_reset", cycle);
    apply_reset(5);
    $display("[%0d] test_first_cycle", cycle);
    test_first_cycle("power-on reset");
    $display("[%0d] apply_reset", cycle);
    apply_reset(2);
    $display("[%0d] test_reset_values", cycle);
    test_reset_values();
    $display("[%0d] test_random_access", cycle);
    test_random_access();
    $display("[%0d] test_staging", cycle);
    test_staging();
    $display("[%0d] test_slverr", cycle);
    test_slverr();
    $display("[%0d] test_bind_hold", cycle);
    test_bind_hold();
    $display("[%0d] test_stats", cycle);
    test_stats();
    $display("[%0d] test_irq", cycle);
    test_irq();
    $display("[%0d] test_single_bit", cycle);
    test_single_bit();
    $display("[%0d] test_double_bit", cycle);
    test_double_bit();
    $display("[%0d] test_log_overflow", cycle);
    test_log_overflow();
    $display("[%0d] test_other_table_injection", cycle);
    test_other_table_injection();
    $display("[%0d] test_stage_single", cycle);
    test_stage_single();
    $display("[%0d] test_stage_double", cycle);
    test_stage_double();
    $display("[%0d] test_partial_rewrite", cycle);
    test_partial_rewrite();
    $display("[%0d] test_bind_errors", cycle);
    test_bind_errors();
    $display("[%0d] test_bind_collision", cycle);
    test_bind_collision();
    $display("[%0d] test_unlogged", cycle);
    test_unlogged();
    $display("[%0d] test_sources", cycle);
    test_sources();
    $display("[%0d] test_injection_requests", cycle);
    test_injection_requests();
    $display("[%0d] test_bind_injection", cycle);
    test_bind_injection();
    $display("[%0d] test_snapshot", cycle);
    test_snapshot();
    max_delay_mode = 1'b0;
    $display("[%0d] test_random_access", cycle);
    test_random_access();
    max_delay_mode = 1'b1;
    $display("[%0d] test_reset_midtraffic", cycle);
    test_reset_midtraffic();

    if (hdr_errors != 0) fail($sformatf("%0d register header mismatches", hdr_errors));
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d errors", errors);
    $finish;
  end

  initial begin
    repeat (WATCHDOG_CYCLES) @(posedge clk);
    $display("TEST FAILED: watchdog after %0d cycles", WATCHDOG_CYCLES);
    $finish;
  end

endmodule
