// ============================================================================
// dw_sr_pend.v: pending-error table, reports and write-backs
// ============================================================================

module dw_sr_pend (
    clk,
    rst_n,
    bv_err_valid,
    bv_err_ded,
    bv_err_table,
    bv_err_row,
    bv_err_stage,
    bv_err_word,
    bv_err_bit,
    bv_err_value,
    bv_err_syndrome,
    at_err_valid,
    at_err_ded,
    at_err_pos,
    at_err_syndrome,
    at_err_bit,
    at_err_value,
    sh_err_valid,
    sh_err_ded,
    sh_err_table,
    sh_err_syndrome,
    sh_err_addr,
    sh_err_ready,
    ss_slot_tok,
    pd_wb_valid,
    pd_wb_ready,
    pd_wb_data,
    pd_wb_shown,
    pd_ded_valid,
    pd_ded_ready,
    pd_ded_table,
    pd_ded_row,
    pd_ded_stage,
    pd_ded_word,
    pd_ded_pos,
    pd_ded_age,
    rb_done_valid,
    rb_done_table,
    rb_done_row,
    rb_done_stage,
    rb_done_word,
    rb_done_pos,
    sr_err_valid,
    sr_err_ded,
    sr_err_table,
    sr_err_syndrome,
    sr_err_addr,
    sr_drop_valid,
    pd_overflow,
    pd_entry_state,
    pd_entry_key
);

  `include "dw_acl_defs.vh"
  `include "dw_sr_defs.vh"

  localparam integer SOURCES = 3;
  localparam integer SRC_BV = 0;
  localparam integer SRC_AT = 1;
  localparam integer SRC_SH = 2;
  localparam [PEND_HOLD_W-1:0] HOLD_LOAD = PEND_HOLD[PEND_HOLD_W-1:0];
  localparam [PEND_HOLD_W-1:0] HOLD_ONE = 1;
  localparam integer SH_EV_W = 1 + PEND_KEY_W + LOG_SYN_W;
  localparam integer SH_QUEUE_DEPTH = 4;

  // ==========================================================================
  // Ports
  // ==========================================================================

  input wire clk;
  input wire rst_n;

  input wire bv_err_valid;
  input wire bv_err_ded;
  input wire [ERR_TABLE_W-1:0] bv_err_table;
  input wire [ROW_W-1:0] bv_err_row;
  input wire [STAGE_W-1:0] bv_err_stage;
  input wire [WORD_W-1:0] bv_err_word;
  input wire [WB_BIT_W-1:0] bv_err_bit;
  input wire bv_err_value;
  input wire [ARR_CHK_W-1:0] bv_err_syndrome;

  input wire at_err_valid;
  input wire at_err_ded;
  input wire [POS_W-1:0] at_err_pos;
  input wire [AT_CHK_W-1:0] at_err_syndrome;
  input wire [WB_BIT_W-1:0] at_err_bit;
  input wire at_err_value;

  input wire sh_err_valid;
  input wire sh_err_ded;
  input wire [ERR_TABLE_W-1:0] sh_err_table;
  input wire [LOG_SYN_W-1:0] sh_err_syndrome;
  input wire [LOG_ADDR_W-1:0] sh_err_addr;
  output wire sh_err_ready;

  input wire [TOK_W-1:0] ss_slot_tok;

  output reg pd_wb_valid;
  input wire pd_wb_ready;
  output reg [TOK_W-1:0] pd_wb_data;
  input wire pd_wb_shown;

  output reg pd_ded_valid;
  input wire pd_ded_ready;
  output reg [ERR_TABLE_W-1:0] pd_ded_table;
  output reg [ROW_W-1:0] pd_ded_row;
  output reg [STAGE_W-1:0] pd_ded_stage;
  output reg [WORD_W-1:0] pd_ded_word;
  output reg [POS_W-1:0] pd_ded_pos;
  output wire [PEND_AGE_W-1:0] pd_ded_age;

  input wire rb_done_valid;
  input wire [ERR_TABLE_W-1:0] rb_done_table;
  input wire [ROW_W-1:0] rb_done_row;
  input wire [STAGE_W-1:0] rb_done_stage;
  input wire [WORD_W-1:0] rb_done_word;
  input wire [POS_W-1:0] rb_done_pos;

  output reg sr_err_valid;
  output reg sr_err_ded;
  output reg [ERR_TABLE_W-1:0] sr_err_table;
  output reg [LOG_SYN_W-1:0] sr_err_syndrome;
  output reg [LOG_ADDR_W-1:0] sr_err_addr;
  output reg sr_drop_valid;

  output reg pd_overflow;
  output wire [PEND_ENTRIES*PS_W-1:0] pd_entry_state;
  output wire [PEND_ENTRIES*PEND_KEY_W-1:0] pd_entry_key;

  // ==========================================================================
  // Log addresses
  // ==========================================================================

  function automatic [LOG_ADDR_W-1:0] array_addr;
    input [ROW_W-1:0] row;
    input [STAGE_W-1:0] stage;
    input [WORD_W-1:0] word;
    begin
      array_addr = {LOG_ADDR_W{1'b0}};
      array_addr[LA_ROW_LSB+:ROW_W] = row;
      array_addr[LA_STAGE_LSB+:STAGE_W] = stage;
      array_addr[LA_WORD_LSB+:WORD_W] = word;
    end
  endfunction

  function automatic [LOG_ADDR_W-1:0] valid_addr;
    input [ROW_W-1:0] row;
    input [VWORD_W-1:0] vword;
    begin
      valid_addr = {LOG_ADDR_W{1'b0}};
      valid_addr[LA_ROW_LSB+:ROW_W] = row;
      valid_addr[LA_WORD_LSB+:VWORD_W] = vword;
    end
  endfunction

  function automatic [LOG_ADDR_W-1:0] action_addr;
    input [POS_W-1:0] pos;
    begin
      action_addr = {LOG_ADDR_W{1'b0}};
      action_addr[LA_POS_LSB+:POS_W] = pos;
    end
  endfunction

  // Tables whose single-bit errors are written back and whose double-bit
  // errors are rebuilt here. The shadow side repairs its own words.
  function automatic needs_repair;
    input [ERR_TABLE_W-1:0] table_id;
    begin
      needs_repair = (table_id == ET_ARRAY) | (table_id == ET_VALID) | (table_id == ET_ACTION);
    end
  endfunction

  // ==========================================================================
  // Input registers
  // ==========================================================================

  reg [SOURCES-2:0] in_valid_q;
  reg [SOURCES-2:0] in_ded_q;
  reg [(SOURCES-1)*PEND_KEY_W-1:0] in_key_q;
  reg [(SOURCES-1)*LOG_SYN_W-1:0] in_syn_q;
  reg [(SOURCES-1)*WB_BIT_W-1:0] in_bit_q;
  reg [SOURCES-2:0] in_value_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) in_valid_q <= {(SOURCES - 1) {1'b0}};
    else in_valid_q <= {at_err_valid, bv_err_valid};
  end

  always @(posedge clk) begin
    in_ded_q <= {at_err_ded, bv_err_ded};
    in_value_q <= {at_err_value, bv_err_value};

    in_key_q[SRC_BV*PEND_KEY_W+:PEND_KEY_W] <= {
      bv_err_table,
      (bv_err_table == ET_VALID) ? valid_addr(
          bv_err_row, bv_err_word[VWORD_W-1:0]
      ) : array_addr(
          bv_err_row, bv_err_stage, bv_err_word
      )
    };
    in_key_q[SRC_AT*PEND_KEY_W+:PEND_KEY_W] <= {ET_ACTION, action_addr(at_err_pos)};

    in_syn_q[SRC_BV*LOG_SYN_W+:LOG_SYN_W] <= {{(LOG_SYN_W - ARR_CHK_W) {1'b0}}, bv_err_syndrome};
    in_syn_q[SRC_AT*LOG_SYN_W+:LOG_SYN_W] <= {{(LOG_SYN_W - AT_CHK_W) {1'b0}}, at_err_syndrome};

    in_bit_q <= {at_err_bit, bv_err_bit};
  end

  // Shadow-side reports wait in a queue for their turn and for a free entry,
  // because the shadow side marks a lost record as reported and does not
  // report it again. The shadow side holds a report while the queue is full.
  wire sh_head_valid;
  wire sh_head_pop;
  wire [SH_EV_W-1:0] sh_head;
  wire sh_queue_ready;
  // Occupancy is read by the checker only
  /* verilator lint_save */
  /* verilator lint_off UNUSEDSIGNAL */
  wire [$clog2(SH_QUEUE_DEPTH+1)-1:0] sh_queue_count;
  /* verilator lint_restore */

  assign sh_err_ready = sh_queue_ready;

  dw_fifo_sync #(
      .DEPTH  (SH_QUEUE_DEPTH),
      .WIDTH  (SH_EV_W),
      .USE_RAM(0)
  ) u_sh_queue (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (sh_err_valid),
      .in_ready (sh_queue_ready),
      .in_data  ({sh_err_ded, sh_err_table, sh_err_addr, sh_err_syndrome}),
      .out_valid(sh_head_valid),
      .out_ready(sh_head_pop),
      .out_data (sh_head),
      .count    (sh_queue_count)
  );

  // Sources side by side, lowest first
  wire [SOURCES-1:0] ev_valid;
  wire [SOURCES-1:0] ev_ded;
  wire [SOURCES*PEND_KEY_W-1:0] ev_key;
  wire [SOURCES*LOG_SYN_W-1:0] ev_syn;
  wire [SOURCES*WB_BIT_W-1:0] ev_bit;
  wire [SOURCES-1:0] ev_value;

  assign ev_valid = {sh_head_valid, in_valid_q};
  assign ev_ded   = {sh_head[SH_EV_W-1], in_ded_q};
  assign ev_key   = {sh_head[LOG_SYN_W+:PEND_KEY_W], in_key_q};
  assign ev_syn   = {sh_head[LOG_SYN_W-1:0], in_syn_q};
  assign ev_bit   = {{WB_BIT_W{1'b0}}, in_bit_q};
  assign ev_value = {1'b0, in_value_q};

  // ==========================================================================
  // Entry registers
  // ==========================================================================

  reg [PEND_ENTRIES*PS_W-1:0] pe_state_q;
  reg [PEND_ENTRIES*PEND_KEY_W-1:0] pe_key_q;
  reg [PEND_ENTRIES-1:0] pe_ded_q;
  reg [PEND_ENTRIES*WB_BIT_W-1:0] pe_bit_q;
  reg [PEND_ENTRIES-1:0] pe_value_q;
  reg [PEND_ENTRIES*PEND_HOLD_W-1:0] pe_hold_q;
  reg [PEND_ENTRIES*PEND_AGE_W-1:0] pe_age_q;

  assign pd_entry_state = pe_state_q;
  assign pd_entry_key   = pe_key_q;

  // ==========================================================================
  // Merge and arbitration
  // ==========================================================================

  wire [PEND_ENTRIES-1:0] pe_busy;
  wire [PEND_ENTRIES*SOURCES-1:0] pe_match;
  wire [SOURCES-1:0] ev_hit;
  wire [SOURCES-1:0] ev_upgrade;
  wire [SOURCES-1:0] ev_want;
  wire [SOURCES-1:0] ev_win;
  wire [PEND_ENTRIES-1:0] pe_free_first;
  wire pe_any_free;

  genvar entry;
  genvar source;
  generate
    for (entry = 0; entry < PEND_ENTRIES; entry = entry + 1) begin : g_match
      assign pe_busy[entry] = (pe_state_q[entry*PS_W+:PS_W] != PS_FREE);
      for (source = 0; source < SOURCES; source = source + 1) begin : g_source
        assign pe_match[entry*SOURCES+source] = pe_busy[entry] &
            (pe_key_q[entry*PEND_KEY_W+:PEND_KEY_W] == ev_key[source*PEND_KEY_W+:PEND_KEY_W]);
      end
    end

    // Keys are unique, so a source matches at most one entry
    for (source = 0; source < SOURCES; source = source + 1) begin : g_source_hit
      wire [PEND_ENTRIES-1:0] ev_match_column;
      for (entry = 0; entry < PEND_ENTRIES; entry = entry + 1) begin : g_column
        assign ev_match_column[entry] = pe_match[entry*SOURCES+source];
      end
      assign ev_hit[source] = |ev_match_column;
      assign ev_upgrade[source] = ev_valid[source] & ev_ded[source] &
          (|(ev_match_column & ~pe_ded_q));
    end
  endgenerate

  // A repeat merges. A new key or a first double-bit error of a known key
  // asks for the one report of the cycle, lowest source first, and the others
  // are found again by a later read.
  assign ev_want = (ev_valid & ~ev_hit) | ev_upgrade;
  assign ev_win = ev_want & (~ev_want + {{(SOURCES - 1) {1'b0}}, 1'b1});
  assign pe_free_first = ~pe_busy & (pe_busy + {{(PEND_ENTRIES - 1) {1'b0}}, 1'b1});
  assign pe_any_free = ~&pe_busy;

  reg [PEND_KEY_W-1:0] win_key;
  reg win_ded;
  reg [LOG_SYN_W-1:0] win_syn;
  reg [WB_BIT_W-1:0] win_bit;
  reg win_value;
  reg win_new;
  integer pick;

  always @(*) begin
    win_key   = {PEND_KEY_W{1'b0}};
    win_ded   = 1'b0;
    win_syn   = {LOG_SYN_W{1'b0}};
    win_bit   = {WB_BIT_W{1'b0}};
    win_value = 1'b0;
    win_new   = 1'b0;
    for (pick = 0; pick < SOURCES; pick = pick + 1) begin
      if (ev_win[pick]) begin
        win_key   = ev_key[pick*PEND_KEY_W+:PEND_KEY_W];
        win_ded   = ev_ded[pick];
        win_syn   = ev_syn[pick*LOG_SYN_W+:LOG_SYN_W];
        win_bit   = ev_bit[pick*WB_BIT_W+:WB_BIT_W];
        win_value = ev_value[pick];
        win_new   = ~ev_hit[pick];
      end
    end
  end

  wire win_any;
  wire win_alloc;
  wire win_report;
  wire [PEND_ENTRIES-1:0] pe_alloc;
  wire [PEND_ENTRIES-1:0] pe_upgrade;
  wire win_repair;

  assign win_any = |ev_win;
  assign win_alloc = win_any & win_new & pe_any_free;
  assign win_report = win_alloc | (win_any & ~win_new);
  assign pe_alloc = pe_free_first & {PEND_ENTRIES{win_alloc}};
  assign sh_head_pop = sh_head_valid & ((ev_hit[SRC_SH] & ~ev_upgrade[SRC_SH]) |
                                        (ev_win[SRC_SH] & win_report));
  assign win_repair = needs_repair(win_key[LOG_ADDR_W+:ERR_TABLE_W]);

  generate
    for (entry = 0; entry < PEND_ENTRIES; entry = entry + 1) begin : g_upgrade
      assign pe_upgrade[entry] = |(pe_match[entry*SOURCES+:SOURCES] & ev_win & ev_upgrade);
    end
  endgenerate

  // ==========================================================================
  // Write snoop
  // ==========================================================================

  // A write that enters the slot stream before the write-back is sent may
  // have changed the bit, so the write-back is dropped. The error, if it is
  // still there, is found again by a later read.
  wire [TOK_KIND_W-1:0] sn_kind;
  wire [VWORD_W-1:0] sn_set_vword;
  wire [VWORD_W-1:0] sn_clr_vword;
  wire [PEND_ENTRIES-1:0] pe_written;

  assign sn_kind = ss_slot_tok[TOK_KIND_W-1:0];

  generate
    if (VWORDS > 1) begin : g_vword
      assign sn_set_vword = ss_slot_tok[TV_SET_SLOT+SLOT_W-VWORD_W+:VWORD_W];
      assign sn_clr_vword = ss_slot_tok[TV_CLR_SLOT+SLOT_W-VWORD_W+:VWORD_W];
    end else begin : g_one_vword
      assign sn_set_vword = {VWORD_W{1'b0}};
      assign sn_clr_vword = {VWORD_W{1'b0}};
    end

    for (entry = 0; entry < PEND_ENTRIES; entry = entry + 1) begin : g_snoop
      wire [ERR_TABLE_W-1:0] pe_table;
      wire [ROW_W-1:0] pe_row;
      wire [STAGE_W-1:0] pe_stage;
      wire [WORD_W-1:0] pe_word;
      wire [POS_W-1:0] pe_pos;
      wire [PAIR_W-1:0] pe_pair;
      wire [PAIR_W-1:0] sn_set_pair;
      wire [PAIR_W-1:0] sn_clr_pair;
      wire sn_col;
      wire sn_repair;
      wire sn_set;
      wire sn_clr;
      wire sn_vrepair;
      wire sn_act;

      assign pe_table = pe_key_q[entry*PEND_KEY_W+LOG_ADDR_W+:ERR_TABLE_W];
      assign pe_row   = pe_key_q[entry*PEND_KEY_W+LA_ROW_LSB+:ROW_W];
      assign pe_stage = pe_key_q[entry*PEND_KEY_W+LA_STAGE_LSB+:STAGE_W];
      assign pe_word  = pe_key_q[entry*PEND_KEY_W+LA_WORD_LSB+:WORD_W];
      assign pe_pos   = pe_key_q[entry*PEND_KEY_W+LA_POS_LSB+:POS_W];

      if (ROWS > 2) begin : g_pair_field
        assign pe_pair = pe_row[ROW_W-1:1];
        assign sn_set_pair = ss_slot_tok[TV_SET_ROW+1+:PAIR_W];
        assign sn_clr_pair = ss_slot_tok[TV_CLR_ROW+1+:PAIR_W];
      end else begin : g_one_pair
        assign pe_pair = {PAIR_W{1'b0}};
        assign sn_set_pair = {PAIR_W{1'b0}};
        assign sn_clr_pair = {PAIR_W{1'b0}};
      end

      // A column write covers every word of its slot, a read-verified one
      // only its own word
      assign sn_col = ((sn_kind == TK_COL) |
                       ((sn_kind == TK_COLRV) & (ss_slot_tok[TC_WORD+:WORD_W] == pe_word))) &
          (pe_table == ET_ARRAY) &
          (ss_slot_tok[TC_PAIR+:PAIR_W] == pe_pair) &
          ss_slot_tok[TC_ROWEN+pe_row[0]];
      assign sn_repair = (sn_kind == TK_REPAIR) & (pe_table == ET_ARRAY) &
          (ss_slot_tok[TR_ROW+:ROW_W] == pe_row) & (ss_slot_tok[TR_STAGE+:STAGE_W] == pe_stage) &
          (ss_slot_tok[TR_WORD+:WORD_W] == pe_word);
      assign sn_set = (sn_kind == TK_VALID) & (pe_table == ET_VALID) & ss_slot_tok[TV_SET_EN] &
          (sn_set_vword == pe_word[VWORD_W-1:0]) &
          ((ss_slot_tok[TV_SET_ROW+:ROW_W] == pe_row) |
           (ss_slot_tok[TV_SET_WIDE] &
            (sn_set_pair == pe_pair)));
      assign sn_clr = (sn_kind == TK_VALID) & (pe_table == ET_VALID) & ss_slot_tok[TV_CLR_EN] &
          (sn_clr_vword == pe_word[VWORD_W-1:0]) &
          ((ss_slot_tok[TV_CLR_ROW+:ROW_W] == pe_row) |
           (ss_slot_tok[TV_CLR_WIDE] &
            (sn_clr_pair == pe_pair)));
      assign sn_vrepair = (sn_kind == TK_VREPAIR) & (pe_table == ET_VALID) &
          (ss_slot_tok[TVR_ROW+:ROW_W] == pe_row) &
          (ss_slot_tok[TVR_VWORD+:VWORD_W] == pe_word[VWORD_W-1:0]);
      assign sn_act = (sn_kind == TK_ACT) & (pe_table == ET_ACTION) &
          (ss_slot_tok[TA_POS+:POS_W] == pe_pos);

      assign pe_written[entry] = sn_col | sn_repair | sn_set | sn_clr | sn_vrepair | sn_act;
    end
  endgenerate

  // ==========================================================================
  // Write-back and rebuild hand-off picks
  // ==========================================================================

  wire [PEND_ENTRIES-1:0] pe_wb_cand;
  wire [PEND_ENTRIES-1:0] pe_wb_first;
  wire [PEND_ENTRIES-1:0] pe_wb_held;
  wire [PEND_ENTRIES-1:0] pe_ded_cand;
  wire [PEND_ENTRIES-1:0] pe_ded_first;
  wire [PEND_ENTRIES-1:0] pe_rb_done;
  wire wb_load;
  wire ded_load;
  wire wb_accept;
  wire wb_kill;
  wire ded_accept;
  reg [PEND_IDX_W-1:0] wb_idx_q;
  reg [PEND_IDX_W-1:0] ded_idx_q;
  wire [PEND_KEY_W-1:0] rb_key;

  assign rb_key = {
    rb_done_table,
    (rb_done_table == ET_ACTION) ? action_addr(
        rb_done_pos
    ) : (rb_done_table == ET_VALID) ? valid_addr(
        rb_done_row, rb_done_word[VWORD_W-1:0]
    ) : array_addr(
        rb_done_row, rb_done_stage, rb_done_word
    )
  };

  generate
    for (entry = 0; entry < PEND_ENTRIES; entry = entry + 1) begin : g_cand
      localparam [PEND_IDX_W-1:0] CAND_INDEX = entry;
      wire [PS_W-1:0] pe_state;
      assign pe_state = pe_state_q[entry*PS_W+:PS_W];
      // The entry's write-back is shown and waits for the port
      assign pe_wb_held[entry] = (pe_state == PS_WB_OUT) & (wb_idx_q == CAND_INDEX) &
          pd_wb_valid & pd_wb_shown & ~wb_accept;
      assign pe_wb_cand[entry] = (pe_state == PS_WB) & ~pe_upgrade[entry] & ~pe_written[entry];
      assign pe_ded_cand[entry] = (pe_state == PS_DED);
      assign pe_rb_done[entry] = rb_done_valid & (pe_state == PS_RBD) &
          (pe_key_q[entry*PEND_KEY_W+:PEND_KEY_W] == rb_key);
    end
  endgenerate

  assign pe_wb_first = pe_wb_cand & (~pe_wb_cand + {{(PEND_ENTRIES - 1) {1'b0}}, 1'b1});
  assign pe_ded_first = pe_ded_cand & (~pe_ded_cand + {{(PEND_ENTRIES - 1) {1'b0}}, 1'b1});
  assign wb_accept = pd_wb_valid & pd_wb_ready;
  assign ded_accept = pd_ded_valid & pd_ded_ready;
  assign wb_load = (~pd_wb_valid | wb_accept | wb_kill) & (|pe_wb_cand);
  assign ded_load = (~pd_ded_valid | ded_accept) & (|pe_ded_cand);

  // An offered write-back is taken back when its word is written or a
  // double-bit error is found in it before the port shows it. Once shown it
  // stays until the port takes it.
  assign wb_kill = pd_wb_valid & ~wb_accept & ~pd_wb_shown &
      (pe_written[wb_idx_q] | pe_upgrade[wb_idx_q]);

  reg [PEND_IDX_W-1:0] wb_pick_idx;
  reg [PEND_IDX_W-1:0] ded_pick_idx;
  integer index;

  always @(*) begin
    wb_pick_idx  = {PEND_IDX_W{1'b0}};
    ded_pick_idx = {PEND_IDX_W{1'b0}};
    for (index = 0; index < PEND_ENTRIES; index = index + 1) begin
      if (pe_wb_first[index]) wb_pick_idx = index[PEND_IDX_W-1:0];
      if (pe_ded_first[index]) ded_pick_idx = index[PEND_IDX_W-1:0];
    end
  end

  // Write-back token of the picked entry. The keys hold address bits that
  // no table uses.
  /* verilator lint_save */
  /* verilator lint_off UNUSEDSIGNAL */
  wire [PEND_KEY_W-1:0] wb_key;
  wire [PEND_KEY_W-1:0] ded_key;
  /* verilator lint_restore */
  wire [ERR_TABLE_W-1:0] wb_table;
  reg [TOK_W-1:0] wb_tok;

  assign wb_key   = pe_key_q[wb_pick_idx*PEND_KEY_W+:PEND_KEY_W];
  assign wb_table = wb_key[LOG_ADDR_W+:ERR_TABLE_W];

  always @(*) begin
    wb_tok = {TOK_W{1'b0}};
    wb_tok[TOK_KIND_W-1:0] = TK_SECWB;
    wb_tok[TW_TABLE+:ERR_TABLE_W] = wb_table;
    wb_tok[TW_BIT+:WB_BIT_W] = pe_bit_q[wb_pick_idx*WB_BIT_W+:WB_BIT_W];
    wb_tok[TW_VALUE] = pe_value_q[wb_pick_idx];
    if (wb_table == ET_ACTION) begin
      wb_tok[TW_POS+:POS_W] = wb_key[LA_POS_LSB+:POS_W];
    end else begin
      wb_tok[TW_ROW+:ROW_W]   = wb_key[LA_ROW_LSB+:ROW_W];
      wb_tok[TW_WORD+:WORD_W] = wb_key[LA_WORD_LSB+:WORD_W];
      if (wb_table == ET_ARRAY) wb_tok[TW_STAGE+:STAGE_W] = wb_key[LA_STAGE_LSB+:STAGE_W];
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pd_wb_valid  <= 1'b0;
      pd_ded_valid <= 1'b0;
    end else begin
      if (wb_load) pd_wb_valid <= 1'b1;
      else if (wb_accept || wb_kill) pd_wb_valid <= 1'b0;
      if (ded_load) pd_ded_valid <= 1'b1;
      else if (ded_accept) pd_ded_valid <= 1'b0;
    end
  end

  assign ded_key = pe_key_q[ded_pick_idx*PEND_KEY_W+:PEND_KEY_W];

  // Cycles since the entry's first double-bit report, up to the hand-off
  assign pd_ded_age = pe_age_q[ded_idx_q*PEND_AGE_W+:PEND_AGE_W];

  always @(posedge clk) begin
    if (wb_load) begin
      pd_wb_data <= wb_tok;
      wb_idx_q   <= wb_pick_idx;
    end
    if (ded_load) begin
      ded_idx_q    <= ded_pick_idx;
      pd_ded_table <= ded_key[LOG_ADDR_W+:ERR_TABLE_W];
      pd_ded_row   <= ded_key[LA_ROW_LSB+:ROW_W];
      pd_ded_stage <= ded_key[LA_STAGE_LSB+:STAGE_W];
      pd_ded_word  <= ded_key[LA_WORD_LSB+:WORD_W];
      pd_ded_pos   <= ded_key[LA_POS_LSB+:POS_W];
      if (ded_key[LOG_ADDR_W+:ERR_TABLE_W] == ET_ACTION) begin
        pd_ded_row   <= ded_key[LA_POS_LSB+SLOT_W+:ROW_W];
        pd_ded_stage <= {STAGE_W{1'b0}};
        pd_ded_word  <= {WORD_W{1'b0}};
      end else if (ded_key[LOG_ADDR_W+:ERR_TABLE_W] == ET_VALID) begin
        pd_ded_stage <= {STAGE_W{1'b0}};
        pd_ded_pos   <= {ded_key[LA_ROW_LSB+:ROW_W], {SLOT_W{1'b0}}};
      end else begin
        pd_ded_pos <= {ded_key[LA_ROW_LSB+:ROW_W], {SLOT_W{1'b0}}};
      end
    end
  end

  // ==========================================================================
  // Entry state
  // ==========================================================================

  generate
    for (entry = 0; entry < PEND_ENTRIES; entry = entry + 1) begin : g_entry
      localparam [PEND_IDX_W-1:0] ENTRY_INDEX = entry;
      wire [PS_W-1:0] pe_state;
      wire [PEND_HOLD_W-1:0] pe_hold;
      wire pe_repair;
      reg [PS_W-1:0] pe_state_next;
      reg [PEND_HOLD_W-1:0] pe_hold_next;
      reg pe_ded_next;

      assign pe_state  = pe_state_q[entry*PS_W+:PS_W];
      assign pe_hold   = pe_hold_q[entry*PEND_HOLD_W+:PEND_HOLD_W];
      assign pe_repair = needs_repair(pe_key_q[entry*PEND_KEY_W+LOG_ADDR_W+:ERR_TABLE_W]);

      always @(*) begin
        pe_state_next = pe_state;
        pe_hold_next  = pe_hold;
        pe_ded_next   = pe_ded_q[entry];
        if (pe_alloc[entry]) begin
          pe_ded_next   = win_ded;
          pe_hold_next  = HOLD_LOAD;
          pe_state_next = ~win_repair ? PS_HOLD : (win_ded ? PS_DED : PS_WB);
        end else if (pe_upgrade[entry] && pe_wb_held[entry]) begin
          // The shown write-back goes first, then the rebuild
          pe_ded_next  = 1'b1;
          pe_hold_next = HOLD_LOAD;
        end else if (pe_upgrade[entry]) begin
          pe_ded_next   = 1'b1;
          pe_hold_next  = HOLD_LOAD;
          pe_state_next = pe_repair ? PS_DED : PS_HOLD;
        end else begin
          case (pe_state)
            PS_WB: begin
              if (pe_written[entry]) begin
                pe_state_next = PS_HOLD;
                pe_hold_next  = HOLD_LOAD;
              end else if (wb_load && wb_pick_idx == ENTRY_INDEX) begin
                pe_state_next = PS_WB_OUT;
              end
            end
            PS_WB_OUT: begin
              if (wb_accept && wb_idx_q == ENTRY_INDEX && pe_ded_q[entry]) begin
                pe_state_next = PS_DED;
              end else if ((wb_accept && wb_idx_q == ENTRY_INDEX) ||
                           (pe_written[entry] && !pe_wb_held[entry])) begin
                pe_state_next = PS_HOLD;
                pe_hold_next  = HOLD_LOAD;
              end
            end
            PS_DED: begin
              if (ded_load && ded_pick_idx == ENTRY_INDEX) pe_state_next = PS_DED_OUT;
            end
            PS_DED_OUT: begin
              if (ded_accept && ded_idx_q == ENTRY_INDEX) pe_state_next = PS_RBD;
            end
            PS_RBD: begin
              if (pe_rb_done[entry]) begin
                pe_state_next = PS_HOLD;
                pe_hold_next  = HOLD_LOAD;
              end
            end
            PS_HOLD: begin
              pe_hold_next = pe_hold - HOLD_ONE;
              if (pe_hold == HOLD_ONE) pe_state_next = PS_FREE;
            end
            default: pe_state_next = PS_FREE;
          endcase
        end
      end

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          pe_state_q[entry*PS_W+:PS_W] <= PS_FREE;
          pe_hold_q[entry*PEND_HOLD_W+:PEND_HOLD_W] <= {PEND_HOLD_W{1'b0}};
          pe_ded_q[entry] <= 1'b0;
        end else begin
          pe_state_q[entry*PS_W+:PS_W] <= pe_state_next;
          pe_hold_q[entry*PEND_HOLD_W+:PEND_HOLD_W] <= pe_hold_next;
          pe_ded_q[entry] <= pe_ded_next;
        end
      end

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          pe_key_q[entry*PEND_KEY_W+:PEND_KEY_W] <= {PEND_KEY_W{1'b0}};
        end else if (pe_alloc[entry]) begin
          pe_key_q[entry*PEND_KEY_W+:PEND_KEY_W] <= win_key;
        end
      end

      always @(posedge clk) begin
        if (pe_alloc[entry]) begin
          pe_bit_q[entry*WB_BIT_W+:WB_BIT_W] <= win_bit;
          pe_value_q[entry] <= win_value;
        end
      end

      // The age counts from the report of the double-bit error and stops at
      // its maximum
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          pe_age_q[entry*PEND_AGE_W+:PEND_AGE_W] <= {PEND_AGE_W{1'b0}};
        end else if (pe_alloc[entry] || pe_upgrade[entry]) begin
          pe_age_q[entry*PEND_AGE_W+:PEND_AGE_W] <= {PEND_AGE_W{1'b0}};
        end else if (pe_age_q[entry*PEND_AGE_W+:PEND_AGE_W] != {PEND_AGE_W{1'b1}}) begin
          pe_age_q[entry*PEND_AGE_W+:PEND_AGE_W] <= pe_age_q[entry*PEND_AGE_W+:PEND_AGE_W] + 1'b1;
        end
      end
    end
  endgenerate

  // ==========================================================================
  // Report and overflow
  // ==========================================================================

  // A new array or action word that finds every entry in use is counted and
  // counted as a dropped log entry at once. The word refused last is held,
  // so its repeated reads are not counted again while the table stays full.
  reg refused_valid_q;
  reg [PEND_KEY_W-1:0] refused_key_q;
  wire win_refused;
  wire win_drop;

  assign win_refused = win_any & win_new & ~pe_any_free & ~ev_win[SRC_SH];
  assign win_drop = win_refused & ~(refused_valid_q & (refused_key_q == win_key));

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      refused_valid_q <= 1'b0;
      refused_key_q   <= {PEND_KEY_W{1'b0}};
    end else if (pe_any_free) begin
      refused_valid_q <= 1'b0;
    end else if (win_drop) begin
      refused_valid_q <= 1'b1;
      refused_key_q   <= win_key;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sr_err_valid  <= 1'b0;
      sr_drop_valid <= 1'b0;
      pd_overflow   <= 1'b0;
    end else begin
      sr_err_valid  <= win_report;
      sr_drop_valid <= win_drop;
      pd_overflow   <= win_refused;
    end
  end

  always @(posedge clk) begin
    sr_err_ded      <= win_ded;
    sr_err_table    <= win_key[LOG_ADDR_W+:ERR_TABLE_W];
    sr_err_syndrome <= win_syn;
    sr_err_addr     <= win_key[LOG_ADDR_W-1:0];
  end

endmodule
