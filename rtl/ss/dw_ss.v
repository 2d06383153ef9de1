// ============================================================================
// dw_ss.v: slot scheduler, token merge and key fan-out
// ============================================================================

module dw_ss (
    clk,
    rst_n,
    acl_init_done,
    ro_credit_ok,
    ss_lk_ready,
    re_valid,
    re_key,
    re_wide,
    re_prof,
    re_len,
    ue_tok_valid,
    ue_tok_ready,
    ue_tok_data,
    sr_tok_pri_valid,
    sr_tok_pri_ready,
    sr_tok_pri_data,
    sr_tok_bub_valid,
    sr_tok_bub_ready,
    sr_tok_bub_data,
    ss_slot_row_key,
    ss_slot_tok,
    ss_slot_side,
    ss_forced_bubble
);

  `include "dw_acl_defs.vh"

  localparam integer UE_WAIT_W = 3;
  localparam integer BUB_WAIT_W = 4;
  localparam integer FORCE_GAP_W = 3;

  localparam [UE_WAIT_W-1:0] UE_WAIT_MAX = 3'd4;
  localparam [BUB_WAIT_W-1:0] BUB_WAIT_MAX = 4'd8;
  localparam [BUB_WAIT_W-1:0] BUB_FORCE_AT = BUB_WAIT_MAX - 4'd1;
  localparam [FORCE_GAP_W-1:0] FORCE_HOLD = 3'd7;

  // ==========================================================================
  // Ports
  // ==========================================================================

  input wire clk;
  input wire rst_n;

  input wire acl_init_done;
  input wire ro_credit_ok;
  output wire ss_lk_ready;

  input wire re_valid;
  /* verilator lint_off UNUSEDSIGNAL */
  // rows take only the low KEY_BITS of each key half
  input wire [KEY_WIDE_W-1:0] re_key;
  // the pair wide bits, not the key type, choose the odd-row half
  input wire re_wide;
  /* verilator lint_on UNUSEDSIGNAL */
  input wire [PROF_W-1:0] re_prof;
  input wire [LEN_W-1:0] re_len;

  input wire ue_tok_valid;
  output wire ue_tok_ready;
  input wire [TOK_W-1:0] ue_tok_data;
  input wire sr_tok_pri_valid;
  output wire sr_tok_pri_ready;
  input wire [TOK_W-1:0] sr_tok_pri_data;
  input wire sr_tok_bub_valid;
  output wire sr_tok_bub_ready;
  input wire [TOK_W-1:0] sr_tok_bub_data;

  output wire [ROWS*KEY_BITS-1:0] ss_slot_row_key;
  output wire [TOK_W-1:0] ss_slot_tok;
  output wire [SIDE_W-1:0] ss_slot_side;
  output wire ss_forced_bubble;

  // ==========================================================================
  // Token arbitration
  // ==========================================================================

  reg ss_run_q;
  reg [UE_WAIT_W-1:0] ss_ue_wait_q;
  reg [BUB_WAIT_W-1:0] ss_bub_wait_q;

  wire ss_ue_due;
  wire ss_bub_due;
  wire ss_pri_go;
  wire ss_ue_go;
  wire ss_bub_go;

  // An update token that has waited its limit goes first. A bubble token
  // that has waited its limit takes the next empty slot ahead of the other
  // sources, so a forced bubble is not spent on a token that needs none.
  assign ss_ue_due = ue_tok_valid & (ss_ue_wait_q >= UE_WAIT_MAX);
  assign ss_bub_due = sr_tok_bub_valid & ~re_valid & ~ss_ue_due & (ss_bub_wait_q >= BUB_WAIT_MAX);

  assign sr_tok_pri_ready = ss_run_q & ~ss_ue_due & ~ss_bub_due;
  assign ue_tok_ready = ss_run_q & (ss_ue_due | (~sr_tok_pri_valid & ~ss_bub_due));
  assign ss_pri_go = sr_tok_pri_valid & sr_tok_pri_ready;
  assign ss_ue_go = ue_tok_valid & ue_tok_ready;
  assign sr_tok_bub_ready = ss_run_q & ~re_valid & ~ss_pri_go & ~ss_ue_go;
  assign ss_bub_go = sr_tok_bub_valid & sr_tok_bub_ready;

  // run flag and wait counts
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ss_run_q      <= 1'b0;
      ss_ue_wait_q  <= {UE_WAIT_W{1'b0}};
      ss_bub_wait_q <= {BUB_WAIT_W{1'b0}};
    end else begin
      ss_run_q <= 1'b1;

      if (!ue_tok_valid || ss_ue_go) begin
        ss_ue_wait_q <= {UE_WAIT_W{1'b0}};
      end else if (ss_ue_wait_q < UE_WAIT_MAX) begin
        ss_ue_wait_q <= ss_ue_wait_q + 1'b1;
      end

      if (!sr_tok_bub_valid || ss_bub_go) begin
        ss_bub_wait_q <= {BUB_WAIT_W{1'b0}};
      end else if (ss_bub_wait_q < BUB_WAIT_MAX) begin
        ss_bub_wait_q <= ss_bub_wait_q + 1'b1;
      end
    end
  end

  // ==========================================================================
  // Forced bubble
  // ==========================================================================

  reg ss_force_q;
  reg [FORCE_GAP_W-1:0] ss_force_gap_q;
  wire ss_force_d;

  // The slot a forced bubble opens reaches the merge four cycles later, inside
  // the eight-cycle gap, so at most one forced bubble is ever in flight.
  assign ss_force_d = sr_tok_bub_valid & ~ss_bub_go &
      (ss_bub_wait_q >= BUB_FORCE_AT) &
      (ss_force_gap_q == {FORCE_GAP_W{1'b0}});

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ss_force_q     <= 1'b0;
      ss_force_gap_q <= {FORCE_GAP_W{1'b0}};
    end else begin
      ss_force_q <= ss_force_d;
      if (ss_force_d) begin
        ss_force_gap_q <= FORCE_HOLD;
      end else if (ss_force_gap_q != {FORCE_GAP_W{1'b0}}) begin
        ss_force_gap_q <= ss_force_gap_q - 1'b1;
      end
    end
  end

  assign ss_lk_ready = ss_run_q & acl_init_done & ro_credit_ok & ~ss_force_q;
  assign ss_forced_bubble = ss_force_q;

  // ==========================================================================
  // Merge register
  // ==========================================================================

  // A lookup accepted in cycle t is on re_valid in cycle t+4 and enters the
  // slot stream in cycle t+6. A token handshaken in cycle t enters in cycle
  // t+2, in the same slot as the lookup on re_valid in cycle t.
  reg ss_lk_s1;
  reg [PROF_W-1:0] ss_prof_s1;
  reg [LEN_W-1:0] ss_len_s1;
  reg [KEY_BITS-1:0] ss_key_low_s1;
  reg [KEY_BITS-1:0] ss_key_high_s1;
  reg [TOK_W-1:0] ss_tok_s1;

  wire [TOK_W-1:0] ss_tok_s0;

  assign ss_tok_s0 = ({TOK_W{ss_pri_go}} & sr_tok_pri_data) |
      ({TOK_W{ss_ue_go}} & ue_tok_data) | ({TOK_W{ss_bub_go}} & sr_tok_bub_data);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ss_lk_s1  <= 1'b0;
      ss_tok_s1 <= {TOK_W{1'b0}};
    end else begin
      ss_lk_s1  <= re_valid;
      ss_tok_s1 <= ss_tok_s0;
    end
  end

  always @(posedge clk) begin
    if (re_valid) begin
      ss_prof_s1 <= re_prof;
      ss_len_s1  <= re_len;
    end
  end

  // The row keys are reset because the array reads its stages with them in
  // every slot, lookup or not.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ss_key_low_s1  <= {KEY_BITS{1'b0}};
      ss_key_high_s1 <= {KEY_BITS{1'b0}};
    end else if (re_valid) begin
      ss_key_low_s1  <= re_key[0+:KEY_BITS];
      ss_key_high_s1 <= re_key[KEY_NARROW_W+:KEY_BITS];
    end
  end

  // ==========================================================================
  // Pair binding copy
  // ==========================================================================

  wire [TOK_KIND_W-1:0] ss_kind_s1;
  wire ss_bind_s1;
  wire [ROWS-1:0] ss_rowmask_s1;
  wire [PAIRS-1:0] ss_wide_s1;

  assign ss_kind_s1 = ss_tok_s1[0+:TOK_KIND_W];
  assign ss_bind_s1 = (ss_kind_s1 == TK_BIND);

  genvar p;
  generate
    for (p = 0; p < PAIRS; p = p + 1) begin : g_pair
      localparam [PAIR_W-1:0] PAIR_ID = p;

      reg [BIND_W-1:0] ss_bind_q;
      wire ss_hit_s1;

      // A lookup in the bind token's own slot still reads the old binding.
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          ss_bind_q <= {BIND_W{1'b0}};
        end else if (ss_bind_s1 && (ss_tok_s1[TB_PAIR+:PAIR_W] == PAIR_ID)) begin
          ss_bind_q[BD_PROF_LSB+:PROF_W] <= ss_tok_s1[TB_PROF+:PROF_W];
          ss_bind_q[BD_BOUND] <= ss_tok_s1[TB_BOUND];
          ss_bind_q[BD_WIDE] <= ss_tok_s1[TB_WIDE];
        end
      end

      assign ss_hit_s1 = ss_bind_q[BD_BOUND] & (ss_bind_q[BD_PROF_LSB+:PROF_W] == ss_prof_s1);
      assign ss_rowmask_s1[2*p] = ss_lk_s1 & ss_hit_s1;
      assign ss_rowmask_s1[2*p+1] = ss_lk_s1 & ss_hit_s1;
      assign ss_wide_s1[p] = ss_bind_q[BD_WIDE];
    end
  endgenerate

  // ==========================================================================
  // Late token
  // ==========================================================================

  wire [ERR_TABLE_W-1:0] ss_table_s1;
  reg ss_late_s1;

  // SEC write-back and injection share the table field position
  assign ss_table_s1 = ss_tok_s1[TW_TABLE+:ERR_TABLE_W];

  always @(*) begin
    case (ss_kind_s1)
      TK_ACT, TK_VALID, TK_FLAG, TK_ASCRUB: ss_late_s1 = 1'b1;
      TK_SECWB, TK_INJ: ss_late_s1 = (ss_table_s1 == ET_ACTION);
      default: ss_late_s1 = 1'b0;
    endcase
  end

  // ==========================================================================
  // Slot register and key fan-out
  // ==========================================================================

  reg [ TOK_W-1:0] ss_tok_s2;
  reg [SIDE_W-1:0] ss_side_s2;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ss_tok_s2  <= {TOK_W{1'b0}};
      ss_side_s2 <= {SIDE_W{1'b0}};
    end else begin
      ss_tok_s2 <= ss_tok_s1;
      ss_side_s2[SD_LK] <= ss_lk_s1;
      ss_side_s2[SD_PROF+:PROF_W] <= ss_lk_s1 ? ss_prof_s1 : {PROF_W{1'b0}};
      ss_side_s2[SD_LEN+:LEN_W] <= ss_lk_s1 ? ss_len_s1 : {LEN_W{1'b0}};
      ss_side_s2[SD_ROWMASK+:ROWS] <= ss_rowmask_s1;
      ss_side_s2[SD_WIDE+:PAIRS] <= ss_wide_s1;
      ss_side_s2[SD_LTOK+:LTOK_W] <= ss_late_s1 ? ss_tok_s1[0+:LTOK_W] : {LTOK_W{1'b0}};
    end
  end

  genvar r;
  generate
    for (r = 0; r < ROWS; r = r + 1) begin : g_row
      wire [KEY_BITS-1:0] ss_row_key_s1;
      reg  [KEY_BITS-1:0] ss_row_key_s2;

      if (r % 2 == 1) begin : g_odd
        assign ss_row_key_s1 = ss_wide_s1[r/2] ? ss_key_high_s1 : ss_key_low_s1;
      end else begin : g_even
        assign ss_row_key_s1 = ss_key_low_s1;
      end

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          ss_row_key_s2 <= {KEY_BITS{1'b0}};
        end else if (ss_lk_s1) begin
          ss_row_key_s2 <= ss_row_key_s1;
        end
      end

      assign ss_slot_row_key[r*KEY_BITS+:KEY_BITS] = ss_row_key_s2;
    end
  endgenerate

  assign ss_slot_tok  = ss_tok_s2;
  assign ss_slot_side = ss_side_s2;

endmodule
