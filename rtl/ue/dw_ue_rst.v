// ============================================================================
// dw_ue_rst.v: vacancy restoration move planner
// ============================================================================

module dw_ue_rst (
    clk,
    rst_n,
    ue_bind_state,
    sh_occ_bits,
    rs_occ_err,
    rs_idle,
    rs_clear,
    rs_req,
    rs_want,
    rs_take,
    rs_done,
    rs_fail,
    rs_stale,
    rs_wr_banks,
    rs_wr_addr,
    rs_prof,
    rs_wide,
    rs_side,
    rs_dst_row,
    rs_dst_slot,
    rs_src_row,
    rs_src_slot
);

  `include "dw_acl_defs.vh"
  `include "dw_ue_defs.vh"

  localparam [2:0] RS_PICK = 3'd0;
  localparam [2:0] RS_DONOR = 3'd1;
  localparam [2:0] RS_CHOOSE = 3'd2;
  localparam [2:0] RS_VAC = 3'd3;
  localparam [2:0] RS_STEP = 3'd4;
  localparam [2:0] RS_CHECK = 3'd5;
  localparam [2:0] RS_REQ = 3'd6;
  localparam [2:0] RS_WAIT = 3'd7;

  localparam integer LAST_SLOT_INDEX = SLOTS - 1;
  localparam [SLOT_W-1:0] LAST_SLOT = LAST_SLOT_INDEX[SLOT_W-1:0];
  localparam integer LAST_BLK_INDEX = NBLK - 1;
  localparam [BLK_W-1:0] LAST_BLK = LAST_BLK_INDEX[BLK_W-1:0];
  localparam integer LAST_IN_BLOCK_INDEX = BLOCK - 1;
  localparam [BLOCK_SH_W-1:0] LAST_IN_BLOCK = LAST_IN_BLOCK_INDEX[BLOCK_SH_W-1:0];

  // Restoration moves allowed between two commands
  localparam integer QUIET_MOVES = 4 * POSITIONS;
  localparam integer QUIET_W = $clog2(QUIET_MOVES + 1);
  localparam [QUIET_W-1:0] QUIET_LAST = QUIET_MOVES[QUIET_W-1:0];

  // ==========================================================================
  // Ports
  // ==========================================================================

  input wire clk;
  input wire rst_n;
  input wire [PAIRS*BIND_W-1:0] ue_bind_state;
  input wire [POSITIONS-1:0] sh_occ_bits;
  input wire rs_occ_err;

  input wire rs_idle;
  input wire rs_clear;
  output wire rs_req;
  output wire rs_want;
  input wire rs_take;
  input wire rs_done;
  input wire rs_fail;
  input wire rs_stale;
  input wire [1:0] rs_wr_banks;
  input wire [SH_ADDR_W-1:0] rs_wr_addr;
  output reg [PROF_W-1:0] rs_prof;
  output reg rs_wide;
  output reg rs_side;
  output reg [ROW_W-1:0] rs_dst_row;
  output reg [SLOT_W-1:0] rs_dst_slot;
  output reg [ROW_W-1:0] rs_src_row;
  output reg [SLOT_W-1:0] rs_src_slot;

  // ==========================================================================
  // Blocks
  // ==========================================================================

  // Only the low bits of each index are kept
  /* verilator lint_save */
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic [BLK_W-1:0] block_of;
    input [ROW_W-1:0] row;
    input [SLOT_W-1:0] slot;
    integer index;
    begin
      index = ({{(32 - ROW_W) {1'b0}}, row} << BPR_SH) | ({{(32 - SLOT_W) {1'b0}}, slot} >> BLOCK_SH);
      block_of = index[BLK_W-1:0];
    end
  endfunction

  function automatic [ROW_W-1:0] block_row;
    input [BLK_W-1:0] block;
    integer index;
    begin
      index = {{(32 - BLK_W) {1'b0}}, block} >> BPR_SH;
      block_row = index[ROW_W-1:0];
    end
  endfunction

  function automatic [SLOT_W-1:0] block_slot;
    input [BLK_W-1:0] block;
    input [BLOCK_SH_W-1:0] offset;
    integer index;
    begin
      index = (({{(32 - BLK_W) {1'b0}}, block} & (BPR - 1)) << BLOCK_SH) |
          {{(32 - BLOCK_SH_W) {1'b0}}, offset};
      block_slot = index[SLOT_W-1:0];
    end
  endfunction
  /* verilator lint_restore */

  // The low row bit selects the row within its pair
  /* verilator lint_save */
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic [PAIR_W-1:0] pair_of;
    input [ROW_W-1:0] row;
    integer row_index;
    begin
      row_index = {{(32 - ROW_W) {1'b0}}, row};
      pair_of   = row_index[PAIR_W:1];
    end
  endfunction
  /* verilator lint_restore */

  // Rows that hold positions of a bound pair with at least one valid rule
  reg [ROWS-1:0] rs_live_rows;
  reg [ROWS*PROF_W-1:0] rs_row_prof;
  integer live_row;

  always @(*) begin
    for (live_row = 0; live_row < ROWS; live_row = live_row + 1) begin
      rs_live_rows[live_row] = ue_bind_state[(live_row>>1)*BIND_W+BD_BOUND] &
          ~(live_row[0] & ue_bind_state[(live_row>>1)*BIND_W+BD_WIDE]) &
          (|sh_occ_bits[(live_row>>1)*2*SLOTS+:2*SLOTS]);
      rs_row_prof[live_row*PROF_W+:PROF_W] =
          ue_bind_state[(live_row>>1)*BIND_W+BD_PROF_LSB+:PROF_W];
    end
  end

  reg [NBLK-1:0] rs_full;
  reg [NBLK-1:0] rs_two;
  reg [BLOCK-1:0] blk_free;
  integer blk;

  always @(*) begin
    for (blk = 0; blk < NBLK; blk = blk + 1) begin
      blk_free = ~sh_occ_bits[blk*BLOCK+:BLOCK];
      rs_full[blk] = rs_live_rows[blk>>BPR_SH] & ~|blk_free;
      rs_two[blk] = rs_live_rows[blk>>BPR_SH] & (|(blk_free & (blk_free - 1'b1)));
    end
  end

  // Rows whose profile has a block with two vacancies, two cycles late. A
  // full block of any other profile cannot be refilled, so it is never made
  // a target.
  reg [ROWS-1:0] rs_row_two;
  reg [ROWS-1:0] rs_row_donor;
  reg [ROWS-1:0] rs_row_two_q;
  reg [ROWS-1:0] rs_row_donor_q;
  integer two_row;
  integer donor_row;

  always @(*) begin
    for (two_row = 0; two_row < ROWS; two_row = two_row + 1)
    rs_row_two[two_row] = |rs_two[two_row*BPR+:BPR];
    for (two_row = 0; two_row < ROWS; two_row = two_row + 1) begin
      rs_row_donor[two_row] = 1'b0;
      for (donor_row = 0; donor_row < ROWS; donor_row = donor_row + 1)
      if (rs_row_two_q[donor_row] && (rs_row_prof[donor_row*PROF_W+:PROF_W] ==
                                      rs_row_prof[two_row*PROF_W+:PROF_W]))
        rs_row_donor[two_row] = 1'b1;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rs_row_two_q   <= {ROWS{1'b0}};
      rs_row_donor_q <= {ROWS{1'b0}};
    end else begin
      rs_row_two_q   <= rs_row_two;
      rs_row_donor_q <= rs_row_donor;
    end
  end

  // ==========================================================================
  // Planner state
  // ==========================================================================

  reg [2:0] rs_state_q;
  reg [NBLK-1:0] rs_tried_q;
  reg [BLK_W-1:0] rs_target_q;
  reg [ROWS-1:0] rs_rows_q;
  reg rs_lo_any_q;
  reg [BLK_W-1:0] rs_lo_q;
  reg rs_hi_any_q;
  reg [BLK_W-1:0] rs_hi_q;
  reg [BLK_W-1:0] rs_donor_q;

  // A target found impossible since the last command stops the planner
  // holding back the next one
  reg rs_miss_q;

  // A side whose walk met a lost record or a damaged vacancy is not used
  // again for this target
  reg rs_lo_bad_q;
  reg rs_hi_bad_q;

  // Target: the lowest full block not yet found impossible
  wire [NBLK-1:0] rs_cand;
  wire rs_cand_any;
  wire [BLK_W-1:0] rs_cand_index;
  reg [NBLK-1:0] rs_refill;
  integer refill_blk;

  always @(*) begin
    for (refill_blk = 0; refill_blk < NBLK; refill_blk = refill_blk + 1)
    rs_refill[refill_blk] = rs_row_donor_q[refill_blk>>BPR_SH];
  end

  assign rs_cand = rs_full & rs_refill & ~rs_tried_q;

  dw_ue_penc #(
      .WIDTH(NBLK)
  ) u_enc_target (
      .bits (rs_cand),
      .any  (rs_cand_any),
      .index(rs_cand_index)
  );

  // Donors of the target's profile on either side of it
  reg [ROWS-1:0] rs_prof_rows;
  reg [NBLK-1:0] rs_lo_set;
  reg [NBLK-1:0] rs_hi_set;
  reg [NBLK-1:0] rs_lo_rev;
  integer prof_row;
  integer side_blk;

  always @(*) begin
    for (prof_row = 0; prof_row < ROWS; prof_row = prof_row + 1)
    rs_prof_rows[prof_row] = rs_live_rows[prof_row] &
        (rs_row_prof[prof_row*PROF_W+:PROF_W] == rs_prof);
    for (side_blk = 0; side_blk < NBLK; side_blk = side_blk + 1) begin
      rs_lo_set[side_blk] = rs_two[side_blk] & rs_rows_q[side_blk>>BPR_SH] &
          (side_blk[BLK_W-1:0] < rs_target_q);
      rs_hi_set[side_blk] = rs_two[side_blk] & rs_rows_q[side_blk>>BPR_SH] &
          (side_blk[BLK_W-1:0] > rs_target_q);
    end
    for (side_blk = 0; side_blk < NBLK; side_blk = side_blk + 1)
    rs_lo_rev[side_blk] = rs_lo_set[NBLK-1-side_blk];
  end

  wire rs_lo_any;
  wire [BLK_W-1:0] rs_lo_rev_index;
  wire rs_hi_any;
  wire [BLK_W-1:0] rs_hi_index;

  dw_ue_penc #(
      .WIDTH(NBLK)
  ) u_enc_lo (
      .bits (rs_lo_rev),
      .any  (rs_lo_any),
      .index(rs_lo_rev_index)
  );

  dw_ue_penc #(
      .WIDTH(NBLK)
  ) u_enc_hi (
      .bits (rs_hi_set),
      .any  (rs_hi_any),
      .index(rs_hi_index)
  );

  // Reach of each side's donor, the positions between its vacancy nearest
  // the target and the target. Donors at equal block distances differ by
  // where their vacancies lie.
  localparam integer REACH_W = BLK_W + BLOCK_SH + 1;
  localparam [BLK_W-1:0] BLK_ONE = 1;

  wire [BLOCK-1:0] rs_lo_free;
  wire [BLOCK-1:0] rs_lo_free_rev;
  wire [BLOCK-1:0] rs_hi_free;
  /* verilator lint_save */
  /* verilator lint_off UNUSEDSIGNAL */
  wire rs_lo_vac_any;
  wire rs_hi_vac_any;
  /* verilator lint_restore */
  wire [BLOCK_SH_W-1:0] rs_lo_above;
  wire [BLOCK_SH_W-1:0] rs_hi_below;
  wire [REACH_W-1:0] rs_lo_reach;
  wire [REACH_W-1:0] rs_hi_reach;

  assign rs_lo_free = ~sh_occ_bits[rs_lo_q*BLOCK+:BLOCK];
  assign rs_hi_free = ~sh_occ_bits[rs_hi_q*BLOCK+:BLOCK];

  genvar lo_index;
  generate
    for (lo_index = 0; lo_index < BLOCK; lo_index = lo_index + 1) begin : g_lo_rev
      assign rs_lo_free_rev[lo_index] = rs_lo_free[BLOCK-1-lo_index];
    end
  endgenerate

  dw_ue_penc #(
      .WIDTH(BLOCK)
  ) u_enc_lo_vac (
      .bits (rs_lo_free_rev),
      .any  (rs_lo_vac_any),
      .index(rs_lo_above)
  );

  dw_ue_penc #(
      .WIDTH(BLOCK)
  ) u_enc_hi_vac (
      .bits (rs_hi_free),
      .any  (rs_hi_vac_any),
      .index(rs_hi_below)
  );

  assign rs_lo_reach = ({{(REACH_W - BLK_W) {1'b0}}, rs_target_q - rs_lo_q - BLK_ONE} << BLOCK_SH) +
      {{(REACH_W - BLOCK_SH_W) {1'b0}}, rs_lo_above};
  assign rs_hi_reach = ({{(REACH_W - BLK_W) {1'b0}}, rs_hi_q - rs_target_q - BLK_ONE} << BLOCK_SH) +
      {{(REACH_W - BLOCK_SH_W) {1'b0}}, rs_hi_below};

  // Vacancy of the donor block nearest the target
  wire [BLOCK-1:0] rs_donor_free;
  wire [BLOCK-1:0] rs_donor_rev;
  wire rs_dfree_any;
  wire [BLOCK_SH_W-1:0] rs_dfree_low;
  /* verilator lint_save */
  /* verilator lint_off UNUSEDSIGNAL */
  wire rs_drev_any;
  /* verilator lint_restore */
  wire [BLOCK_SH_W-1:0] rs_drev_index;

  wire [BLOCK_SH_W-1:0] rs_donor_vac;

  assign rs_donor_free = ~sh_occ_bits[rs_donor_q*BLOCK+:BLOCK];
  assign rs_donor_vac  = rs_side ? rs_dfree_low : LAST_IN_BLOCK - rs_drev_index;

  genvar bit_index;
  generate
    for (bit_index = 0; bit_index < BLOCK; bit_index = bit_index + 1) begin : g_rev
      assign rs_donor_rev[bit_index] = rs_donor_free[BLOCK-1-bit_index];
    end
  endgenerate

  dw_ue_penc #(
      .WIDTH(BLOCK)
  ) u_enc_dfree (
      .bits (rs_donor_free),
      .any  (rs_dfree_any),
      .index(rs_dfree_low)
  );

  dw_ue_penc #(
      .WIDTH(BLOCK)
  ) u_enc_drev (
      .bits (rs_donor_rev),
      .any  (rs_drev_any),
      .index(rs_drev_index)
  );

  // Next position toward the target among the profile's live rows. Side 0
  // walks toward higher positions.
  function automatic [ROW_W+SLOT_W-1:0] step_of;
    input side;
    input [ROWS-1:0] rows;
    input [ROW_W-1:0] row;
    input [SLOT_W-1:0] slot;
    reg [ROW_W-1:0] step_row;
    reg found;
    integer step_index;
    begin
      step_row = row;
      found = 1'b0;
      if (!side) begin
        for (step_index = 0; step_index < ROWS; step_index = step_index + 1) begin
          if (rows[step_index] && (step_index[ROW_W-1:0] > row) && !found) begin
            step_row = step_index[ROW_W-1:0];
            found = 1'b1;
          end
        end
        step_of = (slot == LAST_SLOT) ? {step_row, {SLOT_W{1'b0}}} : {row, slot + 1'b1};
      end else begin
        for (step_index = 0; step_index < ROWS; step_index = step_index + 1) begin
          if (rows[step_index] && (step_index[ROW_W-1:0] < row)) step_row = step_index[ROW_W-1:0];
        end
        step_of = (slot == {SLOT_W{1'b0}}) ? {step_row, LAST_SLOT} : {row, slot - 1'b1};
      end
    end
  endfunction

  wire [ROW_W-1:0] rs_next_row;
  wire [SLOT_W-1:0] rs_next_slot;
  wire rs_target_full;
  wire rs_dst_held;
  wire rs_src_held;
  wire rs_pick_lo;
  wire rs_lo_ok;
  wire rs_hi_ok;

  // The profile's rows are taken afresh at every step, because a pair bound
  // to it since the chain began can hold rules the chain must not pass
  assign {rs_next_row, rs_next_slot} = step_of(rs_side, rs_prof_rows, rs_dst_row, rs_dst_slot);
  assign rs_target_full = rs_full[rs_target_q];
  assign rs_dst_held = sh_occ_bits[{rs_dst_row, rs_dst_slot}] | ~rs_live_rows[rs_dst_row];
  assign rs_src_held = sh_occ_bits[{rs_src_row, rs_src_slot}];
  assign rs_lo_ok = rs_lo_any_q & ~rs_lo_bad_q;
  assign rs_hi_ok = rs_hi_any_q & ~rs_hi_bad_q;
  assign rs_pick_lo = rs_lo_ok & (~rs_hi_ok | (rs_lo_reach <= rs_hi_reach));

  // A walk that takes over a free position in a block with no other one
  // leaves that block full, so a plan does not always reduce the number of
  // full blocks. To bound restoration on an idle table for certain, it stops
  // after a fixed number of moves since the last command.
  reg [QUIET_W-1:0] rs_moves_q;
  wire rs_spent;

  assign rs_spent = (rs_moves_q == QUIET_LAST);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) rs_moves_q <= {QUIET_W{1'b0}};
    else if (rs_clear) rs_moves_q <= {QUIET_W{1'b0}};
    else if (rs_done && !rs_spent) rs_moves_q <= rs_moves_q + 1'b1;
  end

  // The planner reads the free bitmap in every step. While a word holds a
  // double-bit error that a rebuild will clear, no move is asked for and
  // commands are not held back, and the plan starts again after the rebuild.
  assign rs_req  = (rs_state_q == RS_REQ) & rs_idle & ~rs_occ_err & ~rs_spent;
  assign rs_want = ((rs_state_q != RS_PICK) | rs_cand_any) & ~rs_miss_q & ~rs_occ_err & ~rs_spent;

  // ==========================================================================
  // Records written by commands
  // ==========================================================================

  // A command that writes a record between the walk's vacancy and the
  // target block ends the plan, which is made again from the new state
  /* verilator lint_save */
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic [POS_W-1:0] write_pos;
    input [SH_ADDR_W-1:0] addr;
    input bank;
    integer index;
    begin
      index = (((({{(32 - SH_ADDR_W) {1'b0}}, addr} >> SLOT_W) << 1) | {31'd0, bank}) << SLOT_W) |
          ({{(32 - SH_ADDR_W) {1'b0}}, addr} & (SLOTS - 1));
      write_pos = index[POS_W-1:0];
    end
  endfunction
  /* verilator lint_restore */

  wire [ROW_W-1:0] rs_target_row;
  wire [POS_W-1:0] rs_target_first;
  wire [POS_W-1:0] rs_target_last;
  wire [POS_W-1:0] rs_range_low;
  wire [POS_W-1:0] rs_range_high;
  wire [POS_W-1:0] rs_wr_pos0;
  wire [POS_W-1:0] rs_wr_pos1;
  wire rs_wr_hit;

  assign rs_target_row = block_row(rs_target_q);
  assign rs_target_first = {rs_target_row, block_slot(rs_target_q, {BLOCK_SH_W{1'b0}})};
  assign rs_target_last = {rs_target_row, block_slot(rs_target_q, LAST_IN_BLOCK)};
  assign rs_range_low = rs_side ? rs_target_first : {rs_dst_row, rs_dst_slot};
  assign rs_range_high = rs_side ? {rs_dst_row, rs_dst_slot} : rs_target_last;
  assign rs_wr_pos0 = write_pos(rs_wr_addr, 1'b0);
  assign rs_wr_pos1 = write_pos(rs_wr_addr, 1'b1);
  assign rs_wr_hit = (rs_wr_banks[0] & (rs_wr_pos0 >= rs_range_low) & (rs_wr_pos0 <= rs_range_high)) |
      (rs_wr_banks[1] & (rs_wr_pos1 >= rs_range_low) & (rs_wr_pos1 <= rs_range_high));

  // ==========================================================================
  // Sequence
  // ==========================================================================

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rs_state_q <= RS_PICK;
      rs_tried_q <= {NBLK{1'b0}};
      rs_target_q <= {BLK_W{1'b0}};
      rs_rows_q <= {ROWS{1'b0}};
      rs_lo_any_q <= 1'b0;
      rs_lo_q <= {BLK_W{1'b0}};
      rs_hi_any_q <= 1'b0;
      rs_hi_q <= {BLK_W{1'b0}};
      rs_donor_q <= {BLK_W{1'b0}};
      rs_miss_q <= 1'b0;
      rs_lo_bad_q <= 1'b0;
      rs_hi_bad_q <= 1'b0;
      rs_prof <= {PROF_W{1'b0}};
      rs_wide <= 1'b0;
      rs_side <= 1'b0;
      rs_dst_row <= {ROW_W{1'b0}};
      rs_dst_slot <= {SLOT_W{1'b0}};
      rs_src_row <= {ROW_W{1'b0}};
      rs_src_slot <= {SLOT_W{1'b0}};
    end else begin
      if (rs_clear) begin
        rs_tried_q <= {NBLK{1'b0}};
        rs_miss_q  <= 1'b0;
      end

      case (rs_state_q)
        RS_PICK: begin
          if (rs_cand_any && rs_idle && !rs_occ_err && !rs_spent) begin
            rs_target_q <= rs_cand_index;
            rs_lo_bad_q <= 1'b0;
            rs_hi_bad_q <= 1'b0;
            rs_prof <= rs_row_prof[block_row(rs_cand_index)*PROF_W+:PROF_W];
            rs_wide <= ue_bind_state[pair_of(block_row(rs_cand_index))*BIND_W+BD_WIDE];
            rs_state_q <= RS_DONOR;
          end
        end

        RS_DONOR: begin
          rs_rows_q  <= rs_prof_rows;
          rs_state_q <= RS_CHOOSE;
        end

        RS_CHOOSE: begin
          rs_lo_any_q <= rs_lo_any;
          rs_lo_q <= LAST_BLK - rs_lo_rev_index;
          rs_hi_any_q <= rs_hi_any;
          rs_hi_q <= rs_hi_index;
          rs_state_q <= RS_VAC;
        end

        // The profile's fill leaves no block to take from
        RS_VAC: begin
          if (!rs_lo_ok && !rs_hi_ok) begin
            rs_tried_q[rs_target_q] <= 1'b1;
            if (!rs_clear) rs_miss_q <= 1'b1;
            rs_state_q <= RS_PICK;
          end else begin
            rs_donor_q <= rs_pick_lo ? rs_lo_q : rs_hi_q;
            rs_side <= ~rs_pick_lo;
            rs_state_q <= RS_STEP;
          end
        end

        RS_STEP: begin
          rs_dst_row  <= block_row(rs_donor_q);
          rs_dst_slot <= block_slot(rs_donor_q, rs_donor_vac);
          if (!rs_dfree_any) rs_state_q <= RS_PICK;
          else rs_state_q <= RS_CHECK;
        end

        // One position per visit: a vacancy ahead is taken over with no move
        RS_CHECK: begin
          rs_src_row  <= rs_next_row;
          rs_src_slot <= rs_next_slot;
          if (!rs_target_full || rs_dst_held) begin
            rs_state_q <= RS_PICK;
          end else if (rs_idle && !rs_clear) begin
            if (!sh_occ_bits[{rs_next_row, rs_next_slot}]) begin
              rs_dst_row  <= rs_next_row;
              rs_dst_slot <= rs_next_slot;
            end else begin
              rs_state_q <= RS_REQ;
            end
          end
        end

        RS_REQ: begin
          if (rs_take) rs_state_q <= RS_WAIT;
          else if (!rs_idle || !rs_src_held) rs_state_q <= RS_CHECK;
        end

        RS_WAIT: begin
          if (rs_done) begin
            rs_dst_row  <= rs_src_row;
            rs_dst_slot <= rs_src_slot;
            rs_state_q  <= RS_CHECK;
          end else if (rs_stale) begin
            rs_state_q <= RS_PICK;
          end else if (rs_fail) begin
            if (rs_side) rs_hi_bad_q <= 1'b1;
            else rs_lo_bad_q <= 1'b1;
            rs_state_q <= RS_DONOR;
          end
        end

        default: rs_state_q <= RS_PICK;
      endcase

      // A move already taken was planned from whole words and runs on
      if (rs_occ_err && (rs_state_q != RS_WAIT)) rs_state_q <= RS_PICK;
      if (rs_wr_hit && ((rs_state_q == RS_STEP) || (rs_state_q == RS_CHECK) ||
                        (rs_state_q == RS_REQ)))
        rs_state_q <= RS_PICK;
    end
  end

endmodule
