// ============================================================================
// tb_ue.sv: update engine and rule shadow against a rule-list model
// ============================================================================

module tb_ue;

  `include "dw_acl_defs.vh"

  longint watchdog_cycles = 3_000_000;
  localparam int RandomCmds = 4000;
  localparam int BeatW = 192;
  localparam int UpdateLimit = 850;
  localparam int MoveCycles = 8;
  localparam int QuietMoves = 4 * POSITIONS;
  localparam int BlockSize = (SLOTS < 16) ? SLOTS : 16;
  localparam int FullSizeFrom = 1024;

  // Loop bounds the compiler cannot unroll, to keep the model code small
  int n_stages = STAGES;
  int n_words = WORDS;

  // ==========================================================================
  // Clock, reset and DUT
  // ==========================================================================

  logic clk = 1'b0;
  logic rst_n = 1'b1;
  longint cycle = 0;
  int errors = 0;

  always #5 clk = ~clk;
  always @(posedge clk) cycle <= cycle + 1;

  logic acl_init_done;
  logic [PROFILES*PROF_CTRL_W-1:0] rg_prof_ctrl;
  logic s_cmd_tvalid = 1'b0;  // driven on the falling edge
  logic s_cmd_tready;
  logic [CMD_DATA_W-1:0] s_cmd_tdata = '0;
  logic s_cmd_tlast = 1'b0;
  logic m_cpl_tvalid;
  logic m_cpl_tready;
  logic [CMD_DATA_W-1:0] m_cpl_tdata;
  logic m_cpl_tlast;
  logic ue_tok_valid;
  logic ue_tok_ready;
  logic [TOK_W-1:0] ue_tok_data;
  logic ue_init_done;
  logic [PAIRS*BIND_W-1:0] ue_bind_state;
  logic [PROFILES-1:0] ue_prof_bound;
  logic ue_cpl_event;
  logic ue_cpl_refused;
  logic [CPL_MOVES_W-1:0] ue_cpl_moves;
  logic [15:0] ue_cpl_latency;
  logic ue_busy;
  logic ue_cpl_restore;
  logic [ROWS-1:0] sr_lock_req;
  logic [ROWS-1:0] ue_lock_ack;
  logic ue_lost_fixed_valid;
  logic [ROW_W-1:0] ue_lost_fixed_row;
  logic [PAIRS-1:0] ss_bind_lost;

  logic sh_init_done;
  logic [1:0] ue_sh_rec_en;
  logic [1:0] ue_sh_rec_key_we;
  logic [1:0] ue_sh_rec_meta_we;
  logic [SH_ADDR_W-1:0] ue_sh_rec_addr;
  logic [2*KEY_BITS-1:0] ue_sh_rec_value;
  logic [2*KEY_BITS-1:0] ue_sh_rec_mask;
  logic [2*SH_META_W-1:0] ue_sh_rec_meta;
  logic sh_rec_rd_valid;
  logic [2*KEY_BITS-1:0] sh_rec_rd_value;
  logic [2*KEY_BITS-1:0] sh_rec_rd_mask;
  logic [2*SH_META_W-1:0] sh_rec_rd_meta;
  logic [1:0] sh_rec_rd_sec;
  logic [1:0] sh_rec_rd_ded;
  logic ue_sh_map_en;
  logic ue_sh_map_we;
  logic [RID_W-1:0] ue_sh_map_rid;
  logic [RM_DATA_W-1:0] ue_sh_map_data;
  logic sh_map_rd_valid;
  logic [RM_DATA_W-1:0] sh_map_rd_data;
  logic sh_map_rd_sec;
  logic sh_map_rd_ded;
  logic ue_sh_pi_wr_en;
  logic [POS_W-1:0] ue_sh_pi_wr_pos;
  logic [PRIO_W-1:0] ue_sh_pi_wr_prio;
  logic ue_sh_pi_ld_en;
  logic [ROW_W-1:0] ue_sh_pi_ld_row;
  logic [SLOTS*PRIO_W-1:0] sh_pi_row_prio;
  logic [SLOTS-1:0] sh_pi_row_sec;
  logic [SLOTS-1:0] sh_pi_row_ded;
  logic ue_sh_pb_wr_en;
  logic [ROW_W-1:0] ue_sh_pb_wr_row;
  logic [PRIO_W-1:0] ue_sh_pb_wr_high;
  logic [PRIO_W-1:0] ue_sh_pb_wr_low;
  logic ue_sh_pb_wr_unk;
  logic [ROWS*PRIO_W-1:0] sh_pb_high;
  logic [ROWS*PRIO_W-1:0] sh_pb_low;
  logic [ROWS-1:0] sh_pb_sec;
  logic [ROWS-1:0] sh_pb_ded;
  logic ue_sh_occ_wr_en;
  logic [POS_W-1:0] ue_sh_occ_wr_pos;
  logic ue_sh_occ_wr_value;
  logic [POSITIONS-1:0] sh_occ_bits;
  logic [POSITIONS/VAL_DATA_W-1:0] sh_occ_sec;
  logic [POSITIONS/VAL_DATA_W-1:0] sh_occ_ded;
  logic [SLOTS-1:0] sh_pi_row_err;
  logic [ROWS-1:0] sh_pb_err;
  logic [POSITIONS/VAL_DATA_W-1:0] sh_occ_err;
  logic ue_sh_hold_req;
  logic sh_hold_done;

  assign acl_init_done = ue_init_done;

  dw_ue u_ue (
      .clk                 (clk),
      .rst_n               (rst_n),
      .acl_init_done       (acl_init_done),
      .rg_prof_ctrl        (rg_prof_ctrl),
      .s_cmd_tvalid        (s_cmd_tvalid),
      .s_cmd_tready        (s_cmd_tready),
      .s_cmd_tdata         (s_cmd_tdata),
      .s_cmd_tlast         (s_cmd_tlast),
      .m_cpl_tvalid        (m_cpl_tvalid),
      .m_cpl_tready        (m_cpl_tready),
      .m_cpl_tdata         (m_cpl_tdata),
      .m_cpl_tlast         (m_cpl_tlast),
      .ue_tok_valid        (ue_tok_valid),
      .ue_tok_ready        (ue_tok_ready),
      .ue_tok_data         (ue_tok_data),
      .ue_init_done        (ue_init_done),
      .ue_bind_state       (ue_bind_state),
      .ue_prof_bound       (ue_prof_bound),
      .ue_cpl_event        (ue_cpl_event),
      .ue_cpl_refused      (ue_cpl_refused),
      .ue_cpl_moves        (ue_cpl_moves),
      .ue_cpl_latency      (ue_cpl_latency),
      .ue_busy             (ue_busy),
      .ue_cpl_restore      (ue_cpl_restore),
      .sr_lock_req         (sr_lock_req),
      .ue_lock_ack         (ue_lock_ack),
      .ue_lost_fixed_valid (ue_lost_fixed_valid),
      .ue_lost_fixed_row   (ue_lost_fixed_row),
      .ss_bind_lost        (ss_bind_lost),
      .rg_bind_inj_ue      (1'b0),
      .rg_inj_addr         ('0),
      .rg_inj_bit0         (16'd0),
      .rg_inj_bit1         (16'd0),
      .rg_inj_two          (1'b0),
      .ss_bind_pick        (1'b0),
      .ss_bind_copy        ('0),
      .ss_bind_copy_ok     ('0),
      .ss_bind_written     ('0),
      .ue_bind_lost        (),
      .ue_bind_err_valid   (),
      .ue_bind_err_ded     (),
      .ue_bind_err_syndrome(),
      .ue_bind_err_addr    (),
      .sh_init_done        (sh_init_done),
      .ue_sh_rec_en        (ue_sh_rec_en),
      .ue_sh_rec_key_we    (ue_sh_rec_key_we),
      .ue_sh_rec_meta_we   (ue_sh_rec_meta_we),
      .ue_sh_rec_addr      (ue_sh_rec_addr),
      .ue_sh_rec_value     (ue_sh_rec_value),
      .ue_sh_rec_mask      (ue_sh_rec_mask),
      .ue_sh_rec_meta      (ue_sh_rec_meta),
      .sh_rec_rd_valid     (sh_rec_rd_valid),
      .sh_rec_rd_value     (sh_rec_rd_value),
      .sh_rec_rd_mask      (sh_rec_rd_mask),
      .sh_rec_rd_meta      (sh_rec_rd_meta),
      .sh_rec_rd_ded       (sh_rec_rd_ded),
      .ue_sh_map_en        (ue_sh_map_en),
      .ue_sh_map_we        (ue_sh_map_we),
      .ue_sh_map_rid       (ue_sh_map_rid),
      .ue_sh_map_data      (ue_sh_map_data),
      .sh_map_rd_valid     (sh_map_rd_valid),
      .sh_map_rd_data      (sh_map_rd_data),
      .sh_map_rd_ded       (sh_map_rd_ded),
      .ue_sh_pi_wr_en      (ue_sh_pi_wr_en),
      .ue_sh_pi_wr_pos     (ue_sh_pi_wr_pos),
      .ue_sh_pi_wr_prio    (ue_sh_pi_wr_prio),
      .ue_sh_pi_ld_en      (ue_sh_pi_ld_en),
      .ue_sh_pi_ld_row     (ue_sh_pi_ld_row),
      .sh_pi_row_prio      (sh_pi_row_prio),
      .sh_pi_row_err       (sh_pi_row_err),
      .sh_pi_row_ded       (sh_pi_row_ded),
      .ue_sh_hold_req      (ue_sh_hold_req),
      .sh_hold_done        (sh_hold_done),
      .ue_sh_pb_wr_en      (ue_sh_pb_wr_en),
      .ue_sh_pb_wr_row     (ue_sh_pb_wr_row),
      .ue_sh_pb_wr_high    (ue_sh_pb_wr_high),
      .ue_sh_pb_wr_low     (ue_sh_pb_wr_low),
      .ue_sh_pb_wr_unk     (ue_sh_pb_wr_unk),
      .sh_pb_high          (sh_pb_high),
      .sh_pb_low           (sh_pb_low),
      .sh_pb_err           (sh_pb_err),
      .sh_pb_ded           (sh_pb_ded),
      .ue_sh_occ_wr_en     (ue_sh_occ_wr_en),
      .ue_sh_occ_wr_pos    (ue_sh_occ_wr_pos),
      .ue_sh_occ_wr_value  (ue_sh_occ_wr_value),
      .sh_occ_bits         (sh_occ_bits),
      .sh_occ_ded          (sh_occ_ded),
      .sh_occ_err          (sh_occ_err)
  );

  dw_sh u_sh (
      .clk               (clk),
      .rst_n             (rst_n),
      .sh_init_done      (sh_init_done),
      .ue_sh_rec_en      (ue_sh_rec_en),
      .ue_sh_rec_key_we  (ue_sh_rec_key_we),
      .ue_sh_rec_meta_we (ue_sh_rec_meta_we),
      .ue_sh_rec_addr    (ue_sh_rec_addr),
      .ue_sh_rec_value   (ue_sh_rec_value),
      .ue_sh_rec_mask    (ue_sh_rec_mask),
      .ue_sh_rec_meta    (ue_sh_rec_meta),
      .sh_rec_rd_valid   (sh_rec_rd_valid),
      .sh_rec_rd_value   (sh_rec_rd_value),
      .sh_rec_rd_mask    (sh_rec_rd_mask),
      .sh_rec_rd_meta    (sh_rec_rd_meta),
      .sh_rec_rd_sec     (sh_rec_rd_sec),
      .sh_rec_rd_ded     (sh_rec_rd_ded),
      .ue_sh_map_en      (ue_sh_map_en),
      .ue_sh_map_we      (ue_sh_map_we),
      .ue_sh_map_rid     (ue_sh_map_rid),
      .ue_sh_map_data    (ue_sh_map_data),
      .sh_map_rd_valid   (sh_map_rd_valid),
      .sh_map_rd_data    (sh_map_rd_data),
      .sh_map_rd_sec     (sh_map_rd_sec),
      .sh_map_rd_ded     (sh_map_rd_ded),
      .ue_sh_pi_wr_en    (ue_sh_pi_wr_en),
      .ue_sh_pi_wr_pos   (ue_sh_pi_wr_pos),
      .ue_sh_pi_wr_prio  (ue_sh_pi_wr_prio),
      .ue_sh_pi_ld_en    (ue_sh_pi_ld_en),
      .ue_sh_pi_ld_row   (ue_sh_pi_ld_row),
      .sh_pi_row_prio    (sh_pi_row_prio),
      .sh_pi_row_sec     (sh_pi_row_sec),
      .sh_pi_row_ded     (sh_pi_row_ded),
      .sh_pi_row_err     (sh_pi_row_err),
      .ue_sh_hold_req    (ue_sh_hold_req),
      .sh_hold_done      (sh_hold_done),
      .ue_sh_pb_wr_en    (ue_sh_pb_wr_en),
      .ue_sh_pb_wr_row   (ue_sh_pb_wr_row),
      .ue_sh_pb_wr_high  (ue_sh_pb_wr_high),
      .ue_sh_pb_wr_low   (ue_sh_pb_wr_low),
      .ue_sh_pb_wr_unk   (ue_sh_pb_wr_unk),
      .sh_pb_high        (sh_pb_high),
      .sh_pb_low         (sh_pb_low),
      .sh_pb_sec         (sh_pb_sec),
      .sh_pb_ded         (sh_pb_ded),
      .sh_pb_err         (sh_pb_err),
      .ue_sh_occ_wr_en   (ue_sh_occ_wr_en),
      .ue_sh_occ_wr_pos  (ue_sh_occ_wr_pos),
      .ue_sh_occ_wr_value(ue_sh_occ_wr_value),
      .sh_occ_bits       (sh_occ_bits),
      .sh_occ_sec        (sh_occ_sec),
      .sh_occ_ded        (sh_occ_ded),
      .sh_occ_err        (sh_occ_err),
      .sr_sh_rd_req      ('0),
      .sr_sh_rd_addr     ('0),
      .sh_sr_rd_gnt      (),
      .sh_sr_rd_valid    (),
      .sh_sr_rd_value    (),
      .sh_sr_rd_mask     (),
      .sh_sr_rd_meta     (),
      .sh_sr_rd_ded      (),
      .sh_err_valid      (),
      .sh_err_ded        (),
      .sh_err_table      (),
      .sh_err_syndrome   (),
      .sh_err_addr       (),
      .sh_err_ready      (1'b1),
      .sh_shadow_lost    (),
      .sr_sh_scrub_go    (1'b0),
      .sh_scrub_done     (),
      .sr_sh_inj_go      (1'b0),
      .sr_sh_inj_table   ('0),
      .sr_sh_inj_addr    ('0),
      .sr_sh_inj_bit0    ('0),
      .sr_sh_inj_bit1    ('0),
      .sr_sh_inj_two     (1'b0),
      .sh_inj_done       ()
  );

  // ==========================================================================
  // Profiles
  // ==========================================================================

  // Key type per profile: 1 and 5 are IPv6, 2 is L2, the rest IPv4
  function automatic logic [1:0] ktype_of(int prof);
    if (prof == 1 || prof == 5) return KTYPE_IPV6;
    if (prof == 2) return KTYPE_L2;
    return KTYPE_IPV4;
  endfunction

  initial begin
    rg_prof_ctrl = '0;
    for (int p = 0; p < PROFILES; p++)
    rg_prof_ctrl[p*PROF_CTRL_W+PC_KTYPE_LSB+:PC_KTYPE_W] = ktype_of(p);
  end

  function automatic bit prof_wide(int prof);
    return ktype_of(prof) == KTYPE_IPV6;
  endfunction

  // ==========================================================================
  // Reference model
  // ==========================================================================

  // The engine chooses a rule's place among equal priorities and moves rules
  // on its own, so the model follows the positions the tokens name and checks
  // that each is legal. Statuses come from the commands sent so far.
  typedef struct {
    int state;
    bit lost;
    logic [KEY_BITS-1:0] value;
    logic [KEY_BITS-1:0] mask;
    int prio;
    int rid;
    logic [ACT_W-1:0] act;
  } rec_t;

  typedef struct {
    int op;
    int tag;
    int rid;
    int prof;
    bit wide;
    bit actonly;
    bit unbind;
    int pair;
    int prio;
    logic [ACT_W-1:0] act;
    logic [BeatW-1:0] data[4];
    int beats;
  } cmd_t;

  // Program a command still owes: none, a placed rule, a valid clear, an
  // action write or a binding
  localparam int PrgNone = 0;
  localparam int PrgPlace = 1;
  localparam int PrgDelete = 2;
  localparam int PrgAction = 3;
  localparam int PrgBind = 4;

  typedef struct {
    cmd_t c;
    int   status;
    bit   either;
    int   prog;
    int   prof;
    int   old_pos;
    int   hist_from;
    bit   started;
    bit   done;
    int   pos;
    int   moves;
    int   pred;
    int   want_pos;
    bit   pair_busy;
  } cmd_rec_t;

  rec_t rec[POSITIONS];

  // Tables as the tokens have built them
  int tok_ready_pct = 70;
  bit tok_gap_check = 1'b0;
  int erase_rows[$];
  int lost_fixed_seen = 0;
  int lost_wide[3];
  int lost_narrow[2];
  int erase_delete = 0;
  int erase_modify = 0;
  int erase_locked = 0;
  longint tok_prev_hs = -10;
  int tok_left = 0;
  bit arr[ROWS][STAGES][WORDS][SLOTS];
  bit tb_valid[POSITIONS];
  int tb_rid[POSITIONS];
  logic [ACT_W-1:0] tb_act[POSITIONS];
  bit tb_bound[PAIRS];
  int tb_bprof[PAIRS];
  bit tb_bwide[PAIRS];
  bit bind_lost_seen[PAIRS];
  bit bind_resent[PAIRS];
  int restore_used = 0;

  bit rid_used[RULE_IDS];
  int rid_prof[RULE_IDS];
  int rid_pos[RULE_IDS];
  int rid_hist[RULE_IDS][$];
  int prof_rules[PROFILES];
  bit bind_bound[PAIRS];
  int bind_prof[PAIRS];
  bit bind_wide[PAIRS];
  cmd_rec_t cmds[int];
  int pend[$];
  int moves_total = 0;
  int moves_max = 0;
  int moves_chain = 0;
  int moves_restore = 0;
  int moves_cross_row = 0;
  int moves_cross_pair = 0;
  int restore_pulses = 0;
  int either_refused = 0;

  // Expected tokens of the program in flight and the completions, in order.
  // The valid swap that ends a move is marked, for the move statistics.
  logic [TOK_W-1:0] exp_tok[$];
  int exp_tok_cmd[$];
  bit exp_tok_move[$];
  int exp_cpl_cmd[$];
  int cmd_count = 0;
  longint cmd_first_hs[int];
  int cmd_rid[int];
  longint tok_last_hs[int];

  function automatic void expect_tok(logic [TOK_W-1:0] t, int tag, bit move = 1'b0);
    exp_tok.push_back(t);
    exp_tok_cmd.push_back(tag);
    exp_tok_move.push_back(move);
  endfunction

  function automatic void model_reset();
    for (int p = 0; p < POSITIONS; p++) begin
      rec[p].state = SH_EMPTY;
      rec[p].lost  = 1'b0;
      rec[p].value = '0;
      rec[p].mask  = '0;
      rec[p].prio  = 0;
      rec[p].rid   = 0;
      rec[p].act   = '0;
    end
    for (int r = 0; r < RULE_IDS; r++) begin
      rid_used[r] = 1'b0;
      rid_prof[r] = 0;
      rid_pos[r]  = 0;
      rid_hist[r].delete();
    end
    for (int p = 0; p < PROFILES; p++) prof_rules[p] = 0;
    for (int p = 0; p < PAIRS; p++) begin
      bind_bound[p] = 1'b0;
      bind_prof[p]  = 0;
      bind_wide[p]  = 1'b0;
    end
    pend.delete();
  endfunction

  function automatic bit stride_match(logic [KEY_BITS-1:0] value, logic [KEY_BITS-1:0] mask,
                                      int stage, int word);
    logic [STRIDE-1:0] w = word[STRIDE-1:0];
    return ((w ^ value[stage*STRIDE+:STRIDE]) & mask[stage*STRIDE+:STRIDE]) == '0;
  endfunction

  // Profile positions in order: bound pairs by number; a narrow pair gives
  // its even row then its odd row, a wide pair its even row. The binding is
  // the one the tokens have set.
  function automatic void profile_positions(int prof, ref int list[$]);
    list.delete();
    for (int p = 0; p < PAIRS; p++) begin
      if (tb_bound[p] && tb_bprof[p] == prof) begin
        for (int s = 0; s < SLOTS; s++) list.push_back((2 * p) * SLOTS + s);
        if (!tb_bwide[p]) for (int s = 0; s < SLOTS; s++) list.push_back((2 * p + 1) * SLOTS + s);
      end
    end
  endfunction

  function automatic int sent_positions(int prof);
    int n = 0;
    for (int p = 0; p < PAIRS; p++)
    if (bind_bound[p] && bind_prof[p] == prof) n += bind_wide[p] ? SLOTS : 2 * SLOTS;
    return n;
  endfunction

  function automatic bit pair_has_rule(int pair);
    for (int s = 0; s < 2 * SLOTS; s++) if (rec[2*pair*SLOTS+s].state == SH_VALID) return 1'b1;
    return 1'b0;
  endfunction

  function automatic bit profile_has_lost(int prof);
    int list[$];
    profile_positions(prof, list);
    foreach (list[i]) if (rec[list[i]].lost || rec[list[i]+SLOTS].lost) return 1'b1;
    return 1'b0;
  endfunction

  function automatic bit profile_has_empty_pair(int prof);
    for (int p = 0; p < PAIRS; p++)
    if (bind_bound[p] && bind_prof[p] == prof && !pair_has_rule(p)) return 1'b1;
    return 1'b0;
  endfunction

  // Rules of a profile in position order must not rise in priority
  function automatic void model_order_check(int prof);
    int list[$];
    int last = -1;
    profile_positions(prof, list);
    foreach (list[i]) begin
      if (rec[list[i]].state == SH_VALID) begin
        if (last >= 0 && rec[list[i]].prio > rec[last].prio) begin
          $display("ERROR: ", "profile %0d rule order broken at position %0d", prof, list[i]);
          errors++;
        end
        last = list[i];
      end
    end
  endfunction

  // Index of a position in its profile's order, or -1
  function automatic int index_in(ref int list[$], input int pos);
    foreach (list[i]) if (list[i] == pos) return i;
    return -1;
  endfunction

  // ==========================================================================
  // Lookup answers from the model positions
  // ==========================================================================

  typedef struct {logic [KEY_BITS-1:0] half[2];} key_t;

  typedef struct {
    int rid;
    logic [ACT_W-1:0] act;
  } answer_t;

  localparam int CheckKeys = 6;

  key_t cmd_keys[int][$];
  answer_t ans_before[int][$];
  answer_t ans_after[int][$];
  int cmd_prof[int];
  int answer_checks = 0;

  function automatic bit rec_match(int pos, bit wide, key_t k);
    if (wide)
      return (((k.half[0] ^ rec[pos].value) & rec[pos].mask) == '0) &&
          (((k.half[1] ^ rec[pos+SLOTS].value) & rec[pos+SLOTS].mask) == '0);
    return ((k.half[0] ^ rec[pos].value) & rec[pos].mask) == '0;
  endfunction

  function automatic answer_t list_answer(int prof, key_t k);
    answer_t best;
    int list[$];
    best.rid = -1;
    best.act = '0;
    profile_positions(prof, list);
    foreach (list[i]) begin
      int pos = list[i];
      bit wide = tb_bwide[pos/SLOTS/2];
      if (rec[pos].state == SH_VALID && rec_match(pos, wide, k)) begin
        best.rid = rec[pos].rid;
        best.act = rec[pos].act;
        return best;
      end
    end
    return best;
  endfunction

  // Keys for a command: each hits a random rule of the profile where it can,
  // with the wildcard bits random. A narrow key of an odd row is matched by
  // its own half.
  function automatic void pick_keys(int cmd, int prof, cmd_t c);
    int list[$];
    int live[$];
    profile_positions(prof, list);
    foreach (list[i]) if (rec[list[i]].state == SH_VALID) live.push_back(list[i]);
    cmd_keys[cmd] = {};
    for (int i = 0; i < CheckKeys; i++) begin
      key_t k;
      k.half[0] = KEY_BITS'(rand_beat());
      k.half[1] = KEY_BITS'(rand_beat());
      if (i == 0 && (c.op == OP_INSERT || c.op == OP_MODIFY) && !c.actonly) begin
        logic [KEY_BITS-1:0] m0 = c.data[c.wide?2 : 1][KEY_BITS-1:0];
        k.half[0] = (c.data[0][KEY_BITS-1:0] & m0) | (k.half[0] & ~m0);
        if (c.wide) begin
          logic [KEY_BITS-1:0] m1 = c.data[3][KEY_BITS-1:0];
          k.half[1] = (c.data[1][KEY_BITS-1:0] & m1) | (k.half[1] & ~m1);
        end
      end else if (live.size() != 0 && i != CheckKeys - 1) begin
        int pos = live[$urandom_range(0, live.size()-1)];
        bit wide = tb_bwide[pos/SLOTS/2];
        k.half[0] = (rec[pos].value & rec[pos].mask) | (k.half[0] & ~rec[pos].mask);
        if (wide)
          k.half[1] = (rec[pos+SLOTS].value & rec[pos+SLOTS].mask) |
              (k.half[1] & ~rec[pos+SLOTS].mask);
      end
      if (!prof_wide(prof)) k.half[1] = '0;
      cmd_keys[cmd].push_back(k);
    end
  endfunction

  function automatic void record_answers(int cmd, bit after);
    int prof = cmd_prof[cmd];
    if (!after) ans_before[cmd] = {};
    else ans_after[cmd] = {};
    foreach (cmd_keys[cmd][i]) begin
      if (!after) ans_before[cmd].push_back(list_answer(prof, cmd_keys[cmd][i]));
      else ans_after[cmd].push_back(list_answer(prof, cmd_keys[cmd][i]));
    end
  endfunction

  // ==========================================================================
  // Expected tokens
  // ==========================================================================

  function automatic logic [TOK_W-1:0] tok_act(int pos, logic [ACT_W-1:0] act, int rid);
    logic [TOK_W-1:0] t = '0;
    t[TOK_KIND_W-1:0] = TK_ACT;
    t[TA_POS+:POS_W]  = POS_W'(pos);
    t[TA_ACT+:ACT_W]  = act;
    t[TA_RID+:RID_W]  = RID_W'(rid);
    return t;
  endfunction

  function automatic logic [TOK_W-1:0] tok_valid(bit set_en, int set_pos, bit clr_en, int clr_pos,
                                                 bit wide, bit ctr_clr, int rid);
    logic [TOK_W-1:0] t = '0;
    t[TOK_KIND_W-1:0] = TK_VALID;
    if (set_en) begin
      t[TV_SET_EN] = 1'b1;
      t[TV_SET_ROW+:ROW_W] = ROW_W'(set_pos / SLOTS);
      t[TV_SET_SLOT+:SLOT_W] = SLOT_W'(set_pos % SLOTS);
      t[TV_SET_WIDE] = wide;
    end
    if (clr_en) begin
      t[TV_CLR_EN] = 1'b1;
      t[TV_CLR_ROW+:ROW_W] = ROW_W'(clr_pos / SLOTS);
      t[TV_CLR_SLOT+:SLOT_W] = SLOT_W'(clr_pos % SLOTS);
      t[TV_CLR_WIDE] = wide;
    end
    t[TV_CTR_CLR] = ctr_clr;
    t[TV_RID+:RID_W] = RID_W'(rid);
    return t;
  endfunction

  function automatic logic [TOK_W-1:0] tok_bind(int pair, bit bound, int prof, bit wide);
    logic [TOK_W-1:0] t = '0;
    t[TOK_KIND_W-1:0] = TK_BIND;
    t[TB_PAIR+:PAIR_W] = PAIR_W'(pair);
    t[TB_BOUND] = bound;
    t[TB_PROF+:PROF_W] = PROF_W'(prof);
    t[TB_WIDE] = wide;
    return t;
  endfunction

  // Column token of a rule written at pos, with the old strides from the
  // records of the target slot. A slot whose old contents are unknown is
  // filled by one read-verified write per word instead.
  int fills = 0;

  function automatic void push_columns(int pos, bit wide, logic [KEY_BITS-1:0] value[2],
                                       logic [KEY_BITS-1:0] mask[2], int cmd);
    int row = pos / SLOTS;
    int slot = pos % SLOTS;
    int pair = row / 2;
    logic [1:0] rowen = wide ? 2'b11 : (row % 2 == 1 ? 2'b10 : 2'b01);
    bit unknown = 1'b0;
    logic [TOK_W-1:0] t;
    for (int q = 0; q < 2; q++)
    if (rowen[q] && rec[(2*pair+q)*SLOTS+slot].state == SH_UNKNOWN) unknown = 1'b1;
    if (unknown) begin
      fills++;
      for (int w = 0; w < n_words; w++) begin
        t = '0;
        t[TOK_KIND_W-1:0] = TK_COLRV;
        t[TC_PAIR+:PAIR_W] = PAIR_W'(pair);
        t[TC_ROWEN+:2] = rowen;
        t[TC_SLOT+:SLOT_W] = SLOT_W'(slot);
        t[TC_WORD+:WORD_W] = WORD_W'(w);
        for (int q = 0; q < 2; q++)
        if (rowen[q])
          for (int j = 0; j < n_stages; j++)
          t[TC_NEW0+q*STAGES+j] = stride_match(value[q], mask[q], j, w);
        expect_tok(t, cmd);
      end
      return;
    end
    t = '0;
    t[TOK_KIND_W-1:0] = TK_COL;
    t[TC_PAIR+:PAIR_W] = PAIR_W'(pair);
    t[TC_ROWEN+:2] = rowen;
    t[TC_SLOT+:SLOT_W] = SLOT_W'(slot);
    for (int q = 0; q < 2; q++) begin
      if (rowen[q]) begin
        int old_pos = (2 * pair + q) * SLOTS + slot;
        bit live = rec[old_pos].state != SH_EMPTY;
        logic [KEY_BITS-1:0] old_mask = live ? rec[old_pos].mask : '0;
        t[TC_OLIVE+q] = live;
        for (int j = 0; j < n_stages; j++) begin
          int field = TC_STR + (q * STAGES + j) * TC_STR_W;
          t[field+TC_STR_NV+:STRIDE] = (value[q] & mask[q]) >> (j * STRIDE);
          t[field+TC_STR_NM+:STRIDE] = mask[q] >> (j * STRIDE);
          t[field+TC_STR_OV+:STRIDE] = (rec[old_pos].value & old_mask) >> (j * STRIDE);
          t[field+TC_STR_OM+:STRIDE] = old_mask >> (j * STRIDE);
        end
      end
    end
    expect_tok(t, cmd);
  endfunction

  // Rewrite of a lost record: the old slot's words cleared by read-verified
  // column writes, then the records of the rule's rows written empty. The
  // command's completion does not wait for these tokens, so they carry a tag
  // above every command number.
  localparam int EraseTag = 1 << 30;

  // Moves made while no program is awaited are restoration moves of no command
  localparam int RestoreTag = 1 << 29;

  function automatic void push_erase(int pos, bit wide, int cmd);
    int row = pos / SLOTS;
    int slot = pos % SLOTS;
    int pair = row / 2;
    logic [1:0] rowen = wide ? 2'b11 : (row % 2 == 1 ? 2'b10 : 2'b01);
    if (cmds[cmd].c.op == OP_DELETE) erase_delete++;
    else erase_modify++;
    for (int w = 0; w < n_words; w++) begin
      logic [TOK_W-1:0] t;
      t = '0;
      t[TOK_KIND_W-1:0] = TK_COLRV;
      t[TC_PAIR+:PAIR_W] = PAIR_W'(pair);
      t[TC_ROWEN+:2] = rowen;
      t[TC_SLOT+:SLOT_W] = SLOT_W'(slot);
      t[TC_WORD+:WORD_W] = WORD_W'(w);
      expect_tok(t, EraseTag + cmd);
    end
    for (int q = 0; q < 2; q++) begin
      if (rowen[q]) begin
        int p = (2 * pair + q) * SLOTS + slot;
        if (rec[p].lost) erase_rows.push_back(2 * pair + q);
        rec[p].state = SH_EMPTY;
        rec[p].lost  = 1'b0;
        rec[p].value = '0;
        rec[p].mask  = '0;
      end
    end
  endfunction

  function automatic bit record_lost(int pos);
    return rec[pos].lost || (tb_bwide[pos/SLOTS/2] && rec[pos+SLOTS].lost);
  endfunction

  // Position next to pos in its profile's order toward higher (up) or lower
  // positions, passing over pairs that hold no valid rule; -1 at the end
  function automatic int step_pos(int prof, int pos, bit up);
    int list[$];
    int live[$];
    bit pair_live[PAIRS];
    foreach (pair_live[p]) pair_live[p] = pair_has_rule(p);
    profile_positions(prof, list);
    foreach (list[i]) if (pair_live[list[i]/SLOTS/2] || list[i] == pos) live.push_back(list[i]);
    foreach (live[i]) begin
      if (live[i] == pos) begin
        if (up) return (i + 1 < live.size()) ? live[i+1] : -1;
        return (i > 0) ? live[i-1] : -1;
      end
    end
    return -1;
  endfunction

  // A move of rule rid into dst, from the engine's own choice: dst must be a
  // free, undamaged position next to the rule in its profile's order, in a
  // pair that holds a valid rule. Its tokens are then expected in full.
  function automatic bit model_move(int rid, int dst, int cmd);
    logic [KEY_BITS-1:0] value[2];
    logic [KEY_BITS-1:0] mask[2];
    int src = rid_pos[rid];
    int prof = rid_prof[rid];
    bit wide = tb_bwide[src/SLOTS/2];
    int dst_row = dst / SLOTS;
    if (rec[src].state != SH_VALID || rec[src].rid != rid) begin
      $display("ERROR: ", "move of rule %0d, which the model does not hold at %0d", rid, src);
      errors++;
      return 1'b0;
    end
    if (rec[dst].state == SH_VALID || (wide && rec[dst+SLOTS].state == SH_VALID) ||
        rec[dst].lost || (wide && rec[dst+SLOTS].lost) || rec[src].lost ||
        (wide && rec[src+SLOTS].lost)) begin
      $display("ERROR: ", "move of rule %0d from %0d to %0d uses a valid or lost record", rid, src,
               dst);
      errors++;
    end
    if (step_pos(prof, src, 1'b0) != dst && step_pos(prof, src, 1'b1) != dst) begin
      $display("ERROR: ", "move of rule %0d from %0d to %0d is not to a neighbour", rid, src, dst);
      errors++;
    end
    if (!pair_has_rule(dst_row / 2)) begin
      $display("ERROR: ", "move of rule %0d into pair %0d, which holds no rule", rid, dst_row / 2);
      errors++;
    end
    value[0] = '0;
    value[1] = '0;
    mask[0]  = '0;
    mask[1]  = '0;
    if (wide) begin
      value[0] = rec[src].value;
      mask[0]  = rec[src].mask;
      value[1] = rec[src+SLOTS].value;
      mask[1]  = rec[src+SLOTS].mask;
    end else begin
      value[dst_row%2] = rec[src].value;
      mask[dst_row%2]  = rec[src].mask;
    end
    expect_tok(tok_act(dst, rec[src].act, rid), cmd);
    push_columns(dst, wide, value, mask, cmd);
    expect_tok(tok_valid(1'b1, dst, 1'b1, src, wide, 1'b0, rid), cmd, 1'b1);
    for (int q = 0; q < (wide ? 2 : 1); q++) begin
      rec[dst+q*SLOTS] = rec[src+q*SLOTS];
      rec[dst+q*SLOTS].state = SH_VALID;
      rec[src+q*SLOTS].state = SH_STALE;
    end
    rid_pos[rid] = dst;
    rid_hist[rid].push_back(dst);
    moves_total++;
    if (src / SLOTS != dst / SLOTS) moves_cross_row++;
    if (src / SLOTS / 2 != dst / SLOTS / 2) moves_cross_pair++;
    model_order_check(prof);
    return 1'b1;
  endfunction

  // New copy of an INSERT or full MODIFY at the position the engine chose:
  // free and undamaged, inside the gap of its priority. The predecessor is
  // the last valid rule before it, the old copy left out.
  function automatic void model_place(int cmd, int tgt);
    cmd_rec_t r = cmds[cmd];
    cmd_t c = r.c;
    int list[$];
    int idx;
    int row = tgt / SLOTS;
    logic [KEY_BITS-1:0] value[2];
    logic [KEY_BITS-1:0] mask[2];
    int old_pos = (c.op == OP_MODIFY) ? rid_pos[c.rid] : -1;
    profile_positions(c.prof, list);
    idx = index_in(list, tgt);
    if (idx < 0 || rec[tgt].state == SH_VALID || (c.wide && rec[tgt+SLOTS].state == SH_VALID)) begin
      $display("ERROR: ", "command %0d places rule %0d at %0d, not a free position of profile %0d",
               cmd, c.rid, tgt, c.prof);
      errors++;
    end
    r.pred = -1;
    foreach (list[i]) begin
      int p = list[i];
      if (rec[p].state == SH_VALID && p != old_pos) begin
        if (i < idx) begin
          r.pred = rec[p].rid;
          if (rec[p].prio < c.prio) begin
            $display("ERROR: ", "command %0d places priority %0d after rule %0d of priority %0d",
                     cmd, c.prio, rec[p].rid, rec[p].prio);
            errors++;
          end
        end else if (rec[p].prio > c.prio) begin
          $display("ERROR: ", "command %0d places priority %0d before rule %0d of priority %0d",
                   cmd, c.prio, rec[p].rid, rec[p].prio);
          errors++;
        end
      end
    end
    if (r.want_pos != -2 && tgt != r.want_pos) begin
      $display("ERROR: ", "command %0d placed rule %0d at %0d, directed test wants %0d", cmd,
               c.rid, tgt, r.want_pos);
      errors++;
    end

    value[0] = '0;
    value[1] = '0;
    mask[0]  = '0;
    mask[1]  = '0;
    if (c.wide) begin
      value[0] = c.data[0][KEY_BITS-1:0];
      value[1] = c.data[1][KEY_BITS-1:0];
      mask[0]  = c.data[2][KEY_BITS-1:0];
      mask[1]  = c.data[3][KEY_BITS-1:0];
    end else begin
      value[row%2] = c.data[0][KEY_BITS-1:0];
      mask[row%2]  = c.data[1][KEY_BITS-1:0];
    end
    expect_tok(tok_act(tgt, c.act, c.rid), cmd);
    push_columns(tgt, c.wide, value, mask, cmd);
    if (c.op == OP_INSERT) expect_tok(tok_valid(1'b1, tgt, 1'b0, 0, c.wide, 1'b1, c.rid), cmd);
    else expect_tok(tok_valid(1'b1, tgt, 1'b1, old_pos, c.wide, 1'b0, c.rid), cmd);

    if (c.op == OP_MODIFY) begin
      bit old_lost = record_lost(old_pos);
      rec[old_pos].state = SH_STALE;
      if (c.wide) rec[old_pos+SLOTS].state = SH_STALE;
      if (old_lost) push_erase(old_pos, c.wide, cmd);
    end
    for (int q = 0; q < 2; q++) begin
      int p = (2 * (row / 2) + q) * SLOTS + tgt % SLOTS;
      if (c.wide || (row % 2 == q)) begin
        rec[p].state = SH_VALID;
        rec[p].value = value[q];
        rec[p].mask  = mask[q];
        rec[p].prio  = c.prio;
        rec[p].rid   = c.rid;
        rec[p].act   = c.act;
      end
    end
    rid_pos[c.rid] = tgt;
    rid_hist[c.rid].push_back(tgt);
    r.pos = tgt;
    r.done = 1'b1;
    cmds[cmd] = r;
    if (r.moves > moves_max) moves_max = r.moves;
    model_order_check(c.prof);
  endfunction

  // Program of the command at the head when its first token arrives
  function automatic void model_program(int cmd, logic [TOK_W-1:0] t);
    cmd_rec_t r = cmds[cmd];
    cmd_t c = r.c;
    int pos = rid_pos[c.rid];
    case (r.prog)
      PrgDelete: begin
        bit wide = tb_bwide[pos/SLOTS/2];
        bit lost = record_lost(pos);
        expect_tok(tok_valid(1'b0, 0, 1'b1, pos, wide, 1'b0, c.rid), cmd);
        rec[pos].state = SH_STALE;
        if (wide) rec[pos+SLOTS].state = SH_STALE;
        if (lost) push_erase(pos, wide, cmd);
        r.pos = pos;
      end
      PrgAction: begin
        expect_tok(tok_act(pos, c.act, c.rid), cmd);
        rec[pos].act = c.act;
        if (tb_bwide[pos/SLOTS/2]) rec[pos+SLOTS].act = c.act;
        r.pos = pos;
      end
      PrgBind: begin
        bit bound = !c.unbind;
        expect_tok(tok_bind(c.pair, bound, bound ? c.prof : 0, bound && prof_wide(c.prof)), cmd);
        if (pair_has_rule(c.pair)) begin
          $display("ERROR: ", "command %0d binds pair %0d, which holds a rule", cmd, c.pair);
          errors++;
        end
      end
      default: ;
    endcase
    r.done = 1'b1;
    cmds[cmd] = r;
  endfunction

  // Read-back contents of every version of a rule, and the command state
  // when each command was sent
  typedef struct {logic [CMD_DATA_W-1:0] beat[5];} read_t;

  read_t rid_ver[RULE_IDS][$];
  int cmd_ver_from[int];
  int cmd_hist_from[int];

  function automatic read_t read_of(int pos);
    read_t v;
    bit wide = tb_bwide[pos/SLOTS/2];
    foreach (v.beat[i]) v.beat[i] = '0;
    v.beat[0][CPL_PRIO_LSB+:16] = 16'(rec[pos].prio);
    v.beat[0][CPL_PROF_LSB+:4] = 4'(tb_bprof[pos/SLOTS/2]);
    v.beat[0][CPL_WIDE] = wide;
    v.beat[0][CPL_ACT_LSB+:64] = rec[pos].act;
    if (wide) begin
      v.beat[1] = CMD_DATA_W'(rec[pos].value & rec[pos].mask);
      v.beat[2] = CMD_DATA_W'(rec[pos+SLOTS].value & rec[pos+SLOTS].mask);
      v.beat[3] = CMD_DATA_W'(rec[pos].mask);
      v.beat[4] = CMD_DATA_W'(rec[pos+SLOTS].mask);
    end else begin
      v.beat[1] = CMD_DATA_W'(rec[pos].value & rec[pos].mask);
      v.beat[2] = CMD_DATA_W'(rec[pos].mask);
    end
    return v;
  endfunction

  function automatic void add_version(int rid);
    rid_ver[rid].push_back(read_of(rid_pos[rid]));
  endfunction

  // Status of a command from the commands sent before it. An INSERT or full
  // MODIFY into a profile with a lost record or a bound pair without rules
  // may also be refused, and a BIND of a pair that holds rules may find it
  // emptied by restoration, so those are settled at their completion.
  function automatic int model_cmd(cmd_t c, int cmd, int want_pos);
    cmd_rec_t r;
    int status = ST_OK;
    int expected_beats;
    bit is_rule = (c.op == OP_INSERT) || (c.op == OP_MODIFY && !c.actonly);
    int prof = c.prof;
    r.c = c;
    r.either = 1'b0;
    r.prog = PrgNone;
    r.old_pos = -1;
    r.hist_from = 0;
    r.started = 1'b0;
    r.done = 1'b0;
    r.pos = -1;
    r.moves = 0;
    r.pred = -1;
    r.want_pos = want_pos;
    r.pair_busy = 1'b0;
    if (c.op != OP_INSERT && c.op != OP_BIND && c.op != OP_FENCE && c.rid < RULE_IDS &&
        rid_used[c.rid])
      prof = rid_prof[c.rid];
    if (prof < 0 || prof >= PROFILES) prof = 0;
    r.prof = prof;
    cmd_prof[cmd] = prof;
    pick_keys(cmd, prof, c);

    expected_beats = is_rule ? (c.wide ? 5 : 3) : 1;
    if (c.op < 1 || c.op > 6 || c.beats != expected_beats ||
        (c.op <= OP_READ && c.rid >= RULE_IDS) || (c.op == OP_BIND && c.pair >= PAIRS))
      status = ST_MALFORMED;
    else if (c.op == OP_BIND) begin
      r.pair_busy = pair_has_rule(c.pair);
      r.either = r.pair_busy;
      if (r.pair_busy) status = ST_PAIR_NOT_EMPTY;
      else begin
        bind_bound[c.pair] = !c.unbind;
        bind_prof[c.pair]  = c.unbind ? 0 : c.prof;
        bind_wide[c.pair]  = !c.unbind && prof_wide(c.prof);
      end
      r.prog = PrgBind;
    end else if (c.op == OP_INSERT) begin
      if (rid_used[c.rid]) status = ST_RID_IN_USE;
      else if (c.wide != prof_wide(c.prof)) status = ST_WRONG_WIDTH;
      else if (prof_rules[c.prof] >= sent_positions(c.prof)) status = ST_TABLE_FULL;
      else begin
        r.prog = PrgPlace;
        r.either = profile_has_lost(c.prof) || profile_has_empty_pair(c.prof);
        rid_used[c.rid] = 1'b1;
        rid_prof[c.rid] = c.prof;
        prof_rules[c.prof]++;
      end
    end else if (c.op != OP_FENCE) begin
      int pos = rid_pos[c.rid];
      bit lost = rec[pos].lost || (tb_bwide[pos/SLOTS/2] && rec[pos+SLOTS].lost);
      if (!rid_used[c.rid]) status = ST_RID_UNKNOWN;
      else if (c.op == OP_MODIFY && c.prof != rid_prof[c.rid]) status = ST_MALFORMED;
      else if ((c.op == OP_READ || (c.op == OP_MODIFY && c.actonly)) && lost)
        status = ST_LOST_RECORD;
      else if (is_rule && c.wide != prof_wide(c.prof)) status = ST_WRONG_WIDTH;
      else if (is_rule && prof_rules[c.prof] >= sent_positions(c.prof)) status = ST_TABLE_FULL;
      else if (is_rule) begin
        r.prog   = PrgPlace;
        r.either = profile_has_lost(c.prof) || profile_has_empty_pair(c.prof);
      end else if (c.op == OP_DELETE) begin
        r.prog = PrgDelete;
        rid_used[c.rid] = 1'b0;
        prof_rules[prof]--;
      end else if (c.op == OP_MODIFY) begin
        r.prog = PrgAction;
      end
    end
    if (status != ST_OK && !(c.op == OP_BIND && r.either)) r.prog = PrgNone;
    r.status = status;
    cmds[cmd] = r;
    cmd_ver_from[cmd] = (c.rid < RULE_IDS && rid_ver[c.rid].size() != 0) ?
        rid_ver[c.rid].size() - 1 : 0;
    cmd_hist_from[cmd] = (c.rid < RULE_IDS && rid_hist[c.rid].size() != 0) ?
        rid_hist[c.rid].size() - 1 : 0;
    if (r.prog != PrgNone) pend.push_back(cmd);
    exp_cpl_cmd.push_back(cmd);
    return status;
  endfunction

  // Programs start when their first token arrives, from the model state of
  // that moment: the head command's own program or a move of a valid rule
  function automatic void model_token(logic [TOK_W-1:0] t);
    int head = (pend.size() != 0) ? pend[0] : -1;
    int tag = (head >= 0) ? head : RestoreTag;
    cmd_rec_t r;
    if (head >= 0) r = cmds[head];
    case (t[TOK_KIND_W-1:0])
      TK_ACT: begin
        int rid = int'(t[TA_RID+:RID_W]);
        int pos = int'(t[TA_POS+:POS_W]);
        logic [ACT_W-1:0] act = t[TA_ACT+:ACT_W];
        bit held = (rec[rid_pos[rid]].state == SH_VALID) && (rec[rid_pos[rid]].rid == rid);
        if (head >= 0 && r.prog == PrgPlace && rid == r.c.rid &&
            (r.c.op == OP_INSERT || (act == r.c.act && pos != rid_pos[rid]))) begin
          record_answers(head, 1'b0);
          model_place(head, pos);
          record_answers(head, 1'b1);
          add_version(rid);
          void'(pend.pop_front());
        end else if (head >= 0 && r.prog == PrgAction && rid == r.c.rid && pos == rid_pos[rid])
        begin
          record_answers(head, 1'b0);
          model_program(head, t);
          record_answers(head, 1'b1);
          add_version(rid);
          void'(pend.pop_front());
        end else if (held && pos != rid_pos[rid]) begin
          void'(model_move(rid, pos, tag));
        end
      end

      TK_VALID: begin
        if (head >= 0 && r.prog == PrgDelete && !t[TV_SET_EN]) begin
          record_answers(head, 1'b0);
          model_program(head, t);
          record_answers(head, 1'b1);
          void'(pend.pop_front());
        end
      end

      TK_BIND: begin
        int pair = int'(t[TB_PAIR+:PAIR_W]);
        if (head >= 0 && r.prog == PrgBind && pair == r.c.pair && !bind_lost_seen[pair]) begin
          record_answers(head, 1'b0);
          model_program(head, t);
          record_answers(head, 1'b1);
          void'(pend.pop_front());
        end else if (bind_lost_seen[pair]) begin
          expect_tok(tok_bind(pair, bind_bound[pair], bind_prof[pair], bind_wide[pair]), tag);
          bind_resent[pair] = 1'b1;
        end
      end

      default: ;
    endcase
  endfunction

  // ==========================================================================
  // Command driver
  // ==========================================================================

  int cmd_gap_max = 2;

  function automatic logic [CMD_DATA_W-1:0] cmd_header(cmd_t c);
    logic [CMD_DATA_W-1:0] h = '0;
    h[CMD_OP_LSB+:8] = c.op[7:0];
    h[CMD_TAG_LSB+:16] = c.tag[15:0];
    h[CMD_RID_LSB+:12] = c.rid[11:0];
    h[CMD_PROF_LSB+:4] = c.prof[3:0];
    h[CMD_WIDE] = c.wide;
    h[CMD_ACTONLY] = c.actonly;
    h[CMD_UNBIND] = c.unbind;
    h[CMD_PAIR_LSB+:4] = c.pair[3:0];
    h[CMD_PRIO_LSB+:16] = c.prio[15:0];
    h[CMD_ACT_LSB+:64] = c.act;
    return h;
  endfunction

  // Beats change on the falling edge, and ready is read there too, where it is
  // stable until the rising edge that completes the handshake
  task automatic send_cmd(cmd_t c, int cmd);
    int waited;
    for (int b = 0; b < c.beats; b++) begin
      bit accepted = 1'b0;
      int gap = $urandom_range(0, cmd_gap_max);
      repeat (gap) @(negedge clk);
      s_cmd_tvalid = 1'b1;
      s_cmd_tdata = (b == 0) ? cmd_header(c) : CMD_DATA_W'(c.data[(b-1)%4]);
      s_cmd_tlast = (b == c.beats - 1);
      waited = 0;
      while (!accepted) begin
        accepted = s_cmd_tready;
        @(negedge clk);
        wait_check(++waited, $sformatf("s_cmd_tready for beat %0d of command %0d", b, cmd));
      end
      if (b == 0) cmd_first_hs[cmd] = cycle - 1;
      s_cmd_tvalid = 1'b0;
      s_cmd_tlast  = 1'b0;
    end
  endtask

  // One driver process models and sends every command, so the model and the
  // bus functional code have a single call site each. A command whose status
  // is settled at its completion is waited for before the next is modelled,
  // and a BIND waits for every earlier command and then for itself.
  cmd_t cmd_q[$];
  int want_status_q[$];
  int want_pos_q[$];
  int cmds_queued = 0;
  int cmds_modelled = 0;
  int cpl_count = 0;
  int last_status;
  int last_cmd;
  bit driver_sending = 1'b0;
  int outcome[7][9];

  // ==========================================================================
  // Bounded waits
  // ==========================================================================

  // A wait that passes this limit stops the test, naming what it waited for
  localparam int WaitLimit = 100_000;
  bit test_done = 1'b0;

  function automatic void show_traffic();
    $display("  cycle %0d: %0d commands modelled of %0d queued, %0d completed", cycle,
             cmds_modelled, cmds_queued, cpl_count);
    if (exp_cpl_cmd.size() != 0) begin
      int cmd = exp_cpl_cmd[0];
      $display("  oldest open command %0d: op %0d rid %0d status %0d, program %0d %s%s", cmd,
               cmds[cmd].c.op, cmds[cmd].c.rid, cmds[cmd].status, cmds[cmd].prog,
               cmds[cmd].done ? "sent" : "not sent", cmds[cmd].either ? ", either status" : "");
    end
    if (pend.size() != 0) $display("  program awaited from command %0d", pend[0]);
    if (exp_tok.size() != 0)
      $display(
          "  %0d tokens awaited, next %h (tag %0d)", exp_tok.size(), exp_tok[0], exp_tok_cmd[0]
      );
    if (erase_rows.size() != 0) $display("  lost rows awaiting their report: %p", erase_rows);
    $display("  cmd valid %b ready %b, cpl valid %b, tok valid %b, busy %b, lock req %b ack %b",
             s_cmd_tvalid, s_cmd_tready, m_cpl_tvalid, ue_tok_valid, ue_busy, sr_lock_req,
             ue_lock_ack);
  endfunction

  function automatic void wait_check(int waited, string what);
    if (waited < WaitLimit) return;
    $display("ERROR: waited %0d cycles for %s", waited, what);
    show_traffic();
    $display("TEST FAILED");
    test_done = 1'b1;
    $finish;
  endfunction

  initial begin
    forever begin
      cmd_t c;
      int   cmd;
      int   want_status;
      int   want_pos;
      int   status;
      int   waited;

      // No limit here, as every sequence bounds its own wait for the driver
      while (cmd_q.size() == 0) @(negedge clk);
      c = cmd_q.pop_front();
      want_status = want_status_q.pop_front();
      want_pos = want_pos_q.pop_front();
      waited = 0;
      if (c.op == OP_BIND) begin
        while (exp_cpl_cmd.size() != 0 || pend.size() != 0) begin
          @(negedge clk);
          wait_check(++waited, "every earlier command to complete before a BIND");
        end
      end
      cmd = cmd_count;
      cmd_count++;
      cmd_rid[cmd] = c.rid;
      c.tag = $urandom_range(0, 65535);
      status = model_cmd(c, cmd, want_pos);
      if (want_status >= 0 && status != want_status && !cmds[cmd].either) begin
        $display("ERROR: ", "model gives status %0d for op %0d rid %0d, directed test wants %0d",
                 status, c.op, c.rid, want_status);
        errors++;
      end
      cmds[cmd].want_pos = want_pos;
      last_cmd = cmd;
      cmds_modelled++;
      driver_sending = 1'b1;
      send_cmd(c, cmd);
      driver_sending = 1'b0;
      if (cmds[cmd].either || c.op == OP_BIND) wait_cpl(cmd);
    end
  end

  // Queues a command and returns once the model has taken it
  task automatic issue(cmd_t c, int want_status = -1, int want_pos = -2);
    int ticket;
    int waited = 0;
    cmd_q.push_back(c);
    want_status_q.push_back(want_status);
    want_pos_q.push_back(want_pos);
    cmds_queued++;
    ticket = cmds_queued;
    while (cmds_modelled < ticket) begin
      @(negedge clk);
      wait_check(++waited, $sformatf("the driver to take queued command %0d", ticket));
    end
  endtask

  function automatic cmd_t new_cmd(int op);
    cmd_t c;
    c.op = op;
    c.tag = 0;
    c.rid = 0;
    c.prof = 0;
    c.wide = 1'b0;
    c.actonly = 1'b0;
    c.unbind = 1'b0;
    c.pair = 0;
    c.prio = 0;
    c.act = '0;
    for (int i = 0; i < 4; i++) c.data[i] = '0;
    c.beats = 1;
    return c;
  endfunction

  function automatic logic [BeatW-1:0] rand_beat();
    logic [BeatW-1:0] v;
    for (int i = 0; i < BeatW / 32; i++) v[i*32+:32] = $urandom;
    return v;
  endfunction

  // Random key: mask bits mostly set in the low nibbles, so rules overlap
  function automatic cmd_t rule_cmd(int op, int rid, int prof, int prio);
    cmd_t c = new_cmd(op);
    c.rid  = rid;
    c.prof = prof;
    c.wide = prof_wide(prof);
    c.prio = prio & 16'hFFFF;
    c.act  = {$urandom, $urandom};
    if (c.wide) begin
      c.data[0] = rand_beat();
      c.data[1] = rand_beat();
      c.data[2] = rand_beat() & rand_beat();
      c.data[3] = rand_beat() & rand_beat();
      c.beats   = 5;
    end else begin
      c.data[0] = rand_beat();
      c.data[1] = rand_beat() & rand_beat();
      c.beats   = 3;
    end
    return c;
  endfunction

  task automatic expect_status(cmd_t c, int want_status, int want_pos = -2);
    issue(c, want_status, want_pos);
  endtask

  // Every command completed and every program seen, then restoration left to
  // settle while no command runs
  task automatic wait_idle();
    int waited = 0;
    while (cmds_modelled != cmds_queued || driver_sending) begin
      @(negedge clk);
      wait_check(++waited, "the driver to send every queued command");
    end
    waited = 0;
    while (exp_cpl_cmd.size() != 0 || exp_tok.size() != 0 || pend.size() != 0 || ue_busy) begin
      @(posedge clk);
      wait_check(++waited, "every completion and token, with ue_busy low");
    end
    repeat (4) @(posedge clk);

    // A restoration move can start once the commands are done
    waited = 0;
    while (exp_tok.size() != 0) begin
      @(posedge clk);
      wait_check(++waited, "the tokens of a restoration move");
    end
  endtask

  // A reset drops the completions still owed, so the wait ends when the
  // command is no longer owed one rather than on a count of completions
  task automatic wait_cpl(int cmd);
    int waited = 0;
    while (exp_cpl_cmd.size() != 0 && exp_cpl_cmd[0] <= cmd) begin
      @(negedge clk);
      wait_check(++waited, $sformatf("the completion of command %0d", cmd));
    end
  endtask

  // ==========================================================================
  // Token sink and checks
  // ==========================================================================

  function automatic void array_reset();
    foreach (arr[r, j, w, s]) arr[r][j][w][s] = 1'b0;
    foreach (tb_valid[p]) begin
      tb_valid[p] = 1'b0;
      tb_rid[p]   = 0;
      tb_act[p]   = '0;
    end
    foreach (tb_bound[p]) begin
      tb_bound[p] = 1'b0;
      tb_bprof[p] = 0;
      tb_bwide[p] = 1'b0;
      bind_lost_seen[p] = 1'b0;
      bind_resent[p] = 1'b0;
    end
  endfunction

  // Lookup answer from the tables the tokens have built: the first valid
  // matching position of the profile, pairs by number, even row first
  function automatic bit array_match(int row, int slot, logic [KEY_BITS-1:0] key);
    for (int j = 0; j < n_stages; j++) if (!arr[row][j][key[j*STRIDE+:STRIDE]][slot]) return 1'b0;
    return 1'b1;
  endfunction

  function automatic answer_t array_answer(int prof, key_t k);
    answer_t a;
    a.rid = -1;
    a.act = '0;
    for (int p = 0; p < PAIRS; p++) begin
      if (tb_bound[p] && tb_bprof[p] == prof) begin
        for (int q = 0; q < (tb_bwide[p] ? 1 : 2); q++) begin
          for (int s = 0; s < SLOTS; s++) begin
            int pos = (2 * p + q) * SLOTS + s;
            if (tb_valid[pos] && array_match(
                    2 * p + q, s, k.half[0]
                ) && (!tb_bwide[p] || array_match(
                    2 * p + 1, s, k.half[1]
                ))) begin
              a.rid = tb_rid[pos];
              a.act = tb_act[pos];
              return a;
            end
          end
        end
      end
    end
    return a;
  endfunction

  // Every key answers as before the command, or every key as after it; the
  // last token of a command must leave the table as after it
  function automatic void check_answers(int cmd, bit last);
    bit as_before = 1'b1;
    bit as_after = 1'b1;
    if (!ans_after.exists(cmd)) return;
    answer_checks++;
    foreach (cmd_keys[cmd][i]) begin
      answer_t a = array_answer(cmd_prof[cmd], cmd_keys[cmd][i]);
      if (a.rid != ans_before[cmd][i].rid || a.act !== ans_before[cmd][i].act) as_before = 1'b0;
      if (a.rid != ans_after[cmd][i].rid || a.act !== ans_after[cmd][i].act) as_after = 1'b0;
    end
    if (!as_after && (last || !as_before)) begin
      $display("ERROR: ", "command %0d (rid %0d) lookups see neither the old nor the new table",
               cmd, cmd_rid[cmd]);
      errors++;
    end
  endfunction

  function automatic void apply_late(logic [TOK_W-1:0] t);
    int row;
    int slot;
    if (t[TOK_KIND_W-1:0] == TK_VALID) begin
      if (t[TV_CLR_EN]) begin
        row = int'(t[TV_CLR_ROW+:ROW_W]);
        slot = int'(t[TV_CLR_SLOT+:SLOT_W]);
        tb_valid[row*SLOTS+slot] = 1'b0;
        if (t[TV_CLR_WIDE]) tb_valid[(row+1)*SLOTS+slot] = 1'b0;
      end
      if (t[TV_SET_EN]) begin
        row = int'(t[TV_SET_ROW+:ROW_W]);
        slot = int'(t[TV_SET_SLOT+:SLOT_W]);
        tb_valid[row*SLOTS+slot] = 1'b1;
        if (t[TV_SET_WIDE]) tb_valid[(row+1)*SLOTS+slot] = 1'b1;
      end
    end else if (t[TOK_KIND_W-1:0] == TK_ACT) begin
      tb_act[int'(t[TA_POS+:POS_W])] = t[TA_ACT+:ACT_W];
      tb_rid[int'(t[TA_POS+:POS_W])] = int'(t[TA_RID+:RID_W]);
    end else if (t[TOK_KIND_W-1:0] == TK_BIND) begin
      tb_bound[int'(t[TB_PAIR+:PAIR_W])] = t[TB_BOUND];
      tb_bprof[int'(t[TB_PAIR+:PAIR_W])] = int'(t[TB_PROF+:PROF_W]);
      tb_bwide[int'(t[TB_PAIR+:PAIR_W])] = t[TB_WIDE];
    end
  endfunction

  // A move's swap token settles whose move it was: a restoration move has
  // asserted ue_cpl_restore in an earlier cycle, a chain move of the head
  // command has not
  // Cycles from one chain move's swap to the next one's, for the move time
  longint swap_prev = 0;
  int swap_prev_cmd = -1;
  longint move_gap_max = 0;

  // Cycles between restoration moves with no command between them
  longint restore_prev = 0;
  int restore_gaps[int];

  function automatic void classify_move(int tag);
    if (restore_pulses > restore_used) begin
      if (pend.size() == 0 && exp_cpl_cmd.size() == 0 && restore_prev != 0)
        restore_gaps[int'(cycle-restore_prev)]++;
      restore_prev = cycle;
      restore_used++;
      moves_restore++;
    end else if (pend.size() != 0 && pend[0] == tag && cmds[tag].prog == PrgPlace) begin
      if (swap_prev_cmd == tag && cycle - swap_prev > move_gap_max)
        move_gap_max = cycle - swap_prev;
      swap_prev = cycle;
      swap_prev_cmd = tag;
      cmds[tag].moves++;
      moves_chain++;
    end else begin
      $display("ERROR: ", "move outside a placement without a restoration event");
      errors++;
    end
  endfunction

  // Each rewritten lost row is reported once, after its clearing tokens
  always @(posedge clk) begin
    if (rst_n && ue_lost_fixed_valid) begin
      lost_fixed_seen++;
      if (erase_rows.size() == 0) begin
        $display("ERROR: ", "lost record rewrite of row %0d reported unasked", ue_lost_fixed_row);
        errors++;
      end else begin
        int row;
        row = erase_rows.pop_front();
        if (int'(ue_lost_fixed_row) != row || exp_tok.size() != 0) begin
          $display("ERROR: ",
                   "lost record rewrite reported for row %0d, want row %0d after %0d tokens",
                   ue_lost_fixed_row, row, exp_tok.size());
          errors++;
        end
      end
    end
  end

  always @(posedge clk) ue_tok_ready <= ($urandom_range(0, 99) < tok_ready_pct);

  always @(posedge clk) begin
    if (rst_n && ue_tok_valid && ue_tok_ready) begin
      if (exp_tok.size() == 0) begin
        model_token(ue_tok_data);
        tok_left = exp_tok.size();
      end else if (tok_gap_check && cycle != tok_prev_hs + 1) begin
        $display("ERROR: ", "program tokens not on consecutive cycles (%0d, %0d)", tok_prev_hs,
                 cycle);
        errors++;
      end
      if (exp_tok.size() == 0) begin
        $display("ERROR: ", "unexpected token %h", ue_tok_data);
        errors++;
      end else begin
        logic [TOK_W-1:0] want;
        int cmd;
        bit swap;
        want = exp_tok.pop_front();
        cmd  = exp_tok_cmd.pop_front();
        swap = exp_tok_move.pop_front();
        if (ue_tok_data !== want) begin
          $display("ERROR: ", "command %0d (rid %0d) token\n  got  %h\n  want %h", cmd,
                   cmd_rid.exists(cmd) ? cmd_rid[cmd] : -1, ue_tok_data, want);
          errors++;
        end
        tok_prev_hs = cycle;
        tok_last_hs[cmd] = cycle;
        if (swap) classify_move(cmd);

        // Answers at every token that can change one
        apply_late(ue_tok_data);
        if (ue_tok_data[TOK_KIND_W-1:0] == TK_VALID || ue_tok_data[TOK_KIND_W-1:0] == TK_ACT)
          check_answers(cmd, exp_tok.size() == 0);
      end

      // A read-verified write takes its flip from the array, so only its
      // new bits are kept
      if (ue_tok_data[TOK_KIND_W-1:0] == TK_COLRV) begin
        for (int q = 0; q < 2; q++) begin
          if (ue_tok_data[TC_ROWEN+q]) begin
            for (int j = 0; j < n_stages; j++)
            arr[2*int'(ue_tok_data[TC_PAIR+:PAIR_W])+q][j][int'(ue_tok_data[TC_WORD+:WORD_W])]
                [int'(ue_tok_data[TC_SLOT+:SLOT_W])] = ue_tok_data[TC_NEW0+q*STAGES+j];
          end
        end
      end

      // The old strides must give the bits the tokens have built, or the
      // stage would flip the check bits of words it does not change
      if (ue_tok_data[TOK_KIND_W-1:0] == TK_COL) begin
        int pair;
        int slot;
        pair = int'(ue_tok_data[TC_PAIR+:PAIR_W]);
        slot = int'(ue_tok_data[TC_SLOT+:SLOT_W]);
        for (int q = 0; q < 2; q++) begin
          if (ue_tok_data[TC_ROWEN+q]) begin
            for (int j = 0; j < n_stages; j++) begin
              int field;
              logic [STRIDE-1:0] new_value;
              logic [STRIDE-1:0] new_mask;
              logic [STRIDE-1:0] old_value;
              logic [STRIDE-1:0] old_mask;
              field = TC_STR + (q * STAGES + j) * TC_STR_W;
              new_value = ue_tok_data[field+TC_STR_NV+:STRIDE];
              new_mask = ue_tok_data[field+TC_STR_NM+:STRIDE];
              old_value = ue_tok_data[field+TC_STR_OV+:STRIDE];
              old_mask = ue_tok_data[field+TC_STR_OM+:STRIDE];
              for (int w = 0; w < n_words; w++) begin
                logic [STRIDE-1:0] word;
                bit old_bit;
                word = w[STRIDE-1:0];
                old_bit = ue_tok_data[TC_OLIVE+q] && ((word ^ old_value) & old_mask) == '0;
                if (old_bit != arr[2*pair+q][j][w][slot]) begin
                  $display("ERROR: ", "old stride wrong: row %0d stage %0d word %0d slot %0d",
                           2 * pair + q, j, w, slot);
                  errors++;
                end
                arr[2*pair+q][j][w][slot] = ((word ^ new_value) & new_mask) == '0;
              end
            end
          end
        end
      end
    end

    // Counted after the token, so a swap never takes a pulse of its own cycle
    if (rst_n && ue_cpl_restore) restore_pulses++;
  end

  // ==========================================================================
  // Completion sink and checks
  // ==========================================================================

  int cpl_ready_pct = 80;
  logic [CMD_DATA_W-1:0] cpl_beats[$];
  bit cpl_seen_valid = 1'b0;
  longint cpl_first_valid = 0;
  longint tok_done_max = 0;
  longint exp_latency[$];
  bit exp_refused[$];
  int exp_moves[$];
  longint cmd_latency[int];
  longint lat_sum[7];
  longint lat_max[7];
  int lat_count[7];
  int event_count = 0;

  // Expected completion of a command, with a READ checked against every
  // version and position its rule had since the command was sent
  function automatic void check_cpl(int cmd, ref logic [CMD_DATA_W-1:0] got[$]);
    cmd_rec_t r = cmds[cmd];
    cmd_t c = r.c;
    logic [CMD_DATA_W-1:0] h = '0;
    int status = r.status;
    int got_status = int'(got[0][CPL_STATUS_LSB+:8]);
    int nbeats = 1;
    read_t v;
    bit ok;

    // Statuses settled here
    if (r.either) begin
      bit refused_ok = (c.op == OP_BIND) ? (got_status == ST_PAIR_NOT_EMPTY) :
          (got_status == ST_LOST_RECORD || got_status == ST_TABLE_FULL);
      if (got_status == ST_OK && r.done) status = ST_OK;
      else if (got_status != ST_OK && !r.done && refused_ok) begin
        status = got_status;
        either_refused++;
        if (pend.size() != 0 && pend[0] == cmd) void'(pend.pop_front());
        if (c.op == OP_INSERT) begin
          rid_used[c.rid] = 1'b0;
          prof_rules[c.prof]--;
        end
      end else begin
        $display("ERROR: ", "command %0d status %0d with its program %s", cmd, got_status,
                 r.done ? "sent" : "not sent");
        errors++;
      end
      if (c.op == OP_BIND && status == ST_OK) begin
        bind_bound[c.pair] = !c.unbind;
        bind_prof[c.pair]  = c.unbind ? 0 : c.prof;
        bind_wide[c.pair]  = !c.unbind && prof_wide(c.prof);
      end
    end else if (r.prog != PrgNone && !r.done) begin
      $display("ERROR: ", "command %0d completed before its program", cmd);
      errors++;
    end
    if (c.op >= 1 && c.op <= 6 && status >= 0 && status <= 8) outcome[c.op][status]++;
    last_status = status;

    h[CPL_OP_LSB+:8] = c.op[7:0];
    h[CPL_STATUS_LSB+:8] = status[7:0];
    h[CPL_TAG_LSB+:16] = c.tag[15:0];
    h[CPL_RID_LSB+:12] = c.rid[11:0];
    if (status == ST_OK) begin
      if (r.prog == PrgPlace) begin
        h[CPL_POS_LSB+:16]  = 16'(r.pos);
        h[CPL_MOVES_LSB+:8] = (r.moves > 255) ? 8'd255 : 8'(r.moves);
        if (r.pred >= 0) begin
          h[CPL_PRED_VALID] = 1'b1;
          h[CPL_PRED_LSB+:CPL_PRED_W] = CPL_PRED_W'(r.pred);
        end
      end else if (r.prog == PrgAction) begin
        h[CPL_POS_LSB+:16] = 16'(r.pos);
      end else if (c.op == OP_READ) begin
        int pos = int'(got[0][CPL_POS_LSB+:16]);
        ok = 1'b0;
        for (int i = cmd_hist_from[cmd]; i < rid_hist[c.rid].size(); i++)
        if (rid_hist[c.rid][i] == pos) ok = 1'b1;
        if (!ok) begin
          $display("ERROR: ", "command %0d reads rule %0d at %0d, where it never was", cmd, c.rid,
                   pos);
          errors++;
        end
        ok = 1'b0;
        for (int i = cmd_ver_from[cmd]; i < rid_ver[c.rid].size() && !ok; i++) begin
          logic [CMD_DATA_W-1:0] hh;
          v = rid_ver[c.rid][i];
          hh = v.beat[0];
          hh[CPL_OP_LSB+:8] = c.op[7:0];
          hh[CPL_TAG_LSB+:16] = c.tag[15:0];
          hh[CPL_RID_LSB+:12] = c.rid[11:0];
          hh[CPL_POS_LSB+:16] = 16'(pos);
          nbeats = v.beat[0][CPL_WIDE] ? 5 : 3;
          if (got.size() == nbeats && got[0] === hh) begin
            ok = 1'b1;
            for (int b = 1; b < nbeats; b++) if (got[b] !== v.beat[b]) ok = 1'b0;
          end
        end
        if (!ok) begin
          $display("ERROR: ", "command %0d read of rule %0d matches no version of it", cmd, c.rid);
          errors++;
        end
        h = got[0];
        nbeats = got.size();
      end
    end
    if (!(c.op == OP_READ && status == ST_OK)) begin
      if (got.size() != 1) begin
        $display("ERROR: ", "command %0d completion has %0d beats, want 1", cmd, got.size());
        errors++;
      end
    end
    if (got[0] !== h) begin
      $display("ERROR: ", "command %0d completion\n  got  %h\n  want %h", cmd, got[0], h);
      errors++;
    end
    exp_refused.push_back(status != ST_OK);
    exp_moves.push_back((status == ST_OK && r.prog == PrgPlace) ? r.moves : 0);
  endfunction

  always @(posedge clk) m_cpl_tready <= ($urandom_range(0, 99) < cpl_ready_pct);

  always @(posedge clk) begin
    if (!rst_n) cpl_seen_valid <= 1'b0;
    if (rst_n && m_cpl_tvalid && !cpl_seen_valid) begin
      cpl_seen_valid  <= 1'b1;
      cpl_first_valid <= cycle;
    end
    if (rst_n && m_cpl_tvalid && m_cpl_tready) begin
      cpl_beats.push_back(m_cpl_tdata);
      if (m_cpl_tlast) begin
        longint first_valid;
        first_valid = cpl_seen_valid ? cpl_first_valid : cycle;
        cpl_seen_valid <= 1'b0;
        if (exp_cpl_cmd.size() == 0) begin
          $display("ERROR: ", "unexpected completion %h", cpl_beats[0]);
          errors++;
        end else begin
          int cmd;
          int op;
          cmd = exp_cpl_cmd.pop_front();
          check_cpl(cmd, cpl_beats);

          // Every token of this command must have entered the slot stream
          if (exp_tok_cmd.size() != 0 && exp_tok_cmd[0] <= cmd) begin
            $display("ERROR: ", "command %0d completed before its tokens were sent", cmd);
            errors++;
          end
          if (tok_last_hs.exists(cmd) && tok_last_hs[cmd] > tok_done_max)
            tok_done_max = tok_last_hs[cmd];
          if (first_valid < tok_done_max + TOK_ENTRY_CYCLES) begin
            $display("ERROR: ", "command %0d completion valid at %0d, last token entered at %0d",
                     cmd, first_valid, tok_done_max + TOK_ENTRY_CYCLES);
            errors++;
          end
          exp_latency.push_back(first_valid - cmd_first_hs[cmd]);
          cmd_latency[cmd] = first_valid - cmd_first_hs[cmd];
          op = cmds[cmd].c.op;
          if (op >= 1 && op <= 6) begin
            lat_sum[op] += first_valid - cmd_first_hs[cmd];
            lat_count[op]++;
            if (first_valid - cmd_first_hs[cmd] > lat_max[op])
              lat_max[op] = first_valid - cmd_first_hs[cmd];
          end
          cpl_count++;
        end
        cpl_beats.delete();
      end
    end
  end

  // Statistics pulse per completion
  always @(posedge clk) begin
    if (rst_n && ue_cpl_event) begin
      event_count++;
      if (exp_latency.size() == 0) begin
        $display("ERROR: ", "completion event without a completion");
        errors++;
      end else begin
        longint lat;
        bit refused;
        int moves;
        lat = exp_latency.pop_front();
        refused = exp_refused.pop_front();
        moves = exp_moves.pop_front();
        if (lat > 65535) lat = 65535;
        if (moves > 255) moves = 255;
        if (ue_cpl_latency != 16'(lat) || ue_cpl_refused != refused || ue_cpl_moves != 8'(moves))
        begin
          $display("ERROR: ", "statistics: latency %0d refused %0d moves %0d, want %0d %0d %0d",
                   ue_cpl_latency, ue_cpl_refused, ue_cpl_moves, lat, refused, moves);
          errors++;
        end
      end
    end
  end

  // A failed concurrent assertion stops the simulation before the summary
  final if (!test_done) $display("TEST FAILED");

  // ==========================================================================
  // Watchdog
  // ==========================================================================

  initial begin
    void'($value$plusargs("watchdog=%d", watchdog_cycles));
    repeat (watchdog_cycles) @(posedge clk);
    $display("ERROR: watchdog expired at cycle %0d", cycle);
    show_traffic();
    $display("TEST FAILED");
    test_done = 1'b1;
    $finish;
  end

  // ==========================================================================
  // Rebuild lock requests and lost bindings
  // ==========================================================================

  // One row at a time is locked for a while, as a rebuild would. The grant
  // must come within one program of the engine. A row named in lock_hint_row
  // is locked next.
  bit lock_run = 1'b0;
  bit lock_pause = 1'b0;
  int lock_grants = 0;
  int lock_hint_row = -1;
  localparam int LockWaitMax = 400;

  // A row holds a lost record or waits for the report of its rewrite
  function automatic bit rewrite_pending(int row);
    foreach (erase_rows[i]) if (erase_rows[i] == row) return 1'b1;
    for (int s = 0; s < SLOTS; s++) if (rec[row*SLOTS+s].lost) return 1'b1;
    return 1'b0;
  endfunction

  initial begin
    sr_lock_req = '0;
    forever begin
      bit start;
      @(posedge clk);
      start = lock_run && !lock_pause && rst_n;
      if (start && lock_hint_row < 0) start = $urandom_range(0, 299) == 0;
      if (start) begin
        int row;
        int waited;
        bit hinted;
        hinted = lock_hint_row >= 0;
        row = hinted ? lock_hint_row : $urandom_range(0, ROWS - 1);
        lock_hint_row = -1;
        waited = 0;
        sr_lock_req[row] <= 1'b1;
        @(posedge clk);
        while (!ue_lock_ack[row] && waited < LockWaitMax && rst_n) begin
          @(posedge clk);
          waited++;
        end
        if (waited >= LockWaitMax) begin
          $display("ERROR: ", "lock of row %0d not granted in %0d cycles (request %b, grant %b)",
                   row, LockWaitMax, sr_lock_req, ue_lock_ack);
          errors++;
        end else if (rst_n) begin
          lock_grants++;
          if (hinted && rewrite_pending(row)) erase_locked++;
        end
        repeat ($urandom_range(5, 60)) @(posedge clk);
        sr_lock_req[row] <= 1'b0;
        @(posedge clk);
        @(posedge clk);
        if (ue_lock_ack[row] && rst_n) begin
          $display("ERROR: ", "lock of row %0d held after its request fell", row);
          errors++;
        end
      end
    end
  end

  // A binding lost at the array entry is sent again from the engine's copy
  int resends = 0;

  task automatic lose_binding(int pair);
    int waited = 0;
    wait_idle();
    bind_resent[pair] = 1'b0;
    bind_lost_seen[pair] = 1'b1;
    ss_bind_lost[pair] = 1'b1;
    while (!bind_resent[pair] && waited < 1000) begin
      @(posedge clk);
      waited++;
    end
    repeat (3) @(posedge clk);
    ss_bind_lost[pair]   = 1'b0;
    bind_lost_seen[pair] = 1'b0;
    if (!bind_resent[pair]) begin
      $display("ERROR: ", "binding of pair %0d not sent again", pair);
      errors++;
    end else resends++;
    repeat (4) @(posedge clk);
  endtask

  // ==========================================================================
  // Sequences
  // ==========================================================================

  // Reset lands between command packets, with earlier commands still in flight
  task automatic reset_dut();
    longint start;
    int waited = 0;
    while (cmds_modelled != cmds_queued || driver_sending) begin
      @(negedge clk);
      wait_check(++waited, "the driver to send every queued command before reset");
    end
    rst_n <= 1'b0;
    cpl_beats.delete();
    repeat (3) @(posedge clk);
    model_reset();
    array_reset();
    exp_tok.delete();
    exp_tok_cmd.delete();
    exp_tok_move.delete();
    exp_cpl_cmd.delete();
    exp_latency.delete();
    exp_refused.delete();
    exp_moves.delete();
    restore_used = restore_pulses;
    ss_bind_lost = '0;
    rst_n <= 1'b1;
    start  = cycle;
    // The engine ends initialization only after its shadow tables
    waited = 0;
    while (!ue_init_done) begin
      if (s_cmd_tready && !sh_init_done) begin
        $display("ERROR: ", "command port ready before the shadow ended initialization");
        errors++;
      end
      @(posedge clk);
      wait_check(++waited, "ue_init_done after reset");
    end
    if (!sh_init_done) begin
      $display("ERROR: ", "init done before the shadow ended initialization");
      errors++;
    end
    $display("init done after %0d cycles", cycle - start);
    if (cycle - start > INIT_CYCLES_MAX) begin
      $display("ERROR: ", "init took %0d cycles", cycle - start);
      errors++;
    end
  endtask

  task automatic bind_pair(int pair, int prof, int want = ST_OK);
    cmd_t c = new_cmd(OP_BIND);
    c.pair = pair;
    c.prof = prof;
    expect_status(c, want);
    wait_idle();
  endtask

  task automatic check_bindings();
    for (int p = 0; p < PAIRS; p++) begin
      logic [BIND_W-1:0] want = '0;
      want[BD_PROF_LSB+:PROF_W] = PROF_W'(bind_prof[p]);
      want[BD_BOUND] = bind_bound[p];
      want[BD_WIDE] = bind_wide[p];
      if (ue_bind_state[p*BIND_W+:BIND_W] !== want) begin
        $display("ERROR: ", "pair %0d binding %h, want %h", p, ue_bind_state[p*BIND_W+:BIND_W],
                 want);
        errors++;
      end
    end
  endtask

  // Distinct priorities in an empty narrow profile of two rows (N = 2*SLOTS)
  // land in the middle of their gaps. The last insert shares a priority, so
  // any free position between its neighbours of other priorities will do.
  task automatic directed_placement();
    int n = 2 * SLOTS;
    expect_status(rule_cmd(OP_INSERT, 10, 0, 100), ST_OK, (n - 1) / 2);
    expect_status(rule_cmd(OP_INSERT, 11, 0, 200), ST_OK, ((n - 1) / 2 - 1) / 2);
    expect_status(rule_cmd(OP_INSERT, 12, 0, 50), ST_OK, ((n - 1) / 2 + n) / 2);
    expect_status(rule_cmd(OP_INSERT, 13, 0, 100), ST_OK);
    wait_idle();
  endtask

  task automatic directed_refusals();
    cmd_t c;

    // Malformed packets
    c = new_cmd(8'h2A);
    expect_status(c, ST_MALFORMED);
    c = rule_cmd(OP_INSERT, 14, 0, 7);
    c.beats = 2;
    expect_status(c, ST_MALFORMED);
    c = new_cmd(OP_READ);
    c.rid = 10;
    c.beats = 2;
    expect_status(c, ST_MALFORMED);
    c = new_cmd(OP_BIND);
    c.pair = PAIRS;
    expect_status(c, ST_MALFORMED);
    if (RULE_IDS < 4096) begin
      c = new_cmd(OP_DELETE);
      c.rid = RULE_IDS;
      expect_status(c, ST_MALFORMED);
    end
    c = rule_cmd(OP_MODIFY, 10, 3, 5);
    expect_status(c, ST_MALFORMED);

    // Rule ID checks
    expect_status(rule_cmd(OP_INSERT, 10, 0, 1), ST_RID_IN_USE);
    c = new_cmd(OP_DELETE);
    c.rid = 9;
    expect_status(c, ST_RID_UNKNOWN);
    c = new_cmd(OP_READ);
    c.rid = 9;
    expect_status(c, ST_RID_UNKNOWN);
    c = rule_cmd(OP_MODIFY, 9, 0, 1);
    expect_status(c, ST_RID_UNKNOWN);

    // Width and capacity
    c = rule_cmd(OP_INSERT, 14, 0, 1);
    c.wide = 1'b1;
    c.beats = 5;
    expect_status(c, ST_WRONG_WIDTH);
    c = rule_cmd(OP_INSERT, 15, 1, 1);
    c.wide = 1'b0;
    c.beats = 3;
    expect_status(c, ST_WRONG_WIDTH);
    expect_status(rule_cmd(OP_INSERT, 15, 7, 1), ST_TABLE_FULL);
    bind_pair(0, 3, ST_PAIR_NOT_EMPTY);

    // Every rule still reads back as before
    for (int rid = 10; rid <= 13; rid++) begin
      c = new_cmd(OP_READ);
      c.rid = rid;
      expect_status(c, ST_OK);
    end
    wait_idle();
  endtask

  // Shadow record flips. Row r sits in shadow bank r mod SH_PBANKS at record
  // (r / SH_PBANKS) x slots + slot, and each bank applies the flips queued
  // for it in the time step of the request.
  localparam int META_CW_BITS = SH_META_W + SH_META_CHK_W;

  typedef struct {
    int addr;
    logic [META_CW_BITS-1:0] meta_mask;
    logic [SH_KEY_W-1:0] key_mask;
  } flip_t;

  flip_t flip_queue[SH_PBANKS][$];
  int flip_count = 0;

  function automatic void flip_shadow(int pos, logic [META_CW_BITS-1:0] meta_mask,
                                      logic [SH_KEY_W-1:0] key_mask);
    int row = pos / SLOTS;
    flip_t f;
    f.addr = (row / SH_PBANKS) * SLOTS + pos % SLOTS;
    f.meta_mask = meta_mask;
    f.key_mask = key_mask;
    flip_queue[row%SH_PBANKS].push_back(f);
    flip_count++;
  endfunction

  for (genvar bank = 0; bank < SH_PBANKS; bank++) begin : g_flip
    always @(flip_count) begin
      while (flip_queue[bank].size() > 0) begin
        flip_t f;
        f = flip_queue[bank].pop_front();
        u_sh.u_rec.g_bank[bank].u_meta_ram.g_model.ram_mem[f.addr] ^= f.meta_mask;
        u_sh.u_rec.g_bank[bank].u_key_ram.g_part[0].u_ram.g_model.ram_mem[f.addr] ^= f.key_mask;
      end
    end
  end

  // Single-bit errors in a record and a map entry are corrected on read and
  // written back, so a second flip in the same words is corrected again
  task automatic directed_sec();
    cmd_t c;
    for (int round = 0; round < 2; round++) begin
      wait_idle();
      flip_shadow(rid_pos[10], META_CW_BITS'(1) << (5 + round), SH_KEY_W'(1) << (20 + round));
      u_sh.u_map.u_ram.g_part[0].u_ram.g_model.ram_mem[11][1+round] ^= 1'b1;
      c = new_cmd(OP_READ);
      c.rid = 10;
      expect_status(c, ST_OK);
      c = new_cmd(OP_READ);
      c.rid = 11;
      expect_status(c, ST_OK);
    end
    wait_idle();
  endtask

  // Falling priorities always go after every rule, so the tail gap closes
  // and later inserts move rules until the profile is full
  task automatic directed_gap(int prof, int rid_base);
    int moves_before = moves_chain;
    last_status = ST_OK;
    for (int i = 0; i <= POSITIONS && last_status == ST_OK; i++) begin
      issue(rule_cmd(OP_INSERT, rid_base + i, prof, 30000 - i));
      wait_cpl(cmd_count - 1);
    end
    if (last_status != ST_TABLE_FULL || moves_chain == moves_before) begin
      $display("ERROR: ", "gap never closed, or no insert moved a rule");
      errors++;
    end
    wait_idle();
  endtask

  // A restoration move paused by a rebuild lock has read its records and
  // drops ue_busy, and after the lock it would still move a rule whose record
  // was lost meanwhile. So no lock is requested until lock_pause falls, and
  // the wait ends once no lock is held and the engine has sent no token and
  // read no record for 64 cycles.
  task automatic quiet_engine();
    int waited = 0;
    int quiet = 0;
    wait_idle();
    lock_pause = 1'b1;
    while (quiet < 64) begin
      @(negedge clk);
      quiet = (sr_lock_req == '0 && ue_lock_ack == '0 && !ue_busy && !ue_tok_valid &&
               ue_sh_rec_en == 2'b00) ? quiet + 1 : 0;
      wait_check(++waited, "a quiet engine before a record is lost");
    end
  endtask

  // Double-bit error in the meta word of the record at a position
  function automatic void flip_record(int pos);
    flip_shadow(pos, (META_CW_BITS'(1) << 3) | (META_CW_BITS'(1) << 9), '0);
    rec[pos].lost = 1'b1;
  endfunction

  // Loses the record of a rule where the rule lies once the engine is quiet
  task automatic lose_rule(int rid);
    quiet_engine();
    flip_record(rid_pos[rid]);
    lock_pause = 1'b0;
  endtask

  task automatic delete_rule(int rid, int want = ST_OK);
    cmd_t c = new_cmd(OP_DELETE);
    c.rid = rid;
    expect_status(c, want);
  endtask

  // Moves around a lost record: a lost rule is never moved and a lost
  // vacancy never filled, so an insert either finds a clean chain or is
  // refused with nothing changed. Deleting the rule rewrites its record.
  task automatic directed_moves(int prof, int rid_base);
    int list[$];
    int n;
    int lost_rid;
    profile_positions(prof, list);
    n = list.size();
    if (n < 12) return;
    lost_rid = rec[list[n/2]].rid;
    delete_rule(rec[list[1]].rid);
    delete_rule(rec[list[n-2]].rid);
    lose_rule(lost_rid);
    for (int i = 0; i < 4; i++) begin
      issue(rule_cmd(OP_INSERT, rid_base + i, prof, rec[list[n/2-2+i]].prio));
      wait_cpl(cmd_count - 1);
    end
    delete_rule(lost_rid);
    wait_idle();
    for (int i = 4; i < 8; i++) begin
      issue(rule_cmd(OP_INSERT, rid_base + i, prof, $urandom_range(0, 70000)));
      wait_cpl(cmd_count - 1);
    end
    wait_idle();
  endtask

  // Worst chain of a profile: its only vacancy at the far end from the gap
  task automatic worst_chain(int prof, int rid_base);
    int list[$];
    int n;
    int cmd;
    profile_positions(prof, list);
    n = list.size();
    for (int i = 0; i < n; i++) issue(rule_cmd(OP_INSERT, rid_base + i, prof, 20000 - i), ST_OK);
    wait_idle();
    delete_rule(rec[list[0]].rid);
    wait_idle();
    tok_ready_pct = 100;
    tok_gap_check = 1'b1;
    cmd = cmd_count;
    move_gap_max = 0;
    issue(rule_cmd(OP_INSERT, rid_base + n, prof, 1), ST_OK, list[n-1]);
    wait_idle();
    tok_gap_check = 1'b0;
    tok_ready_pct = 70;
    $display(
        "worst chain: profile %0d, %0d moves, first beat to completion %0d cycles, %0d cycles per move",
        prof, cmds[cmd].moves, cmd_latency[cmd], move_gap_max);
    if (move_gap_max > MoveCycles) begin
      $display("ERROR: ", "moves %0d cycles apart, the limit is %0d", move_gap_max, MoveCycles);
      errors++;
    end
    if (cmds[cmd].moves != n - 1) begin
      $display("ERROR: ", "worst chain made %0d moves, want %0d", cmds[cmd].moves, n - 1);
      errors++;
    end
    for (int i = 0; i <= n; i++) if (rid_used[rid_base+i]) delete_rule(rid_base + i);
    wait_idle();
  endtask

  // A record lost after the chain's check reads and before the move of its
  // rule stops the chain there. The moves ahead of it stay, the command is
  // refused with LOST_RECORD and the lost rule keeps its place. The key case
  // damages key word 0, in the odd row of a wide rule.
  task automatic lost_move(int prof, int rid_base, int index, bit key_word);
    int list[$];
    int n;
    int cmd;
    int victim;
    int victim_rid;
    int lost_pos;
    cmd_t c;
    profile_positions(prof, list);
    n = list.size();
    if (index < 2 || index >= n) index = n / 2;
    for (int i = 0; i < n; i++) issue(rule_cmd(OP_INSERT, rid_base + i, prof, 20000 - i), ST_OK);
    wait_idle();
    delete_rule(rec[list[0]].rid);
    wait_idle();
    victim = list[index];
    victim_rid = rec[victim].rid;
    lost_pos = (key_word && prof_wide(prof)) ? victim + SLOTS : victim;
    cmd = cmd_count;
    fork
      begin
        int waited = 0;
        bit moving = 1'b0;
        while (!moving) begin
          @(negedge clk);
          moving = cmds.exists(cmd) && cmds[cmd].moves != 0;
          wait_check(++waited, "the first move of the chain");
        end
        if (key_word) flip_shadow(lost_pos, '0, (SH_KEY_W'(1) << 3) | (SH_KEY_W'(1) << 9));
        else flip_shadow(lost_pos, (META_CW_BITS'(1) << 3) | (META_CW_BITS'(1) << 9), '0);
        rec[lost_pos].lost = 1'b1;
        cmds[cmd].either   = 1'b1;
      end
    join_none
    issue(rule_cmd(OP_INSERT, rid_base + n, prof, 1));
    wait_idle();
    if (last_status != ST_LOST_RECORD || cmds[cmd].moves != index - 1 ||
        rid_pos[victim_rid] != victim) begin
      $display("ERROR: ", "lost rule at %0d: status %0d, %0d moves, rule at %0d", victim,
               last_status, cmds[cmd].moves, rid_pos[victim_rid]);
      errors++;
    end
    c = new_cmd(OP_READ);
    c.rid = victim_rid;
    expect_status(c, ST_LOST_RECORD);
    c = new_cmd(OP_READ);
    c.rid = rec[list[index-2]].rid;
    expect_status(c, ST_OK);
    delete_rule(victim_rid);
    expect_status(rule_cmd(OP_INSERT, rid_base + n, prof, 1), ST_OK);
    wait_idle();
    for (int i = 0; i <= n; i++) if (rid_used[rid_base+i]) delete_rule(rid_base + i);
    wait_idle();
  endtask

  // Fills an empty profile by inserting each gap's middle first, with
  // priorities falling along the position order; then one more insert finds
  // the table full
  task automatic directed_full(int prof, int rid_base);
    int lo[$];
    int hi[$];
    int list[$];
    int n;
    int rid = rid_base;
    cmd_t c;
    profile_positions(prof, list);
    n = list.size();
    lo.push_back(-1);
    hi.push_back(n);
    while (lo.size() != 0) begin
      int a = lo.pop_front();
      int b = hi.pop_front();
      int mid = (a + b) / 2;
      if (b - a < 2) continue;
      expect_status(rule_cmd(OP_INSERT, rid, prof, 1000 + n - mid), ST_OK);
      rid++;
      lo.push_back(a);
      hi.push_back(mid);
      lo.push_back(mid);
      hi.push_back(b);
    end
    expect_status(rule_cmd(OP_INSERT, rid, prof, 5), ST_TABLE_FULL);
    expect_status(rule_cmd(OP_MODIFY, rid_base, prof, 5), ST_TABLE_FULL);

    // One free position far from the boundary needs moves, and the rule goes
    // first
    c = new_cmd(OP_DELETE);
    c.rid = rid_base + 1;
    expect_status(c, ST_OK);
    wait_idle();
    expect_status(rule_cmd(OP_INSERT, rid + 1, prof, 60000), ST_OK, list[0]);
    expect_status(rule_cmd(OP_INSERT, rid + 2, prof, 9), ST_TABLE_FULL);
    wait_idle();
  endtask

  task automatic directed_modify();
    cmd_t c;
    c = rule_cmd(OP_MODIFY, 10, 0, 150);
    c.actonly = 1'b1;
    c.beats = 1;
    expect_status(c, ST_OK);
    expect_status(rule_cmd(OP_MODIFY, 11, 0, 20), ST_OK);
    expect_status(rule_cmd(OP_MODIFY, 12, 0, 50), ST_OK);
    for (int rid = 10; rid <= 13; rid++) begin
      c = new_cmd(OP_READ);
      c.rid = rid;
      expect_status(c, ST_OK);
    end
    c = new_cmd(OP_DELETE);
    c.rid = 13;
    expect_status(c, ST_OK);
    expect_status(rule_cmd(OP_INSERT, 13, 0, 100), ST_OK);
    wait_idle();
  endtask

  task automatic directed_wide();
    cmd_t c;
    int   prios[6] = '{50, 10, 30, 20, 40, 60};
    for (int i = 0; i < 6; i++) expect_status(rule_cmd(OP_INSERT, 200 + i, 1, prios[i]), ST_OK);
    c = new_cmd(OP_READ);
    c.rid = 203;
    expect_status(c, ST_OK);
    expect_status(rule_cmd(OP_MODIFY, 203, 1, 1), ST_OK);
    c = new_cmd(OP_DELETE);
    c.rid = 201;
    expect_status(c, ST_OK);
    expect_status(rule_cmd(OP_INSERT, 201, 1, 25), ST_OK);
    c = new_cmd(OP_READ);
    c.rid = 203;
    expect_status(c, ST_OK);
    wait_idle();
  endtask

  // A double-bit error in the meta word of a record loses the rule
  task automatic directed_lost();
    cmd_t c;
    wait_idle();
    lose_rule(12);
    c = new_cmd(OP_READ);
    c.rid = 12;
    expect_status(c, ST_LOST_RECORD);
    c = rule_cmd(OP_MODIFY, 12, 0, 3);
    c.actonly = 1'b1;
    c.beats = 1;
    expect_status(c, ST_LOST_RECORD);
    c = new_cmd(OP_READ);
    c.rid = 11;
    expect_status(c, ST_OK);
    c = new_cmd(OP_DELETE);
    c.rid = 12;
    expect_status(c, ST_OK);
    c = new_cmd(OP_READ);
    c.rid = 12;
    expect_status(c, ST_RID_UNKNOWN);
    wait_idle();
  endtask

  // Restoration: once the commands stop, no block of the profile is full
  // while another block of it holds two or more vacancies
  function automatic void check_restored(int prof);
    int list[$];
    int full = 0;
    int spare = 0;
    profile_positions(prof, list);
    for (int b = 0; b < list.size(); b += (SLOTS < 16 ? SLOTS : 16)) begin
      int free = 0;
      bit live = pair_has_rule(list[b] / SLOTS / 2);
      for (int i = b; i < b + (SLOTS < 16 ? SLOTS : 16); i++)
      if (rec[list[i]].state != SH_VALID) free++;
      if (live && free == 0) full++;
      if (live && free >= 2) spare++;
    end
    if (full != 0 && spare != 0) begin
      $display("ERROR: ", "profile %0d: %0d full blocks left beside %0d with spare vacancies",
               prof, full, spare);
      errors++;
    end
  endfunction

  // Unknown slot contents: a rebuild that met the lost record of a deleted
  // rule zeroes what it rewrote and leaves the record in state SH_UNKNOWN.
  // Stage 0 of the slot is cleared here as that rebuild would, so a column
  // write with the stale rule as old stride would fail the array model's
  // old-stride check. The new rule must fill the slot with read-verified
  // writes only.
  logic [SH_META_W-1:0] unknown_meta;
  logic [SH_META_CHK_W-1:0] unknown_check;

  dw_secded_enc #(
      .DATA_W(SH_META_W)
  ) u_unknown_enc (
      .data (unknown_meta),
      .check(unknown_check)
  );

  // Record banks are reached by constant index only, so each bank serves
  // its own requests
  int unknown_addr = 0;
  int unknown_bank = 0;
  int unknown_count = 0;
  logic [META_CW_BITS-1:0] unknown_read[SH_PBANKS];

  for (genvar bank = 0; bank < SH_PBANKS; bank++) begin : g_unknown
    assign unknown_read[bank] = u_sh.u_rec.g_bank[bank].u_meta_ram.g_model.ram_mem[unknown_addr];
    always @(unknown_count)
      if (unknown_bank == bank)
        u_sh.u_rec.g_bank[bank].u_meta_ram.g_model.ram_mem[unknown_addr] = {
          unknown_check, unknown_meta
        };
  end

  task automatic mark_unknown(int pos);
    int row = pos / SLOTS;
    unknown_bank = row % SH_PBANKS;
    unknown_addr = (row / SH_PBANKS) * SLOTS + pos % SLOTS;
    #1;
    unknown_meta = unknown_read[unknown_bank][SH_META_W-1:0];
    unknown_meta[SH_STATE_LSB+:SH_STATE_W] = SH_UNKNOWN;
    #1;
    unknown_count++;
    #1;
    rec[pos].state = SH_UNKNOWN;
    for (int w = 0; w < n_words; w++) arr[row][0][w][pos%SLOTS] = 1'b0;
  endtask

  task automatic directed_unknown(int prof, int rid, int new_rid);
    int pos = rid_pos[rid];
    int prio = rec[pos].prio;
    int fills_before = fills;
    delete_rule(rid);
    quiet_engine();
    mark_unknown(tb_bwide[pos/SLOTS/2] ? pos + SLOTS : pos);
    lock_pause = 1'b0;
    expect_status(rule_cmd(OP_INSERT, new_rid, prof, prio), ST_OK, pos);
    wait_idle();
    if (fills == fills_before) begin
      $display("ERROR: ", "slot %0d of unknown contents was not filled by read-verified writes",
               pos);
      errors++;
    end
  endtask

  // Two inserts sent back to back into neighbouring full blocks, with one
  // free position in every other block: each takes a chain to the nearest
  // vacancy, and both must complete within the update limit
  task automatic back_to_back(int prof, int rid_base);
    int list[$];
    int order[$];
    int n;
    int block = BlockSize;
    int middle;
    int cmd;
    profile_positions(prof, list);
    n = list.size();
    middle = (n / block) / 2 - 1;
    fill_order(-1, n, 0, n - 1, order);
    foreach (order[i])
      issue(rule_cmd(OP_INSERT, rid_base + i, prof, 65535 - (order[i] * 65536) / n), ST_OK);
    wait_idle();
    for (int b = 0; b < n / block; b++)
      if (b != middle && b != middle + 1) delete_rule(rec[list[b*block+block/2]].rid);
    wait_idle();
    repeat (40 * n) @(posedge clk);
    tok_ready_pct = 100;
    cmd_gap_max = 0;
    cmd = cmd_count;
    issue(rule_cmd(OP_INSERT, rid_base + n, prof, rec[list[middle*block+block/2]].prio), ST_OK);
    issue(rule_cmd(OP_INSERT, rid_base + n + 1, prof, rec[list[(middle+1)*block+block/2]].prio),
          ST_OK);
    wait_idle();
    cmd_gap_max   = 2;
    tok_ready_pct = 70;
    for (int c = cmd; c < cmd + 2; c++) begin
      $display("back to back: command %0d, %0d moves, %0d cycles from its first beat", c - cmd,
               cmds[c].moves, cmd_latency[c]);
      if (cmd_latency[c] > UpdateLimit) begin
        $display("ERROR: ", "back-to-back insert took %0d cycles", cmd_latency[c]);
        errors++;
      end
    end
    for (int i = 0; i <= n + 1; i++) if (rid_used[rid_base+i]) delete_rule(rid_base + i);
    wait_idle();
  endtask

  // Inserts at one priority into one place, then a pause for restoration
  task automatic directed_restore(int prof, int rid_base);
    int list[$];
    int n;
    profile_positions(prof, list);
    n = list.size();
    for (int i = 0; i < (n * 3) / 4; i++)
      issue(rule_cmd(OP_INSERT, rid_base + i, prof, (i % 2 == 0) ? 700 : $urandom_range(0, 1400)));
    wait_idle();
    repeat (40 * n) @(posedge clk);
    check_restored(prof);
    for (int i = 0; i < (n * 3) / 4; i++) if (rid_used[rid_base+i]) delete_rule(rid_base + i);
    wait_idle();
  endtask

  // Full blocks of a profile's live pairs in the model
  function automatic int full_blocks(int prof);
    int list[$];
    int full = 0;
    profile_positions(prof, list);
    for (int b = 0; b < list.size(); b += BlockSize) begin
      int free = 0;
      for (int i = b; i < b + BlockSize; i++) if (rec[list[i]].state != SH_VALID) free++;
      if (pair_has_rule(list[b] / SLOTS / 2) && free == 0) full++;
    end
    return full;
  endfunction

  // A burst of inserts at one priority into one place of a table 80% full,
  // then no command: restoration must refill every full block it can and
  // stop, within its limit of four moves per position of the block
  localparam int BurstInserts = 200;
  localparam int QuietWait = 4000;

  task automatic burst_quiet(int prof, int rid_base);
    int list[$];
    int order[$];
    int n;
    int fill;
    int count;
    int prio;
    int full;
    int moves_before;
    longint last_cpl;
    longint last_move;
    int gap_mode = 0;
    int gap_best = 0;
    int gap_total = 0;
    int gap_fast = 0;

    profile_positions(prof, list);
    n = list.size();
    fill = (n * 80) / 100;
    count = (BurstInserts < n / 10) ? BurstInserts : n / 10;
    fill_order(-1, n, 0, fill - 1, order);
    foreach (order[i])
      issue(rule_cmd(OP_INSERT, rid_base + i, prof, 65535 - (order[i] * 65536) / fill), ST_OK);
    wait_idle();
    repeat (40 * n) @(posedge clk);
    for (int i = n / 2; i < n; i++) begin
      if (rec[list[i]].state == SH_VALID) begin
        prio = rec[list[i]].prio;
        break;
      end
    end
    tok_ready_pct = 100;
    cmd_gap_max   = 0;
    for (int i = 0; i < count; i++) issue(rule_cmd(OP_INSERT, rid_base + fill + i, prof, prio));
    wait_cpl(cmd_count - 1);
    cmd_gap_max = 2;
    last_cpl = cycle;
    full = full_blocks(prof);
    moves_before = moves_restore;
    restore_gaps.delete();
    restore_prev = 0;
    last_move = cycle;
    while (cycle - last_move < QuietWait) begin
      int seen = moves_restore;
      @(posedge clk);
      if (moves_restore != seen) last_move = cycle;
    end
    tok_ready_pct = 70;
    foreach (restore_gaps[gap]) begin
      gap_total += restore_gaps[gap];
      if (gap <= MoveCycles) gap_fast += restore_gaps[gap];
      if (restore_gaps[gap] > gap_best) begin
        gap_best = restore_gaps[gap];
        gap_mode = gap;
      end
    end
    $display(
        "burst: profile %0d, %0d positions, %0d inserts at priority %0d, %0d full blocks after them",
        prof, n, count, prio, full);
    $display("burst: %0d restoration moves after the last completion, the last %0d cycles after it",
             moves_restore - moves_before, last_move - last_cpl);
    $display(
        "burst: restoration moves %0d cycles apart most often, %0d of %0d gaps within %0d cycles",
        gap_mode, gap_fast, gap_total, MoveCycles);
    if (moves_restore - moves_before > QuietMoves) begin
      $display("ERROR: ", "%0d restoration moves after the burst, the limit is %0d",
               moves_restore - moves_before, QuietMoves);
      errors++;
    end
    if (u_ue.u_rst.rs_want || u_ue.u_rst.rs_state_q != 3'd0) begin
      $display("ERROR: ", "restoration still planning %0d cycles after its last move", QuietWait);
      errors++;
    end
    check_restored(prof);
    for (int i = 0; i < fill + count; i++) if (rid_used[rid_base+i]) delete_rule(rid_base + i);
    wait_idle();
  endtask

  // Commands queued behind each other on a full profile. No block can be
  // refilled, so no restoration move is made and the restoration planner
  // must not hold a waiting command while it looks for one.
  localparam int QueuedReads = 8;
  localparam int QueuedSlack = 2;

  task automatic full_profile_wait(int prof, int rid_base);
    int list[$];
    int order[$];
    int n;
    int first_cmd;
    int moves_before;
    longint alone;
    longint worst = 0;
    cmd_t c;

    profile_positions(prof, list);
    n = list.size();
    fill_order(-1, n, 0, n - 1, order);
    foreach (order[i])
      issue(rule_cmd(OP_INSERT, rid_base + i, prof, 65535 - (order[i] * 65536) / n), ST_OK);
    wait_idle();
    repeat (40 * n) @(posedge clk);
    moves_before = moves_restore;

    // One READ on an idle engine, then a burst sent back to back
    c = new_cmd(OP_READ);
    c.rid = rid_base;
    issue(c, ST_OK);
    wait_idle();
    alone = cmd_latency[cmd_count-1];
    cmd_gap_max = 0;
    first_cmd = cmd_count;
    for (int i = 0; i < QueuedReads; i++) begin
      c = new_cmd(OP_READ);
      c.rid = rid_base + 1 + i;
      issue(c, ST_OK);
    end
    wait_idle();
    cmd_gap_max = 2;

    for (int cmd = first_cmd + 1; cmd < cmd_count; cmd++) begin
      longint spacing = (cmd_first_hs[cmd] + cmd_latency[cmd]) -
          (cmd_first_hs[cmd-1] + cmd_latency[cmd-1]);
      if (spacing > worst) worst = spacing;
    end
    $display("full profile: %0d positions, READ alone %0d cycles, queued READs %0d cycles apart",
             n, alone, worst);
    if (worst > alone + QueuedSlack) begin
      $display("ERROR: ", "queued commands on a full profile %0d cycles apart, one alone takes %0d",
               worst, alone);
      errors++;
    end
    if (moves_restore != moves_before) begin
      $display("ERROR: ", "%0d restoration moves on a full profile", moves_restore - moves_before);
      errors++;
    end
    for (int i = 0; i < n; i++) if (rid_used[rid_base+i]) delete_rule(rid_base + i);
    wait_idle();
  endtask

  // Ranks in an order that lets each insert land in the middle of its gap,
  // so that the filled table holds its free positions evenly spread
  function automatic void fill_order(int a, int b, int first, int last, ref int order[$]);
    int count = last - first + 1;
    int free = b - a - 1;
    int middle = (a + b) / 2;
    int left_free = middle - a - 1;
    int pick;
    if (count <= 0) return;
    pick = first + ((free > 1) ? ((count - 1) * left_free) / (free - 1) : 0);
    order.push_back(pick);
    fill_order(a, middle, first, pick - 1, order);
    fill_order(middle, b, pick + 1, last, order);
  endfunction

  // Update load: the profile filled to 90% with priorities spread over the
  // whole range, then INSERT, DELETE and full MODIFY with random priorities
  // and rule IDs, spaced uniformly from 0 to 850 cycles, with the slot stream
  // always ready
  int load_updates = 400;
  int rs_share;

  task automatic load_rate(int prof, int rid_base);
    int list[$];
    int order[$];
    int n;
    int target;
    int first_cmd;
    int count[3];
    int slow = 0;
    longint worst = 0;
    longint sum = 0;
    int timed = 0;
    int chain = 0;
    int moves_before;
    longint next_at;
    int rid_span;

    profile_positions(prof, list);
    n = list.size();
    target = (n * 90 + 99) / 100;
    rid_span = (rid_base + 2 * n > RULE_IDS) ? RULE_IDS - rid_base : 2 * n;
    fill_order(-1, n, 0, target - 1, order);
    foreach (order[i])
      issue(rule_cmd(OP_INSERT, rid_base + i, prof, 65535 - (order[i] * 65536) / target), ST_OK);
    wait_idle();
    repeat (40 * n) @(posedge clk);

    tok_ready_pct = 100;
    first_cmd = cmd_count;
    moves_before = moves_restore;
    next_at = cycle;
    for (int i = 0; i < load_updates; i++) begin
      int rules = prof_rules[prof];
      int insert_w = (rules < target) ? 50 : (rules > target) ? 17 : 34;
      int delete_w = (rules > target) ? 50 : (rules < target) ? 17 : 33;
      int pick = $urandom_range(0, 99);
      int held[$];
      int rid;
      for (int r = rid_base; r < rid_base + rid_span; r++)
      if (rid_used[r] && rid_prof[r] == prof) held.push_back(r);
      next_at += longint'($urandom_range(0, UpdateLimit));
      while (cycle < next_at) @(negedge clk);
      if (held.size() == 0 || pick < insert_w) begin
        do rid = $urandom_range(rid_base, rid_base + rid_span - 1); while (rid_used[rid]);
        count[0]++;
        issue(rule_cmd(OP_INSERT, rid, prof, $urandom_range(0, 65535)));
      end else if (pick < insert_w + delete_w) begin
        cmd_t c = new_cmd(OP_DELETE);
        c.rid = held[$urandom_range(0, held.size()-1)];
        count[1]++;
        issue(c);
      end else begin
        count[2]++;
        issue(rule_cmd(
              OP_MODIFY, held[$urandom_range(0, held.size()-1)], prof, $urandom_range(0, 65535)));
      end
    end
    wait_idle();
    tok_ready_pct = 70;

    for (int cmd = first_cmd; cmd < cmd_count; cmd++) begin
      if (!cmd_latency.exists(cmd)) continue;
      if (cmds[cmd].moves > chain) chain = cmds[cmd].moves;
      timed++;
      sum += cmd_latency[cmd];
      if (cmd_latency[cmd] > worst) worst = cmd_latency[cmd];
      if (cmd_latency[cmd] > UpdateLimit) begin
        slow++;
        errors++;
        $display(
            "ERROR: update load: command %0d (op %0d) took %0d cycles with %0d moves, %0d cycles after the one before (%0d cycles, %0d moves)",
            cmd, cmds[cmd].c.op, cmd_latency[cmd], cmds[cmd].moves,
            cmd_first_hs[cmd] - cmd_first_hs[cmd-1], cmd_latency[cmd-1], cmds[cmd-1].moves);
      end
    end
    $display("update load: profile %0d, %0d positions, %0d inserts, %0d deletes, %0d modifies",
             prof, n, count[0], count[1], count[2]);
    $display(
        "update load: worst %0d cycles, mean %0d, %0d over %0d, longest chain %0d, %0d restoration moves",
        worst, timed ? sum / timed : 0, slow, UpdateLimit, chain, moves_restore - moves_before);
    for (int r = rid_base; r < rid_base + rid_span; r++) if (rid_used[r]) delete_rule(r);
    wait_idle();
  endtask

  // Random mix on a narrow and a wide profile
  // Rule IDs of the random mix, fewer than the positions so tables fill
  int rid_span = (RULE_IDS < 128) ? RULE_IDS : 128;

  // Deletes every rule, so that a pair can be bound again
  task automatic delete_all();
    for (int rid = 0; rid < rid_span; rid++) begin
      if (rid_used[rid]) begin
        cmd_t c = new_cmd(OP_DELETE);
        c.rid = rid;
        issue(c, ST_OK);
      end
    end
    wait_idle();
  endtask

  // Rules of the random mix whose records are lost
  int lost_rids[$];

  // Loses the record of a valid rule of the mix. A wide rule loses its even
  // row, its odd row or both.
  task automatic lose_random_rule();
    int held [$];
    int rid;
    int pos;
    int rows;
    quiet_engine();
    for (int r = 0; r < rid_span; r++)
      if (rid_used[r] && !record_lost(rid_pos[r])) held.push_back(r);
    if (held.size() != 0) begin
      rid = held[$urandom_range(0, held.size()-1)];
      pos = rid_pos[rid];
      if (tb_bwide[pos/SLOTS/2]) begin
        rows = $urandom_range(1, 3);
        if (rows[0]) flip_record(pos);
        if (rows[1]) flip_record(pos + SLOTS);
        lost_wide[rows-1]++;
      end else begin
        flip_record(pos);
        lost_narrow[(pos/SLOTS)%2]++;
      end
      lost_rids.push_back(rid);
    end
    lock_pause = 1'b0;
  endtask

  // A BIND of the mix names bind_profile, or either profile when it is negative
  task automatic random_mix(int count, int bind_profile = -1);
    int prios[6] = '{0, 5, 100, 100, 2000, 65535};
    int restore_before = moves_restore;
    int grants_before = lock_grants;
    for (int i = 0; i < count; i++) begin
      int   pick = $urandom_range(0, 99);
      int   prof = ($urandom_range(0, 2) == 0) ? 1 : 0;
      int   rid = $urandom_range(0, rid_span - 1);
      int   prio = prios[$urandom_range(0, 5)] + $urandom_range(0, 3);
      cmd_t c;

      // Lost rules: one or two at a time, each soon deleted or modified
      for (int k = lost_rids.size() - 1; k >= 0; k--)
      if (!rid_used[lost_rids[k]] || !record_lost(rid_pos[lost_rids[k]])) lost_rids.delete(k);
      if (i % 40 == 20 && lost_rids.size() < 2) lose_random_rule();
      if (lost_rids.size() != 0 && $urandom_range(0, 4) == 0) begin
        rid  = lost_rids[$urandom_range(0, lost_rids.size()-1)];
        pick = (pick < 45) ? 50 : (pick < 90) ? 70 : pick;

        // Half of these meet a rebuild lock on a row of the rule
        if ($urandom_range(0, 1) == 0)
          lock_hint_row = rid_pos[rid] / SLOTS + (rec[rid_pos[rid]].lost ? 0 : 1);
      end

      if (pick < 45) c = rule_cmd(OP_INSERT, rid, prof, prio);
      else if (pick < 65) begin
        c = new_cmd(OP_DELETE);
        c.rid = rid;
      end else if (pick < 80) begin
        c = rule_cmd(OP_MODIFY, rid, rid_used[rid] ? rid_prof[rid] : prof, prio);
        if ($urandom_range(0, 2) == 0) begin
          c.actonly = 1'b1;
          c.beats   = 1;
        end
      end else if (pick < 95) begin
        c = new_cmd(OP_READ);
        c.rid = rid;
      end else if (pick < 97) begin
        c = new_cmd(OP_FENCE);
      end else begin
        c = new_cmd(OP_BIND);
        c.pair = PAIRS - 1;
        c.prof = (bind_profile >= 0) ? bind_profile : ($urandom_range(0, 1) == 0) ? 1 : 0;
        c.unbind = ($urandom_range(0, 3) == 0);
      end
      issue(c);
      if (i % 500 == 499) begin
        wait_idle();
        $display(
            "random mix: %0d of %0d commands by cycle %0d, %0d chain and %0d restoration moves",
            i + 1, count, cycle, moves_chain, moves_restore);
        check_bindings();
        lose_binding($urandom_range(0, PAIRS - 1));
      end
    end
    wait_idle();
    if (lock_grants == grants_before || (PAIRS > 1 && moves_restore == restore_before)) begin
      $display("ERROR: ", "random mix made no lock grant or no restoration move");
      errors++;
    end
  endtask

  // ==========================================================================
  // Late placement errors (section 11.6)
  // ==========================================================================

  // Hold requests of the engine, one per placement stopped by a read that
  // met a double-bit error
  int hold_reqs = 0;

  always @(posedge clk) if (rst_n && ue_sh_hold_req) hold_reqs++;

  localparam int LatePiW = PRIO_W + PI_CHK_W;
  localparam int LatePbW = 2 * PRIO_W + dw_chk_w(2 * PRIO_W);
  localparam int LateOccW = VAL_DATA_W + VAL_CHK_W;

  // Two flipped bits in an index entry, a row bound or a free bitmap word,
  // each chosen so that a placement reading the word as it is would misplace
  // the rule: the entry of a rule of priority 100 reads above 150, the high
  // bound of a row of priority 50 reads above 150, and the middle of the gap
  // and the position below it read as taken
  function automatic void late_flip(int kind, int pos, int pos2, int row);
    case (kind)
      0: begin
        u_sh.u_prio.pi_mem_q[pos*LatePiW+8] ^= 1'b1;
        u_sh.u_prio.pi_mem_q[pos*LatePiW+9] ^= 1'b1;
      end
      1: begin
        u_sh.u_prio.pb_mem_q[row*LatePbW+12] ^= 1'b1;
        u_sh.u_prio.pb_mem_q[row*LatePbW+13] ^= 1'b1;
      end
      default: begin
        u_sh.u_occ.occ_mem_q[(pos/VAL_DATA_W)*LateOccW+pos%VAL_DATA_W] ^= 1'b1;
        u_sh.u_occ.occ_mem_q[(pos2/VAL_DATA_W)*LateOccW+pos2%VAL_DATA_W] ^= 1'b1;
      end
    endcase
  endfunction

  // Rules of priority 200, 100 and 50 in an empty narrow profile of two rows
  // lie at 15, 31 and 47 of 64 positions (section 10.2, as in
  // directed_placement). An insert of priority 150 then belongs in the
  // middle of the gap from 16 to 30, at 23. The error arises after the map
  // answer and before placement reads the word, so the engine stops, waits
  // for the rebuild and places the rule at 23 all the same.
  task automatic directed_late();
    int n = 2 * SLOTS;
    int pos_a = (n - 1) / 2;
    int pos_b = ((n - 1) / 2 - 1) / 2;
    int pos_c = ((n - 1) / 2 + n) / 2;
    int want = ((pos_b + 1) + (pos_a + 1)) / 2 - 1;
    string kinds[3] = '{"index entry", "row bound", "free bitmap word"};
    for (int kind = 0; kind < 3; kind++) begin
      int holds;
      int waited = 0;
      reset_dut();
      bind_pair(0, 0);
      expect_status(rule_cmd(OP_INSERT, 10, 0, 100), ST_OK, pos_a);
      expect_status(rule_cmd(OP_INSERT, 11, 0, 200), ST_OK, pos_b);
      expect_status(rule_cmd(OP_INSERT, 12, 0, 50), ST_OK, pos_c);
      wait_idle();
      holds = hold_reqs;
      fork
        begin
          int spins = 0;
          do begin
            @(negedge clk);
            spins++;
          end while (!sh_map_rd_valid && spins < 10000);
          if (kind == 2) late_flip(kind, want, want - 1, 0);
          else late_flip(kind, pos_a, pos_b, pos_c / SLOTS);
        end
      join_none
      expect_status(rule_cmd(OP_INSERT, 13, 0, 150), ST_OK, want);
      wait_idle();
      if (hold_reqs == holds) begin
        $display("ERROR: ", "late %0s error: the insert was not stopped", kinds[kind]);
        errors++;
      end
      if (sh_pi_row_err != '0 || sh_pb_err != '0 || sh_occ_err != '0) begin
        $display("ERROR: ", "late %0s error: the word was not rebuilt", kinds[kind]);
        errors++;
      end
      $display("late %0s error: %0d placement restarts", kinds[kind], hold_reqs - holds);
      // The rules keep their order and read back
      for (int rid = 10; rid <= 13; rid++) begin
        cmd_t c = new_cmd(OP_READ);
        c.rid = rid;
        expect_status(c, ST_OK);
      end
      wait_idle();
    end
  endtask

  // ==========================================================================
  // Late free bitmap error beside a word that waits on a lost record
  // ==========================================================================

  // The rules of directed_late, with the record of the rule of 200 lost and
  // the free bitmap word of row 0 damaged over it, so that word waits for its
  // rebuild from the rule ID map. The word of row 1 is damaged once the map answer of an
  // insert has come back, and placement meets that error. The engine must
  // wait for the rebuild of row 1 and then refuse the insert with LOST_RECORD
  // because its free positions cannot be read, with no token or shadow write.
  task automatic directed_late_lost();
    int   n = 2 * SLOTS;
    int   pos_a = (n - 1) / 2;
    int   pos_b = ((n - 1) / 2 - 1) / 2;
    int   pos_c = ((n - 1) / 2 + n) / 2;
    int   word_a = pos_a / VAL_DATA_W;
    int   word_c = pos_c / VAL_DATA_W;
    int   waited = 0;
    bit   flipped = 1'b0;
    cmd_t c;
    reset_dut();
    bind_pair(0, 0);
    expect_status(rule_cmd(OP_INSERT, 10, 0, 100), ST_OK, pos_a);
    expect_status(rule_cmd(OP_INSERT, 11, 0, 200), ST_OK, pos_b);
    expect_status(rule_cmd(OP_INSERT, 12, 0, 50), ST_OK, pos_c);
    wait_idle();
    lose_rule(11);
    c = new_cmd(OP_READ);
    c.rid = 11;
    expect_status(c, ST_LOST_RECORD);
    wait_idle();

    // The bit of the rule of 100 and the first check bit of its word
    u_sh.u_occ.occ_mem_q[word_a*LateOccW+pos_a%VAL_DATA_W] ^= 1'b1;
    u_sh.u_occ.occ_mem_q[word_a*LateOccW+VAL_DATA_W] ^= 1'b1;
    while (!(sh_occ_ded[word_a] && !sh_occ_err[word_a])) begin
      @(negedge clk);
      wait_check(++waited, "a free bitmap word waiting on a lost record");
    end

    fork
      begin
        int spins = 0;
        do begin
          @(negedge clk);
          spins++;
        end while (!sh_map_rd_valid && spins < 10000);
        late_flip(2, pos_c, pos_c + 1, 0);
        flipped = 1'b1;
      end
    join_none
    expect_status(rule_cmd(OP_INSERT, 13, 0, 150), ST_LOST_RECORD);
    wait_idle();
    wait_bitmap(1'b1);
    if (!flipped || sh_occ_ded[word_c]) begin
      $display("ERROR: ", "late lost: flipped %0d, word of row 1 damaged %0d", flipped,
               sh_occ_ded[word_c]);
      errors++;
    end
    model_order_check(0);
    for (int rid = 10; rid <= 12; rid += 2) begin
      c = new_cmd(OP_READ);
      c.rid = rid;
      expect_status(c, ST_OK);
    end

    // Deleting the lost rule rewrites its record, so the insert is placed
    delete_rule(11);
    wait_idle();
    wait_bitmap(1'b0);
    expect_status(rule_cmd(OP_INSERT, 13, 0, 150), ST_OK);
    wait_idle();
    model_order_check(0);
  endtask

  // ==========================================================================
  // Bound refresh from a damaged free bitmap word
  // ==========================================================================

  localparam int BoundLoadState = 10;
  localparam int BoundOffsets = 5;

  // Row bounds of a profile against the model: the priorities of the first
  // and last valid rule of each row, 0 for a row without one
  function automatic void check_bounds(int prof, string what);
    int list[$];
    profile_positions(prof, list);
    for (int i = 0; i < list.size(); i += SLOTS) begin
      int row = list[i] / SLOTS;
      int high = 0;
      int low = 0;
      bit any = 1'b0;
      for (int s = 0; s < SLOTS; s++) begin
        if (rec[row*SLOTS+s].state == SH_VALID) begin
          if (!any) high = rec[row*SLOTS+s].prio;
          low = rec[row*SLOTS+s].prio;
          any = 1'b1;
        end
      end
      if (sh_pb_high[row*PRIO_W+:PRIO_W] != PRIO_W'(high) ||
          sh_pb_low[row*PRIO_W+:PRIO_W] != PRIO_W'(low)) begin
        $display("ERROR: ", "%0s: row %0d bounds %0d to %0d, expected %0d to %0d", what, row,
                 sh_pb_high[row*PRIO_W+:PRIO_W], sh_pb_low[row*PRIO_W+:PRIO_W], high, low);
        errors++;
      end
    end
  endfunction

  // Two bits of the free bitmap word that holds the row's first valid rule:
  // that rule's bit and the last set bit of the word, or the next bit when
  // the rule is alone in it
  function automatic void bound_flip(int row);
    int first = -1;
    int last = -1;
    int word;
    for (int s = 0; s < SLOTS; s++) begin
      if (sh_occ_bits[row*SLOTS+s]) begin
        if (first < 0) first = row * SLOTS + s;
        if ((row * SLOTS + s) / VAL_DATA_W == first / VAL_DATA_W) last = row * SLOTS + s;
      end
    end
    if (first < 0) return;
    word = first / VAL_DATA_W;
    if (last == first) last = word * VAL_DATA_W + (first % VAL_DATA_W + 1) % VAL_DATA_W;
    u_sh.u_occ.occ_mem_q[word*LateOccW+first%VAL_DATA_W] ^= 1'b1;
    u_sh.u_occ.occ_mem_q[word*LateOccW+last%VAL_DATA_W] ^= 1'b1;
  endfunction

  // Rules of priority 100, 50 and 40, the last one placed with a double-bit
  // error in its row's free bitmap word raised in each cycle of that row's
  // bound refresh. Once the word is whole the bounds must match the rules,
  // and an insert of priority 45 must land between the rules of 50 and 40.
  task automatic directed_bound_bitmap(int pair, int prof, int offsets);
    for (int offset = 0; offset < offsets; offset++) begin
      int waited = 0;
      bit flipped = 1'b0;
      reset_dut();
      bind_pair(pair, prof);
      expect_status(rule_cmd(OP_INSERT, 10, prof, 100), ST_OK);
      expect_status(rule_cmd(OP_INSERT, 11, prof, 50), ST_OK);
      wait_idle();
      fork
        begin
          int spins = 0;
          do begin
            @(negedge clk);
            spins++;
          end while (u_ue.u_place.pl_state_q != BoundLoadState && spins < 10000);
          repeat (offset) @(negedge clk);
          bound_flip(int'(u_ue.u_place.pl_bnd_row_q));
          flipped = 1'b1;
        end
      join_none
      expect_status(rule_cmd(OP_INSERT, 12, prof, 40), ST_OK);
      wait_idle();
      while (!flipped || sh_occ_ded != '0 || u_sh.u_mnt.u_fix.fs_place_busy) begin
        @(negedge clk);
        wait_check(++waited, "the rebuild of a free bitmap word");
      end
      check_bounds(prof, $sformatf("bitmap error at bound refresh cycle %0d", offset));
      expect_status(rule_cmd(OP_INSERT, 13, prof, 45), ST_OK);
      wait_idle();
      check_bounds(prof, $sformatf("insert after bound refresh cycle %0d", offset));
    end
  endtask

  // ==========================================================================
  // BIND over a damaged free bitmap word
  // ==========================================================================

  localparam int BindDecodeState = 1;
  localparam int BindProfile = 3;

  // Two bits of the free bitmap word of row 0 flipped in the cycle the
  // BIND is decoded, so its check meets the damaged word
  function automatic void bind_flip(int pos, int pos2);
    u_sh.u_occ.occ_mem_q[(pos/VAL_DATA_W)*LateOccW+pos%VAL_DATA_W] ^= 1'b1;
    u_sh.u_occ.occ_mem_q[(pos2/VAL_DATA_W)*LateOccW+pos2%VAL_DATA_W] ^= 1'b1;
  endfunction

  task automatic bind_damaged(int pos, int pos2, int want, bit want_hold, string what);
    cmd_t c = new_cmd(OP_BIND);
    int holds = hold_reqs;
    logic [BIND_W-1:0] old_binding = ue_bind_state[0+:BIND_W];
    logic [BIND_W-1:0] want_binding = old_binding;
    bit flipped = 1'b0;
    c.pair = 0;
    c.prof = BindProfile;
    if (pos >= 0) begin
      fork
        begin
          int spins = 0;
          do begin
            @(negedge clk);
            spins++;
          end while (u_ue.u_exec.ex_state_q != BindDecodeState && spins < 10000);
          bind_flip(pos, pos2);
          flipped = 1'b1;
        end
      join_none
    end
    issue(c, -1);
    wait_idle();
    if (want == ST_OK) begin
      want_binding[BD_PROF_LSB+:PROF_W] = PROF_W'(BindProfile);
      want_binding[BD_BOUND] = 1'b1;
      want_binding[BD_WIDE] = prof_wide(BindProfile);
    end
    if (pos >= 0 && !flipped) begin
      $display("ERROR: ", "%0s: the word was not damaged", what);
      errors++;
    end
    if (last_status != want || ue_bind_state[0+:BIND_W] !== want_binding) begin
      $display("ERROR: ", "%0s: BIND status %0d, binding %h, expected %0d and %h", what,
               last_status, ue_bind_state[0+:BIND_W], want, want_binding);
      errors++;
    end
    if ((hold_reqs != holds) != want_hold) begin
      $display("ERROR: ", "%0s: %0d holds", what, hold_reqs - holds);
      errors++;
    end
    $display("%0s: BIND status %0d after %0d holds", what, last_status, hold_reqs - holds);
  endtask

  // Waits until every free bitmap word is whole, or damaged only over a lost
  // record and no longer waited for
  task automatic wait_bitmap(bit lost);
    int waited = 0;
    while ((lost ? (sh_occ_err != '0) : (sh_occ_ded != '0)) || u_sh.u_mnt.u_fix.fs_place_busy) begin
      @(negedge clk);
      wait_check(++waited, "the end of a free bitmap rebuild");
    end
  endtask

  // Rules of priority 100 and 200 lie in row 0, and their two bits make
  // the word read as an empty row. An empty pair reads as holding two rules.
  // A word over the lost record of a rule reads empty until the rule is
  // deleted, and the pair is bound once both rules are gone.
  task automatic directed_bind_bitmap();
    int pos_a;
    int pos_b;
    reset_dut();
    bind_pair(0, 0);
    expect_status(rule_cmd(OP_INSERT, 10, 0, 100), ST_OK);
    expect_status(rule_cmd(OP_INSERT, 11, 0, 200), ST_OK);
    wait_idle();
    pos_a = rid_pos[10];
    pos_b = rid_pos[11];
    if (pos_a / VAL_DATA_W != pos_b / VAL_DATA_W) begin
      $display("ERROR: ", "bind bitmap: rules at %0d and %0d lie in two words", pos_a, pos_b);
      errors++;
    end
    bind_damaged(pos_a, pos_b, ST_PAIR_NOT_EMPTY, 1'b1, "bind bitmap, pair with rules");
    wait_bitmap(1'b0);
    for (int rid = 10; rid <= 11; rid++) begin
      cmd_t c = new_cmd(OP_READ);
      c.rid = rid;
      expect_status(c, ST_OK);
    end
    wait_idle();

    reset_dut();
    bind_pair(0, 0);
    bind_damaged(3, 4, ST_OK, 1'b1, "bind bitmap, empty pair");
    wait_bitmap(1'b0);

    reset_dut();
    bind_pair(0, 0);
    expect_status(rule_cmd(OP_INSERT, 10, 0, 100), ST_OK);
    expect_status(rule_cmd(OP_INSERT, 11, 0, 200), ST_OK);
    wait_idle();
    pos_a = rid_pos[10];
    pos_b = rid_pos[11];
    lose_rule(10);
    bind_flip(pos_a, pos_b);
    @(negedge clk);
    wait_bitmap(1'b1);
    if (sh_occ_ded == '0) begin
      $display("ERROR: ", "bind bitmap: the word over a lost record was rebuilt");
      errors++;
    end
    bind_damaged(-1, -1, ST_PAIR_NOT_EMPTY, 1'b0, "bind bitmap, word over a lost record");
    delete_rule(10);
    wait_idle();
    wait_bitmap(1'b0);
    bind_damaged(-1, -1, ST_PAIR_NOT_EMPTY, 1'b0, "bind bitmap, rewritten record");
    delete_rule(11);
    wait_idle();
    bind_damaged(-1, -1, ST_OK, 1'b0, "bind bitmap, rules deleted");

    // The odd row of the pair, whose word the check reads as well
    reset_dut();
    bind_pair(0, 0);
    bind_damaged(SLOTS + 3, SLOTS + 4, ST_OK, 1'b1, "bind bitmap, empty pair, odd row");
    wait_bitmap(1'b0);

    reset_dut();
    bind_pair(0, 0);
    expect_status(rule_cmd(OP_INSERT, 10, 0, 100), ST_OK);
    expect_status(rule_cmd(OP_INSERT, 11, 0, 10), ST_OK);
    wait_idle();
    pos_b = rid_pos[11];
    if (pos_b < SLOTS) begin
      $display("ERROR: ", "bind bitmap: rule 11 at %0d, not in the odd row", pos_b);
      errors++;
    end
    lose_rule(11);
    delete_rule(10);
    wait_idle();

    // The rule's bit and the word's first check bit, so the word reads empty
    u_sh.u_occ.occ_mem_q[(pos_b/VAL_DATA_W)*LateOccW+pos_b%VAL_DATA_W] ^= 1'b1;
    u_sh.u_occ.occ_mem_q[(pos_b/VAL_DATA_W)*LateOccW+VAL_DATA_W] ^= 1'b1;
    @(negedge clk);
    wait_bitmap(1'b1);
    bind_damaged(-1, -1, ST_PAIR_NOT_EMPTY, 1'b0, "bind bitmap, odd row over a lost record");
    delete_rule(11);
    wait_idle();
    wait_bitmap(1'b0);
    bind_damaged(-1, -1, ST_OK, 1'b0, "bind bitmap, odd row rewritten");
  endtask

  // ==========================================================================
  // Placement beside a free bitmap word that waits on a lost record
  // ==========================================================================

  // Rules of priority 100, 200, 300, 10 and 20 are placed at 31, 15, 7, 47
  // and 39 of a narrow profile of two rows, and the record of the rule of
  // 300 is lost. A double-bit error in the free bitmap word of row 0 then
  // clears the bit of the rule of 100. The word cannot be rebuilt while the
  // record is lost, so the engine reads it as it is. Read that way, the gap
  // of priority 50 runs from 16 to 38 and its middle, 27, lies before the
  // rule of 100. An insert of priority 50 must be refused with LOST_RECORD.
  task automatic directed_occ_lost();
    cmd_t c;
    int   waited = 0;
    reset_dut();
    bind_pair(0, 0);
    expect_status(rule_cmd(OP_INSERT, 20, 0, 100), ST_OK, 31);
    expect_status(rule_cmd(OP_INSERT, 21, 0, 200), ST_OK, 15);
    expect_status(rule_cmd(OP_INSERT, 22, 0, 300), ST_OK, 7);
    expect_status(rule_cmd(OP_INSERT, 23, 0, 10), ST_OK, 47);
    expect_status(rule_cmd(OP_INSERT, 24, 0, 20), ST_OK, 39);
    wait_idle();
    lose_rule(22);
    c = new_cmd(OP_READ);
    c.rid = 22;
    expect_status(c, ST_LOST_RECORD);
    wait_idle();

    // The bit of slot 31 and the first check bit of the word
    u_sh.u_occ.occ_mem_q[31] ^= 1'b1;
    u_sh.u_occ.occ_mem_q[VAL_DATA_W] ^= 1'b1;
    while (!(sh_occ_ded[0] && !sh_occ_err[0] && !sh_occ_bits[31])) begin
      @(negedge clk);
      wait_check(++waited, "a free bitmap word waiting on a lost record");
    end

    expect_status(rule_cmd(OP_INSERT, 25, 0, 50), ST_LOST_RECORD);
    wait_idle();
    model_order_check(0);
    if (sh_occ_ded[0] == 1'b0) begin
      $display("ERROR: ", "bitmap word of row 0 rebuilt while a record of it is lost");
      errors++;
    end

    // Deleting the lost rule rewrites its record, the word is rebuilt and
    // the insert is placed after the rule of 100
    delete_rule(22);
    wait_idle();
    waited = 0;
    while (sh_occ_ded != '0) begin
      @(negedge clk);
      wait_check(++waited, "the rebuild of the free bitmap word after the rewrite");
    end
    expect_status(rule_cmd(OP_INSERT, 25, 0, 50), ST_OK);
    wait_idle();
    model_order_check(0);
    if (rid_pos[25] <= 31) begin
      $display("ERROR: ", "insert of priority 50 placed at %0d, before the rule of 100",
               rid_pos[25]);
      errors++;
    end
  endtask

  // ==========================================================================
  // Placement over index entries and row bounds of lost records
  // ==========================================================================

  // Row bound writes of the engine, and those marked unknown, by row
  int bound_writes [ROWS];
  int bound_unknown[ROWS];

  always @(posedge clk) begin
    if (rst_n && ue_sh_pb_wr_en) begin
      bound_writes[ue_sh_pb_wr_row]++;
      if (ue_sh_pb_wr_unk) bound_unknown[ue_sh_pb_wr_row]++;
    end
  end

  // Two bits of the priority index entry at a position, or of a row's high
  // bound
  function automatic void flip_entry(int pos, int bit_a, int bit_b);
    u_sh.u_prio.pi_mem_q[pos*LatePiW+bit_a] ^= 1'b1;
    u_sh.u_prio.pi_mem_q[pos*LatePiW+bit_b] ^= 1'b1;
  endfunction

  function automatic void flip_high_bound(int row, int bit_a, int bit_b);
    u_sh.u_prio.pb_mem_q[row*LatePbW+bit_a] ^= 1'b1;
    u_sh.u_prio.pb_mem_q[row*LatePbW+bit_b] ^= 1'b1;
  endfunction

  // Rules L, H and X (rule IDs 10, 11 and 12) in an empty narrow profile on
  // pair 0 lie in row 0, H first and L last (section 10.2), and the record
  // of one of them is lost unless the rule ID is negative
  task automatic lost_rule_setup(int prio_l, int prio_h, int prio_x, int lost_rid);
    cmd_t c = new_cmd(OP_READ);
    reset_dut();
    bind_pair(0, 0);
    expect_status(rule_cmd(OP_INSERT, 10, 0, prio_l), ST_OK, SLOTS - 1);
    expect_status(rule_cmd(OP_INSERT, 11, 0, prio_h), ST_OK);
    expect_status(rule_cmd(OP_INSERT, 12, 0, prio_x), ST_OK);
    wait_idle();
    if (!(rid_pos[11] < rid_pos[12] && rid_pos[12] < rid_pos[10] && rid_pos[10] < SLOTS)) begin
      $display("ERROR: ", "lost rule set-up: rules at %0d, %0d and %0d", rid_pos[11], rid_pos[12],
               rid_pos[10]);
      errors++;
    end
    if (lost_rid < 0) return;
    lose_rule(lost_rid);
    c.rid = lost_rid;
    expect_status(c, ST_LOST_RECORD);
    wait_idle();
  endtask

  task automatic expect_last(int want, string what);
    if (last_status != want) begin
      $display("ERROR: ", "%0s: status %0d, expected %0d", what, last_status, want);
      errors++;
    end
    $display("%0s: status %0d", what, last_status);
  endtask

  // Gap search over a damaged index entry or row bound whose record is lost:
  // the insert is refused with LOST_RECORD and nothing changes. A damaged
  // entry at a free position and the old copy's own entry are not read.
  task automatic directed_index_lost();
    int pos_x;
    int pos_y;
    int holds;

    // Entry of X reads 46 instead of 430, so N of 294 would go ahead of X
    lost_rule_setup(126, 991, 430, 12);
    pos_x = rid_pos[12];
    flip_entry(pos_x, 7, 8);
    expect_status(rule_cmd(OP_INSERT, 13, 0, 294), ST_LOST_RECORD);
    wait_idle();
    expect_last(ST_LOST_RECORD, "insert over the damaged entry of a lost rule");
    model_order_check(0);

    // The entry of H is damaged as well after the map answer, over a whole
    // record. The insert holds once for its rebuild and is then refused.
    lost_rule_setup(126, 991, 430, 12);
    flip_entry(rid_pos[12], 7, 8);
    holds = hold_reqs;
    fork
      begin
        int spins = 0;
        do begin
          @(negedge clk);
          spins++;
        end while (!sh_map_rd_valid && spins < 10000);
        flip_entry(rid_pos[11], 7, 8);
      end
    join_none
    expect_status(rule_cmd(OP_INSERT, 13, 0, 294), ST_LOST_RECORD);
    wait_idle();
    expect_last(ST_LOST_RECORD, "insert over a rebuildable entry and an entry of a lost rule");
    if (hold_reqs - holds != 1) begin
      $display("ERROR: ", "insert over a rebuildable entry: %0d holds, expected 1",
               hold_reqs - holds);
      errors++;
    end

    // Once X is deleted its record is rewritten and the entry rebuilt
    delete_rule(12);
    wait_idle();
    expect_status(rule_cmd(OP_INSERT, 13, 0, 294), ST_OK);
    wait_idle();
    expect_last(ST_OK, "insert after the lost rule was deleted");

    // High bound of row 0 reads 2 instead of 1090, so N of 917 would go
    // ahead of H
    lost_rule_setup(84, 1090, 508, 12);
    flip_high_bound(0, 6, 10);
    expect_status(rule_cmd(OP_INSERT, 13, 0, 917), ST_LOST_RECORD);
    wait_idle();
    expect_last(ST_LOST_RECORD, "insert over the damaged bound of a row with a lost record");
    model_order_check(0);
    delete_rule(12);
    wait_idle();
    expect_status(rule_cmd(OP_INSERT, 13, 0, 917), ST_OK);
    wait_idle();
    expect_last(ST_OK, "insert after the bound was refreshed");

    // A full MODIFY of X itself ignores its old copy's entry
    lost_rule_setup(126, 991, 430, 12);
    flip_entry(rid_pos[12], 7, 8);
    begin
      cmd_t c = rule_cmd(OP_MODIFY, 12, 0, 300);
      expect_status(c, ST_OK);
    end
    wait_idle();
    expect_last(ST_OK, "full MODIFY of the lost rule over its own damaged entry");

    // Y of 200 is placed between X and L and deleted, and its free slot's
    // record and entry are then damaged. The compare masks the free slot,
    // so N of 960 is placed between H and X.
    lost_rule_setup(126, 991, 430, -1);
    expect_status(rule_cmd(OP_INSERT, 14, 0, 200), ST_OK);
    wait_idle();
    pos_y = rid_pos[14];
    delete_rule(14);
    quiet_engine();
    flip_record(pos_y);
    flip_entry(pos_y, 7, 8);
    lock_pause = 1'b0;
    expect_status(rule_cmd(OP_INSERT, 13, 0, 960), ST_OK);
    wait_idle();
    expect_last(ST_OK, "insert beside a damaged entry of a free slot");
    if (rid_pos[13] >= rid_pos[12]) begin
      $display("ERROR: ", "insert of 960 at %0d, not ahead of the rule of 430 at %0d", rid_pos[13],
               rid_pos[12]);
      errors++;
    end
  endtask

  // Bound refresh of row 0 after a DELETE, when the entry of its last rule
  // or its free bitmap word is damaged over a lost record: the bound is
  // written once, marked unknown
  task automatic directed_bound_unknown();
    int writes;
    int unknown;
    for (int source = 0; source < 2; source++) begin
      lost_rule_setup(126, 991, 430, 10);
      if (source == 0) flip_entry(rid_pos[10], 7, 8);
      else begin
        // Free slots 0 and 1 of row 0 read as valid rules
        u_sh.u_occ.occ_mem_q[0] ^= 1'b1;
        u_sh.u_occ.occ_mem_q[1] ^= 1'b1;
      end
      repeat (4) @(negedge clk);
      writes  = bound_writes[0];
      unknown = bound_unknown[0];
      delete_rule(12);
      wait_idle();
      expect_last(ST_OK,
                  source ? "delete beside a damaged bitmap word" : "delete beside a damaged entry");
      if (bound_writes[0] - writes != 1 || bound_unknown[0] - unknown != 1) begin
        $display("ERROR: ", "%0s: %0d bound writes of row 0, %0d unknown, expected one unknown",
                 source ? "bitmap word" : "index entry", bound_writes[0] - writes,
                 bound_unknown[0] - unknown);
        errors++;
      end
    end

    // A lost record whose entry is whole leaves the bound known
    lost_rule_setup(126, 991, 430, 11);
    writes  = bound_writes[0];
    unknown = bound_unknown[0];
    delete_rule(12);
    wait_idle();
    if (bound_writes[0] == writes || bound_unknown[0] != unknown) begin
      $display("ERROR: ", "whole entries: %0d bound writes, %0d unknown", bound_writes[0] - writes,
               bound_unknown[0] - unknown);
      errors++;
    end
    check_bounds(0, "bound refresh beside a lost record with a whole entry");
    reset_dut();
  endtask

  // Every directed case, with pair 0 narrow (profile 0) and pair 1 wide
  // (profile 1)
  task automatic full_sequence();
    bind_pair(0, 0);
    bind_pair(1, 1);
    wait_idle();
    check_bindings();
    if (ue_prof_bound !== 16'h0003) begin
      $display("ERROR: ", "bound profiles %h", ue_prof_bound);
      errors++;
    end

    // Back-to-back tokens when the slot stream always accepts
    tok_ready_pct = 100;
    tok_gap_check = 1'b1;
    directed_placement();
    tok_gap_check = 1'b0;
    tok_ready_pct = 70;

    directed_refusals();
    directed_modify();
    tok_ready_pct = 100;
    tok_gap_check = 1'b1;
    directed_wide();
    tok_gap_check = 1'b0;
    tok_ready_pct = 70;
    directed_sec();
    directed_lost();
    lose_binding(0);
    directed_gap(1, 300);
    directed_late();
    directed_late_lost();
    directed_bound_bitmap(0, 0, BoundOffsets);
    directed_bound_bitmap(1, 1, 2);

    reset_dut();
    bind_pair(0, 0);
    bind_pair(1, 1);
    directed_full(0, 1000);
    directed_unknown(0, 1003, 1490);
    directed_moves(0, 1500);
    directed_full(1, 2000);
    directed_unknown(1, 2003, 2490);
    directed_moves(1, 2500);

    reset_dut();
    bind_pair(0, 0);
    bind_pair(1, 1);
    worst_chain(0, 3000);
    worst_chain(1, 3200);

    // Profiles over two pairs, so chains cross from one pair to the next
    reset_dut();
    bind_pair(0, 0);
    bind_pair(1, 0);
    worst_chain(0, 3000);
    directed_restore(0, 3300);
    directed_gap(0, 3400);
    reset_dut();
    bind_pair(0, 1);
    bind_pair(1, 1);
    directed_gap(1, 3600);

    // Update load over both pairs, narrow then wide
    reset_dut();
    bind_pair(0, 0);
    bind_pair(1, 0);
    load_rate(0, 3800);
    reset_dut();
    bind_pair(0, 1);
    bind_pair(1, 1);
    load_rate(1, 3800);

    // Full profile with commands queued behind each other
    reset_dut();
    bind_pair(0, 0);
    bind_pair(1, 0);
    full_profile_wait(0, 3800);

    // Two long chains back to back
    reset_dut();
    bind_pair(0, 0);
    bind_pair(1, 0);
    back_to_back(0, 3800);

    // Restoration after a burst at one priority stops on an idle table
    reset_dut();
    bind_pair(0, 0);
    bind_pair(1, 0);
    burst_quiet(0, 3800);

    // Reset in the middle of traffic, then random commands under rebuild locks
    issue(rule_cmd(OP_INSERT, 900, 0, 1));
    repeat (12) @(posedge clk);
    reset_dut();
    bind_pair(0, 0);
    bind_pair(1, 1);
    lock_run = 1'b1;
    random_mix(RandomCmds);
    lock_run = 1'b0;

    // Records lost in the middle of a chain and BINDs over damaged free
    // bitmap words, last so that the random cases above keep their commands
    reset_dut();
    bind_pair(0, 0);
    bind_pair(1, 1);
    lost_move(0, 3000, SLOTS - 6, 1'b0);
    lost_move(0, 3000, SLOTS + 4, 1'b1);
    lost_move(1, 3200, SLOTS / 2, 1'b1);
    directed_bind_bitmap();
    directed_index_lost();
    directed_bound_unknown();
  endtask

  // Update load alone, for share measurements, with every pair bound
  task automatic load_sequence();
    for (int p = 0; p < PAIRS; p++) bind_pair(p, 0);
    load_rate(0, 0);
    reset_dut();
    for (int p = 0; p < PAIRS; p++) bind_pair(p, 1);
    load_rate(1, 0);
  endtask

  // One pair and few rule IDs: the pair is narrow, then wide
  task automatic single_pair_sequence();
    bind_pair(0, 0);
    tok_ready_pct = 100;
    tok_gap_check = 1'b1;
    directed_placement();
    tok_gap_check = 1'b0;
    tok_ready_pct = 70;
    directed_refusals();
    directed_modify();
    directed_sec();
    directed_lost();
    directed_late();
    directed_late_lost();
    directed_bound_bitmap(0, 0, BoundOffsets);

    reset_dut();
    bind_pair(0, 1);
    directed_full(1, 0);
    delete_all();
    worst_chain(1, 0);
    lock_run = 1'b1;
    random_mix(RandomCmds / 2, 1);
    delete_all();
    bind_pair(0, 0);
    lock_run = 1'b0;
    full_profile_wait(0, 0);
    lock_run = 1'b1;
    random_mix(RandomCmds / 2, 0);
    lock_run = 1'b0;
    directed_bind_bitmap();
    directed_index_lost();
    directed_bound_unknown();
  endtask

  int seed = 32'h5eed_0ace;

  initial begin
    model_reset();
    array_reset();
    ss_bind_lost = '0;
    void'($value$plusargs("seed=%d", seed));
    void'($urandom(seed));
    void'($value$plusargs("load_updates=%d", load_updates));
    if ($value$plusargs("rs_share=%d", rs_share)) force u_ue.u_exec.u_seq.rs_share = 4'(rs_share);

    // Reset starts with a falling edge so that the asynchronous reset acts
    // before the first clock
    #1 rst_n = 1'b0;
    reset_dut();

    if ($test$plusargs("random_only")) begin
      bind_pair(0, 0);
      bind_pair(1, 1);
      lock_run = 1'b1;
      random_mix(RandomCmds);
      lock_run  = 1'b0;
      test_done = 1'b1;
      $display("%0d commands, %0d completions, %0d errors", cmd_count, cpl_count, errors);
      $display("RANDOM ONLY: %0s", errors ? "TEST FAILED" : "no TEST PASSED line");
      $finish;
    end
    if ($test$plusargs("full_wait_only")) begin
      for (int p = 0; p < PAIRS; p++) bind_pair(p, 0);
      full_profile_wait(0, 0);
      test_done = 1'b1;
      $display("%0d commands, %0d completions, %0d errors", cmd_count, cpl_count, errors);
      $display("FULL WAIT ONLY: %0s", errors ? "TEST FAILED" : "no TEST PASSED line");
      $finish;
    end
    if ($test$plusargs("burst_only")) begin
      for (int p = 0; p < PAIRS; p++) bind_pair(p, 0);
      burst_quiet(0, 0);
      reset_dut();
      for (int p = 0; p < PAIRS; p++) bind_pair(p, 1);
      burst_quiet(1, 0);
      test_done = 1'b1;
      $display("%0d commands, %0d completions, %0d errors", cmd_count, cpl_count, errors);
      $display("BURST ONLY: %0s", errors ? "TEST FAILED" : "no TEST PASSED line");
      $finish;
    end
    if ($test$plusargs("bound_only")) begin
      directed_bound_bitmap(0, 0, BoundOffsets);
      if (PAIRS > 1) directed_bound_bitmap(1, 1, 2);
      test_done = 1'b1;
      $display("%0d commands, %0d completions, %0d errors", cmd_count, cpl_count, errors);
      $display("BOUND ONLY: %0s", errors ? "TEST FAILED" : "no TEST PASSED line");
      $finish;
    end
    if ($test$plusargs("bind_only")) begin
      directed_bind_bitmap();
      test_done = 1'b1;
      $display("%0d commands, %0d completions, %0d errors", cmd_count, cpl_count, errors);
      $display("BIND ONLY: %0s", errors ? "TEST FAILED" : "no TEST PASSED line");
      $finish;
    end
`ifdef UE_PLACE_LOST_ONLY
    directed_index_lost();
    directed_bound_unknown();
    test_done = 1'b1;
    $display("%0d commands, %0d completions, %0d errors", cmd_count, cpl_count, errors);
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED");
    $finish;
`endif
`ifdef UE_OCC_LOST_ONLY
    directed_occ_lost();
    test_done = 1'b1;
    $display("%0d commands, %0d completions, %0d errors", cmd_count, cpl_count, errors);
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED");
    $finish;
`endif
    if ($test$plusargs("load_only")) begin
      load_sequence();
      test_done = 1'b1;
      $display("%0d commands, %0d completions, %0d errors", cmd_count, cpl_count, errors);
      $display("LOAD ONLY: %0s", errors ? "TEST FAILED" : "no TEST PASSED line");
      $finish;
    end
    // The directed and random cases assume the rule IDs of a small table, so
    // the full-size build runs the update load and the burst
    if (POSITIONS > FullSizeFrom) begin
      load_sequence();
      reset_dut();
      for (int p = 0; p < PAIRS; p++) bind_pair(p, 0);
      burst_quiet(0, 0);
      reset_dut();
      for (int p = 0; p < PAIRS; p++) bind_pair(p, 1);
      burst_quiet(1, 0);
      test_done = 1'b1;
      $display("%0d commands, %0d completions, %0d errors", cmd_count, cpl_count, errors);
      if (errors == 0) $display("TEST PASSED");
      else $display("TEST FAILED");
      $finish;
    end
    if (PAIRS > 1) full_sequence();
    else single_pair_sequence();
    check_bindings();

    // The last wait ends once the tokens of a restoration move have been
    // sent, which can be before the move's bound refresh, so the engine is
    // given the time of the restoration limit to go quiet
    begin
      int quiet_wait = 0;
      while (ue_busy && quiet_wait < QuietMoves * 64) begin
        @(posedge clk);
        quiet_wait++;
      end
    end
    if (ue_busy) begin
      $display("ERROR: ", "engine busy when idle");
      errors++;
    end
    if (event_count != cpl_count) begin
      $display("ERROR: ", "%0d statistics events for %0d completions", event_count, cpl_count);
      errors++;
    end

    // Every opcode completed at least once, and every status was seen
    for (int op = 1; op <= 6; op++) begin
      $display("op %0d statuses: %p, latency mean %0d max %0d cycles", op, outcome[op],
               lat_count[op] ? lat_sum[op] / lat_count[op] : 0, lat_max[op]);
      if (outcome[op][ST_OK] == 0) begin
        $display("ERROR: ", "opcode %0d never completed", op);
        errors++;
      end
    end
    for (int st = 0; st <= 7; st++) begin
      int seen;
      seen = 0;
      for (int op = 1; op <= 6; op++) seen += outcome[op][st];
      if (seen == 0) begin
        $display("ERROR: ", "status %0d never produced", st);
        errors++;
      end
    end
    $display("%0d moves (%0d in chains, %0d restoring), longest chain %0d, %0d answer checks",
             moves_total, moves_chain, moves_restore, moves_max, answer_checks);
    $display("%0d moves changed row, %0d changed pair, %0d refusals settled at completion",
             moves_cross_row, moves_cross_pair, either_refused);
    $display("%0d lock grants, %0d bindings sent again", lock_grants, resends);
    if (PAIRS > 1 && moves_cross_pair == 0) begin
      $display("ERROR: ", "no move crossed from one pair to the next");
      errors++;
    end
    if (moves_chain == 0 || answer_checks == 0 || lock_grants == 0 || resends == 0) begin
      $display("ERROR: ", "no chain move, answer check, lock grant or binding resend was made");
      errors++;
    end
    if (PAIRS > 1 && moves_restore == 0) begin
      $display("ERROR: ", "no restoration move was made");
      errors++;
    end
    $display("%0d lost records rewritten", lost_fixed_seen);
    if (erase_rows.size() != 0 || lost_fixed_seen == 0) begin
      $display("ERROR: ", "%0d lost record rewrites not reported, %0d reported", erase_rows.size(),
               lost_fixed_seen);
      errors++;
    end
    $display("lost at random: wide %0d even %0d odd %0d both, narrow %0d even %0d odd",
             lost_wide[0], lost_wide[1], lost_wide[2], lost_narrow[0], lost_narrow[1]);
    $display("%0d rewrites by DELETE, %0d by full MODIFY, %0d lock grants on a row awaiting one",
             erase_delete, erase_modify, erase_locked);
    if (lost_wide[0] == 0 || lost_wide[1] == 0 || lost_wide[2] == 0 || lost_narrow[0] == 0 ||
        lost_narrow[1] == 0 || erase_delete == 0 || erase_modify == 0 || erase_locked == 0) begin
      $display("ERROR: ", "a lost record case was never met");
      errors++;
    end
    $display("%0d commands, %0d completions, %0d errors", cmd_count, cpl_count, errors);
    test_done = 1'b1;
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED");
    $finish;
  end

endmodule
