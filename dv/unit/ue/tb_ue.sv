// ============================================================================
// tb_ue.sv: update engine and rule shadow against a rule-list model
// ============================================================================

module tb_ue;

  `include "dw_acl_defs.vh"

  localparam int WatchdogCycles = 3_000_000;
  localparam int RandomCmds = 4000;
  localparam int BeatW = 192;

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

  assign acl_init_done = ue_init_done;

  dw_ue u_ue (
      .clk               (clk),
      .rst_n             (rst_n),
      .acl_init_done     (acl_init_done),
      .rg_prof_ctrl      (rg_prof_ctrl),
      .s_cmd_tvalid      (s_cmd_tvalid),
      .s_cmd_tready      (s_cmd_tready),
      .s_cmd_tdata       (s_cmd_tdata),
      .s_cmd_tlast       (s_cmd_tlast),
      .m_cpl_tvalid      (m_cpl_tvalid),
      .m_cpl_tready      (m_cpl_tready),
      .m_cpl_tdata       (m_cpl_tdata),
      .m_cpl_tlast       (m_cpl_tlast),
      .ue_tok_valid      (ue_tok_valid),
      .ue_tok_ready      (ue_tok_ready),
      .ue_tok_data       (ue_tok_data),
      .ue_init_done      (ue_init_done),
      .ue_bind_state     (ue_bind_state),
      .ue_prof_bound     (ue_prof_bound),
      .ue_cpl_event      (ue_cpl_event),
      .ue_cpl_refused    (ue_cpl_refused),
      .ue_cpl_moves      (ue_cpl_moves),
      .ue_cpl_latency    (ue_cpl_latency),
      .ue_busy           (ue_busy),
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
      .sh_rec_rd_ded     (sh_rec_rd_ded),
      .ue_sh_map_en      (ue_sh_map_en),
      .ue_sh_map_we      (ue_sh_map_we),
      .ue_sh_map_rid     (ue_sh_map_rid),
      .ue_sh_map_data    (ue_sh_map_data),
      .sh_map_rd_valid   (sh_map_rd_valid),
      .sh_map_rd_data    (sh_map_rd_data),
      .sh_map_rd_ded     (sh_map_rd_ded),
      .ue_sh_pi_wr_en    (ue_sh_pi_wr_en),
      .ue_sh_pi_wr_pos   (ue_sh_pi_wr_pos),
      .ue_sh_pi_wr_prio  (ue_sh_pi_wr_prio),
      .ue_sh_pi_ld_en    (ue_sh_pi_ld_en),
      .ue_sh_pi_ld_row   (ue_sh_pi_ld_row),
      .sh_pi_row_prio    (sh_pi_row_prio),
      .ue_sh_pb_wr_en    (ue_sh_pb_wr_en),
      .ue_sh_pb_wr_row   (ue_sh_pb_wr_row),
      .ue_sh_pb_wr_high  (ue_sh_pb_wr_high),
      .ue_sh_pb_wr_low   (ue_sh_pb_wr_low),
      .sh_pb_high        (sh_pb_high),
      .sh_pb_low         (sh_pb_low),
      .ue_sh_occ_wr_en   (ue_sh_occ_wr_en),
      .ue_sh_occ_wr_pos  (ue_sh_occ_wr_pos),
      .ue_sh_occ_wr_value(ue_sh_occ_wr_value),
      .sh_occ_bits       (sh_occ_bits)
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
      .ue_sh_pb_wr_en    (ue_sh_pb_wr_en),
      .ue_sh_pb_wr_row   (ue_sh_pb_wr_row),
      .ue_sh_pb_wr_high  (ue_sh_pb_wr_high),
      .ue_sh_pb_wr_low   (ue_sh_pb_wr_low),
      .sh_pb_high        (sh_pb_high),
      .sh_pb_low         (sh_pb_low),
      .sh_pb_sec         (sh_pb_sec),
      .sh_pb_ded         (sh_pb_ded),
      .ue_sh_occ_wr_en   (ue_sh_occ_wr_en),
      .ue_sh_occ_wr_pos  (ue_sh_occ_wr_pos),
      .ue_sh_occ_wr_value(ue_sh_occ_wr_value),
      .sh_occ_bits       (sh_occ_bits),
      .sh_occ_sec        (sh_occ_sec),
      .sh_occ_ded        (sh_occ_ded)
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

  typedef struct {
    int state;
    bit lost;
    logic [KEY_BITS-1:0] value;
    logic [KEY_BITS-1:0] mask;
    int prio;
    int rid;
    logic [ACT_W-1:0] act;
    int seq;
  } rec_t;

  // Rule list of a profile as the specification orders it, kept apart from
  // the positions: higher priority first, then the earlier insert
  typedef struct {
    int rid;
    int prio;
    int seq;
    logic [KEY_BITS-1:0] value[2];
    logic [KEY_BITS-1:0] mask[2];
    logic [ACT_W-1:0] act;
  } rule_t;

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

  rec_t rec[POSITIONS];
  rule_t plist[PROFILES][$];
  int insert_seq = 0;
  int moves_total = 0;
  int moves_max = 0;
  int move_refusals = 0;
  int moves_cross_row = 0;
  int moves_cross_pair = 0;
  bit rid_used[RULE_IDS];
  int rid_pos[RULE_IDS];
  bit bind_bound[PAIRS];
  int bind_prof[PAIRS];
  bit bind_wide[PAIRS];

  // Expected tokens and completions, in order
  logic [TOK_W-1:0] exp_tok[$];
  int exp_tok_cmd[$];
  logic [CMD_DATA_W-1:0] exp_cpl[$][$];
  int exp_cpl_cmd[$];
  int cmd_count = 0;
  longint cmd_first_hs[int];
  int cmd_rid[int];
  longint tok_last_hs[int];

  function automatic void model_reset();
    for (int p = 0; p < POSITIONS; p++) begin
      rec[p].state = SH_EMPTY;
      rec[p].lost  = 1'b0;
      rec[p].value = '0;
      rec[p].mask  = '0;
      rec[p].prio  = 0;
      rec[p].rid   = 0;
      rec[p].act   = '0;
      rec[p].seq   = 0;
    end
    for (int p = 0; p < PROFILES; p++) plist[p].delete();
    for (int r = 0; r < RULE_IDS; r++) begin
      rid_used[r] = 1'b0;
      rid_pos[r]  = 0;
    end
    for (int p = 0; p < PAIRS; p++) begin
      bind_bound[p] = 1'b0;
      bind_prof[p]  = 0;
      bind_wide[p]  = 1'b0;
    end
  endfunction

  function automatic bit stride_match(logic [KEY_BITS-1:0] value, logic [KEY_BITS-1:0] mask,
                                      int stage, int word);
    logic [STRIDE-1:0] w = word[STRIDE-1:0];
    return ((w ^ value[stage*STRIDE+:STRIDE]) & mask[stage*STRIDE+:STRIDE]) == '0;
  endfunction

  // Profile positions in order: bound pairs by number; a narrow pair gives
  // its even row then its odd row, a wide pair its even row
  function automatic void profile_positions(int prof, ref int list[$]);
    list.delete();
    for (int p = 0; p < PAIRS; p++) begin
      if (bind_bound[p] && bind_prof[p] == prof) begin
        for (int s = 0; s < SLOTS; s++) list.push_back((2 * p) * SLOTS + s);
        if (!bind_wide[p]) for (int s = 0; s < SLOTS; s++) list.push_back((2 * p + 1) * SLOTS + s);
      end
    end
  endfunction

  // Placement: returns status, and the position when OK
  function automatic int model_place(int prof, int prio, bit excl, int excl_pos, output int pos);
    int list[$];
    int a = -1;
    int b;
    int mid;
    int o_idx = -1;
    bit any_free = 1'b0;
    profile_positions(prof, list);
    b   = list.size();
    pos = 0;
    foreach (list[i]) begin
      bit valid = (rec[list[i]].state == SH_VALID) && !(excl && list[i] == excl_pos);
      if (rec[list[i]].state != SH_VALID) any_free = 1'b1;
      if (excl && list[i] == excl_pos) o_idx = i;
      if (valid && rec[list[i]].prio >= prio) a = i;
      if (valid && rec[list[i]].prio < prio && b == list.size()) b = i;
    end
    if (!any_free) return ST_TABLE_FULL;
    if (b - a < 2) return ST_MOVE_NEEDED;
    mid = (a + b) / 2;
    if (excl && mid == o_idx) begin
      if (o_idx + 1 < b) mid = o_idx + 1;
      else if (o_idx - 1 > a) mid = o_idx - 1;
      else return ST_MOVE_NEEDED;
    end
    pos = list[mid];
    return ST_OK;
  endfunction

  function automatic bit pos_lost(int pos, bit wide);
    return rec[pos].lost || (wide && rec[pos+SLOTS].lost);
  endfunction

  // True when no record from list[first] to list[last] was lost
  function automatic bit chain_clear(ref int list[$], input int first, input int last,
                                     input bit wide);
    for (int i = first; i <= last; i++) if (pos_lost(list[i], wide)) return 1'b0;
    return 1'b1;
  endfunction

  // Column tokens and records of one move; the old bits at dst are whatever
  // the model holds there, empty or a stale rule
  function automatic void model_move_one(int src, int dst, bit wide, int cmd);
    logic [KEY_BITS-1:0] value[2];
    logic [KEY_BITS-1:0] mask[2];
    int rid = rec[src].rid;
    int dst_row = dst / SLOTS;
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
    exp_tok.push_back(tok_act(dst, rec[src].act, rid));
    exp_tok_cmd.push_back(cmd);
    push_columns(dst, wide, value, mask, cmd);
    exp_tok.push_back(tok_valid(1'b1, dst, 1'b1, src, wide, 1'b0, rid));
    exp_tok_cmd.push_back(cmd);
    for (int q = 0; q < (wide ? 2 : 1); q++) begin
      rec[dst+q*SLOTS] = rec[src+q*SLOTS];
      rec[dst+q*SLOTS].state = SH_VALID;
      rec[src+q*SLOTS].state = SH_STALE;
    end
    rid_pos[rid] = dst;
    if (src / SLOTS != dst / SLOTS) moves_cross_row++;
    if (src / SLOTS / 2 != dst / SLOTS / 2) moves_cross_pair++;
  endfunction

  // Moves toward the nearer vacancy (the one before the boundary on a tie),
  // skipping a side whose chain holds a lost record. Returns OK with the
  // target and move count, or LOST_RECORD with nothing changed.
  function automatic int model_moves(int prof, int prio, bit excl, int excl_pos, bit wide, int cmd,
                                     output int tgt, output int moves);
    int list[$];
    int a = -1;
    int lo = -1;
    int hi = -1;
    bit down_ok;
    bit up_ok;
    bit pick_down;
    bit use_down;
    profile_positions(prof, list);
    tgt   = 0;
    moves = 0;
    foreach (list[i]) begin
      bit valid = (rec[list[i]].state == SH_VALID) && !(excl && list[i] == excl_pos);
      if (valid && rec[list[i]].prio >= prio) a = i;
    end
    for (int i = a - 1; i >= 0 && lo < 0; i--) if (rec[list[i]].state != SH_VALID) lo = i;
    for (int i = a + 1; i < list.size() && hi < 0; i++) if (rec[list[i]].state != SH_VALID) hi = i;
    down_ok = (lo >= 0);
    up_ok = (hi >= 0);
    pick_down = down_ok && (!up_ok || (a - lo) <= (hi - a - 1));
    if (pick_down && chain_clear(list, lo, a, wide)) use_down = 1'b1;
    else if (!pick_down && up_ok && chain_clear(list, a + 1, hi, wide)) use_down = 1'b0;
    else if (pick_down && up_ok && chain_clear(list, a + 1, hi, wide)) use_down = 1'b0;
    else if (!pick_down && down_ok && chain_clear(list, lo, a, wide)) use_down = 1'b1;
    else begin
      move_refusals++;
      return ST_LOST_RECORD;
    end
    if (use_down) begin
      for (int i = lo + 1; i <= a; i++) model_move_one(list[i], list[i-1], wide, cmd);
      tgt   = list[a];
      moves = a - lo;
    end else begin
      for (int i = hi - 1; i > a; i--) model_move_one(list[i], list[i+1], wide, cmd);
      tgt   = list[a+1];
      moves = hi - a - 1;
    end
    moves_total += moves;
    if (moves > moves_max) moves_max = moves;
    return ST_OK;
  endfunction

  // Valid rules of a profile in position order must follow the rule order
  function automatic void model_order_check(int prof);
    int list[$];
    int last = -1;
    profile_positions(prof, list);
    foreach (list[i]) begin
      if (rec[list[i]].state == SH_VALID) begin
        if (last >= 0 && (rec[list[i]].prio > rec[last].prio ||
                          (rec[list[i]].prio == rec[last].prio && rec[list[i]].seq < rec[last].seq)))
        begin
          $display("ERROR: ", "profile %0d rule order broken at position %0d", prof, list[i]);
          errors++;
        end
        last = list[i];
      end
    end
  endfunction

  // ==========================================================================
  // Lookup answers from the rule list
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

  function automatic bit rule_match(rule_t r, key_t k);
    return (((k.half[0] ^ r.value[0]) & r.mask[0]) == '0) &&
        (((k.half[1] ^ r.value[1]) & r.mask[1]) == '0);
  endfunction

  function automatic answer_t list_answer(int prof, key_t k);
    answer_t best;
    int best_prio = -1;
    int best_seq = 0;
    best.rid = -1;
    best.act = '0;
    foreach (plist[prof][i]) begin
      rule_t r = plist[prof][i];
      if (rule_match(
              r, k
          ) && (r.prio > best_prio || (r.prio == best_prio && r.seq < best_seq))) begin
        best.rid  = r.rid;
        best.act  = r.act;
        best_prio = r.prio;
        best_seq  = r.seq;
      end
    end
    return best;
  endfunction

  // Keys for a command: each hits a random rule of the profile where it can,
  // with the wildcard bits random
  function automatic void pick_keys(int cmd, int prof, rule_t extra);
    cmd_keys[cmd] = {};
    for (int i = 0; i < CheckKeys; i++) begin
      key_t  k;
      rule_t r;
      k.half[0] = KEY_BITS'(rand_beat());
      k.half[1] = KEY_BITS'(rand_beat());
      if (i == 0) r = extra;
      else if (plist[prof].size() != 0 && i != CheckKeys - 1)
        r = plist[prof][$urandom_range(0, plist[prof].size()-1)];
      else r.rid = -1;
      if (r.rid >= 0) begin
        for (int q = 0; q < 2; q++) k.half[q] = (r.value[q] & r.mask[q]) | (k.half[q] & ~r.mask[q]);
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

  function automatic int plist_find(int prof, int rid);
    foreach (plist[prof][i]) if (plist[prof][i].rid == rid) return i;
    return -1;
  endfunction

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

  // Column tokens of a rule written at pos; the old bits come from the
  // records of the target slot
  function automatic void push_columns(int pos, bit wide, logic [KEY_BITS-1:0] value[2],
                                       logic [KEY_BITS-1:0] mask[2], int cmd);
    int row = pos / SLOTS;
    int slot = pos % SLOTS;
    int pair = row / 2;
    logic [1:0] rowen = wide ? 2'b11 : (row % 2 == 1 ? 2'b10 : 2'b01);
    for (int w = 0; w < n_words; w++) begin
      logic [TOK_W-1:0] t;
      t = '0;
      t[TOK_KIND_W-1:0] = TK_COL;
      t[TC_PAIR+:PAIR_W] = PAIR_W'(pair);
      t[TC_ROWEN+:2] = rowen;
      t[TC_SLOT+:SLOT_W] = SLOT_W'(slot);
      t[TC_WORD+:WORD_W] = WORD_W'(w);
      for (int q = 0; q < 2; q++) begin
        if (rowen[q]) begin
          int old_pos = (2 * pair + q) * SLOTS + slot;
          for (int j = 0; j < n_stages; j++) begin
            bit new_bit;
            bit old_bit;
            new_bit = stride_match(value[q], mask[q], j, w);
            old_bit = (rec[old_pos].state != SH_EMPTY) &&
                stride_match(rec[old_pos].value, rec[old_pos].mask, j, w);
            t[TC_NEW0+q*2*STAGES+j] = new_bit;
            t[TC_FLIP0+q*2*STAGES+j] = new_bit ^ old_bit;
          end
        end
      end
      exp_tok.push_back(t);
      exp_tok_cmd.push_back(cmd);
    end
  endfunction

  function automatic logic [CMD_DATA_W-1:0] cpl_header(cmd_t c, int status);
    logic [CMD_DATA_W-1:0] h = '0;
    h[CPL_OP_LSB+:8] = c.op[7:0];
    h[CPL_STATUS_LSB+:8] = status[7:0];
    h[CPL_TAG_LSB+:16] = c.tag[15:0];
    h[CPL_RID_LSB+:12] = c.rid[11:0];
    return h;
  endfunction

  // Applies one command to the model, queues its tokens and completion, and
  // returns the status
  function automatic int model_cmd(cmd_t c, int cmd, output int out_pos);
    logic [CMD_DATA_W-1:0] beats[$];
    logic [CMD_DATA_W-1:0] h;
    int status = ST_OK;
    int expected_beats;
    int pos = 0;
    int tgt = 0;
    int moves = 0;
    int prof = c.prof;
    rule_t new_rule;
    bit is_rule = (c.op == OP_INSERT) || (c.op == OP_MODIFY && !c.actonly);
    out_pos = -1;

    // The rule as the list holds it, and the keys checked at every token
    new_rule.rid = c.rid;
    new_rule.prio = c.prio;
    new_rule.seq = insert_seq;
    new_rule.act = c.act;
    new_rule.value[0] = c.data[0][KEY_BITS-1:0];
    new_rule.mask[0] = c.data[c.wide?2 : 1][KEY_BITS-1:0];
    new_rule.value[1] = c.wide ? c.data[1][KEY_BITS-1:0] : '0;
    new_rule.mask[1] = c.wide ? c.data[3][KEY_BITS-1:0] : '0;
    if (c.op != OP_INSERT && c.op != OP_BIND && c.op != OP_FENCE && c.rid < RULE_IDS &&
        rid_used[c.rid])
      prof = bind_prof[rid_pos[c.rid]/SLOTS/2];
    if (prof < 0 || prof >= PROFILES) prof = 0;
    cmd_prof[cmd] = prof;
    pick_keys(cmd, prof, is_rule ? new_rule : plist[prof].size() != 0 ? plist[prof][0] : new_rule);
    record_answers(cmd, 1'b0);

    expected_beats = is_rule ? (c.wide ? 5 : 3) : 1;
    if (c.op < 1 || c.op > 6 || c.beats != expected_beats ||
        (c.op <= OP_READ && c.rid >= RULE_IDS) || (c.op == OP_BIND && c.pair >= PAIRS))
      status = ST_MALFORMED;
    else if (c.op == OP_BIND) begin
      bit busy = 1'b0;
      for (int s = 0; s < 2 * SLOTS; s++) if (rec[2*c.pair*SLOTS+s].state == SH_VALID) busy = 1'b1;
      if (busy) status = ST_PAIR_NOT_EMPTY;
      else begin
        logic [TOK_W-1:0] t = '0;
        bind_bound[c.pair] = !c.unbind;
        bind_prof[c.pair] = c.unbind ? 0 : c.prof;
        bind_wide[c.pair] = !c.unbind && prof_wide(c.prof);
        t[TOK_KIND_W-1:0] = TK_BIND;
        t[TB_PAIR+:PAIR_W] = PAIR_W'(c.pair);
        t[TB_BOUND] = bind_bound[c.pair];
        t[TB_PROF+:PROF_W] = PROF_W'(bind_prof[c.pair]);
        t[TB_WIDE] = bind_wide[c.pair];
        exp_tok.push_back(t);
        exp_tok_cmd.push_back(cmd);
      end
    end else if (c.op == OP_INSERT) begin
      if (rid_used[c.rid]) status = ST_RID_IN_USE;
      else if (c.wide != prof_wide(c.prof)) status = ST_WRONG_WIDTH;
      else status = model_place(c.prof, c.prio, 1'b0, 0, tgt);
      if (status == ST_MOVE_NEEDED)
        status = model_moves(c.prof, c.prio, 1'b0, 0, c.wide, cmd, tgt, moves);
    end else if (c.op != OP_FENCE) begin
      if (!rid_used[c.rid]) status = ST_RID_UNKNOWN;
      else begin
        pos = rid_pos[c.rid];
        if (c.op == OP_MODIFY && c.prof != bind_prof[pos/SLOTS/2]) status = ST_MALFORMED;
        else if ((c.op == OP_READ || (c.op == OP_MODIFY && c.actonly)) && rec[pos].lost)
          status = ST_LOST_RECORD;
        else if (c.op == OP_MODIFY && !c.actonly && c.wide != prof_wide(c.prof))
          status = ST_WRONG_WIDTH;
        else if (c.op == OP_MODIFY && !c.actonly) begin
          status = model_place(c.prof, c.prio, 1'b1, pos, tgt);
          if (status == ST_MOVE_NEEDED) begin
            status = model_moves(c.prof, c.prio, 1'b1, pos, c.wide, cmd, tgt, moves);
            pos = rid_pos[c.rid];
          end
        end
      end
    end

    // A target whose record was lost is refused
    if (status == ST_OK && is_rule) begin
      bit wide_t = c.wide;
      if (rec[tgt].lost || (wide_t && rec[tgt+SLOTS].lost)) status = ST_LOST_RECORD;
    end

    h = cpl_header(c, status);
    if (status == ST_OK) begin
      case (c.op)
        OP_INSERT, OP_MODIFY: begin
          if (is_rule) begin
            logic [KEY_BITS-1:0] value[2];
            logic [KEY_BITS-1:0] mask[2];
            int row = tgt / SLOTS;
            int old_wide = c.wide;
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
            exp_tok.push_back(tok_act(tgt, c.act, c.rid));
            exp_tok_cmd.push_back(cmd);
            push_columns(tgt, c.wide, value, mask, cmd);
            if (c.op == OP_INSERT)
              exp_tok.push_back(tok_valid(1'b1, tgt, 1'b0, 0, c.wide, 1'b1, c.rid));
            else exp_tok.push_back(tok_valid(1'b1, tgt, 1'b1, pos, c.wide, 1'b0, c.rid));
            exp_tok_cmd.push_back(cmd);

            // Old copy goes stale, new records become valid
            if (c.op == OP_MODIFY) begin
              rec[pos].state = SH_STALE;
              if (old_wide) rec[pos+SLOTS].state = SH_STALE;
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
            for (int q = 0; q < 2; q++) begin
              int p = (2 * (row / 2) + q) * SLOTS + tgt % SLOTS;
              if (c.wide || (row % 2 == q)) rec[p].seq = insert_seq;
            end
            if (c.op == OP_MODIFY) plist[c.prof].delete(plist_find(c.prof, c.rid));
            plist[c.prof].push_back(new_rule);
            insert_seq++;
            rid_used[c.rid] = 1'b1;
            rid_pos[c.rid] = tgt;
            h[CPL_POS_LSB+:16] = 16'(tgt);
            h[CPL_MOVES_LSB+:8] = (moves > 255) ? 8'd255 : 8'(moves);
            out_pos = tgt;
          end else begin
            exp_tok.push_back(tok_act(pos, c.act, c.rid));
            exp_tok_cmd.push_back(cmd);
            rec[pos].act = c.act;
            if (bind_wide[pos/SLOTS/2]) rec[pos+SLOTS].act = c.act;
            plist[prof][plist_find(prof, c.rid)].act = c.act;
            h[CPL_POS_LSB+:16] = 16'(pos);
            out_pos = pos;
          end
        end

        OP_DELETE: begin
          bit wide_r = bind_wide[pos/SLOTS/2];
          exp_tok.push_back(tok_valid(1'b0, 0, 1'b1, pos, wide_r, 1'b0, c.rid));
          exp_tok_cmd.push_back(cmd);
          rec[pos].state = SH_STALE;
          if (wide_r) rec[pos+SLOTS].state = SH_STALE;
          rid_used[c.rid] = 1'b0;
          plist[prof].delete(plist_find(prof, c.rid));
        end

        OP_READ: begin
          bit wide_r = bind_wide[pos/SLOTS/2];
          h[CPL_POS_LSB+:16] = 16'(pos);
          h[CPL_PRIO_LSB+:16] = 16'(rec[pos].prio);
          h[CPL_PROF_LSB+:4] = 4'(bind_prof[pos/SLOTS/2]);
          h[CPL_WIDE] = wide_r;
          h[CPL_ACT_LSB+:64] = rec[pos].act;
          beats.push_back(h);
          if (wide_r) begin
            beats.push_back(CMD_DATA_W'(rec[pos].value & rec[pos].mask));
            beats.push_back(CMD_DATA_W'(rec[pos+SLOTS].value & rec[pos+SLOTS].mask));
            beats.push_back(CMD_DATA_W'(rec[pos].mask));
            beats.push_back(CMD_DATA_W'(rec[pos+SLOTS].mask));
          end else begin
            beats.push_back(CMD_DATA_W'(rec[pos].value & rec[pos].mask));
            beats.push_back(CMD_DATA_W'(rec[pos].mask));
          end
          out_pos = pos;
        end

        default: ;
      endcase
    end
    if (beats.size() == 0) beats.push_back(h);
    record_answers(cmd, 1'b1);
    if (status == ST_OK && c.op != OP_BIND && c.op != OP_FENCE) model_order_check(prof);
    exp_cpl.push_back(beats);
    exp_cpl_cmd.push_back(cmd);
    return status;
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
    for (int b = 0; b < c.beats; b++) begin
      bit accepted = 1'b0;
      int gap = $urandom_range(0, cmd_gap_max);
      repeat (gap) @(negedge clk);
      s_cmd_tvalid = 1'b1;
      s_cmd_tdata  = (b == 0) ? cmd_header(c) : CMD_DATA_W'(c.data[(b-1)%4]);
      s_cmd_tlast  = (b == c.beats - 1);
      while (!accepted) begin
        accepted = s_cmd_tready;
        @(negedge clk);
      end
      if (b == 0) cmd_first_hs[cmd] = cycle - 1;
      s_cmd_tvalid = 1'b0;
      s_cmd_tlast  = 1'b0;
    end
  endtask

  // One driver process models and sends every command, so the model and the
  // bus functional code have a single call site each
  cmd_t cmd_q[$];
  int want_status_q[$];
  int want_pos_q[$];
  int cmds_queued = 0;
  int cmds_modelled = 0;
  int last_status;
  int last_pos;
  bit driver_sending = 1'b0;
  int outcome[7][9];

  initial begin
    forever begin
      cmd_t c;
      int   cmd;
      int   want_status;
      int   want_pos;
      int   status;
      int   pos;
      while (cmd_q.size() == 0) @(negedge clk);
      c = cmd_q.pop_front();
      want_status = want_status_q.pop_front();
      want_pos = want_pos_q.pop_front();
      cmd = cmd_count;
      cmd_count++;
      cmd_rid[cmd] = c.rid;
      c.tag = $urandom_range(0, 65535);
      status = model_cmd(c, cmd, pos);
      if (want_status >= 0 && status != want_status) begin
        $display("ERROR: ", "model gives status %0d for op %0d rid %0d, directed test wants %0d",
                 status, c.op, c.rid, want_status);
        errors++;
      end
      if (want_pos != -2 && pos != want_pos) begin
        $display("ERROR: ", "model places rid %0d at %0d, directed test wants %0d", c.rid, pos,
                 want_pos);
        errors++;
      end
      if (c.op >= 1 && c.op <= 6 && status >= 0 && status <= 8) outcome[c.op][status]++;
      last_status = status;
      last_pos = pos;
      cmds_modelled++;
      driver_sending = 1'b1;
      send_cmd(c, cmd);
      driver_sending = 1'b0;
    end
  end

  // Queues a command and returns once the model has taken it
  task automatic issue(cmd_t c, int want_status = -1, int want_pos = -2);
    int ticket;
    cmd_q.push_back(c);
    want_status_q.push_back(want_status);
    want_pos_q.push_back(want_pos);
    cmds_queued++;
    ticket = cmds_queued;
    while (cmds_modelled < ticket) @(negedge clk);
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

  task automatic wait_idle();
    int guard = 0;
    while (cmds_modelled != cmds_queued) @(negedge clk);
    while ((exp_cpl.size() != 0 || exp_tok.size() != 0) && guard < 100000) begin
      @(posedge clk);
      guard++;
    end
    repeat (4) @(posedge clk);
    if (exp_cpl.size() != 0 || exp_tok.size() != 0) begin
      $display("ERROR: ", "engine did not finish: %0d completions and %0d tokens outstanding",
               exp_cpl.size(), exp_tok.size());
      errors++;
    end
  endtask

  // ==========================================================================
  // Token sink and checks
  // ==========================================================================

  int tok_ready_pct = 70;
  bit tok_gap_check = 1'b0;
  longint tok_prev_hs = -10;
  int tok_prev_cmd = -1;
  bit arr[ROWS][STAGES][WORDS][SLOTS];
  bit tb_valid[POSITIONS];
  int tb_rid[POSITIONS];
  logic [ACT_W-1:0] tb_act[POSITIONS];
  bit tb_bound[PAIRS];
  int tb_bprof[PAIRS];
  bit tb_bwide[PAIRS];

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

  always @(posedge clk) ue_tok_ready <= ($urandom_range(0, 99) < tok_ready_pct);

  always @(posedge clk) begin
    if (rst_n && ue_tok_valid && ue_tok_ready) begin
      if (exp_tok.size() == 0) begin
        $display("ERROR: ", "unexpected token %h", ue_tok_data);
        errors++;
      end else begin
        logic [TOK_W-1:0] want;
        int cmd;
        want = exp_tok.pop_front();
        cmd  = exp_tok_cmd.pop_front();
        if (ue_tok_data !== want) begin
          $display("ERROR: ", "command %0d (rid %0d) token\n  got  %h\n  want %h", cmd,
                   cmd_rid[cmd], ue_tok_data, want);
          errors++;
        end
        if (tok_gap_check && cmd == tok_prev_cmd && cycle != tok_prev_hs + 1) begin
          $display("ERROR: ", "command %0d tokens not on consecutive cycles (%0d, %0d)", cmd,
                   tok_prev_hs, cycle);
          errors++;
        end
        tok_prev_hs = cycle;
        tok_prev_cmd = cmd;
        tok_last_hs[cmd] = cycle;

        // Answers at every token that can change one
        apply_late(ue_tok_data);
        if (ue_tok_data[TOK_KIND_W-1:0] == TK_VALID || ue_tok_data[TOK_KIND_W-1:0] == TK_ACT)
          check_answers(cmd, exp_tok_cmd.size() == 0 || exp_tok_cmd[0] != cmd);
      end

      // Flips against the array contents the tokens have built
      if (ue_tok_data[TOK_KIND_W-1:0] == TK_COL) begin
        int pair;
        int slot;
        int word;
        pair = int'(ue_tok_data[TC_PAIR+:PAIR_W]);
        slot = int'(ue_tok_data[TC_SLOT+:SLOT_W]);
        word = int'(ue_tok_data[TC_WORD+:WORD_W]);
        for (int q = 0; q < 2; q++) begin
          if (ue_tok_data[TC_ROWEN+q]) begin
            for (int j = 0; j < n_stages; j++) begin
              bit new_bit;
              bit flip;
              new_bit = ue_tok_data[TC_NEW0+q*2*STAGES+j];
              flip = ue_tok_data[TC_FLIP0+q*2*STAGES+j];
              if (flip != (new_bit ^ arr[2*pair+q][j][word][slot])) begin
                $display("ERROR: ", "flip bit wrong: row %0d stage %0d word %0d slot %0d",
                         2 * pair + q, j, word, slot);
                errors++;
              end
              arr[2*pair+q][j][word][slot] = new_bit;
            end
          end
        end
      end
    end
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
  int cpl_count = 0;
  longint lat_sum[7];
  longint lat_max[7];
  int lat_count[7];
  int event_count = 0;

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
        if (exp_cpl.size() == 0) begin
          $display("ERROR: ", "unexpected completion %h", cpl_beats[0]);
          errors++;
        end else begin
          logic [CMD_DATA_W-1:0] want[$];
          int cmd;
          int op;
          want = exp_cpl.pop_front();
          cmd  = exp_cpl_cmd.pop_front();
          if (cpl_beats.size() != want.size()) begin
            $display("ERROR: ", "command %0d completion has %0d beats, want %0d", cmd,
                     cpl_beats.size(), want.size());
            errors++;
          end else begin
            foreach (want[i]) begin
              if (cpl_beats[i] !== want[i]) begin
                $display("ERROR: ", "command %0d completion beat %0d\n  got  %h\n  want %h", cmd,
                         i, cpl_beats[i], want[i]);
                errors++;
              end
            end
          end

          // Every token up to this command must have entered the slot stream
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
          op = int'(want[0][CPL_OP_LSB+:8]);
          if (op >= 1 && op <= 6) begin
            lat_sum[op] += first_valid - cmd_first_hs[cmd];
            lat_count[op]++;
            if (first_valid - cmd_first_hs[cmd] > lat_max[op])
              lat_max[op] = first_valid - cmd_first_hs[cmd];
          end
          exp_refused.push_back(want[0][CPL_STATUS_LSB+:8] != ST_OK);
          exp_moves.push_back(int'(want[0][CPL_MOVES_LSB+:8]));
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
        if (ue_cpl_latency != 16'(lat) || ue_cpl_refused != refused || ue_cpl_moves != 8'(moves))
        begin
          $display("ERROR: ", "statistics: latency %0d refused %0d moves %0d, want %0d %0d %0d",
                   ue_cpl_latency, ue_cpl_refused, ue_cpl_moves, lat, refused, moves);
          errors++;
        end
      end
    end
  end

  bit test_done = 1'b0;


  // A failed concurrent assertion stops the simulation before the summary
  final if (!test_done) $display("TEST FAILED");

  // ==========================================================================
  // Watchdog
  // ==========================================================================

  initial begin
    repeat (WatchdogCycles) @(posedge clk);
    $display("ERROR: watchdog expired at cycle %0d", cycle);
    $display("TEST FAILED");
    test_done = 1'b1;
    $finish;
  end

  // ==========================================================================
  // Sequences
  // ==========================================================================

  // Reset lands between command packets, with earlier commands still in flight
  task automatic reset_dut();
    longint start;
    while (cmds_modelled != cmds_queued || driver_sending) @(negedge clk);
    rst_n <= 1'b0;
    cpl_beats.delete();
    repeat (3) @(posedge clk);
    model_reset();
    array_reset();
    exp_tok.delete();
    exp_tok_cmd.delete();
    exp_cpl.delete();
    exp_cpl_cmd.delete();
    exp_latency.delete();
    exp_refused.delete();
    exp_moves.delete();
    rst_n <= 1'b1;
    start = cycle;
    while (!ue_init_done) @(posedge clk);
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

  // Placement order in an empty narrow profile of two rows (N = 2*SLOTS)
  task automatic directed_placement();
    int n = 2 * SLOTS;
    expect_status(rule_cmd(OP_INSERT, 10, 0, 100), ST_OK, (n - 1) / 2);
    expect_status(rule_cmd(OP_INSERT, 11, 0, 200), ST_OK, ((n - 1) / 2 - 1) / 2);
    expect_status(rule_cmd(OP_INSERT, 12, 0, 50), ST_OK, ((n - 1) / 2 + n) / 2);
    expect_status(rule_cmd(OP_INSERT, 13, 0, 100), ST_OK,
                  ((n - 1) / 2 + ((n - 1) / 2 + n) / 2) / 2);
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

  // Single-bit errors in a record and a map entry are corrected on read and
  // written back, so a second flip in the same words is corrected again
  task automatic directed_sec();
    cmd_t c;
    int   pos = rid_pos[10];
    int   row = pos / SLOTS;
    int   addr = (row / 2) * SLOTS + pos % SLOTS;
    for (int round = 0; round < 2; round++) begin
      wait_idle();
      if (row % 2 == 0) begin
        u_sh.u_rec.g_bank[0].u_meta_ram.g_model.ram_mem[addr][5+round] ^= 1'b1;
        u_sh.u_rec.g_bank[0].u_key_ram.g_model.ram_mem[addr][20+round] ^= 1'b1;
      end else begin
        u_sh.u_rec.g_bank[1].u_meta_ram.g_model.ram_mem[addr][5+round] ^= 1'b1;
        u_sh.u_rec.g_bank[1].u_key_ram.g_model.ram_mem[addr][20+round] ^= 1'b1;
      end
      u_sh.u_map.u_ram.g_model.ram_mem[11][1+round] ^= 1'b1;
      c = new_cmd(OP_READ);
      c.rid = 10;
      expect_status(c, ST_OK);
      c = new_cmd(OP_READ);
      c.rid = 11;
      expect_status(c, ST_OK);
    end
    wait_idle();
  endtask

  // Equal priorities always go after the last one, so the gap closes and
  // later inserts move rules until the profile is full
  task automatic directed_gap(int prof, int rid_base);
    int moves_before = moves_total;
    last_status = ST_OK;
    for (int i = 0; i <= POSITIONS && last_status == ST_OK; i++)
      issue(rule_cmd(OP_INSERT, rid_base + i, prof, 77));
    if (last_status != ST_TABLE_FULL || moves_total == moves_before) begin
      $display("ERROR: ", "gap never closed, or no insert moved a rule");
      errors++;
    end
    wait_idle();
  endtask

  // Double-bit error in the meta word of the record at a position
  task automatic lose_record(int pos);
    int row = pos / SLOTS;
    int addr = (row / 2) * SLOTS + pos % SLOTS;
    wait_idle();
    if (row % 2 == 0) begin
      u_sh.u_rec.g_bank[0].u_meta_ram.g_model.ram_mem[addr][3] ^= 1'b1;
      u_sh.u_rec.g_bank[0].u_meta_ram.g_model.ram_mem[addr][9] ^= 1'b1;
    end else begin
      u_sh.u_rec.g_bank[1].u_meta_ram.g_model.ram_mem[addr][3] ^= 1'b1;
      u_sh.u_rec.g_bank[1].u_meta_ram.g_model.ram_mem[addr][9] ^= 1'b1;
    end
    rec[pos].lost = 1'b1;
  endtask

  task automatic delete_rule(int rid, int want = ST_OK);
    cmd_t c = new_cmd(OP_DELETE);
    c.rid = rid;
    expect_status(c, want);
  endtask

  // Moves on a full profile whose priorities fall along the position order:
  // a lost rule blocks one side, a farther vacancy on the other side is used,
  // a vacancy with a lost record blocks its side too, and a full modify moves
  // its own old copy
  task automatic directed_moves(int prof, int rid_base);
    int list[$];
    int n;
    int lost_rid;
    cmd_t c;
    profile_positions(prof, list);
    n = list.size();
    if (n < 12) return;
    lost_rid = rec[list[3]].rid;
    delete_rule(rec[list[1]].rid);
    lose_record(list[3]);
    expect_status(rule_cmd(OP_INSERT, rid_base, prof, rec[list[6]].prio), ST_LOST_RECORD);
    c = new_cmd(OP_READ);
    c.rid = rec[list[6]].rid;
    expect_status(c, ST_OK, list[6]);
    delete_rule(rec[list[n-2]].rid);
    expect_status(rule_cmd(OP_INSERT, rid_base, prof, rec[list[6]].prio), ST_OK, list[7]);
    delete_rule(lost_rid);
    expect_status(rule_cmd(OP_INSERT, rid_base + 1, prof, rec[list[8]].prio), ST_LOST_RECORD);

    // Old copy inside the chain: it moves, and the swap clears it where it went
    delete_rule(rec[list[n-1]].rid);
    expect_status(rule_cmd(OP_MODIFY, rec[list[n-6]].rid, prof, rec[list[n-9]].prio), ST_OK,
                  list[n-8]);
    c = new_cmd(OP_READ);
    c.rid = rec[list[n-3]].rid;
    expect_status(c, ST_OK, list[n-3]);
    wait_idle();
  endtask

  // Worst chain of a profile: its only vacancy at the far end
  task automatic worst_chain(int prof, int rid_base);
    int list[$];
    int n;
    int cmd;
    profile_positions(prof, list);
    n = list.size();
    for (int i = 0; i < n; i++) issue(rule_cmd(OP_INSERT, rid_base + i, prof, 500), ST_OK);
    delete_rule(rec[list[0]].rid);
    wait_idle();
    tok_ready_pct = 100;
    tok_gap_check = 1'b1;
    cmd = cmd_count;
    issue(rule_cmd(OP_INSERT, rid_base + n, prof, 500), ST_OK, list[n-1]);
    wait_idle();
    tok_gap_check = 1'b0;
    tok_ready_pct = 70;
    $display("worst chain: profile %0d, %0d moves, first beat to completion %0d cycles", prof,
             n - 1, cmd_latency[cmd]);
    for (int i = 0; i <= n; i++) if (rid_used[rid_base+i]) delete_rule(rid_base + i);
    wait_idle();
  endtask

  // Fills an empty profile by inserting each gap's middle first, with
  // priorities falling along the position order, so every insert lands at
  // the middle of its gap; then one more insert finds the table full.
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
      expect_status(rule_cmd(OP_INSERT, rid, prof, 1000 + n - mid), ST_OK, list[mid]);
      rid++;
      lo.push_back(a);
      hi.push_back(mid);
      lo.push_back(mid);
      hi.push_back(b);
    end
    expect_status(rule_cmd(OP_INSERT, rid, prof, 5), ST_TABLE_FULL);
    expect_status(rule_cmd(OP_MODIFY, rid_base, prof, 5), ST_TABLE_FULL);

    // One free position far from the boundary needs moves
    c = new_cmd(OP_DELETE);
    c.rid = rid_base + 1;
    expect_status(c, ST_OK);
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
    int   pos = rid_pos[12];
    int   row = pos / SLOTS;
    int   addr = (row / 2) * SLOTS + pos % SLOTS;
    wait_idle();
    if (row % 2 == 0) begin
      u_sh.u_rec.g_bank[0].u_meta_ram.g_model.ram_mem[addr][3] ^= 1'b1;
      u_sh.u_rec.g_bank[0].u_meta_ram.g_model.ram_mem[addr][9] ^= 1'b1;
    end else begin
      u_sh.u_rec.g_bank[1].u_meta_ram.g_model.ram_mem[addr][3] ^= 1'b1;
      u_sh.u_rec.g_bank[1].u_meta_ram.g_model.ram_mem[addr][9] ^= 1'b1;
    end
    rec[pos].lost = 1'b1;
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

  task automatic random_mix(int count);
    int prios[6] = '{0, 5, 100, 100, 2000, 65535};
    for (int i = 0; i < count; i++) begin
      int   pick = $urandom_range(0, 99);
      int   prof = ($urandom_range(0, 2) == 0) ? 1 : 0;
      int   rid = $urandom_range(0, rid_span - 1);
      int   prio = prios[$urandom_range(0, 5)] + $urandom_range(0, 3);
      cmd_t c;
      if (pick < 45) c = rule_cmd(OP_INSERT, rid, prof, prio);
      else if (pick < 65) begin
        c = new_cmd(OP_DELETE);
        c.rid = rid;
      end else if (pick < 80) begin
        c = rule_cmd(OP_MODIFY, rid, rid_used[rid] ? bind_prof[rid_pos[rid]/SLOTS/2] : prof, prio);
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
        c.prof = ($urandom_range(0, 1) == 0) ? 1 : 0;
        c.unbind = ($urandom_range(0, 3) == 0);
      end
      issue(c);
      if (i % 500 == 499) begin
        wait_idle();
        check_bindings();
      end
    end
    wait_idle();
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
    directed_gap(1, 300);

    reset_dut();
    bind_pair(0, 0);
    bind_pair(1, 1);
    directed_full(0, 1000);
    directed_moves(0, 1500);
    directed_full(1, 2000);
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
    directed_gap(0, 3400);
    reset_dut();
    bind_pair(0, 1);
    bind_pair(1, 1);
    directed_gap(1, 3600);

    // Reset in the middle of traffic, then random commands
    issue(rule_cmd(OP_INSERT, 900, 0, 1));
    repeat (12) @(posedge clk);
    reset_dut();
    bind_pair(0, 0);
    bind_pair(1, 1);
    random_mix(RandomCmds);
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

    reset_dut();
    bind_pair(0, 1);
    directed_full(1, 0);
    delete_all();
    worst_chain(1, 0);
    random_mix(RandomCmds / 2);
    delete_all();
    bind_pair(0, 0);
    random_mix(RandomCmds / 2);
  endtask

  initial begin
    model_reset();
    array_reset();
    void'($urandom(32'h5eed_0ace));

    // Reset starts with a falling edge so that the asynchronous reset acts
    // before the first clock
    #1 rst_n = 1'b0;
    reset_dut();

    if (PAIRS > 1) full_sequence();
    else single_pair_sequence();
    check_bindings();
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
    // MOVE_NEEDED is never produced while moves can reach a vacancy
    for (int st = 0; st <= 8; st++) begin
      int seen;
      seen = 0;
      for (int op = 1; op <= 6; op++) seen += outcome[op][st];
      if (seen == 0 && st != ST_MOVE_NEEDED) begin
        $display("ERROR: ", "status %0d never produced", st);
        errors++;
      end
      if (seen != 0 && st == ST_MOVE_NEEDED) begin
        $display("ERROR: ", "MOVE_NEEDED produced %0d times", seen);
        errors++;
      end
    end
    $display(
        "%0d moves, longest chain %0d, %0d inserts refused for lost records, %0d answer checks",
        moves_total, moves_max, move_refusals, answer_checks);
    $display("%0d moves changed row, %0d changed pair", moves_cross_row, moves_cross_pair);
    if (PAIRS > 1 && moves_cross_pair == 0) begin
      $display("ERROR: ", "no move crossed from one pair to the next");
      errors++;
    end
    if (moves_total == 0 || answer_checks == 0) begin
      $display("ERROR: ", "no move or no answer check was made");
      errors++;
    end
    $display("%0d commands, %0d completions, %0d errors", cmd_count, cpl_count, errors);
    test_done = 1'b1;
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED");
    $finish;
  end

endmodule
