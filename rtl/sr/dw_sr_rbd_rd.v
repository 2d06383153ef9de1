// ============================================================================
// dw_sr_rbd_rd.v: rebuild shadow readers, one per bank
// ============================================================================

module dw_sr_rbd_rd (
    clk,
    rst_n,
    rd_any,
    rd_pick,
    own_v,
    own_job,
    own_row,
    own_cur,
    own_need,
    own_mask,
    own_join,
    rb_sh_rd_req,
    rb_sh_rd_addr,
    sh_rb_rd_gnt,
    sh_rb_rd_valid,
    issue,
    own_done,
    ret_pop,
    ret_head
);

  `include "dw_acl_defs.vh"

  localparam integer JOB_W = 2;
  localparam integer TARGETS = 4;
  localparam integer BANKS = 2;

  // In-order record of the reads in flight on each bank
  localparam integer RET_DEPTH = 4;
  localparam integer RET_PTR_W = 2;
  localparam integer RET_W = SLOT_W + TARGETS;
  localparam [RET_PTR_W:0] RET_FULL = RET_DEPTH[RET_PTR_W:0];
  localparam [RET_PTR_W:0] RET_EMPTY = {(RET_PTR_W + 1) {1'b0}};

  // ==========================================================================
  // Ports
  // ==========================================================================

  input wire clk;
  input wire rst_n;

  input wire [BANKS-1:0] rd_any;
  input wire [BANKS*JOB_W-1:0] rd_pick;
  output reg [BANKS-1:0] own_v;
  output reg [BANKS*JOB_W-1:0] own_job;
  input wire [BANKS*ROW_W-1:0] own_row;
  input wire [BANKS*SLOT_W-1:0] own_cur;
  input wire [BANKS-1:0] own_need;
  input wire [BANKS*TARGETS-1:0] own_mask;
  input wire [BANKS-1:0] own_join;

  output reg [BANKS-1:0] rb_sh_rd_req;
  output reg [BANKS*SH_ADDR_W-1:0] rb_sh_rd_addr;
  input wire [BANKS-1:0] sh_rb_rd_gnt;
  input wire [BANKS-1:0] sh_rb_rd_valid;

  output wire [BANKS-1:0] issue;
  output reg [BANKS-1:0] own_done;
  output reg [BANKS-1:0] ret_pop;
  output reg [BANKS*RET_W-1:0] ret_head;

  // ==========================================================================
  // Requests
  // ==========================================================================

  reg [RET_W-1:0] ret_q[0:BANKS-1][0:RET_DEPTH-1];
  reg [RET_PTR_W-1:0] ret_wr_q[0:BANKS-1];
  reg [RET_PTR_W-1:0] ret_rd_q[0:BANKS-1];
  reg [RET_PTR_W:0] ret_cnt_q[0:BANKS-1];
  reg [BANKS-1:0] own_take;
  // The base is formed wide and cut to the address
  /* verilator lint_save */
  /* verilator lint_off UNUSEDSIGNAL */
  reg [SH_ADDR_W+ROW_W-1:0] own_base;
  /* verilator lint_restore */
  integer bx;

  always @(*) begin
    rb_sh_rd_req  = {BANKS{1'b0}};
    rb_sh_rd_addr = {(BANKS * SH_ADDR_W) {1'b0}};
    for (bx = 0; bx < BANKS; bx = bx + 1) begin
      own_take[bx] = ~own_v[bx] & rd_any[bx];
      ret_head[bx*RET_W+:RET_W] = ret_q[bx][ret_rd_q[bx]];
      ret_pop[bx] = sh_rb_rd_valid[bx] & (ret_cnt_q[bx] != RET_EMPTY);

      own_base = ({{SH_ADDR_W{1'b0}}, own_row[bx*ROW_W+:ROW_W]} >> 1) << SLOT_W;
      rb_sh_rd_addr[bx*SH_ADDR_W+:SH_ADDR_W] = own_base[SH_ADDR_W-1:0] |
          {{(SH_ADDR_W - SLOT_W) {1'b0}}, own_cur[bx*SLOT_W+:SLOT_W]};
      rb_sh_rd_req[bx] = own_v[bx] & own_need[bx] & (ret_cnt_q[bx] != RET_FULL);

      // The pass ends once every target has seen every slot and the last
      // read has returned. A target joining in this cycle keeps it open.
      own_done[bx] = own_v[bx] & ~own_need[bx] & (ret_cnt_q[bx] == RET_EMPTY) & ~own_join[bx];
    end
  end

  assign issue = rb_sh_rd_req & sh_rb_rd_gnt;

  // ==========================================================================
  // Owner and read order
  // ==========================================================================

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      own_v   <= {BANKS{1'b0}};
      own_job <= {(BANKS * JOB_W) {1'b0}};
      for (bx = 0; bx < BANKS; bx = bx + 1) begin
        ret_wr_q[bx]  <= {RET_PTR_W{1'b0}};
        ret_rd_q[bx]  <= {RET_PTR_W{1'b0}};
        ret_cnt_q[bx] <= RET_EMPTY;
      end
    end else begin
      for (bx = 0; bx < BANKS; bx = bx + 1) begin
        if (own_take[bx]) begin
          own_v[bx] <= 1'b1;
          own_job[bx*JOB_W+:JOB_W] <= rd_pick[bx*JOB_W+:JOB_W];
        end else if (own_done[bx]) begin
          own_v[bx] <= 1'b0;
        end
        if (issue[bx]) ret_wr_q[bx] <= ret_wr_q[bx] + 1'b1;
        if (ret_pop[bx]) ret_rd_q[bx] <= ret_rd_q[bx] + 1'b1;
        if (issue[bx] && !ret_pop[bx]) ret_cnt_q[bx] <= ret_cnt_q[bx] + 1'b1;
        else if (!issue[bx] && ret_pop[bx]) ret_cnt_q[bx] <= ret_cnt_q[bx] - 1'b1;
      end
    end
  end

  // Slot and target set of every read in flight
  always @(posedge clk) begin
    for (bx = 0; bx < BANKS; bx = bx + 1) begin
      if (issue[bx])
        ret_q[bx][ret_wr_q[bx]] <= {own_mask[bx*TARGETS+:TARGETS], own_cur[bx*SLOT_W+:SLOT_W]};
    end
  end

endmodule
