// ============================================================================
// dw_acl_top_cover.sv: test plan cover points at the block ports
// ============================================================================

module dw_acl_top_cover #(
    parameter int LK_W   = 530,
    parameter int RS_W   = 128,
    parameter int CMD_W  = 256,
    parameter int ADDR_W = 16
) (
    input logic              clk,
    input logic              rst_n,
    input logic              s_lk_tvalid,
    input logic              s_lk_tready,
    input logic              m_rs_tvalid,
    input logic              m_rs_tready,
    input logic [  RS_W-1:0] m_rs_tdata,
    input logic              s_cmd_tvalid,
    input logic              s_cmd_tready,
    input logic [ CMD_W-1:0] s_cmd_tdata,
    input logic              s_cmd_tlast,
    input logic              m_cpl_tvalid,
    input logic              m_cpl_tready,
    input logic [ CMD_W-1:0] m_cpl_tdata,
    input logic              m_cpl_tlast,
    input logic              s_axil_awvalid,
    input logic              s_axil_awready,
    input logic [ADDR_W-1:0] s_axil_awaddr,
    input logic              s_axil_arvalid,
    input logic              s_axil_arready,
    input logic [ADDR_W-1:0] s_axil_araddr
);

  // ==========================================================================
  // Fields
  // ==========================================================================

  localparam int RULE_IDS = 4096;
  localparam int HDR_OP = 0;
  localparam int HDR_STATUS = 8;
  localparam int HDR_RID = 32;
  localparam int HDR_PROF = 44;
  localparam int HDR_WIDE = 48;
  localparam int HDR_ACTONLY = 49;
  localparam int HDR_PRIO = 64;
  localparam int KEY_BEAT_W = 192;
  localparam int RS_RID = 64;
  localparam int RS_PROF = 76;
  localparam int RS_HIT = 80;

  localparam logic [7:0] OP_INSERT = 8'h01;
  localparam logic [7:0] OP_DELETE = 8'h02;
  localparam logic [7:0] OP_MODIFY = 8'h03;
  localparam logic [7:0] OP_READ = 8'h04;
  localparam logic [7:0] OP_BIND = 8'h05;
  localparam logic [7:0] OP_FENCE = 8'h06;

  localparam logic [7:0] ST_OK = 8'h00;
  localparam logic [7:0] ST_RID_IN_USE = 8'h01;
  localparam logic [7:0] ST_RID_UNKNOWN = 8'h02;
  localparam logic [7:0] ST_WRONG_WIDTH = 8'h03;
  localparam logic [7:0] ST_TABLE_FULL = 8'h04;
  localparam logic [7:0] ST_PAIR_NOT_EMPTY = 8'h05;
  localparam logic [7:0] ST_MALFORMED = 8'h06;
  localparam logic [7:0] ST_LOST_RECORD = 8'h07;

  typedef struct packed {
    logic [7:0]  op;
    logic [11:0] rid;
    logic [3:0]  prof;
    logic        actonly;
    logic [15:0] prio;
    logic        wild;
  } command_t;

  typedef struct packed {
    logic        live;
    logic [3:0]  prof;
    logic [15:0] prio;
    logic        wild;
  } rule_t;

  // ==========================================================================
  // Handshakes
  // ==========================================================================

  logic lk_take;
  logic rs_take;
  logic cmd_take;
  logic cpl_take;
  logic aw_take;
  logic ar_take;

  assign lk_take  = s_lk_tvalid && s_lk_tready;
  assign rs_take  = m_rs_tvalid && m_rs_tready;
  assign cmd_take = s_cmd_tvalid && s_cmd_tready;
  assign cpl_take = m_cpl_tvalid && m_cpl_tready;
  assign aw_take  = s_axil_awvalid && s_axil_awready;
  assign ar_take  = s_axil_arvalid && s_axil_arready;

  // ==========================================================================
  // Command, completion and rule tracking
  // ==========================================================================

  logic           cmd_first;
  logic           cpl_first;
  int             cmd_beat;
  command_t       cmd_open;
  logic           cmd_wide;
  command_t       cmd_queue          [       $];
  int             cmd_pending = 0;
  rule_t          rules              [RULE_IDS];
  int             delete_open        [RULE_IDS];
  int             lk_outstanding = 0;

  logic     [7:0] cmd_op;
  logic     [7:0] cpl_op;
  logic     [7:0] cpl_status;
  logic           cmd_header;
  logic           cpl_header;

  assign cmd_op     = s_cmd_tdata[HDR_OP+:8];
  assign cpl_op     = m_cpl_tdata[HDR_OP+:8];
  assign cpl_status = m_cpl_tdata[HDR_STATUS+:8];
  assign cmd_header = cmd_take && cmd_first;
  assign cpl_header = cpl_take && cpl_first;

  // The mask follows one value beat on a narrow key and two on a wide one
  function automatic logic mask_beat(int beat, logic wide);
    return wide ? beat >= 3 : beat >= 2;
  endfunction

  // Header fields of a command packet
  function automatic command_t header(logic [CMD_W-1:0] data);
    command_t command;
    command.op = data[HDR_OP+:8];
    command.rid = data[HDR_RID+:12];
    command.prof = data[HDR_PROF+:4];
    command.actonly = data[HDR_ACTONLY];
    command.prio = data[HDR_PRIO+:16];
    command.wild = 1'b1;
    return command;
  endfunction

  // The tracking clears at a clock edge in reset rather than at the reset
  // edge, so the first edge in reset still sees the traffic cut off.
  always @(posedge clk) begin
    command_t sent;
    command_t answered;
    logic     delete_start;
    logic     delete_end;
    logic     same_rule;
    if (!rst_n) begin
      cmd_first <= 1'b1;
      cpl_first <= 1'b1;
      cmd_beat  <= 0;
      cmd_queue.delete();
      cmd_pending <= 0;
      lk_outstanding <= 0;
      for (int i = 0; i < RULE_IDS; i++) begin
        rules[i] <= '0;
        delete_open[i] <= 0;
      end
    end else begin
      lk_outstanding <= lk_outstanding + int'(lk_take) - int'(rs_take);

      // command packets, each answered by one completion in order
      sent = cmd_first ? header(s_cmd_tdata) : cmd_open;
      if (cmd_first && s_cmd_tlast) sent.wild = 1'b0;
      if (!cmd_first && mask_beat(cmd_beat, cmd_wide) && s_cmd_tdata[KEY_BEAT_W-1:0] != '0)
        sent.wild = 1'b0;
      if (cmd_take) begin
        cmd_first <= s_cmd_tlast;
        cmd_open  <= sent;
        cmd_beat  <= cmd_first ? 1 : cmd_beat + 1;
        if (cmd_first) cmd_wide <= s_cmd_tdata[HDR_WIDE];
        if (s_cmd_tlast) cmd_queue.push_back(sent);
      end

      // completions
      answered = '0;
      if (cpl_take) cpl_first <= m_cpl_tlast;
      if (cpl_header && cmd_queue.size() != 0) begin
        answered = cmd_queue.pop_front();
        if (cpl_status == ST_OK) begin
          case (answered.op)
            OP_INSERT: rules[answered.rid] <= '{1'b1, answered.prof, answered.prio, answered.wild};
            OP_DELETE: rules[answered.rid].live <= 1'b0;
            OP_MODIFY:
            if (!answered.actonly)
              rules[answered.rid] <= '{1'b1, answered.prof, answered.prio, answered.wild};
            default: ;
          endcase
        end
      end
      cmd_pending <= cmd_queue.size() + int'(cmd_take ? !s_cmd_tlast : !cmd_first);

      // deletes between their header and their completion
      delete_start = cmd_header && cmd_op == OP_DELETE;
      delete_end = cpl_header && answered.op == OP_DELETE;
      same_rule = delete_start && delete_end && sent.rid == answered.rid;
      if (delete_start && !same_rule) delete_open[sent.rid] <= delete_open[sent.rid] + 1;
      if (delete_end && !same_rule) delete_open[answered.rid] <= delete_open[answered.rid] - 1;
    end
  end

  // ==========================================================================
  // Results
  // ==========================================================================

  logic [11:0] rs_rid;
  logic        rs_hit;
  logic        rs_hit_q;
  logic [11:0] rs_rid_q;
  logic        rs_take_q;
  logic        delete_hit_q;
  logic        wild_lowest_q;
  int          wild_scans;

  assign rs_rid = m_rs_tdata[RS_RID+:12];
  assign rs_hit = m_rs_tdata[RS_HIT];

  // A hit of an all-wildcard rule with no live rule of lower priority in its
  // profile. The scan over every rule ID stops after a few such hits to keep
  // the random tests fast.
  always @(posedge clk) begin
    rule_t hit_rule;
    logic  lowest;
    if (!rst_n) begin
      rs_take_q <= 1'b0;
      rs_hit_q <= 1'b0;
      rs_rid_q <= '0;
      delete_hit_q <= 1'b0;
      wild_lowest_q <= 1'b0;
      wild_scans <= 0;
    end else begin
      rs_take_q <= rs_take;
      rs_hit_q <= rs_hit;
      rs_rid_q <= rs_rid;
      delete_hit_q <= rs_take && rs_hit && delete_open[rs_rid] > 0;
      hit_rule = rules[rs_rid];
      lowest   = 1'b0;
      if (rs_take && rs_hit && hit_rule.live && hit_rule.wild &&
          hit_rule.prof == m_rs_tdata[RS_PROF+:4] && wild_scans < 16) begin
        lowest = 1'b1;
        for (int i = 0; i < RULE_IDS; i++)
        if (rules[i].live && rules[i].prof == hit_rule.prof && rules[i].prio < hit_rule.prio)
          lowest = 1'b0;
      end
      wild_lowest_q <= lowest;
      if (lowest) wild_scans <= wild_scans + 1;
    end
  end

  // ==========================================================================
  // Register decode
  // ==========================================================================

  // Register arrays by index, decoded from the word address
  function automatic logic in_block(logic [ADDR_W-1:0] addr, logic [ADDR_W-1:0] first,
                                    logic [ADDR_W-1:0] last);
    return addr >= first && addr <= last && addr[1:0] == 2'b00;
  endfunction

  logic ar_range;
  logic ar_bind;
  logic ar_prof;
  logic ar_err;
  logic aw_range;
  logic aw_prof;
  logic aw_err;

  assign ar_range = ar_take && in_block(s_axil_araddr, 16'h0100, 16'h017F);
  assign ar_bind  = ar_take && in_block(s_axil_araddr, 16'h0200, 16'h021F);
  assign ar_prof  = ar_take && in_block(s_axil_araddr, 16'h0400, 16'h05FF);
  assign ar_err   = ar_take && in_block(s_axil_araddr, 16'h0800, 16'h083F);
  assign aw_range = aw_take && in_block(s_axil_awaddr, 16'h0100, 16'h017F);
  assign aw_prof  = aw_take && in_block(s_axil_awaddr, 16'h0400, 16'h05FF);
  assign aw_err   = aw_take && in_block(s_axil_awaddr, 16'h0800, 16'h083F);

  // ==========================================================================
  // Reset
  // ==========================================================================

  // The logic leaves reset on the second edge after rst_n rises
  logic [1:0] rst_seen;
  logic       out_of_reset;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rst_seen <= 2'b00;
      out_of_reset <= 1'b0;
    end else begin
      rst_seen <= {rst_seen[0], 1'b1};
      out_of_reset <= rst_seen == 2'b11;
    end
  end

  // ==========================================================================
  // Corner cases
  // ==========================================================================

  c_wildcard_lowest_hit :
  cover property (@(posedge clk) disable iff (!rst_n) wild_lowest_q);

  c_delete_hit_in_flight :
  cover property (@(posedge clk) disable iff (!rst_n) delete_hit_q);

  c_insert_table_full :
  cover property (@(posedge clk) disable iff (!rst_n)
      cpl_header && cpl_op == OP_INSERT && cpl_status == ST_TABLE_FULL);

  c_insert_wrong_width :
  cover property (@(posedge clk) disable iff (!rst_n)
      cpl_header && cpl_op == OP_INSERT && cpl_status == ST_WRONG_WIDTH);

  c_same_rule_back_to_back :
  cover property (@(posedge clk) disable iff (!rst_n)
      rs_take && rs_hit && rs_take_q && rs_hit_q && rs_rid == rs_rid_q);

  c_range_rewrite_traffic :
  cover property (@(posedge clk) disable iff (!rst_n) aw_range && lk_outstanding != 0);

  // ==========================================================================
  // Opcodes and statuses
  // ==========================================================================

  c_op_insert :
  cover property (@(posedge clk) disable iff (!rst_n) cmd_header && cmd_op == OP_INSERT);
  c_op_delete :
  cover property (@(posedge clk) disable iff (!rst_n) cmd_header && cmd_op == OP_DELETE);
  c_op_modify :
  cover property (@(posedge clk) disable iff (!rst_n) cmd_header && cmd_op == OP_MODIFY);
  c_op_read :
  cover property (@(posedge clk) disable iff (!rst_n) cmd_header && cmd_op == OP_READ);
  c_op_bind :
  cover property (@(posedge clk) disable iff (!rst_n) cmd_header && cmd_op == OP_BIND);
  c_op_fence :
  cover property (@(posedge clk) disable iff (!rst_n) cmd_header && cmd_op == OP_FENCE);

  c_status_ok :
  cover property (@(posedge clk) disable iff (!rst_n) cpl_header && cpl_status == ST_OK);
  c_status_rid_in_use :
  cover property (@(posedge clk) disable iff (!rst_n) cpl_header && cpl_status == ST_RID_IN_USE);
  c_status_rid_unknown :
  cover property (@(posedge clk) disable iff (!rst_n) cpl_header && cpl_status == ST_RID_UNKNOWN);
  c_status_wrong_width :
  cover property (@(posedge clk) disable iff (!rst_n) cpl_header && cpl_status == ST_WRONG_WIDTH);
  c_status_table_full :
  cover property (@(posedge clk) disable iff (!rst_n) cpl_header && cpl_status == ST_TABLE_FULL);
  c_status_pair_not_empty :
  cover property (@(posedge clk) disable iff (!rst_n)
      cpl_header && cpl_status == ST_PAIR_NOT_EMPTY);
  c_status_malformed :
  cover property (@(posedge clk) disable iff (!rst_n) cpl_header && cpl_status == ST_MALFORMED);
  c_status_lost_record :
  cover property (@(posedge clk) disable iff (!rst_n) cpl_header && cpl_status == ST_LOST_RECORD);

  // ==========================================================================
  // Reset under traffic and the first access after reset
  // ==========================================================================

  c_reset_mid_traffic :
  cover property (@(posedge clk) !rst_n && (lk_outstanding != 0 || cmd_pending != 0));

  c_axil_first_cycle :
  cover property (@(posedge clk)
      rst_n && rst_seen == 2'b11 && !out_of_reset && (s_axil_arvalid || s_axil_awvalid));

  // ==========================================================================
  // Register map
  // ==========================================================================

  // One bin per register, sampled at its address handshake
  covergroup cg_register_read @(posedge clk);
    cp_single: coverpoint s_axil_araddr iff (rst_n && ar_take) {
      bins id = {16'h0000};
      bins version = {16'h0004};
      bins config_reg = {16'h0008};
      bins features = {16'h000C};
      bins ctrl = {16'h0010};
      bins status = {16'h0014};
      bins irq_raw = {16'h0020};
      bins irq_enable = {16'h0024};
      bins irq_pending = {16'h0028};
      bins log_status = {16'h0880};
      bins log_head0 = {16'h0884};
      bins log_head1 = {16'h0888};
      bins log_pop = {16'h088C};
      bins inj_ctrl = {16'h0900};
      bins inj_addr = {16'h0904};
      bins inj_bits = {16'h0908};
      bins scrub_ivl = {16'h0920};
      bins scrub_passes = {16'h0924};
      bins stat_cmds = {16'h0940};
      bins stat_refused = {16'h0944};
      bins stat_moves = {16'h0948};
      bins stat_upd_max = {16'h094C};
      bins stat_rebuilds = {16'h0950};
      bins stat_rbd_max = {16'h0954};
      bins stat_bubbles = {16'h0958};
      bins stat_lookups = {16'h095C};
      bins stat_restore = {16'h0960};
      bins snap_ctrl = {16'h0A00};
      bins snap_status = {16'h0A04};
      bins snap_pkt_lo = {16'h0A08};
      bins snap_pkt_hi = {16'h0A0C};
      bins snap_byte_lo = {16'h0A10};
      bins snap_byte_hi = {16'h0A14};
    }
    cp_range: coverpoint s_axil_araddr[6:2] iff (rst_n && ar_range) {bins range[] = {[0 : 31]};}
    cp_binding: coverpoint s_axil_araddr[4:2] iff (rst_n && ar_bind) {bins binding[] = {[0 : 7]};}
    cp_prof_ctrl: coverpoint s_axil_araddr[8:5] iff (rst_n && ar_prof && s_axil_araddr[4:0] == 5'h00) {
      bins prof_ctrl[] = {[0 : 15]};
    }
    cp_prof_miss_lo: coverpoint s_axil_araddr[8:5]
        iff (rst_n && ar_prof && s_axil_araddr[4:0] == 5'h08) {
      bins prof_miss_lo[] = {[0 : 15]};
    }
    cp_prof_miss_hi: coverpoint s_axil_araddr[8:5]
        iff (rst_n && ar_prof && s_axil_araddr[4:0] == 5'h0C) {
      bins prof_miss_hi[] = {[0 : 15]};
    }
    cp_prof_fail_lo: coverpoint s_axil_araddr[8:5]
        iff (rst_n && ar_prof && s_axil_araddr[4:0] == 5'h10) {
      bins prof_fail_lo[] = {[0 : 15]};
    }
    cp_prof_fail_hi: coverpoint s_axil_araddr[8:5]
        iff (rst_n && ar_prof && s_axil_araddr[4:0] == 5'h14) {
      bins prof_fail_hi[] = {[0 : 15]};
    }
    cp_err_sec: coverpoint s_axil_araddr[5:3] iff (rst_n && ar_err && !s_axil_araddr[2]) {
      bins err_sec[] = {[0 : 7]};
    }
    cp_err_ded: coverpoint s_axil_araddr[5:3] iff (rst_n && ar_err && s_axil_araddr[2]) {
      bins err_ded[] = {[0 : 7]};
    }
  endgroup

  // Every register that takes a write
  covergroup cg_register_write @(posedge clk);
    cp_single: coverpoint s_axil_awaddr iff (rst_n && aw_take) {
      bins ctrl = {16'h0010};
      bins irq_raw = {16'h0020};
      bins irq_enable = {16'h0024};
      bins log_pop = {16'h088C};
      bins inj_ctrl = {16'h0900};
      bins inj_addr = {16'h0904};
      bins inj_bits = {16'h0908};
      bins scrub_ivl = {16'h0920};
      bins snap_ctrl = {16'h0A00};
    }
    cp_range: coverpoint s_axil_awaddr[6:2] iff (rst_n && aw_range) {bins range[] = {[0 : 31]};}
    cp_prof_ctrl: coverpoint s_axil_awaddr[8:5] iff (rst_n && aw_prof && s_axil_awaddr[4:0] == 5'h00) {
      bins prof_ctrl[] = {[0 : 15]};
    }
    cp_prof_miss_lo: coverpoint s_axil_awaddr[8:5]
        iff (rst_n && aw_prof && s_axil_awaddr[4:0] == 5'h08) {
      bins prof_miss_lo[] = {[0 : 15]};
    }
    cp_prof_miss_hi: coverpoint s_axil_awaddr[8:5]
        iff (rst_n && aw_prof && s_axil_awaddr[4:0] == 5'h0C) {
      bins prof_miss_hi[] = {[0 : 15]};
    }
    cp_prof_fail_lo: coverpoint s_axil_awaddr[8:5]
        iff (rst_n && aw_prof && s_axil_awaddr[4:0] == 5'h10) {
      bins prof_fail_lo[] = {[0 : 15]};
    }
    cp_prof_fail_hi: coverpoint s_axil_awaddr[8:5]
        iff (rst_n && aw_prof && s_axil_awaddr[4:0] == 5'h14) {
      bins prof_fail_hi[] = {[0 : 15]};
    }
    cp_err_sec: coverpoint s_axil_awaddr[5:3] iff (rst_n && aw_err && !s_axil_awaddr[2]) {
      bins err_sec[] = {[0 : 7]};
    }
    cp_err_ded: coverpoint s_axil_awaddr[5:3] iff (rst_n && aw_err && s_axil_awaddr[2]) {
      bins err_ded[] = {[0 : 7]};
    }
  endgroup

  cg_register_read  register_reads = new();
  cg_register_write register_writes = new();

endmodule
