// ============================================================================
// dw_sr_rbd_bind.v: pair binding rebuild from the rule shadow
// ============================================================================

module dw_sr_rbd_bind (
    clk,
    rst_n,
    ss_bind_copy_ok,
    ue_bind_lost,
    bs_lock_want,
    sr_lock_req,
    ue_lock_ack,
    bs_rd_want,
    bs_rd_addr,
    bs_issue,
    bs_ret,
    rd_meta,
    rd_ded,
    bs_tok_valid,
    bs_tok_data,
    bs_tok_sent,
    bs_tok_taken,
    bs_busy
);

  `include "dw_acl_defs.vh"

  localparam integer BANKS = SH_PBANKS;
  localparam integer CNT_W = SLOT_W + 1;
  localparam [CNT_W-1:0] CNT_FULL = SLOTS[CNT_W-1:0];

  // Scan states
  localparam integer BS_W = 3;
  localparam [BS_W-1:0] BS_IDLE = 3'd0;
  localparam [BS_W-1:0] BS_LOCK = 3'd1;
  localparam [BS_W-1:0] BS_READ = 3'd2;
  localparam [BS_W-1:0] BS_SEND = 3'd3;
  localparam [BS_W-1:0] BS_DRAIN = 3'd4;

  // ==========================================================================
  // Ports
  // ==========================================================================

  input wire clk;
  input wire rst_n;

  input wire [PAIRS-1:0] ss_bind_copy_ok;
  input wire [PAIRS-1:0] ue_bind_lost;

  output reg [ROWS-1:0] bs_lock_want;
  input wire [ROWS-1:0] sr_lock_req;
  input wire [ROWS-1:0] ue_lock_ack;

  output reg [BANKS-1:0] bs_rd_want;
  output wire [BANKS*SH_ADDR_W-1:0] bs_rd_addr;
  input wire [BANKS-1:0] bs_issue;
  input wire [BANKS-1:0] bs_ret;
  // Only the state, profile and width of a record are used here
  /* verilator lint_save */
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [BANKS*SH_META_W-1:0] rd_meta;
  /* verilator lint_restore */
  input wire [BANKS-1:0] rd_ded;

  output wire bs_tok_valid;
  output reg [TOK_W-1:0] bs_tok_data;
  input wire bs_tok_sent;
  input wire bs_tok_taken;
  output wire bs_busy;

  // ==========================================================================
  // Pair choice
  // ==========================================================================

  reg [BS_W-1:0] bs_state_q;
  reg [PAIR_W-1:0] bs_pair_q;
  reg [PAIRS-1:0] bs_tried_q;
  reg [CNT_W-1:0] bs_issued_q[0:BANKS-1];
  reg [CNT_W-1:0] bs_returned_q[0:BANKS-1];
  reg bs_found_q;
  reg bs_conflict_q;
  reg [PROF_W-1:0] bs_prof_q;
  reg bs_wide_q;

  // Both copies of a pair are damaged when the lookup copy cannot stand in
  // for the engine copy and the engine copy is lost. Each loss is scanned
  // once, because a pair with no valid rule leaves nothing to find.
  wire [PAIRS-1:0] bs_both_lost;
  wire [PAIRS-1:0] bs_cand;
  reg bs_cand_any;
  reg [PAIR_W-1:0] bs_cand_pair;
  wire bs_still;
  wire bs_lock_ok;
  reg bs_read_end;
  wire [BANKS-1:0] bs_banks;
  // The row and address bases are formed wide and cut
  /* verilator lint_save */
  /* verilator lint_off UNUSEDSIGNAL */
  wire [ROW_W+PAIR_W-1:0] bs_row_base;
  /* verilator lint_restore */
  wire [ROW_W-1:0] bs_row_even;
  wire [ROW_W-1:0] bs_row_odd;
  integer px;
  integer bx;

  assign bs_both_lost = ~ss_bind_copy_ok & ue_bind_lost;
  assign bs_cand = bs_both_lost & ~bs_tried_q;
  assign bs_still = bs_both_lost[bs_pair_q];
  assign bs_row_base = {{ROW_W{1'b0}}, bs_pair_q} << 1;
  assign bs_row_even = bs_row_base[ROW_W-1:0];
  assign bs_row_odd = bs_row_base[ROW_W-1:0] | {{(ROW_W - 1) {1'b0}}, 1'b1};
  assign bs_lock_ok = sr_lock_req[bs_row_even] & ue_lock_ack[bs_row_even] &
      sr_lock_req[bs_row_odd] & ue_lock_ack[bs_row_odd];
  assign bs_busy = (bs_state_q != BS_IDLE);

  always @(*) begin
    bs_cand_any  = 1'b0;
    bs_cand_pair = {PAIR_W{1'b0}};
    for (px = PAIRS - 1; px >= 0; px = px - 1) begin
      if (bs_cand[px]) begin
        bs_cand_any  = 1'b1;
        bs_cand_pair = px[PAIR_W-1:0];
      end
    end

    bs_lock_want = {ROWS{1'b0}};
    if (bs_state_q != BS_IDLE) begin
      bs_lock_want[bs_row_even] = 1'b1;
      bs_lock_want[bs_row_odd]  = 1'b1;
    end

    bs_read_end = 1'b1;
    for (bx = 0; bx < BANKS; bx = bx + 1) begin
      bs_rd_want[bx] = (bs_state_q == BS_READ) & bs_banks[bx] & (bs_issued_q[bx] != CNT_FULL);
      if (bs_banks[bx] && (bs_returned_q[bx] != CNT_FULL)) bs_read_end = 1'b0;
    end
  end

  // Both rows of a pair sit at the same address of their banks
  genvar bank;
  generate
    for (bank = 0; bank < BANKS; bank = bank + 1) begin : g_addr
      /* verilator lint_save */
      /* verilator lint_off UNUSEDSIGNAL */
      wire [SH_ADDR_W+PAIR_W-1:0] bs_addr_wide;
      /* verilator lint_restore */
      assign bs_addr_wide = ({{SH_ADDR_W{1'b0}}, bs_pair_q} << SLOT_W) |
          {{PAIR_W{1'b0}}, {(SH_ADDR_W - SLOT_W) {1'b0}}, bs_issued_q[bank][SLOT_W-1:0]};
      assign bs_rd_addr[bank*SH_ADDR_W+:SH_ADDR_W] = bs_addr_wide[SH_ADDR_W-1:0];
      localparam [SH_PBANK_W-1:0] BANK_INDEX = bank;
      assign bs_banks[bank] = (sh_pbank(bs_addr_wide[SH_ADDR_W-1:0], BANK_INDEX[0]) == BANK_INDEX);
    end
  endgenerate

  // ==========================================================================
  // Records
  // ==========================================================================

  // A valid record whose read was clean gives the profile and width of its
  // pair. Records that disagree leave the binding unknown.
  reg [BANKS-1:0] rec_ok;
  reg [PROF_W-1:0] rec_prof[0:BANKS-1];
  reg [BANKS-1:0] rec_wide;
  reg found_d;
  reg conflict_d;
  reg [PROF_W-1:0] prof_d;
  reg wide_d;

  always @(*) begin
    found_d = bs_found_q;
    conflict_d = bs_conflict_q;
    prof_d = bs_prof_q;
    wide_d = bs_wide_q;
    for (bx = 0; bx < BANKS; bx = bx + 1) begin
      rec_ok[bx] = bs_ret[bx] & ~rd_ded[bx] &
          (rd_meta[bx*SH_META_W+SH_STATE_LSB+:SH_STATE_W] == SH_VALID);
      rec_prof[bx] = rd_meta[bx*SH_META_W+SH_PROF_LSB+:PROF_W];
      rec_wide[bx] = rd_meta[bx*SH_META_W+SH_WIDE];
      if (rec_ok[bx]) begin
        if (!found_d) begin
          found_d = 1'b1;
          prof_d  = rec_prof[bx];
          wide_d  = rec_wide[bx];
        end else if ((rec_prof[bx] != prof_d) || (rec_wide[bx] != wide_d)) begin
          conflict_d = 1'b1;
        end
      end
    end
  end

  // ==========================================================================
  // Sequence
  // ==========================================================================

  assign bs_tok_valid = (bs_state_q == BS_SEND) & bs_still;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bs_state_q <= BS_IDLE;
      bs_pair_q <= {PAIR_W{1'b0}};
      bs_tried_q <= {PAIRS{1'b0}};
      bs_found_q <= 1'b0;
      bs_conflict_q <= 1'b0;
      bs_prof_q <= {PROF_W{1'b0}};
      bs_wide_q <= 1'b0;
      for (bx = 0; bx < BANKS; bx = bx + 1) begin
        bs_issued_q[bx]   <= {CNT_W{1'b0}};
        bs_returned_q[bx] <= {CNT_W{1'b0}};
      end
    end else begin
      bs_tried_q <= bs_tried_q & bs_both_lost;

      for (bx = 0; bx < BANKS; bx = bx + 1) begin
        if (bs_issue[bx]) bs_issued_q[bx] <= bs_issued_q[bx] + 1'b1;
        if (bs_ret[bx]) bs_returned_q[bx] <= bs_returned_q[bx] + 1'b1;
      end
      bs_found_q <= found_d;
      bs_conflict_q <= conflict_d;
      bs_prof_q <= prof_d;
      bs_wide_q <= wide_d;

      case (bs_state_q)
        BS_IDLE: begin
          if (bs_cand_any) begin
            bs_state_q <= BS_LOCK;
            bs_pair_q <= bs_cand_pair;
            bs_tried_q[bs_cand_pair] <= 1'b1;
          end
        end
        BS_LOCK: begin
          if (!bs_still) begin
            bs_state_q <= BS_IDLE;
          end else if (bs_lock_ok) begin
            bs_state_q <= BS_READ;
            bs_found_q <= 1'b0;
            bs_conflict_q <= 1'b0;
            for (bx = 0; bx < BANKS; bx = bx + 1) begin
              bs_issued_q[bx]   <= {CNT_W{1'b0}};
              bs_returned_q[bx] <= {CNT_W{1'b0}};
            end
          end
        end
        BS_READ: begin
          // Reads already issued are counted home before the scan ends
          if (bs_read_end) bs_state_q <= (bs_found_q && !bs_conflict_q) ? BS_SEND : BS_IDLE;
        end
        BS_SEND: begin
          if (bs_tok_sent) bs_state_q <= BS_DRAIN;
          else if (!bs_still) bs_state_q <= BS_IDLE;
        end
        // The rows stay held until the scheduler has taken the token, so
        // no later command on the pair can enter the slot stream first
        default: begin
          if (bs_tok_taken) bs_state_q <= BS_IDLE;
        end
      endcase
    end
  end

  // Bind token with the binding the records give
  always @(*) begin
    bs_tok_data = {TOK_W{1'b0}};
    bs_tok_data[TOK_KIND_W-1:0] = TK_BIND;
    bs_tok_data[TB_PAIR+:PAIR_W] = bs_pair_q;
    bs_tok_data[TB_BOUND] = 1'b1;
    bs_tok_data[TB_PROF+:PROF_W] = bs_prof_q;
    bs_tok_data[TB_WIDE] = bs_wide_q;
  end

endmodule
