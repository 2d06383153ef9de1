// ============================================================================
// dw_ue_tok.v: update token generation
// ============================================================================

module dw_ue_tok (
    clk,
    rst_n,
    tk_start,
    tk_prog,
    tk_row,
    tk_slot,
    tk_wide,
    tk_old_row,
    tk_old_slot,
    tk_act,
    tk_rid,
    tk_rowen,
    tk_new_value,
    tk_new_mask,
    tk_old_state,
    tk_old_value,
    tk_old_mask,
    tk_bind_pair,
    tk_bind_bound,
    tk_bind_prof,
    tk_bind_wide,
    tk_idle,
    tk_free,
    tk_ntok,
    ue_tok_valid,
    ue_tok_ready,
    ue_tok_data
);

  `include "dw_acl_defs.vh"
  `include "dw_ue_defs.vh"

  localparam integer STEP_W = $clog2(WORDS + 2);
  localparam integer NTOK_W = 5;
  localparam integer STEP_VERIFY_VALID_INDEX = WORDS + 1;
  localparam [STEP_W-1:0] STEP_VALID = 2;
  localparam [STEP_W-1:0] STEP_VERIFY_VALID = STEP_VERIFY_VALID_INDEX[STEP_W-1:0];
  localparam [STEP_W-1:0] STEP_LAST_WORD = WORDS[STEP_W-1:0];
  localparam [STEP_W-1:0] STEP_FIRST_WORD = 1;
  localparam integer NTOK_VERIFY_COUNT = WORDS + 2;
  localparam [NTOK_W-1:0] NTOK_VERIFY = NTOK_VERIFY_COUNT[NTOK_W-1:0];
  localparam [NTOK_W-1:0] NTOK_ERASE = WORDS[NTOK_W-1:0];
  localparam [NTOK_W-1:0] NTOK_COLUMN = 3;

  // ==========================================================================
  // Ports
  // ==========================================================================

  input wire clk;
  input wire rst_n;

  input wire tk_start;
  input wire [2:0] tk_prog;
  input wire [ROW_W-1:0] tk_row;
  input wire [SLOT_W-1:0] tk_slot;
  input wire tk_wide;
  input wire [ROW_W-1:0] tk_old_row;
  input wire [SLOT_W-1:0] tk_old_slot;
  input wire [ACT_W-1:0] tk_act;
  input wire [RID_W-1:0] tk_rid;
  input wire [1:0] tk_rowen;
  input wire [2*KEY_BITS-1:0] tk_new_value;
  input wire [2*KEY_BITS-1:0] tk_new_mask;
  input wire [3:0] tk_old_state;
  input wire [2*KEY_BITS-1:0] tk_old_value;
  input wire [2*KEY_BITS-1:0] tk_old_mask;
  input wire [PAIR_W-1:0] tk_bind_pair;
  input wire tk_bind_bound;
  input wire [PROF_W-1:0] tk_bind_prof;
  input wire tk_bind_wide;

  output wire tk_idle;
  output wire tk_free;
  output reg [NTOK_W-1:0] tk_ntok;

  output reg ue_tok_valid;
  input wire ue_tok_ready;
  output reg [TOK_W-1:0] ue_tok_data;

  // ==========================================================================
  // Program registers
  // ==========================================================================

  reg tk_active_q;
  reg [2:0] tk_prog_q;
  reg [STEP_W-1:0] tk_step_q;
  reg [ROW_W-1:0] tk_row_q;
  reg [SLOT_W-1:0] tk_slot_q;
  reg tk_wide_q;
  reg [ROW_W-1:0] tk_old_row_q;
  reg [SLOT_W-1:0] tk_old_slot_q;
  reg [ACT_W-1:0] tk_act_q;
  reg [RID_W-1:0] tk_rid_q;
  reg [1:0] tk_rowen_q;
  reg [2*KEY_BITS-1:0] tk_new_value_q;
  reg [2*KEY_BITS-1:0] tk_new_mask_q;
  reg [1:0] tk_old_live_q;
  reg [2*KEY_BITS-1:0] tk_old_value_q;
  reg [2*KEY_BITS-1:0] tk_old_mask_q;
  reg [PAIR_W-1:0] tk_bind_pair_q;
  reg tk_bind_bound_q;
  reg [PROF_W-1:0] tk_bind_prof_q;
  reg tk_bind_wide_q;
  reg tk_verify_q;

  wire tk_advance;
  wire tk_verify;
  wire tk_rule;
  reg tk_last;

  // A slot whose old contents are unknown is filled word by word with
  // read-verified writes, which take their flips from the bits they read
  assign tk_verify = |(tk_rowen & {tk_old_state[3:2] == SH_UNKNOWN, tk_old_state[1:0] == SH_UNKNOWN});
  assign tk_rule = (tk_prog == PRG_INSERT) | (tk_prog == PRG_MODIFY) | (tk_prog == PRG_MOVE);

  always @(*) begin
    case (tk_prog)
      PRG_INSERT, PRG_MODIFY, PRG_MOVE: tk_ntok = tk_verify ? NTOK_VERIFY : NTOK_COLUMN;
      PRG_ERASE: tk_ntok = NTOK_ERASE;
      PRG_NONE: tk_ntok = {NTOK_W{1'b0}};
      default: tk_ntok = 1;
    endcase
  end

  assign tk_advance = tk_active_q & (~ue_tok_valid | ue_tok_ready);
  always @(*) begin
    case (tk_prog_q)
      PRG_INSERT, PRG_MODIFY, PRG_MOVE:
      tk_last = (tk_step_q == (tk_verify_q ? STEP_VERIFY_VALID : STEP_VALID));
      PRG_ERASE: tk_last = (tk_step_q == STEP_LAST_WORD);
      default: tk_last = 1'b1;
    endcase
  end
  assign tk_idle = ~tk_active_q & ~ue_tok_valid;

  // A new program may load in the cycle the last token of the current one
  // enters the output register, so moves issue back to back
  assign tk_free = ~tk_active_q | (tk_advance & tk_last);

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

  // ==========================================================================
  // Column strides
  // ==========================================================================

  // The column token gives each stage its new and old stride, and the stage
  // expands them into its words. An empty slot holds zeros, which the old-live
  // bit of its row stands for. Values are sent with their wildcard bits
  // cleared, and the fields of a row that is not written are zero.
  wire [WORD_W-1:0] tk_word;
  reg [2*STAGES*TC_STR_W-1:0] tk_strides;
  reg [2*STAGES-1:0] tk_word_bits;
  reg [STRIDE-1:0] col_new_mask;
  reg [STRIDE-1:0] col_old_mask;
  integer col_row;
  integer col_stage;
  integer col_field;

  assign tk_word = tk_step_q[WORD_W-1:0] - 1'b1;

  always @(*) begin
    tk_strides   = {(2 * STAGES * TC_STR_W) {1'b0}};
    tk_word_bits = {(2 * STAGES) {1'b0}};
    for (col_row = 0; col_row < 2; col_row = col_row + 1) begin
      for (col_stage = 0; col_stage < STAGES; col_stage = col_stage + 1) begin
        col_field = (col_row * STAGES + col_stage) * TC_STR_W;
        col_new_mask = tk_new_mask_q[col_row*KEY_BITS+col_stage*STRIDE+:STRIDE] &
            {STRIDE{tk_rowen_q[col_row]}};
        col_old_mask = tk_old_mask_q[col_row*KEY_BITS+col_stage*STRIDE+:STRIDE] &
            {STRIDE{tk_rowen_q[col_row] & tk_old_live_q[col_row]}};
        tk_strides[col_field+TC_STR_NV+:STRIDE] =
            tk_new_value_q[col_row*KEY_BITS+col_stage*STRIDE+:STRIDE] & col_new_mask;
        tk_strides[col_field+TC_STR_NM+:STRIDE] = col_new_mask;
        tk_strides[col_field+TC_STR_OV+:STRIDE] =
            tk_old_value_q[col_row*KEY_BITS+col_stage*STRIDE+:STRIDE] & col_old_mask;
        tk_strides[col_field+TC_STR_OM+:STRIDE] = col_old_mask;
        tk_word_bits[col_row*STAGES+col_stage] = tk_rowen_q[col_row] &
            ~|((tk_word ^ tk_new_value_q[col_row*KEY_BITS+col_stage*STRIDE+:STRIDE]) &
               tk_new_mask_q[col_row*KEY_BITS+col_stage*STRIDE+:STRIDE]);
      end
    end
  end

  // ==========================================================================
  // Next token
  // ==========================================================================

  reg [TOK_W-1:0] tk_next;
  wire tk_swap;

  assign tk_swap = (tk_prog_q == PRG_MODIFY) | (tk_prog_q == PRG_MOVE);

  always @(*) begin
    tk_next = {TOK_W{1'b0}};
    case (tk_prog_q)
      PRG_INSERT, PRG_MODIFY, PRG_MOVE: begin
        if (tk_step_q == {STEP_W{1'b0}}) begin
          tk_next[TOK_KIND_W-1:0] = TK_ACT;
          tk_next[TA_POS+:POS_W]  = {tk_row_q, tk_slot_q};
          tk_next[TA_ACT+:ACT_W]  = tk_act_q;
          tk_next[TA_RID+:RID_W]  = tk_rid_q;
        end else if (tk_last) begin
          tk_next[TOK_KIND_W-1:0] = TK_VALID;
          tk_next[TV_SET_EN] = 1'b1;
          tk_next[TV_SET_ROW+:ROW_W] = tk_row_q;
          tk_next[TV_SET_SLOT+:SLOT_W] = tk_slot_q;
          tk_next[TV_SET_WIDE] = tk_wide_q;
          tk_next[TV_CLR_EN] = tk_swap;
          tk_next[TV_CLR_ROW+:ROW_W] = tk_swap ? tk_old_row_q : {ROW_W{1'b0}};
          tk_next[TV_CLR_SLOT+:SLOT_W] = tk_swap ? tk_old_slot_q : {SLOT_W{1'b0}};
          tk_next[TV_CLR_WIDE] = tk_swap & tk_wide_q;
          tk_next[TV_CTR_CLR] = (tk_prog_q == PRG_INSERT);
          tk_next[TV_RID+:RID_W] = tk_rid_q;
        end else if (tk_verify_q) begin
          tk_next[TOK_KIND_W-1:0] = TK_COLRV;
          tk_next[TC_PAIR+:PAIR_W] = pair_of(tk_row_q);
          tk_next[TC_ROWEN+:2] = tk_rowen_q;
          tk_next[TC_SLOT+:SLOT_W] = tk_slot_q;
          tk_next[TC_WORD+:WORD_W] = tk_word;
          tk_next[TC_NEW0+:STAGES] = tk_word_bits[0+:STAGES];
          tk_next[TC_NEW1+:STAGES] = tk_word_bits[STAGES+:STAGES];
        end else begin
          tk_next[TOK_KIND_W-1:0] = TK_COL;
          tk_next[TC_PAIR+:PAIR_W] = pair_of(tk_row_q);
          tk_next[TC_ROWEN+:2] = tk_rowen_q;
          tk_next[TC_SLOT+:SLOT_W] = tk_slot_q;
          tk_next[TC_OLIVE+:2] = tk_old_live_q & tk_rowen_q;
          tk_next[TC_STR+:2*STAGES*TC_STR_W] = tk_strides;
        end
      end

      // A lost record leaves the slot's old bits unknown, so each word is
      // cleared by a read-verified write, which takes its flip from the
      // corrected bit it reads
      PRG_ERASE: begin
        tk_next[TOK_KIND_W-1:0] = TK_COLRV;
        tk_next[TC_PAIR+:PAIR_W] = pair_of(tk_row_q);
        tk_next[TC_ROWEN+:2] = tk_rowen_q;
        tk_next[TC_SLOT+:SLOT_W] = tk_slot_q;
        tk_next[TC_WORD+:WORD_W] = tk_word;
      end

      PRG_DELETE: begin
        tk_next[TOK_KIND_W-1:0] = TK_VALID;
        tk_next[TV_CLR_EN] = 1'b1;
        tk_next[TV_CLR_ROW+:ROW_W] = tk_old_row_q;
        tk_next[TV_CLR_SLOT+:SLOT_W] = tk_old_slot_q;
        tk_next[TV_CLR_WIDE] = tk_wide_q;
        tk_next[TV_RID+:RID_W] = tk_rid_q;
      end

      PRG_ACTION: begin
        tk_next[TOK_KIND_W-1:0] = TK_ACT;
        tk_next[TA_POS+:POS_W]  = {tk_row_q, tk_slot_q};
        tk_next[TA_ACT+:ACT_W]  = tk_act_q;
        tk_next[TA_RID+:RID_W]  = tk_rid_q;
      end

      PRG_BIND: begin
        tk_next[TOK_KIND_W-1:0] = TK_BIND;
        tk_next[TB_PAIR+:PAIR_W] = tk_bind_pair_q;
        tk_next[TB_BOUND] = tk_bind_bound_q;
        tk_next[TB_PROF+:PROF_W] = tk_bind_prof_q;
        tk_next[TB_WIDE] = tk_bind_wide_q;
      end

      default: tk_next = {TOK_W{1'b0}};
    endcase
  end

  // ==========================================================================
  // Sequence and output register
  // ==========================================================================

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tk_active_q <= 1'b0;
      tk_prog_q <= PRG_NONE;
      tk_step_q <= {STEP_W{1'b0}};
      tk_verify_q <= 1'b0;
      ue_tok_valid <= 1'b0;
      ue_tok_data <= {TOK_W{1'b0}};
    end else begin
      if (tk_start) begin
        tk_active_q <= (tk_prog != PRG_NONE);
        tk_prog_q   <= tk_prog;
        tk_verify_q <= tk_verify & tk_rule;
        tk_step_q   <= (tk_prog == PRG_ERASE) ? STEP_FIRST_WORD : {STEP_W{1'b0}};
      end else if (tk_advance) begin
        tk_step_q <= tk_step_q + 1'b1;
        if (tk_last) tk_active_q <= 1'b0;
      end

      if (tk_advance) begin
        ue_tok_valid <= 1'b1;
        ue_tok_data  <= tk_next;
      end else if (ue_tok_ready) begin
        ue_tok_valid <= 1'b0;
      end
    end
  end

  // Operands are held for the whole program
  always @(posedge clk) begin
    if (tk_start) begin
      tk_row_q <= tk_row;
      tk_slot_q <= tk_slot;
      tk_wide_q <= tk_wide;
      tk_old_row_q <= tk_old_row;
      tk_old_slot_q <= tk_old_slot;
      tk_act_q <= tk_act;
      tk_rid_q <= tk_rid;
      tk_rowen_q <= tk_rowen;
      tk_new_value_q <= tk_new_value;
      tk_new_mask_q <= tk_new_mask;
      tk_old_live_q <= {tk_old_state[3:2] != SH_EMPTY, tk_old_state[1:0] != SH_EMPTY};

      tk_old_value_q <= tk_old_value;
      tk_old_mask_q <= tk_old_mask;
      tk_bind_pair_q <= tk_bind_pair;
      tk_bind_bound_q <= tk_bind_bound;
      tk_bind_prof_q <= tk_bind_prof;
      tk_bind_wide_q <= tk_bind_wide;
    end
  end

endmodule
