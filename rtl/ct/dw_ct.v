// ============================================================================
// dw_ct.v: per-rule packet and byte counters
// ============================================================================

module dw_ct (
    clk,
    rst_n,
    at_res_valid,
    at_res_data,
    at_ctr_clr_valid,
    at_ctr_clr_rid,
    rg_snap_go,
    rg_snap_rid,
    rg_snap_clear,
    ct_snap_done,
    ct_snap_pkt,
    ct_snap_byte,
    ct_snap_err,
    rg_inj_go,
    rg_inj_table,
    rg_inj_addr,
    rg_inj_bit0,
    rg_inj_bit1,
    rg_inj_two,
    ct_inj_done,
    ct_err_valid,
    ct_err_ded,
    ct_err_syndrome,
    ct_err_addr,
    ct_drop_valid,
    ct_drop_ded,
    ct_ctr_err,
    ct_init_done
);

  // Each module uses a part of the shared definitions
  /* verilator lint_off UNUSEDPARAM */
  `include "dw_acl_defs.vh"
  /* verilator lint_on UNUSEDPARAM */
  `include "dw_ct_defs.vh"

  // ==========================================================================
  // Local sizes
  // ==========================================================================

  localparam integer INJ_BIT_W = 16;
  localparam integer EV_DEPTH = 4;
  localparam integer EV_W = 1 + LOG_SYN_W + LOG_ADDR_W;
  localparam integer ADDR_WORD = 12;
  localparam integer INIT_LAST = RULE_IDS - 1;
  localparam [RID_W-1:0] INIT_LAST_RID = INIT_LAST[RID_W-1:0];
  localparam [RULE_IDS-1:0] RID_ONE = 1;
  localparam [CT_ROW_W-1:0] ROW_ONE = 1;
  localparam [CLR_CNT_W-1:0] CLR_CNT_ZERO = 0;

  // ==========================================================================
  // Ports
  // ==========================================================================

  input wire clk;
  input wire rst_n;

  input wire at_res_valid;
  /* verilator lint_off UNUSEDSIGNAL */
  // Only the hit, count enable, rule ID and length fields are counted
  input wire [RS_DATA_W-1:0] at_res_data;
  /* verilator lint_on UNUSEDSIGNAL */
  input wire at_ctr_clr_valid;
  input wire [RID_W-1:0] at_ctr_clr_rid;

  input wire rg_snap_go;
  input wire [RID_W-1:0] rg_snap_rid;
  input wire rg_snap_clear;
  output reg ct_snap_done;
  output reg [CT_W-1:0] ct_snap_pkt;
  output reg [CT_W-1:0] ct_snap_byte;
  output reg ct_snap_err;

  input wire rg_inj_go;
  input wire [ERR_TABLE_W-1:0] rg_inj_table;
  /* verilator lint_off UNUSEDSIGNAL */
  // The counter log address uses the rule ID and the word select only
  input wire [LOG_ADDR_W-1:0] rg_inj_addr;
  /* verilator lint_on UNUSEDSIGNAL */
  input wire [INJ_BIT_W-1:0] rg_inj_bit0;
  input wire [INJ_BIT_W-1:0] rg_inj_bit1;
  input wire rg_inj_two;
  output reg ct_inj_done;

  output wire ct_err_valid;
  output wire ct_err_ded;
  output wire [LOG_SYN_W-1:0] ct_err_syndrome;
  output wire [LOG_ADDR_W-1:0] ct_err_addr;
  output reg [1:0] ct_drop_valid;
  output reg [1:0] ct_drop_ded;
  output reg ct_ctr_err;
  output reg ct_init_done;

  // ==========================================================================
  // Initialization
  // ==========================================================================

  reg [RID_W-1:0] ct_init_rid_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ct_init_done  <= 1'b0;
      ct_init_rid_q <= {RID_W{1'b0}};
    end else if (!ct_init_done) begin
      ct_init_rid_q <= ct_init_rid_q + 1'b1;
      if (ct_init_rid_q == INIT_LAST_RID) ct_init_done <= 1'b1;
    end
  end

  // ==========================================================================
  // Requests
  // ==========================================================================

  wire ct_hit;
  wire [RID_W-1:0] ct_hit_rid;
  wire [LEN_W-1:0] ct_hit_len;
  reg ct_clr_q;
  reg [RID_W-1:0] ct_clr_rid_q;
  reg ct_snap_pend_q;
  reg [RID_W-1:0] ct_snap_rid_q;
  reg ct_snap_clear_q;
  reg ct_inj_pend_q;
  reg ct_inj_wait_q;
  reg [RID_W-1:0] ct_inj_rid_q;
  reg ct_inj_word_q;
  reg [INJ_BIT_W-1:0] ct_inj_bit0_q;
  reg [INJ_BIT_W-1:0] ct_inj_bit1_q;
  reg ct_inj_two_q;
  reg [CT_ROW_W-1:0] ct_inj_mask_q;
  reg [RID_W-1:0] ct_scrub_rid_q;

  wire ct_issue_snap;
  wire ct_issue_inj;
  wire ct_issue_scrub;
  wire ct_inj_req;
  wire ct_s4_done_inj;

  assign ct_hit = at_res_valid & at_res_data[RS_HIT] & at_res_data[RS_ACT_LSB+ACT_COUNT];
  assign ct_hit_rid = at_res_data[RS_RID_LSB+:RID_W];
  assign ct_hit_len = at_res_data[RS_LEN_LSB+:LEN_W];

  // Counted hits take every slot they need. Snapshots, injections and scrub
  // reads use the others, in that order.
  assign ct_issue_snap = ct_init_done & ~ct_hit & ct_snap_pend_q;
  assign ct_issue_inj = ct_init_done & ~ct_hit & ~ct_snap_pend_q & ct_inj_pend_q;
  assign ct_issue_scrub = ct_init_done & ~ct_hit & ~ct_snap_pend_q & ~ct_inj_pend_q;
  assign ct_inj_req = rg_inj_go & (rg_inj_table == ET_COUNTER);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ct_clr_q        <= 1'b0;
      ct_snap_pend_q  <= 1'b0;
      ct_snap_clear_q <= 1'b0;
      ct_inj_pend_q   <= 1'b0;
      ct_inj_wait_q   <= 1'b0;
      ct_scrub_rid_q  <= {RID_W{1'b0}};
    end else begin
      ct_clr_q <= at_ctr_clr_valid;

      if (rg_snap_go) begin
        ct_snap_pend_q  <= 1'b1;
        ct_snap_clear_q <= rg_snap_clear;
      end else if (ct_issue_snap) begin
        ct_snap_pend_q <= 1'b0;
      end

      // The flip mask is built in the cycle after the request
      if (ct_inj_req) ct_inj_wait_q <= 1'b1;
      else if (ct_inj_wait_q) ct_inj_wait_q <= 1'b0;
      if (ct_inj_wait_q) ct_inj_pend_q <= 1'b1;
      else if (ct_issue_inj) ct_inj_pend_q <= 1'b0;

      if (ct_issue_scrub) ct_scrub_rid_q <= ct_scrub_rid_q + 1'b1;
    end
  end

  always @(posedge clk) begin
    ct_clr_rid_q <= at_ctr_clr_rid;
    if (rg_snap_go) ct_snap_rid_q <= rg_snap_rid;
    if (ct_inj_req) begin
      ct_inj_rid_q  <= rg_inj_addr[RID_W-1:0];
      ct_inj_word_q <= rg_inj_addr[ADDR_WORD];
      ct_inj_bit0_q <= rg_inj_bit0;
      ct_inj_bit1_q <= rg_inj_bit1;
      ct_inj_two_q  <= rg_inj_two;
    end
  end

  // Flip mask over both code words of the row
  localparam [INJ_BIT_W-1:0] CW_BITS = CT_CW_W[INJ_BIT_W-1:0];
  wire [INJ_BIT_W-1:0] ct_inj_base;
  reg  [ CT_ROW_W-1:0] ct_inj_mask_next;

  assign ct_inj_base = ct_inj_word_q ? CW_BITS : {INJ_BIT_W{1'b0}};

  always @(*) begin
    ct_inj_mask_next = {CT_ROW_W{1'b0}};
    if (ct_inj_bit0_q < CW_BITS)
      ct_inj_mask_next = ct_inj_mask_next | (ROW_ONE << (ct_inj_base + ct_inj_bit0_q));
    if (ct_inj_two_q && (ct_inj_bit1_q < CW_BITS))
      ct_inj_mask_next = ct_inj_mask_next | (ROW_ONE << (ct_inj_base + ct_inj_bit1_q));
  end

  always @(posedge clk) begin
    if (ct_inj_wait_q) ct_inj_mask_q <= ct_inj_mask_next;
  end

  // ==========================================================================
  // Read-modify-write pipeline
  // ==========================================================================

  reg [RULE_IDS-1:0] ct_pend_q;
  reg [RULE_IDS-1:0] ct_sticky_q;

  wire ct_used_s2;
  wire [RID_W-1:0] ct_rid_s2;
  wire [CLR_CNT_W-1:0] ct_cnt_s2;
  wire [CT_CHK_W-1:0] ct_pkt_syn_s2;
  wire [CT_CHK_W-1:0] ct_byte_syn_s2;
  wire ct_pkt_sec_s2;
  wire ct_pkt_ded_s2;
  wire ct_byte_sec_s2;
  wire ct_byte_ded_s2;
  wire ct_v_s4;
  wire ct_store_s4;
  wire ct_cap_s4;
  wire ct_zero_s4;
  wire ct_inj_s4;
  wire [RID_W-1:0] ct_rid_s4;
  wire [CLR_CNT_W-1:0] ct_cnt_s4;
  wire [CT_W-1:0] ct_pkt_sum_s4;
  wire [CT_W-1:0] ct_byte_sum_s4;

  dw_ct_pipe u_pipe (
      .clk           (clk),
      .rst_n         (rst_n),
      .ct_init_done  (ct_init_done),
      .ct_init_rid   (ct_init_rid_q),
      .ct_hit        (ct_hit),
      .ct_hit_rid    (ct_hit_rid),
      .ct_hit_len    (ct_hit_len),
      .ct_issue_snap (ct_issue_snap),
      .ct_snap_clear (ct_snap_clear_q),
      .ct_issue_inj  (ct_issue_inj),
      .ct_snap_pend  (ct_snap_pend_q),
      .ct_inj_pend   (ct_inj_pend_q),
      .ct_snap_rid   (ct_snap_rid_q),
      .ct_inj_rid    (ct_inj_rid_q),
      .ct_scrub_rid  (ct_scrub_rid_q),
      .ct_clr        (ct_clr_q),
      .ct_clr_rid    (ct_clr_rid_q),
      .ct_pend       (ct_pend_q),
      .ct_inj_mask   (ct_inj_mask_q),
      .ct_used_s2    (ct_used_s2),
      .ct_rid_s2     (ct_rid_s2),
      .ct_cnt_s2     (ct_cnt_s2),
      .ct_pkt_syn_s2 (ct_pkt_syn_s2),
      .ct_byte_syn_s2(ct_byte_syn_s2),
      .ct_pkt_sec_s2 (ct_pkt_sec_s2),
      .ct_pkt_ded_s2 (ct_pkt_ded_s2),
      .ct_byte_sec_s2(ct_byte_sec_s2),
      .ct_byte_ded_s2(ct_byte_ded_s2),
      .ct_v_s4       (ct_v_s4),
      .ct_store_s4   (ct_store_s4),
      .ct_cap_s4     (ct_cap_s4),
      .ct_zero_s4    (ct_zero_s4),
      .ct_inj_s4     (ct_inj_s4),
      .ct_rid_s4     (ct_rid_s4),
      .ct_cnt_s4     (ct_cnt_s4),
      .ct_pkt_sum_s4 (ct_pkt_sum_s4),
      .ct_byte_sum_s4(ct_byte_sum_s4)
  );

  // ==========================================================================
  // Snapshot and injection done
  // ==========================================================================

  assign ct_s4_done_inj = ct_v_s4 & ct_inj_s4;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ct_snap_done <= 1'b0;
      ct_inj_done  <= 1'b0;
    end else begin
      ct_snap_done <= ct_v_s4 & ct_cap_s4;
      ct_inj_done  <= ct_s4_done_inj;
    end
  end

  always @(posedge clk) begin
    if (ct_v_s4 && ct_cap_s4) begin
      ct_snap_pkt  <= ct_pkt_sum_s4;
      ct_snap_byte <= ct_byte_sum_s4;
      ct_snap_err  <= ct_sticky_q[ct_rid_s4];
    end
  end

  // ==========================================================================
  // Pending clears and sticky errors
  // ==========================================================================

  // A clear sets the pending bit in its own slot and wins over a write of
  // the same cycle. The bit falls when an operation issued after the last
  // clear writes its count.
  wire [RULE_IDS-1:0] ct_clr_onehot;
  wire [RULE_IDS-1:0] ct_wr_onehot;
  wire [RULE_IDS-1:0] ct_ded_onehot;
  wire [RULE_IDS-1:0] ct_snapclr_onehot;
  wire ct_wr_fresh;
  wire ct_ded_used;

  assign ct_wr_fresh = ct_v_s4 & ct_store_s4 & (ct_cnt_s4 == CLR_CNT_ZERO);
  assign ct_ded_used = ct_used_s2 & (ct_pkt_ded_s2 | ct_byte_ded_s2);
  assign ct_clr_onehot = ct_clr_q ? (RID_ONE << ct_clr_rid_q) : {RULE_IDS{1'b0}};
  assign ct_wr_onehot = ct_wr_fresh ? (RID_ONE << ct_rid_s4) : {RULE_IDS{1'b0}};
  assign ct_ded_onehot = (ct_ded_used && (ct_cnt_s2 == CLR_CNT_ZERO)) ? (RID_ONE << ct_rid_s2) :
      {RULE_IDS{1'b0}};
  assign ct_snapclr_onehot = (ct_wr_fresh && ct_cap_s4 && ct_zero_s4) ? (RID_ONE << ct_rid_s4) :
      {RULE_IDS{1'b0}};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ct_pend_q   <= {RULE_IDS{1'b0}};
      ct_sticky_q <= {RULE_IDS{1'b0}};
      ct_ctr_err  <= 1'b0;
    end else begin
      ct_pend_q   <= (ct_pend_q & ~ct_wr_onehot) | ct_clr_onehot;
      ct_sticky_q <= ((ct_sticky_q & ~ct_snapclr_onehot) | ct_ded_onehot) & ~ct_clr_onehot;
      ct_ctr_err  <= ct_ded_used;
    end
  end

  // ==========================================================================
  // Error events
  // ==========================================================================

  // A read can find errors in both words. Each word has its own queue, and
  // the packet queue drains first. An event that finds its queue full is
  // counted and counted as a dropped log entry at once.
  wire ct_pkt_ev;
  wire ct_byte_ev;
  wire [EV_W-1:0] ct_pkt_ev_data;
  wire [EV_W-1:0] ct_byte_ev_data;
  wire [LOG_ADDR_W-1:0] ct_pkt_ev_addr;
  wire [LOG_ADDR_W-1:0] ct_byte_ev_addr;
  wire ct_pkt_q_valid;
  wire ct_byte_q_valid;
  wire [EV_W-1:0] ct_pkt_q_data;
  wire [EV_W-1:0] ct_byte_q_data;
  wire [EV_W-1:0] ct_ev_head;

  wire ct_pkt_q_ready;
  wire ct_byte_q_ready;
  // Occupancy is read by the checker only
  /* verilator lint_off UNUSEDSIGNAL */
  wire [$clog2(EV_DEPTH+1)-1:0] ct_pkt_q_count;
  wire [$clog2(EV_DEPTH+1)-1:0] ct_byte_q_count;
  /* verilator lint_on UNUSEDSIGNAL */

  assign ct_pkt_ev = ct_used_s2 & (ct_pkt_sec_s2 | ct_pkt_ded_s2);
  assign ct_byte_ev = ct_used_s2 & (ct_byte_sec_s2 | ct_byte_ded_s2);

  assign ct_pkt_ev_addr = {{(LOG_ADDR_W - RID_W) {1'b0}}, ct_rid_s2};
  assign ct_byte_ev_addr = ct_pkt_ev_addr | ({{(LOG_ADDR_W - 1) {1'b0}}, 1'b1} << ADDR_WORD);

  assign ct_pkt_ev_data = {
    ct_pkt_ev_addr, {(LOG_SYN_W - CT_CHK_W) {1'b0}}, ct_pkt_syn_s2, ct_pkt_ded_s2
  };
  assign ct_byte_ev_data = {
    ct_byte_ev_addr, {(LOG_SYN_W - CT_CHK_W) {1'b0}}, ct_byte_syn_s2, ct_byte_ded_s2
  };

  dw_fifo_sync #(
      .DEPTH  (EV_DEPTH),
      .WIDTH  (EV_W),
      .USE_RAM(0)
  ) u_pkt_ev (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (ct_pkt_ev),
      .in_ready (ct_pkt_q_ready),
      .in_data  (ct_pkt_ev_data),
      .out_valid(ct_pkt_q_valid),
      .out_ready(1'b1),
      .out_data (ct_pkt_q_data),
      .count    (ct_pkt_q_count)
  );

  dw_fifo_sync #(
      .DEPTH  (EV_DEPTH),
      .WIDTH  (EV_W),
      .USE_RAM(0)
  ) u_byte_ev (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (ct_byte_ev),
      .in_ready (ct_byte_q_ready),
      .in_data  (ct_byte_ev_data),
      .out_valid(ct_byte_q_valid),
      .out_ready(~ct_pkt_q_valid),
      .out_data (ct_byte_q_data),
      .count    (ct_byte_q_count)
  );

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ct_drop_valid <= 2'b00;
      ct_drop_ded   <= 2'b00;
    end else begin
      ct_drop_valid <= {ct_byte_ev & ~ct_byte_q_ready, ct_pkt_ev & ~ct_pkt_q_ready};
      ct_drop_ded   <= {ct_byte_ded_s2, ct_pkt_ded_s2};
    end
  end

  assign ct_ev_head = ct_pkt_q_valid ? ct_pkt_q_data : ct_byte_q_data;
  assign ct_err_valid = ct_pkt_q_valid | ct_byte_q_valid;
  assign ct_err_ded = ct_ev_head[0];
  assign ct_err_syndrome = ct_ev_head[1+:LOG_SYN_W];
  assign ct_err_addr = ct_ev_head[1+LOG_SYN_W+:LOG_ADDR_W];

endmodule
