// ============================================================================
// dw_sr_rbd_rd.v: rebuild shadow readers, one per bank
// ============================================================================

module dw_sr_rbd_rd (
    clk,
    rst_n,
    rd_any,
    rd_row,
    own_v,
    own_row,
    own_cur,
    other_wait,
    own_yielded,
    row_need,
    want_any,
    jump_slot,
    own_join,
    take_mask,
    bs_rd_want,
    bs_rd_addr,
    bs_issue,
    bs_ret,
    rb_sh_rd_req,
    rb_sh_rd_addr,
    sh_rb_rd_gnt,
    ret_valid,
    issue,
    ret_pop,
    ret_head,
    ret_busy
);

  `include "dw_acl_defs.vh"

  localparam integer JOBS = 4;
  localparam integer TARGETS = 4;
  localparam integer ALL_TGTS = JOBS * TARGETS;
  localparam integer BANKS = SH_PBANKS;

  // In-order record of the reads in flight on each bank
  localparam integer RET_DEPTH = 4;
  localparam integer RET_PTR_W = 2;
  localparam integer RET_W = SLOT_W + ALL_TGTS;
  localparam integer RET_SCAN = RET_W;
  localparam [RET_PTR_W:0] RET_FULL = RET_DEPTH[RET_PTR_W:0];
  localparam [RET_PTR_W:0] RET_EMPTY = {(RET_PTR_W + 1) {1'b0}};
  localparam integer SLOT_LAST_INDEX = SLOTS - 1;
  localparam [SLOT_W-1:0] SLOT_LAST = SLOT_LAST_INDEX[SLOT_W-1:0];

  // ==========================================================================
  // Ports
  // ==========================================================================

  input wire clk;
  input wire rst_n;

  input wire [BANKS-1:0] rd_any;
  input wire [BANKS*ROW_W-1:0] rd_row;
  output reg [BANKS-1:0] own_v;
  output reg [BANKS*ROW_W-1:0] own_row;
  output wire [BANKS*SLOT_W-1:0] own_cur;
  input wire [BANKS-1:0] other_wait;
  output reg [BANKS-1:0] own_yielded;
  input wire [BANKS-1:0] row_need;
  input wire [BANKS-1:0] want_any;
  input wire [BANKS*SLOT_W-1:0] jump_slot;
  input wire [BANKS-1:0] own_join;
  input wire [BANKS*ALL_TGTS-1:0] take_mask;
  input wire [BANKS-1:0] bs_rd_want;
  input wire [BANKS*SH_ADDR_W-1:0] bs_rd_addr;
  output wire [BANKS-1:0] bs_issue;
  output reg [BANKS-1:0] bs_ret;

  output reg [BANKS-1:0] rb_sh_rd_req;
  output reg [BANKS*SH_ADDR_W-1:0] rb_sh_rd_addr;
  input wire [BANKS-1:0] sh_rb_rd_gnt;
  input wire [BANKS-1:0] ret_valid;

  output wire [BANKS-1:0] issue;
  output reg [BANKS-1:0] ret_pop;
  output reg [BANKS*RET_W-1:0] ret_head;
  output reg [ALL_TGTS-1:0] ret_busy;

  // ==========================================================================
  // Requests
  // ==========================================================================

  // Each entry also marks a read of the binding scan
  reg [RET_W:0] ret_q[0:BANKS-1][0:RET_DEPTH-1];
  reg [RET_DEPTH-1:0] ret_live_q[0:BANKS-1];
  reg [RET_PTR_W-1:0] ret_wr_q[0:BANKS-1];
  reg [RET_PTR_W-1:0] ret_rd_q[0:BANKS-1];
  reg [RET_PTR_W:0] ret_cnt_q[0:BANKS-1];
  reg [SLOT_W-1:0] cur_q[0:BANKS-1];
  reg [BANKS-1:0] own_take;
  reg [BANKS-1:0] row_req;
  reg [BANKS-1:0] scan_req;
  reg [BANKS-1:0] own_done;
  reg [BANKS-1:0] own_jump;
  reg [BANKS-1:0] own_yield;
  reg [BANKS-1:0] back_v_q;
  reg [BANKS*ROW_W-1:0] back_row_q;
  reg [BANKS-1:0] own_back;
  // The base is formed wide and cut to the address
  /* verilator lint_save */
  /* verilator lint_off UNUSEDSIGNAL */
  reg [SH_ADDR_W+ROW_W-1:0] own_base;
  /* verilator lint_restore */
  integer bx;
  integer ex;

  genvar bank;
  generate
    for (bank = 0; bank < BANKS; bank = bank + 1) begin : g_cur
      assign own_cur[bank*SLOT_W+:SLOT_W] = cur_q[bank];
    end
  endgenerate

  always @(*) begin
    rb_sh_rd_req = {BANKS{1'b0}};
    rb_sh_rd_addr = {(BANKS * SH_ADDR_W) {1'b0}};
    ret_busy = {ALL_TGTS{1'b0}};
    for (bx = 0; bx < BANKS; bx = bx + 1) begin
      own_take[bx] = ~own_v[bx] & rd_any[bx];

      // A row left at the end of a pass resumes at slot 0, where its pass
      // stopped, so that each word still sees every slot once
      own_back[bx] = own_take[bx] & back_v_q[bx] &
          (rd_row[bx*ROW_W+:ROW_W] == back_row_q[bx*ROW_W+:ROW_W]);
      ret_head[bx*RET_W+:RET_W] = ret_q[bx][ret_rd_q[bx]][RET_W-1:0];
      ret_pop[bx] = ret_valid[bx] & (ret_cnt_q[bx] != RET_EMPTY);
      bs_ret[bx] = ret_pop[bx] & ret_q[bx][ret_rd_q[bx]][RET_SCAN];

      // Rebuilds of rows go ahead of the binding scan
      row_req[bx] = own_v[bx] & want_any[bx] & (ret_cnt_q[bx] != RET_FULL);
      scan_req[bx] = ~row_req[bx] & bs_rd_want[bx] & (ret_cnt_q[bx] != RET_FULL);
      own_base = ({{SH_ADDR_W{1'b0}}, own_row[bx*ROW_W+:ROW_W]} >> 1) << SLOT_W;
      if (scan_req[bx])
        rb_sh_rd_addr[bx*SH_ADDR_W+:SH_ADDR_W] = bs_rd_addr[bx*SH_ADDR_W+:SH_ADDR_W];
      else
        rb_sh_rd_addr[bx*SH_ADDR_W+:SH_ADDR_W] = own_base[SH_ADDR_W-1:0] |
            {{(SH_ADDR_W - SLOT_W) {1'b0}}, cur_q[bx]};
      rb_sh_rd_req[bx] = row_req[bx] | scan_req[bx];

      // No word of the row wants the slot under the pointer, so the pointer
      // moves to the first slot that one does, in a cycle without a read
      own_jump[bx] = own_v[bx] & row_need[bx] & ~want_any[bx];

      // The reader leaves the row once no word of it needs a read. Reads
      // still in flight are tracked per word, so they need not drain first.
      own_done[bx] = own_v[bx] & ~row_need[bx] & ~own_join[bx];

      // At the end of a pass the reader leaves a row that still needs reads
      // when the other row of the bank waits
      own_yield[bx] = issue[bx] & (cur_q[bx] == SLOT_LAST) & other_wait[bx];

      for (ex = 0; ex < RET_DEPTH; ex = ex + 1) begin
        if (ret_live_q[bx][ex]) ret_busy = ret_busy | ret_q[bx][ex][SLOT_W+:ALL_TGTS];
      end
    end
  end

  assign issue = row_req & sh_rb_rd_gnt;
  assign bs_issue = scan_req & sh_rb_rd_gnt;

  // ==========================================================================
  // Owner row, slot pointer and read order
  // ==========================================================================

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      own_v <= {BANKS{1'b0}};
      own_yielded <= {BANKS{1'b0}};
      back_v_q <= {BANKS{1'b0}};
      back_row_q <= {(BANKS * ROW_W) {1'b0}};
      own_row <= {(BANKS * ROW_W) {1'b0}};
      for (bx = 0; bx < BANKS; bx = bx + 1) begin
        cur_q[bx]      <= {SLOT_W{1'b0}};
        ret_live_q[bx] <= {RET_DEPTH{1'b0}};
        ret_wr_q[bx]   <= {RET_PTR_W{1'b0}};
        ret_rd_q[bx]   <= {RET_PTR_W{1'b0}};
        ret_cnt_q[bx]  <= RET_EMPTY;
      end
    end else begin
      for (bx = 0; bx < BANKS; bx = bx + 1) begin
        if (own_take[bx]) begin
          own_v[bx] <= 1'b1;
          own_yielded[bx] <= 1'b0;
          own_row[bx*ROW_W+:ROW_W] <= rd_row[bx*ROW_W+:ROW_W];
        end else if (own_done[bx]) begin
          own_v[bx] <= 1'b0;
        end else if (own_yield[bx]) begin
          own_v[bx] <= 1'b0;
          own_yielded[bx] <= 1'b1;
        end

        if (own_yield[bx]) begin
          back_v_q[bx] <= 1'b1;
          back_row_q[bx*ROW_W+:ROW_W] <= own_row[bx*ROW_W+:ROW_W];
        end else if (own_back[bx]) begin
          back_v_q[bx] <= 1'b0;
        end

        if (own_back[bx]) cur_q[bx] <= {SLOT_W{1'b0}};
        else if (issue[bx]) cur_q[bx] <= cur_q[bx] + 1'b1;
        else if (own_jump[bx]) cur_q[bx] <= jump_slot[bx*SLOT_W+:SLOT_W];

        if (issue[bx] || bs_issue[bx]) begin
          ret_wr_q[bx] <= ret_wr_q[bx] + 1'b1;
          ret_live_q[bx][ret_wr_q[bx]] <= 1'b1;
        end
        if (ret_pop[bx]) begin
          ret_rd_q[bx] <= ret_rd_q[bx] + 1'b1;
          ret_live_q[bx][ret_rd_q[bx]] <= 1'b0;
        end
        if (rb_sh_rd_req[bx] && sh_rb_rd_gnt[bx] && !ret_pop[bx])
          ret_cnt_q[bx] <= ret_cnt_q[bx] + 1'b1;
        else if (!(rb_sh_rd_req[bx] && sh_rb_rd_gnt[bx]) && ret_pop[bx])
          ret_cnt_q[bx] <= ret_cnt_q[bx] - 1'b1;
      end
    end
  end

  // Slot and words of every read in flight
  always @(posedge clk) begin
    for (bx = 0; bx < BANKS; bx = bx + 1) begin
      if (issue[bx]) ret_q[bx][ret_wr_q[bx]] <= {1'b0, take_mask[bx*ALL_TGTS+:ALL_TGTS], cur_q[bx]};
      else if (bs_issue[bx]) ret_q[bx][ret_wr_q[bx]] <= {1'b1, {ALL_TGTS{1'b0}}, cur_q[bx]};
    end
  end

endmodule
