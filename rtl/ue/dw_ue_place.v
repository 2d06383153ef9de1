// ============================================================================
// dw_ue_place.v: placement gap search and row bound refresh
// ============================================================================

module dw_ue_place (
    clk,
    rst_n,
    pl_start,
    pl_bounds,
    pl_prio,
    pl_rows,
    pl_excl_en,
    pl_excl_row,
    pl_excl_slot,
    pl_bnd_row,
    pl_done,
    pl_status,
    pl_row,
    pl_slot,
    pl_down_ok,
    pl_down_row,
    pl_down_slot,
    pl_down_moves,
    pl_up_ok,
    pl_up_row,
    pl_up_slot,
    pl_up_moves,
    pl_err,
    pl_lost,
    sh_occ_bits,
    sh_pb_high,
    sh_pb_low,
    sh_pi_row_prio,
    sh_pi_row_err,
    sh_pi_row_ded,
    sh_pb_err,
    sh_pb_ded,
    pl_occ_row_err,
    pl_occ_row_ded,
    ue_sh_pi_ld_en,
    ue_sh_pi_ld_row,
    ue_sh_pb_wr_en,
    ue_sh_pb_wr_row,
    ue_sh_pb_wr_high,
    ue_sh_pb_wr_low,
    ue_sh_pb_wr_unk
);

  `include "dw_acl_defs.vh"

  // Profile index plus one, from 0 (A = -1) to POSITIONS + 1 (B = N)
  localparam integer IDX_W = POS_W + 2;
  localparam integer RANK_W = IDX_W - SLOT_W;

  `include "dw_ue_defs.vh"

  localparam [4:0] ST_IDLE = 5'd0;
  localparam [4:0] ST_X_LOAD = 5'd1;
  localparam [4:0] ST_X_CMP = 5'd2;
  localparam [4:0] ST_X_ANY = 5'd3;
  localparam [4:0] ST_ROWS = 5'd4;
  localparam [4:0] ST_A_LOAD = 5'd5;
  localparam [4:0] ST_A_CMP = 5'd6;
  localparam [4:0] ST_A_ENC = 5'd7;
  localparam [4:0] ST_INDEX = 5'd8;
  localparam [4:0] ST_PICK = 5'd9;
  localparam [4:0] ST_B_LOAD = 5'd10;
  localparam [4:0] ST_B_CMP = 5'd11;
  localparam [4:0] ST_B_ENC = 5'd12;
  localparam [4:0] ST_B_WRITE = 5'd13;
  localparam [4:0] ST_MID = 5'd14;
  localparam [4:0] ST_F_MASK = 5'd15;
  localparam [4:0] ST_F_ROW = 5'd16;
  localparam [4:0] ST_F_LOAD = 5'd17;
  localparam [4:0] ST_F_ENC = 5'd18;
  localparam [4:0] ST_F_COUNT = 5'd19;
  localparam [4:0] ST_K_LOAD = 5'd20;
  localparam [4:0] ST_K_CMP = 5'd21;
  localparam [4:0] ST_K_ENC = 5'd22;
  localparam [4:0] ST_F_PICK = 5'd23;
  localparam [4:0] ST_B_WAIT = 5'd24;

  // ==========================================================================
  // Ports
  // ==========================================================================

  input wire clk;
  input wire rst_n;

  input wire pl_start;
  input wire pl_bounds;
  input wire [PRIO_W-1:0] pl_prio;
  input wire [ROWS-1:0] pl_rows;
  input wire pl_excl_en;
  input wire [ROW_W-1:0] pl_excl_row;
  input wire [SLOT_W-1:0] pl_excl_slot;
  input wire [ROW_W-1:0] pl_bnd_row;

  output reg pl_done;
  output reg [1:0] pl_status;
  output reg [ROW_W-1:0] pl_row;
  output reg [SLOT_W-1:0] pl_slot;
  output reg pl_down_ok;
  output reg [ROW_W-1:0] pl_down_row;
  output reg [SLOT_W-1:0] pl_down_slot;
  output reg [POS_W-1:0] pl_down_moves;
  output reg pl_up_ok;
  output reg [ROW_W-1:0] pl_up_row;
  output reg [SLOT_W-1:0] pl_up_slot;
  output reg [POS_W-1:0] pl_up_moves;
  output reg pl_err;
  output reg pl_lost;

  input wire [POSITIONS-1:0] sh_occ_bits;
  input wire [ROWS*PRIO_W-1:0] sh_pb_high;
  input wire [ROWS*PRIO_W-1:0] sh_pb_low;
  input wire [SLOTS*PRIO_W-1:0] sh_pi_row_prio;
  input wire [SLOTS-1:0] sh_pi_row_err;
  input wire [SLOTS-1:0] sh_pi_row_ded;
  input wire [ROWS-1:0] sh_pb_err;
  input wire [ROWS-1:0] sh_pb_ded;
  input wire [ROWS-1:0] pl_occ_row_err;
  input wire [ROWS-1:0] pl_occ_row_ded;

  output wire ue_sh_pi_ld_en;
  output reg [ROW_W-1:0] ue_sh_pi_ld_row;
  output reg ue_sh_pb_wr_en;
  output reg [ROW_W-1:0] ue_sh_pb_wr_row;
  output reg [PRIO_W-1:0] ue_sh_pb_wr_high;
  output reg [PRIO_W-1:0] ue_sh_pb_wr_low;
  output reg ue_sh_pb_wr_unk;

  // ==========================================================================
  // Request and row ranks
  // ==========================================================================

  reg [4:0] pl_state_q;
  reg [PRIO_W-1:0] pl_prio_q;
  reg [ROWS-1:0] pl_rows_q;
  reg pl_excl_en_q;
  reg [ROW_W-1:0] pl_excl_row_q;
  reg [SLOT_W-1:0] pl_excl_slot_q;
  reg [ROW_W-1:0] pl_bnd_row_q;
  reg pl_bnd_mode_q;
  reg pl_unk_q;

  // Rank of each row among the profile rows, which is its place in the
  // profile position order
  reg [ROWS*RANK_W-1:0] pl_rank;
  reg [RANK_W-1:0] pl_row_count;
  integer rank_row;

  always @(*) begin
    pl_row_count = {RANK_W{1'b0}};
    for (rank_row = 0; rank_row < ROWS; rank_row = rank_row + 1) begin
      pl_rank[rank_row*RANK_W+:RANK_W] = pl_row_count;
      pl_row_count = pl_row_count + {{(RANK_W - 1) {1'b0}}, pl_rows_q[rank_row]};
    end
  end

  // Occupancy of a row with the old copy of a modified rule taken out
  function automatic [SLOTS-1:0] occ_row;
    input [ROW_W-1:0] row;
    input excl_en;
    input [ROW_W-1:0] excl_row;
    input [SLOT_W-1:0] excl_slot;
    reg [SLOTS-1:0] bits;
    begin
      bits = sh_occ_bits[row*SLOTS+:SLOTS];
      if (excl_en && (row == excl_row)) bits[excl_slot] = 1'b0;
      occ_row = bits;
    end
  endfunction

  // A pair with no valid rule takes no rule from a move chain
  reg [ROWS-1:0] pl_live_row;
  integer live_row;

  always @(*) begin
    for (live_row = 0; live_row < ROWS; live_row = live_row + 1)
    pl_live_row[live_row] = |sh_occ_bits[(live_row/2)*2*SLOTS+:2*SLOTS];
  end

  // ==========================================================================
  // Row compare
  // ==========================================================================

  reg [SLOTS-1:0] pl_occ_q;
  reg [SLOTS-1:0] pl_occ_b_q;
  reg [SLOTS-1:0] pl_gt_q;
  reg [SLOTS-1:0] pl_lt_q;
  reg [SLOTS-1:0] pl_gt_s;
  reg [SLOTS-1:0] pl_lt_s;
  integer cmp_slot;

  always @(*) begin
    for (cmp_slot = 0; cmp_slot < SLOTS; cmp_slot = cmp_slot + 1) begin
      pl_gt_s[cmp_slot] = pl_occ_q[cmp_slot] & (sh_pi_row_prio[cmp_slot*PRIO_W+:PRIO_W] > pl_prio_q);
      pl_lt_s[cmp_slot] = pl_occ_q[cmp_slot] & (sh_pi_row_prio[cmp_slot*PRIO_W+:PRIO_W] < pl_prio_q);
    end
  end

  // Last rule above the priority, first rule below it
  wire [SLOTS-1:0] pl_gt_rev;
  wire pl_gt_any;
  wire [SLOT_W-1:0] pl_gt_rev_index;
  wire pl_lt_any;
  wire [SLOT_W-1:0] pl_lt_index;

  genvar bit_index;
  generate
    for (bit_index = 0; bit_index < SLOTS; bit_index = bit_index + 1) begin : g_rev
      assign pl_gt_rev[bit_index] = pl_gt_q[SLOTS-1-bit_index];
    end
  endgenerate

  dw_ue_penc #(
      .WIDTH(SLOTS)
  ) u_enc_gt (
      .bits (pl_gt_rev),
      .any  (pl_gt_any),
      .index(pl_gt_rev_index)
  );

  dw_ue_penc #(
      .WIDTH(SLOTS)
  ) u_enc_lt (
      .bits (pl_lt_q),
      .any  (pl_lt_any),
      .index(pl_lt_index)
  );

  // ==========================================================================
  // Row selection from the per-row bounds
  // ==========================================================================

  reg pl_gx_q;
  reg pl_lx_q;
  reg [ROWS-1:0] pl_gt_row;
  reg [ROWS-1:0] pl_lt_row;
  reg [ROWS-1:0] pl_free_row;
  wire [ROWS-1:0] pl_gt_row_rev;
  integer sel_row;

  always @(*) begin
    for (sel_row = 0; sel_row < ROWS; sel_row = sel_row + 1) begin
      if (pl_excl_en_q && (pl_excl_row_q == sel_row[ROW_W-1:0])) begin
        pl_gt_row[sel_row] = pl_rows_q[sel_row] & pl_gx_q;
        pl_lt_row[sel_row] = pl_rows_q[sel_row] & pl_lx_q;
      end else begin
        pl_gt_row[sel_row] = pl_rows_q[sel_row] & (|sh_occ_bits[sel_row*SLOTS+:SLOTS]) &
            (sh_pb_high[sel_row*PRIO_W+:PRIO_W] > pl_prio_q);
        pl_lt_row[sel_row] = pl_rows_q[sel_row] & (|sh_occ_bits[sel_row*SLOTS+:SLOTS]) &
            (sh_pb_low[sel_row*PRIO_W+:PRIO_W] < pl_prio_q);
      end
      pl_free_row[sel_row] = pl_rows_q[sel_row] & ~(&sh_occ_bits[sel_row*SLOTS+:SLOTS]);
    end
  end

  generate
    for (bit_index = 0; bit_index < ROWS; bit_index = bit_index + 1) begin : g_row_rev
      assign pl_gt_row_rev[bit_index] = pl_gt_row[ROWS-1-bit_index];
    end
  endgenerate

  wire pl_ka_any;
  wire [ROW_W-1:0] pl_ka_rev;
  wire pl_kb_any;
  wire [ROW_W-1:0] pl_kb_index;

  dw_ue_penc #(
      .WIDTH(ROWS)
  ) u_enc_ka (
      .bits (pl_gt_row_rev),
      .any  (pl_ka_any),
      .index(pl_ka_rev)
  );

  dw_ue_penc #(
      .WIDTH(ROWS)
  ) u_enc_kb (
      .bits (pl_lt_row),
      .any  (pl_kb_any),
      .index(pl_kb_index)
  );

  reg pl_has_a_q;
  reg pl_has_b_q;
  reg pl_free_q;
  reg [ROW_W-1:0] pl_ka_q;
  reg [ROW_W-1:0] pl_kb_q;

  // ==========================================================================
  // Gap ends and its middle
  // ==========================================================================

  localparam integer LAST_ROW_INDEX = ROWS - 1;
  localparam integer LAST_SLOT_INDEX = SLOTS - 1;
  localparam [ROW_W-1:0] LAST_ROW = LAST_ROW_INDEX[ROW_W-1:0];
  localparam [SLOT_W-1:0] LAST_SLOT = LAST_SLOT_INDEX[SLOT_W-1:0];
  localparam [IDX_W-1:0] IDX_ONE = 1;

  reg [SLOT_W-1:0] pl_a_slot_q;
  reg [SLOT_W-1:0] pl_b_slot_q;
  reg [IDX_W-1:0] pl_a1_q;
  reg [IDX_W-1:0] pl_b1_q;
  reg [IDX_W-1:0] pl_mid1_q;

  wire [IDX_W-1:0] pl_a1;
  wire [IDX_W-1:0] pl_b1;
  // The sum is halved, so its low bit is dropped
  /* verilator lint_save */
  /* verilator lint_off UNUSEDSIGNAL */
  reg [IDX_W:0] pl_sum;
  /* verilator lint_restore */

  function automatic [IDX_W-1:0] index_of;
    input [RANK_W-1:0] rank;
    input [SLOT_W-1:0] slot;
    begin
      index_of = {rank, slot};
    end
  endfunction

  assign pl_a1 = pl_has_a_q ? index_of(
      pl_rank[pl_ka_q*RANK_W+:RANK_W], pl_a_slot_q
  ) + IDX_ONE : {IDX_W{1'b0}};
  assign pl_b1 = pl_has_b_q ? index_of(
      pl_rank[pl_kb_q*RANK_W+:RANK_W], pl_b_slot_q
  ) + IDX_ONE : index_of(
      pl_row_count, {SLOT_W{1'b0}}
  ) + IDX_ONE;
  always @(*) pl_sum = {1'b0, pl_a1_q} + {1'b0, pl_b1_q};

  // The search pivot is the middle position of the gap. With the gap empty
  // and no rule above it (A = -1, B = 0) there is none, and every vacancy
  // lies above.
  reg pl_piv_ok_q;
  reg [ROW_W-1:0] pl_piv_row_q;
  reg [SLOT_W-1:0] pl_piv_slot_q;
  wire [IDX_W-1:0] pl_piv;
  reg [ROW_W-1:0] pl_piv_row;
  integer pick_row;

  assign pl_piv = pl_mid1_q - IDX_ONE;

  always @(*) begin
    pl_piv_row = {ROW_W{1'b0}};
    for (pick_row = 0; pick_row < ROWS; pick_row = pick_row + 1) begin
      if (pl_rows_q[pick_row] && (pl_rank[pick_row*RANK_W+:RANK_W] == pl_piv[IDX_W-1:SLOT_W]))
        pl_piv_row = pick_row[ROW_W-1:0];
    end
  end

  // ==========================================================================
  // Nearest vacancies at or below the pivot and above it
  // ==========================================================================

  // Free means not valid, so the old copy of a modified rule is never free
  reg [SLOTS-1:0] pl_lo_same;
  reg [SLOTS-1:0] pl_hi_same;
  reg [ROWS-1:0] pl_lo_rows;
  reg [ROWS-1:0] pl_hi_rows;
  integer far_row;
  integer far_slot;

  always @(*) begin
    for (far_slot = 0; far_slot < SLOTS; far_slot = far_slot + 1) begin
      pl_lo_same[far_slot] = pl_piv_ok_q & ~sh_occ_bits[pl_piv_row_q*SLOTS+far_slot] &
          (far_slot[SLOT_W-1:0] <= pl_piv_slot_q);
      pl_hi_same[far_slot] = pl_piv_ok_q & ~sh_occ_bits[pl_piv_row_q*SLOTS+far_slot] &
          (far_slot[SLOT_W-1:0] > pl_piv_slot_q);
    end
    for (far_row = 0; far_row < ROWS; far_row = far_row + 1) begin
      pl_lo_rows[far_row] = pl_piv_ok_q & pl_free_row[far_row] &
          (far_row[ROW_W-1:0] < pl_piv_row_q);
      pl_hi_rows[far_row] = pl_free_row[far_row] &
          (~pl_piv_ok_q | (far_row[ROW_W-1:0] > pl_piv_row_q));
    end
  end

  reg [ROWS-1:0] pl_lo_rows_q;
  reg [ROWS-1:0] pl_hi_rows_q;
  wire [ROWS-1:0] pl_lo_rows_rev;
  wire pl_lo_row_any;
  wire [ROW_W-1:0] pl_lo_row_rev;
  wire pl_hi_row_any;
  wire [ROW_W-1:0] pl_hi_row_index;

  generate
    for (bit_index = 0; bit_index < ROWS; bit_index = bit_index + 1) begin : g_lo_rev
      assign pl_lo_rows_rev[bit_index] = pl_lo_rows_q[ROWS-1-bit_index];
    end
  endgenerate

  dw_ue_penc #(
      .WIDTH(ROWS)
  ) u_enc_lo_row (
      .bits (pl_lo_rows_rev),
      .any  (pl_lo_row_any),
      .index(pl_lo_row_rev)
  );

  dw_ue_penc #(
      .WIDTH(ROWS)
  ) u_enc_hi_row (
      .bits (pl_hi_rows_q),
      .any  (pl_hi_row_any),
      .index(pl_hi_row_index)
  );

  reg pl_lo_any_q;
  reg [SLOT_W-1:0] pl_lo_slot_q;
  reg pl_hi_any_q;
  reg [SLOT_W-1:0] pl_hi_slot_q;
  reg pl_lo_row_any_q;
  reg [ROW_W-1:0] pl_lo_row_q;
  reg pl_hi_row_any_q;
  reg [ROW_W-1:0] pl_hi_row_q;

  // Vacancy indices plus one, and the choice between them. A vacancy inside
  // the gap takes the rule with no move, the one nearer the middle first.
  // Otherwise the chain below moves A - D rules and the one above U - B.
  reg [IDX_W-1:0] pl_d1_q;
  reg [IDX_W-1:0] pl_u1_q;
  wire pl_d_in;
  wire pl_u_in;
  wire pl_d_near;
  /* verilator lint_save */
  /* verilator lint_off UNUSEDSIGNAL */
  wire [IDX_W-1:0] pl_down_count;
  wire [IDX_W-1:0] pl_up_count;
  /* verilator lint_restore */

  assign pl_d_in = pl_down_ok & (pl_d1_q > pl_a1_q);
  assign pl_u_in = pl_up_ok & (pl_u1_q < pl_b1_q);
  assign pl_d_near = pl_d_in & (~pl_u_in | ((pl_mid1_q - pl_d1_q) <= (pl_u1_q - pl_mid1_q)));
  assign pl_down_count = pl_a1_q - pl_d1_q;
  assign pl_up_count = pl_u1_q - pl_b1_q;

  // ==========================================================================
  // Check status of the reads
  // ==========================================================================

  // A gap search reads the bounds and free bitmap words of the profile's rows
  // (and of their pair partners, for the live pair check) in most of its
  // steps, and a loaded index row in its compare steps. A double-bit error
  // in any of them is kept until the result and makes the engine place the
  // rule again after the rebuild.
  reg [ROWS-1:0] pl_pair_rows;
  wire pl_search;
  wire pl_cmp;
  wire pl_rd_err;
  integer pair_row;

  always @(*) begin
    for (pair_row = 0; pair_row < ROWS; pair_row = pair_row + 1)
    pl_pair_rows[pair_row] = pl_rows_q[pair_row] | pl_rows_q[pair_row^1];
  end

  assign pl_search = (pl_state_q != ST_IDLE) & ~pl_bnd_mode_q;
  assign pl_cmp = (pl_state_q == ST_X_CMP) | (pl_state_q == ST_A_CMP) | (pl_state_q == ST_K_CMP);
  assign pl_rd_err = pl_search & ((|(sh_pb_err & pl_rows_q)) | (|(pl_occ_row_err & pl_pair_rows)) |
                                  (pl_cmp & (|sh_pi_row_err)));

  // A bound or index entry whose rebuild waits on a lost record cannot be
  // read, so the command is refused. Only words whose values reach the
  // result count: the bounds of profile rows that hold a valid rule, apart
  // from the old copy's row, and the entries of valid rules in a compared
  // row. Row A is compared only when it exists.
  reg [ROWS-1:0] pl_bnd_used;
  wire pl_cmp_used;
  wire pl_rd_lost;
  integer used_row;

  always @(*) begin
    for (used_row = 0; used_row < ROWS; used_row = used_row + 1)
    pl_bnd_used[used_row] = pl_rows_q[used_row] & (|sh_occ_bits[used_row*SLOTS+:SLOTS]) &
        ~(pl_excl_en_q & (pl_excl_row_q == used_row[ROW_W-1:0]));
  end

  assign pl_cmp_used = (pl_state_q == ST_X_CMP) | ((pl_state_q == ST_A_CMP) & pl_has_a_q) |
      (pl_state_q == ST_K_CMP);
  assign pl_rd_lost = pl_search & ((|(sh_pb_ded & ~sh_pb_err & pl_bnd_used)) |
                                   (pl_cmp_used & (|(sh_pi_row_ded & ~sh_pi_row_err & pl_occ_q))));

  // ==========================================================================
  // Sequence
  // ==========================================================================

  // Index row load, seen by the compare in the next cycle
  assign ue_sh_pi_ld_en = (pl_state_q == ST_X_LOAD) | (pl_state_q == ST_A_LOAD) |
      (pl_state_q == ST_K_LOAD) | (pl_state_q == ST_B_LOAD);

  always @(*) begin
    case (pl_state_q)
      ST_X_LOAD: ue_sh_pi_ld_row = pl_excl_row_q;
      ST_A_LOAD: ue_sh_pi_ld_row = pl_ka_q;
      ST_K_LOAD: ue_sh_pi_ld_row = pl_kb_q;
      default:   ue_sh_pi_ld_row = pl_bnd_row_q;
    endcase
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pl_state_q <= ST_IDLE;
      pl_prio_q <= {PRIO_W{1'b0}};
      pl_rows_q <= {ROWS{1'b0}};
      pl_excl_en_q <= 1'b0;
      pl_excl_row_q <= {ROW_W{1'b0}};
      pl_excl_slot_q <= {SLOT_W{1'b0}};
      pl_bnd_row_q <= {ROW_W{1'b0}};
      pl_bnd_mode_q <= 1'b0;
      pl_err <= 1'b0;
      pl_lost <= 1'b0;
      pl_unk_q <= 1'b0;
      pl_occ_q <= {SLOTS{1'b0}};
      pl_occ_b_q <= {SLOTS{1'b0}};
      pl_gt_q <= {SLOTS{1'b0}};
      pl_lt_q <= {SLOTS{1'b0}};
      pl_gx_q <= 1'b0;
      pl_lx_q <= 1'b0;
      pl_has_a_q <= 1'b0;
      pl_has_b_q <= 1'b0;
      pl_free_q <= 1'b0;
      pl_ka_q <= {ROW_W{1'b0}};
      pl_kb_q <= {ROW_W{1'b0}};
      pl_a_slot_q <= {SLOT_W{1'b0}};
      pl_b_slot_q <= {SLOT_W{1'b0}};
      pl_a1_q <= {IDX_W{1'b0}};
      pl_b1_q <= {IDX_W{1'b0}};
      pl_mid1_q <= {IDX_W{1'b0}};
      pl_piv_ok_q <= 1'b0;
      pl_piv_row_q <= {ROW_W{1'b0}};
      pl_piv_slot_q <= {SLOT_W{1'b0}};
      pl_d1_q <= {IDX_W{1'b0}};
      pl_u1_q <= {IDX_W{1'b0}};
      pl_done <= 1'b0;
      pl_status <= PL_OK;
      pl_row <= {ROW_W{1'b0}};
      pl_slot <= {SLOT_W{1'b0}};
      pl_lo_rows_q <= {ROWS{1'b0}};
      pl_hi_rows_q <= {ROWS{1'b0}};
      pl_lo_any_q <= 1'b0;
      pl_lo_slot_q <= {SLOT_W{1'b0}};
      pl_hi_any_q <= 1'b0;
      pl_hi_slot_q <= {SLOT_W{1'b0}};
      pl_lo_row_any_q <= 1'b0;
      pl_lo_row_q <= {ROW_W{1'b0}};
      pl_hi_row_any_q <= 1'b0;
      pl_hi_row_q <= {ROW_W{1'b0}};
      pl_down_ok <= 1'b0;
      pl_down_row <= {ROW_W{1'b0}};
      pl_down_slot <= {SLOT_W{1'b0}};
      pl_down_moves <= {POS_W{1'b0}};
      pl_up_ok <= 1'b0;
      pl_up_row <= {ROW_W{1'b0}};
      pl_up_slot <= {SLOT_W{1'b0}};
      pl_up_moves <= {POS_W{1'b0}};
      ue_sh_pb_wr_en <= 1'b0;
      ue_sh_pb_wr_row <= {ROW_W{1'b0}};
      ue_sh_pb_wr_high <= {PRIO_W{1'b0}};
      ue_sh_pb_wr_low <= {PRIO_W{1'b0}};
      ue_sh_pb_wr_unk <= 1'b0;
    end else begin
      pl_done <= 1'b0;
      ue_sh_pb_wr_en <= 1'b0;
      if (pl_rd_err) pl_err <= 1'b1;
      if (pl_rd_lost) pl_lost <= 1'b1;

      case (pl_state_q)
        ST_IDLE: begin
          if (pl_start) begin
            pl_prio_q <= pl_prio;
            pl_rows_q <= pl_rows;
            pl_excl_en_q <= pl_excl_en & ~pl_bounds;
            pl_excl_row_q <= pl_excl_row;
            pl_excl_slot_q <= pl_excl_slot;
            pl_bnd_row_q <= pl_bnd_row;
            pl_bnd_mode_q <= pl_bounds;
            pl_err <= 1'b0;
            pl_lost <= 1'b0;
            if (pl_bounds) pl_state_q <= ST_B_LOAD;
            else if (pl_excl_en) pl_state_q <= ST_X_LOAD;
            else pl_state_q <= ST_ROWS;
          end
        end

        // Exact flags for the old copy's row, which its bounds still count
        ST_X_LOAD: begin
          pl_occ_q   <= occ_row(pl_excl_row_q, 1'b1, pl_excl_row_q, pl_excl_slot_q);
          pl_state_q <= ST_X_CMP;
        end

        ST_X_CMP: begin
          pl_gt_q <= pl_gt_s;
          pl_lt_q <= pl_lt_s;
          pl_state_q <= ST_X_ANY;
        end

        ST_X_ANY: begin
          pl_gx_q <= |pl_gt_q;
          pl_lx_q <= |pl_lt_q;
          pl_state_q <= ST_ROWS;
        end

        ST_ROWS: begin
          pl_has_a_q <= pl_ka_any;
          pl_has_b_q <= pl_kb_any;
          pl_ka_q <= LAST_ROW - pl_ka_rev;
          pl_kb_q <= pl_kb_index;
          pl_free_q <= |pl_free_row;
          pl_state_q <= ST_A_LOAD;
        end

        ST_A_LOAD: begin
          pl_occ_q   <= occ_row(pl_ka_q, pl_excl_en_q, pl_excl_row_q, pl_excl_slot_q);
          pl_occ_b_q <= occ_row(pl_kb_q, pl_excl_en_q, pl_excl_row_q, pl_excl_slot_q);
          pl_state_q <= ST_A_CMP;
        end

        ST_A_CMP: begin
          pl_gt_q <= pl_gt_s;
          pl_lt_q <= pl_lt_s;
          pl_state_q <= ST_A_ENC;
        end

        // Rules of equal priority can fill the rows between A and B, so the
        // first lower rule of row B needs its own compare unless B is in row A
        ST_A_ENC: begin
          pl_a_slot_q <= LAST_SLOT - pl_gt_rev_index;
          pl_b_slot_q <= pl_lt_index;
          if (pl_has_b_q && !(pl_has_a_q && (pl_kb_q == pl_ka_q))) pl_state_q <= ST_K_LOAD;
          else pl_state_q <= ST_INDEX;
        end

        ST_K_LOAD: begin
          pl_occ_q   <= pl_occ_b_q;
          pl_state_q <= ST_K_CMP;
        end

        ST_K_CMP: begin
          pl_lt_q <= pl_lt_s;
          pl_state_q <= ST_K_ENC;
        end

        ST_K_ENC: begin
          pl_b_slot_q <= pl_lt_index;
          pl_state_q  <= ST_INDEX;
        end

        ST_INDEX: begin
          pl_a1_q <= pl_a1;
          pl_b1_q <= pl_b1;
          pl_state_q <= ST_MID;
        end

        ST_MID: begin
          pl_mid1_q  <= pl_sum[IDX_W:1];
          pl_state_q <= ST_PICK;
        end

        ST_PICK: begin
          pl_piv_ok_q   <= (pl_mid1_q != {IDX_W{1'b0}});
          pl_piv_row_q  <= pl_piv_row;
          pl_piv_slot_q <= pl_piv[SLOT_W-1:0];
          if (pl_free_q) begin
            pl_state_q <= ST_F_MASK;
          end else begin
            pl_done <= 1'b1;
            pl_status <= PL_FULL;
            pl_state_q <= ST_IDLE;
          end
        end

        // Vacancy search, the pivot row first, then the nearest row with one
        ST_F_MASK: begin
          pl_gt_q <= pl_lo_same;
          pl_lt_q <= pl_hi_same;
          pl_lo_rows_q <= pl_lo_rows;
          pl_hi_rows_q <= pl_hi_rows;
          pl_state_q <= ST_F_ROW;
        end

        ST_F_ROW: begin
          pl_lo_any_q <= pl_gt_any;
          pl_lo_slot_q <= LAST_SLOT - pl_gt_rev_index;
          pl_hi_any_q <= pl_lt_any;
          pl_hi_slot_q <= pl_lt_index;
          pl_lo_row_any_q <= pl_lo_row_any;
          pl_lo_row_q <= LAST_ROW - pl_lo_row_rev;
          pl_hi_row_any_q <= pl_hi_row_any;
          pl_hi_row_q <= pl_hi_row_index;
          pl_state_q <= ST_F_LOAD;
        end

        ST_F_LOAD: begin
          pl_gt_q <= ~sh_occ_bits[pl_lo_row_q*SLOTS+:SLOTS];
          pl_lt_q <= ~sh_occ_bits[pl_hi_row_q*SLOTS+:SLOTS];
          pl_state_q <= ST_F_ENC;
        end

        ST_F_ENC: begin
          pl_down_ok <= pl_lo_any_q | pl_lo_row_any_q;
          pl_down_row <= pl_lo_any_q ? pl_piv_row_q : pl_lo_row_q;
          pl_down_slot <= pl_lo_any_q ? pl_lo_slot_q : LAST_SLOT - pl_gt_rev_index;
          pl_up_ok <= pl_hi_any_q | pl_hi_row_any_q;
          pl_up_row <= pl_hi_any_q ? pl_piv_row_q : pl_hi_row_q;
          pl_up_slot <= pl_hi_any_q ? pl_hi_slot_q : pl_lt_index;
          pl_state_q <= ST_F_COUNT;
        end

        ST_F_COUNT: begin
          pl_d1_q <= index_of(pl_rank[pl_down_row*RANK_W+:RANK_W], pl_down_slot) + IDX_ONE;
          pl_u1_q <= index_of(pl_rank[pl_up_row*RANK_W+:RANK_W], pl_up_slot) + IDX_ONE;
          pl_state_q <= ST_F_PICK;
        end

        // A chain never ends in a pair that holds no valid rule
        ST_F_PICK: begin
          pl_done <= 1'b1;
          pl_state_q <= ST_IDLE;
          if (pl_d_in || pl_u_in) begin
            pl_status <= PL_OK;
            pl_row <= pl_d_near ? pl_down_row : pl_up_row;
            pl_slot <= pl_d_near ? pl_down_slot : pl_up_slot;
          end else begin
            pl_status <= PL_MOVE;
            pl_down_ok <= pl_down_ok & pl_live_row[pl_down_row];
            pl_up_ok <= pl_up_ok & pl_live_row[pl_up_row];
            pl_down_moves <= pl_down_count[POS_W-1:0];
            pl_up_moves <= pl_up_count[POS_W-1:0];
          end
        end

        // Bounds refresh: first and last valid rule of one row. A bound
        // taken from a damaged free bitmap word would be written with valid
        // check bits and kept, so the refresh waits for the word's rebuild.
        // A word whose rebuild waits on a lost record is not waited for, and
        // the bound is written as unknown instead.
        ST_B_LOAD: begin
          pl_occ_q <= occ_row(pl_bnd_row_q, 1'b0, pl_bnd_row_q, pl_excl_slot_q);
          pl_unk_q <= pl_occ_row_ded[pl_bnd_row_q];
          if (pl_occ_row_err[pl_bnd_row_q]) pl_state_q <= ST_B_WAIT;
          else pl_state_q <= ST_B_CMP;
        end

        ST_B_WAIT: begin
          if (!pl_occ_row_err[pl_bnd_row_q]) pl_state_q <= ST_B_LOAD;
        end

        ST_B_CMP: begin
          pl_gt_q <= pl_occ_q;
          pl_lt_q <= pl_occ_q;
          pl_state_q <= ST_B_ENC;
        end

        ST_B_ENC: begin
          pl_a_slot_q <= LAST_SLOT - pl_gt_rev_index;
          pl_b_slot_q <= pl_lt_index;
          pl_has_a_q  <= pl_lt_any;
          pl_state_q  <= ST_B_WRITE;
        end

        // A damaged index entry of the first or last rule is loaded again
        // until its rebuild has made it whole, unless the rebuild waits on a
        // lost record
        ST_B_WRITE: begin
          if (!pl_unk_q && pl_has_a_q &&
              (sh_pi_row_err[pl_a_slot_q] || sh_pi_row_err[pl_b_slot_q])) begin
            pl_state_q <= ST_B_LOAD;
          end else begin
            ue_sh_pb_wr_en <= 1'b1;
            ue_sh_pb_wr_row <= pl_bnd_row_q;
            ue_sh_pb_wr_unk <= pl_unk_q |
                (pl_has_a_q & (sh_pi_row_ded[pl_a_slot_q] | sh_pi_row_ded[pl_b_slot_q]));
            ue_sh_pb_wr_high <= pl_has_a_q ? sh_pi_row_prio[pl_b_slot_q*PRIO_W+:PRIO_W] :
                {PRIO_W{1'b0}};
            ue_sh_pb_wr_low <= pl_has_a_q ? sh_pi_row_prio[pl_a_slot_q*PRIO_W+:PRIO_W] :
                {PRIO_W{1'b0}};
            pl_done <= 1'b1;
            pl_state_q <= ST_IDLE;
          end
        end

        default: pl_state_q <= ST_IDLE;
      endcase
    end
  end

endmodule
