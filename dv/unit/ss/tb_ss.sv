// ============================================================================
// tb_ss.sv: lookup front end and slot scheduler against a rule model
// ============================================================================

module tb_ss;

  import front_model_pkg::*;

  `include "dw_acl_defs.vh"

  localparam int SEED = 32'h5353_0001;
  localparam int WATCHDOG_CYCLES = 400000;

  // latencies and limits
  localparam int LK_ENTRY = 6;
  localparam int TOK_ENTRY = 2;
  localparam int ACCEPT_TO_MERGE = LK_ENTRY - TOK_ENTRY;
  localparam int UE_WAIT_LIMIT = 4;
  localparam int UE_WAIT_BOUND = 6;
  localparam int BUB_WAIT_LIMIT = 8;
  localparam int FORCE_SPACING = 8;
  localparam int PAIR_SPACING = 16;

  // binding copy code: 6 data bits, 4 Hamming bits and overall parity
  localparam int BIND_DATA_BITS = 6;
  localparam int BIND_HAMMING_BITS = 4;
  localparam int BIND_CODE_BITS = BIND_DATA_BITS + BIND_HAMMING_BITS + 1;
  localparam int BIND_HOLD = 128;

  // ==========================================================================
  // Design under test
  // ==========================================================================

  logic clk = 1'b0;
  logic rst_n;
  logic acl_init_done;
  logic ro_credit_ok;
  logic s_lk_tvalid;
  logic [LK_DATA_W-1:0] s_lk_tdata;
  logic [LK_USER_W-1:0] s_lk_tuser;
  logic [PROFILES*PROF_CTRL_W-1:0] rg_prof_ctrl;
  logic [RANGES*RANGE_W-1:0] rg_range;

  logic ss_lk_ready;
  logic kb_accept;
  logic kb_valid;
  logic [KEY_WIDE_W-1:0] kb_key;
  logic kb_wide;
  logic [PROF_W-1:0] kb_prof;
  logic [LEN_W-1:0] kb_len;
  logic [15:0] kb_sport;
  logic [15:0] kb_dport;
  logic kb_l4v;
  logic re_valid;
  logic [KEY_WIDE_W-1:0] re_key;
  logic re_wide;
  logic [PROF_W-1:0] re_prof;
  logic [LEN_W-1:0] re_len;

  logic ue_tok_valid;
  logic ue_tok_ready;
  logic [TOK_W-1:0] ue_tok_data;
  logic sr_tok_pri_valid;
  logic sr_tok_pri_ready;
  logic [TOK_W-1:0] sr_tok_pri_data;
  logic sr_tok_bub_valid;
  logic sr_tok_bub_ready;
  logic [TOK_W-1:0] sr_tok_bub_data;

  logic [ROWS*KEY_BITS-1:0] ss_slot_row_key;
  logic [TOK_W-1:0] ss_slot_tok;
  logic [SIDE_W-1:0] ss_slot_side;
  logic ss_forced_bubble;
  logic ss_bind_bad;
  logic [PAIRS-1:0] ss_bind_lost;
  logic ss_bind_err_valid;
  logic ss_bind_err_ded;
  logic [LOG_SYN_W-1:0] ss_bind_err_syndrome;
  logic [LOG_ADDR_W-1:0] ss_bind_err_addr;
  logic ss_bind_pick;
  logic [PAIRS*BIND_W-1:0] ss_bind_copy;
  logic [PAIRS-1:0] ss_bind_copy_ok;
  logic [PAIRS-1:0] ss_bind_written;
  logic [PAIRS-1:0] ue_bind_lost;
  logic rg_bind_inj_ss;
  logic [LOG_ADDR_W-1:0] rg_inj_addr;
  logic [15:0] rg_inj_bit0;
  logic [15:0] rg_inj_bit1;
  logic rg_inj_two;

  always #5 clk = ~clk;

  dw_kb u_kb (
      .clk         (clk),
      .rst_n       (rst_n),
      .s_lk_tvalid (s_lk_tvalid),
      .s_lk_tdata  (s_lk_tdata),
      .s_lk_tuser  (s_lk_tuser),
      .ss_lk_ready (ss_lk_ready),
      .rg_prof_ctrl(rg_prof_ctrl),
      .kb_accept   (kb_accept),
      .kb_valid    (kb_valid),
      .kb_key      (kb_key),
      .kb_wide     (kb_wide),
      .kb_prof     (kb_prof),
      .kb_len      (kb_len),
      .kb_sport    (kb_sport),
      .kb_dport    (kb_dport),
      .kb_l4v      (kb_l4v)
  );

  dw_re u_re (
      .clk     (clk),
      .rst_n   (rst_n),
      .rg_range(rg_range),
      .kb_valid(kb_valid),
      .kb_key  (kb_key),
      .kb_wide (kb_wide),
      .kb_prof (kb_prof),
      .kb_len  (kb_len),
      .kb_sport(kb_sport),
      .kb_dport(kb_dport),
      .kb_l4v  (kb_l4v),
      .re_valid(re_valid),
      .re_key  (re_key),
      .re_wide (re_wide),
      .re_prof (re_prof),
      .re_len  (re_len)
  );

  dw_ss u_ss (
      .clk                 (clk),
      .rst_n               (rst_n),
      .acl_init_done       (acl_init_done),
      .ro_credit_ok        (ro_credit_ok),
      .ss_lk_ready         (ss_lk_ready),
      .kb_accept           (kb_accept),
      .re_valid            (re_valid),
      .re_key              (re_key),
      .re_wide             (re_wide),
      .re_prof             (re_prof),
      .re_len              (re_len),
      .ue_tok_valid        (ue_tok_valid),
      .ue_tok_ready        (ue_tok_ready),
      .ue_tok_data         (ue_tok_data),
      .sr_tok_pri_valid    (sr_tok_pri_valid),
      .sr_tok_pri_ready    (sr_tok_pri_ready),
      .sr_tok_pri_data     (sr_tok_pri_data),
      .sr_tok_bub_valid    (sr_tok_bub_valid),
      .sr_tok_bub_ready    (sr_tok_bub_ready),
      .sr_tok_bub_data     (sr_tok_bub_data),
      .ss_slot_row_key     (ss_slot_row_key),
      .ss_slot_tok         (ss_slot_tok),
      .ss_slot_side        (ss_slot_side),
      .ss_forced_bubble    (ss_forced_bubble),
      .ss_bind_bad         (ss_bind_bad),
      .ss_bind_lost        (ss_bind_lost),
      .ss_bind_err_valid   (ss_bind_err_valid),
      .ss_bind_err_ded     (ss_bind_err_ded),
      .ss_bind_err_syndrome(ss_bind_err_syndrome),
      .ss_bind_err_addr    (ss_bind_err_addr),
      .ss_bind_pick        (ss_bind_pick),
      .ss_bind_copy        (ss_bind_copy),
      .ss_bind_copy_ok     (ss_bind_copy_ok),
      .ss_bind_written     (ss_bind_written),
      .ue_bind_lost        (ue_bind_lost),
      .rg_bind_inj_ss      (rg_bind_inj_ss),
      .rg_inj_addr         (rg_inj_addr),
      .rg_inj_bit0         (rg_inj_bit0),
      .rg_inj_bit1         (rg_inj_bit1),
      .rg_inj_two          (rg_inj_two)
  );

  dw_ss_entry_chk u_entry_chk (
      .clk         (clk),
      .rst_n       (rst_n),
      .kb_accept   (kb_accept),
      .s_lk_tuser  (s_lk_tuser),
      .ss_slot_side(ss_slot_side)
  );

  // ==========================================================================
  // Model state
  // ==========================================================================

  typedef enum int {
    SRC_NONE,
    SRC_PRI,
    SRC_UE,
    SRC_BUB
  } source_t;

  typedef struct {
    beat_t beat;
    logic [LK_USER_W-1:0] user;
    key_t key;
  } lookup_t;

  typedef struct {
    int lk_rate;
    int credit_rate;
    int pri_rate;
    int ue_rate;
    int bub_rate;
  } phase_t;

  typedef struct {
    int pair;
    int bit0;
    int bit1;
    bit two;
  } bind_inj_t;

  prof_ctrl_t prof_ctrl[PROFILES];
  range_reg_t ranges[32];

  // lookups by accept cycle, tokens by entry cycle
  lookup_t accepted[int];
  logic [TOK_W-1:0] tok_at_entry[int];
  bit bub_at_entry[int];

  // scheduler rule state
  int m_ue_wait;
  int m_bub_wait;
  int m_force_age;
  bit m_force;
  bit m_force_second;
  bit m_last_pair;
  bit m_hold;
  bit m_run;
  bit m_turn;

  // the slot after an array injection must be empty
  int pair_empty_at;
  int pairs_checked;
  int pairs_natural;
  int forced_pairs;
  int forced_prev;
  int forced_prev2;

  // pair binding copy
  logic [PROF_W-1:0] m_bind_prof[PAIRS];
  bit m_bind_bound[PAIRS];
  bit m_bind_wide[PAIRS];

  // binding damage: rows unknown from a double-bit injection to the next bind
  typedef struct {
    bit ded;
    logic [LOG_SYN_W-1:0] syndrome;
    logic [LOG_ADDR_W-1:0] addr;
  } bind_event_t;

  bit m_bind_unknown[PAIRS];
  int m_bad_from[PAIRS];
  int m_hold_end;
  bind_event_t expected_events[$];
  bind_event_t observed_events[$];
  int sec_events_checked;
  int ded_events_checked;
  int bad_cycles_checked;

  // share of random engine column writes that are read-verified, in percent
  int verify_rate;

  // directed tokens, taken ahead of random ones
  logic [TOK_W-1:0] pri_queue[$];
  logic [TOK_W-1:0] ue_queue[$];

  // binding injections from the register block, applied with the slot that
  // enters in the cycle after the pulse
  bind_inj_t inj_queue[$];
  bind_inj_t inj_at_entry[int];
  bit lost_mask_random;
  bit prev_pick;

  int cycle;
  int errors;

  // handshakes of the last cycle, dropped by the sources at the next drive
  bit taken_pri;
  bit taken_ue;
  bit taken_bub;
  bit taken_lk;
  bit init_level;

  // measurements, counted apart from the rule model
  int lookups_checked;
  int tokens_checked;
  int forced_bubbles;
  int ue_wait_run;
  int ue_wait_worst;
  int bub_wait_run;
  int bub_wait_worst;
  int last_force_cycle;
  int force_spacing_min;
  int phase_slots;
  int phase_accepts;
  int ue_overdue_seen;
  int bub_overdue_seen;
  int verify_wait_worst;
  int verify_natural;
  int verify_forced;
  int verify_held;
  int contest_seen;
  int bind_beside_lookup;

  task automatic fail(string what);
    errors++;
    if (errors <= 20) $display("ERROR cycle %0d: %s", cycle, what);
  endtask

  // ==========================================================================
  // Stimulus
  // ==========================================================================

  function automatic beat_t random_beat();
    beat_t beat;
    for (int w = 0; w < 16; w++) beat[w*32+:32] = $urandom;
    return beat;
  endfunction

  function automatic logic [TOK_W-1:0] random_token(source_t source);
    logic [511:0] bits;
    logic [TOK_W-1:0] tok;
    logic [TOK_KIND_W-1:0] kind;
    for (int w = 0; w < 16; w++) bits[w*32+:32] = $urandom;
    tok = bits[TOK_W-1:0];
    case (source)
      SRC_PRI: begin
        case ($urandom_range(
            0, 4
        ))
          0: kind = TK_REPAIR;
          1: kind = TK_VREPAIR;
          2: kind = TK_SECWB;
          3: kind = TK_INJ;
          default: kind = TK_FLAG;
        endcase
      end
      SRC_UE: begin
        case ($urandom_range(
            0, 5
        ))
          0: kind = TK_COL;
          1: kind = TK_VALID;
          2: kind = TK_ACT;
          3: kind = verify_rate > $urandom_range(0, 99) ? TK_COLRV : TK_COL;
          default: kind = TK_BIND;
        endcase
      end
      default: begin
        case ($urandom_range(
            0, 3
        ))
          0: kind = TK_SCRUB;
          1: kind = TK_ASCRUB;
          2: kind = TK_INJ;
          default: kind = TK_COLRV;
        endcase
      end
    endcase
    tok[0+:TOK_KIND_W] = kind;

    // action-table write-backs and injections half the time
    if ((kind == TK_SECWB || kind == TK_INJ) && $urandom_range(0, 1) == 1) begin
      tok[TW_TABLE+:ERR_TABLE_W] = ET_ACTION;
    end

    // Bubble-port injections go to the array or the action table
    if (source == SRC_BUB && kind == TK_INJ && tok[TI_TABLE+:ERR_TABLE_W] != ET_ACTION) begin
      tok[TI_TABLE+:ERR_TABLE_W] = ET_ARRAY;
    end

    // binds mostly to the first four profiles, so lookups find them
    if (kind == TK_BIND) begin
      tok[TB_PAIR+:PAIR_W] = PAIR_W'($urandom_range(0, PAIRS - 1));
      tok[TB_PROF+:PROF_W] = PROF_W'($urandom_range(0, 4));
      tok[TB_BOUND] = ($urandom_range(0, 3) != 0);
    end
    return tok;
  endfunction

  // ==========================================================================
  // Expected slot
  // ==========================================================================

  function automatic bit late_kind(logic [TOK_W-1:0] tok);
    logic [TOK_KIND_W-1:0] kind;
    kind = tok[0+:TOK_KIND_W];
    if (kind == TK_ACT || kind == TK_VALID || kind == TK_FLAG || kind == TK_ASCRUB) return 1'b1;
    if ((kind == TK_SECWB || kind == TK_INJ) && tok[TOK_KIND_W+:ERR_TABLE_W] == ET_ACTION) begin
      return 1'b1;
    end
    return 1'b0;
  endfunction

  function automatic bit tok_source_bub(int at);
    return bub_at_entry.exists(at);
  endfunction

  function automatic bit pair_kind(logic [TOK_W-1:0] tok);
    return tok[0+:TOK_KIND_W] == TK_INJ && tok[TI_TABLE+:ERR_TABLE_W] == ET_ARRAY;
  endfunction

  function automatic bit verify_kind(logic [TOK_W-1:0] tok);
    return tok[0+:TOK_KIND_W] == TK_COLRV;
  endfunction

  // ==========================================================================
  // Binding copy code
  // ==========================================================================

  // Data bit k takes the k-th code position from 3 up that is not a power of
  // two, Hamming bit i takes position 2^i and the overall parity position 0.
  function automatic int bind_position(int code_bit);
    int position = 2;
    int count = -1;
    if (code_bit >= BIND_DATA_BITS + BIND_HAMMING_BITS) return 0;
    if (code_bit >= BIND_DATA_BITS) return 1 << (code_bit - BIND_DATA_BITS);
    while (count < code_bit) begin
      position++;
      if ((position & (position - 1)) != 0) count++;
    end
    return position;
  endfunction

  function automatic logic [LOG_ADDR_W-1:0] bind_addr(int pair);
    return LOG_ADDR_W'(REG_BIND_BASE + 4 * pair);
  endfunction

  // A bit named twice cancels, and a position past the code word flips nothing
  function automatic void model_bind_injection(bind_inj_t inj);
    int pair = inj.pair;
    int bit0 = inj.bit0;
    int bit1 = inj.bit1;
    bit hit0 = bit0 < BIND_CODE_BITS && !(inj.two && bit1 == bit0);
    bit hit1 = inj.two && bit1 < BIND_CODE_BITS && bit1 != bit0;
    bind_event_t item;
    if (m_bind_unknown[pair] || !(hit0 || hit1)) return;
    item.addr = bind_addr(pair);
    if (hit0 && hit1) begin
      item.ded = 1'b1;
      item.syndrome = LOG_SYN_W'(bind_position(bit0) ^ bind_position(bit1));
      m_bind_unknown[pair] = 1'b1;
      m_bad_from[pair] = cycle + 1;
    end else begin
      item.ded = 1'b0;
      item.syndrome = LOG_SYN_W'((1 << BIND_HAMMING_BITS) | bind_position(hit0 ? bit0 : bit1));
    end
    expected_events.push_back(item);
  endfunction

  function automatic bit expected_bind_bad();
    if (cycle <= m_hold_end) return 1'b1;
    for (int p = 0; p < PAIRS; p++) if (m_bad_from[p] >= 0 && cycle >= m_bad_from[p]) return 1'b1;
    return 1'b0;
  endfunction

  task automatic check_bind_outputs();
    bind_event_t item;
    int rebind;
    bit lost;
    logic [TOK_W-1:0] next_tok;
    if (ss_bind_bad !== expected_bind_bad()) begin
      fail($sformatf("ss_bind_bad %b, expected %b", ss_bind_bad, expected_bind_bad()));
    end
    if (ss_bind_bad) bad_cycles_checked++;

    // A pair's loss clears when its bind enters, ahead of the hold. The
    // engine's own loss of the pair holds the resend back.
    rebind = -1;
    if (tok_at_entry.exists(cycle) && tok_at_entry[cycle][0+:TOK_KIND_W] == TK_BIND) begin
      rebind = int'(tok_at_entry[cycle][TB_PAIR+:PAIR_W]);
    end
    for (int p = 0; p < PAIRS; p++) begin
      lost = m_bad_from[p] >= 0 && cycle >= m_bad_from[p] && p != rebind;
      if (ss_bind_lost[p] !== (lost && !ue_bind_lost[p])) begin
        fail($sformatf(
             "ss_bind_lost[%0d] %b, expected %b (engine lost %b)",
             p,
             ss_bind_lost[p],
             lost,
             ue_bind_lost[p]
             ));
      end
    end

    // the bind token now one stage ahead of slot entry writes its pair
    next_tok = tok_at_entry.exists(cycle + 1) ? tok_at_entry[cycle+1] : '0;
    for (int p = 0; p < PAIRS; p++) begin
      bit written = next_tok[0+:TOK_KIND_W] == TK_BIND && int'(next_tok[TB_PAIR+:PAIR_W]) == p;
      if (ss_bind_written[p] !== written) begin
        fail($sformatf("ss_bind_written[%0d] %b, expected %b", p, ss_bind_written[p], written));
      end
    end
    if (ss_bind_err_valid !== prev_pick) fail("binding event does not follow the pick");
    prev_pick = ss_bind_pick;
    if (ss_bind_err_valid === 1'b1) begin
      item.ded = ss_bind_err_ded;
      item.syndrome = ss_bind_err_syndrome;
      item.addr = ss_bind_err_addr;
      observed_events.push_back(item);
    end else if (ss_bind_err_valid !== 1'b0) begin
      fail("ss_bind_err_valid unknown");
    end
  endtask

  // The copy read by the engine, checked after the slot's own bind
  task automatic check_bind_copy();
    logic [BIND_W-1:0] value;
    for (int p = 0; p < PAIRS; p++) begin
      if (m_bind_unknown[p]) begin
        if (ss_bind_copy_ok[p] !== 1'b0) fail($sformatf("damaged pair %0d offered as a source", p));
        continue;
      end
      if (ss_bind_copy_ok[p] !== (m_bad_from[p] < 0)) begin
        fail($sformatf("ss_bind_copy_ok[%0d] %b", p, ss_bind_copy_ok[p]));
      end
      value = ss_bind_copy[p*BIND_W+:BIND_W];
      if (value[BD_PROF_LSB+:PROF_W] !== m_bind_prof[p] || value[BD_BOUND] !== m_bind_bound[p] ||
          value[BD_WIDE] !== m_bind_wide[p]) begin
        fail($sformatf("lookup copy of pair %0d reads %0x", p, value));
      end
    end
  endtask

  // Events must match the injections one for one and in order
  task automatic compare_events(string where);
    bind_event_t seen;
    bind_event_t want;
    while (observed_events.size() > 0 && expected_events.size() > 0) begin
      seen = observed_events.pop_front();
      want = expected_events.pop_front();
      if (seen != want) begin
        fail($sformatf(
             "%s: binding event ded %b syndrome %0x addr %0x, expected ded %b syndrome %0x addr %0x",
             where,
             seen.ded,
             seen.syndrome,
             seen.addr,
             want.ded,
             want.syndrome,
             want.addr
             ));
      end else if (seen.ded) begin
        ded_events_checked++;
      end else begin
        sec_events_checked++;
      end
    end
    if (observed_events.size() > 0) fail($sformatf("%s: unexpected binding event", where));
    if (expected_events.size() > 0) fail($sformatf("%s: missing binding event", where));
    observed_events.delete();
    expected_events.delete();
  endtask

  task automatic check_entry();
    bit lk;
    lookup_t item;
    logic [TOK_W-1:0] tok;
    logic [SIDE_W-1:0] side;
    logic [ROWS*KEY_BITS-1:0] row_key;
    logic [SIDE_W-1:0] side_mask;
    logic [ROWS*KEY_BITS-1:0] key_mask;
    int pair;

    lk = accepted.exists(cycle - LK_ENTRY);
    if (lk) item = accepted[cycle-LK_ENTRY];
    tok = tok_at_entry.exists(cycle) ? tok_at_entry[cycle] : '0;

    side = '0;
    side[SD_LK] = lk;
    for (int p = 0; p < PAIRS; p++) side[SD_WIDE+p] = m_bind_wide[p];
    side_mask = '1;
    key_mask  = '1;
    for (int p = 0; p < PAIRS; p++) begin
      if (m_bind_unknown[p]) begin
        side_mask[SD_WIDE+p] = 1'b0;
        side_mask[SD_ROWMASK+2*p] = 1'b0;
        side_mask[SD_ROWMASK+2*p+1] = 1'b0;
        key_mask[(2*p+1)*KEY_BITS+:KEY_BITS] = '0;
      end
    end
    if (lk) begin
      side[SD_PROF+:PROF_W] = item.user[3:0];
      side[SD_LEN+:LEN_W]   = item.user[17:4];
      for (int r = 0; r < ROWS; r++) begin
        pair = r / 2;
        side[SD_ROWMASK+r] = m_bind_bound[pair] && m_bind_prof[pair] == item.user[3:0];
        if (r % 2 == 1 && m_bind_wide[pair])
          row_key[r*KEY_BITS+:KEY_BITS] = item.key[192+:KEY_BITS];
        else row_key[r*KEY_BITS+:KEY_BITS] = item.key[0+:KEY_BITS];
      end
    end
    if (late_kind(tok)) side[SD_LTOK+:LTOK_W] = tok[LTOK_W-1:0];

    if (ss_slot_tok !== tok) begin
      fail($sformatf("slot token %0x, expected %0x", ss_slot_tok, tok));
    end
    if ((ss_slot_side & side_mask) !== (side & side_mask)) begin
      fail($sformatf("slot sideband %0x, expected %0x", ss_slot_side, side));
    end
    if (lk && (ss_slot_row_key & key_mask) !== (row_key & key_mask)) begin
      fail("row key fan-out differs from the model");
    end
    if (cycle == pair_empty_at) begin
      if (lk || tok[0+:TOK_KIND_W] != TK_NONE) fail("slot after an array injection not empty");
      else pairs_checked++;
    end
    if (pair_kind(tok) && tok_source_bub(cycle)) pair_empty_at = cycle + 1;

    if (lk) lookups_checked++;
    if (tok[0+:TOK_KIND_W] != TK_NONE) tokens_checked++;
    if (lk && tok[0+:TOK_KIND_W] == TK_BIND) bind_beside_lookup++;

    // the slot's own bind applies after its lookup
    if (tok[0+:TOK_KIND_W] == TK_BIND) begin
      pair = int'(tok[TB_PAIR+:PAIR_W]);
      if (pair < PAIRS) begin
        m_bind_prof[pair]  = tok[TB_PROF+:PROF_W];
        m_bind_bound[pair] = tok[TB_BOUND];
        m_bind_wide[pair]  = tok[TB_WIDE];
        if (m_bind_unknown[pair]) begin
          m_bind_unknown[pair] = 1'b0;
          m_bad_from[pair] = -1;
          if (cycle + BIND_HOLD - 1 > m_hold_end) m_hold_end = cycle + BIND_HOLD - 1;
        end
      end
    end
    if (inj_at_entry.exists(cycle)) begin
      model_bind_injection(inj_at_entry[cycle]);
      inj_at_entry.delete(cycle);
    end

    accepted.delete(cycle - LK_ENTRY);
    tok_at_entry.delete(cycle);
    bub_at_entry.delete(cycle);
  endtask

  // ==========================================================================
  // Scheduler rules
  // ==========================================================================

  // The merge gives the slot to an update token that has waited 4 slots,
  // then to a bubble token that has waited 8 in an empty slot, then to
  // repair, update and bubble tokens in that order.
  // An array injection on the bubble port also needs the next slot free of
  // lookups, and once overdue it goes ahead of an overdue update. The slot
  // after it carries nothing. A read-verified column write from the engine
  // takes only an empty slot, and when it and a bubble token are both
  // overdue for one, they take such slots in turn, the engine first.
  function automatic bit rule_contest(bit lk, bit lk_next);
    bit pair = pair_kind(sr_tok_bub_data);
    bit verify = verify_kind(ue_tok_data);
    bit fit = !lk && !(pair && lk_next);
    return ue_tok_valid && verify && !lk && m_ue_wait >= UE_WAIT_LIMIT &&
        sr_tok_bub_valid && fit && !pair && m_bub_wait >= BUB_WAIT_LIMIT;
  endfunction

  function automatic source_t rule_winner(bit lk, bit lk_next);
    bit pair = pair_kind(sr_tok_bub_data);
    bit fit = !lk && !(pair && lk_next);
    bit ue_fit = !verify_kind(ue_tok_data) || !lk;
    bit ue_due = ue_tok_valid && ue_fit && m_ue_wait >= UE_WAIT_LIMIT;
    bit bub_due = sr_tok_bub_valid && fit && m_bub_wait >= BUB_WAIT_LIMIT;
    if (!m_run || m_hold) return SRC_NONE;
    if (bub_due && pair) return SRC_BUB;
    if (rule_contest(lk, lk_next)) return m_turn ? SRC_BUB : SRC_UE;
    if (ue_due) return SRC_UE;
    if (bub_due) return SRC_BUB;
    if (sr_tok_pri_valid) return SRC_PRI;
    if (ue_tok_valid && ue_fit) return SRC_UE;
    if (sr_tok_bub_valid && fit) return SRC_BUB;
    return SRC_NONE;
  endfunction

  task automatic check_cycle();
    bit expected_ready;
    bit accept;
    bit lk_merge;
    source_t winner;
    bit pri_go;
    bit ue_go;
    bit bub_go;
    bit force_next;
    bit force_pair;
    bit force_allowed;
    bit lk_next;
    bit pair;
    bit verify;
    bit contest;
    bit bub_wants;
    bit verify_wants;
    lookup_t item;

    // lookup handshake
    expected_ready = m_run && acl_init_done && ro_credit_ok && !m_force;
    if (ss_lk_ready !== expected_ready) begin
      fail($sformatf("ss_lk_ready %b, expected %b", ss_lk_ready, expected_ready));
    end
    if (ss_forced_bubble !== m_force) fail("forced bubble pulse differs from the model");

    accept = s_lk_tvalid && ss_lk_ready;
    if (accept) begin
      item.beat = s_lk_tdata;
      item.user = s_lk_tuser;
      item.key = build_key(s_lk_tdata, prof_ctrl[s_lk_tuser[3:0]], ranges);
      accepted[cycle] = item;
      phase_accepts++;
    end
    phase_slots++;

    // token merge
    lk_merge = accepted.exists(cycle - ACCEPT_TO_MERGE);
    lk_next = accepted.exists(cycle - ACCEPT_TO_MERGE + 1);
    pair = pair_kind(sr_tok_bub_data);
    verify = ue_tok_valid && verify_kind(ue_tok_data);
    winner = rule_winner(lk_merge, lk_next);
    contest = m_run && !m_hold && rule_contest(lk_merge, lk_next);
    pri_go = sr_tok_pri_valid && sr_tok_pri_ready;
    ue_go = ue_tok_valid && ue_tok_ready;
    bub_go = sr_tok_bub_valid && sr_tok_bub_ready;
    if (pri_go !== (winner == SRC_PRI) || ue_go !== (winner == SRC_UE) ||
        bub_go !== (winner == SRC_BUB)) begin
      fail($sformatf(
           "token grant pri %b ue %b bub %b, expected %s (lookup %b)",
           pri_go,
           ue_go,
           bub_go,
           winner.name(),
           lk_merge
           ));
    end
    if (ue_tok_valid && m_ue_wait >= UE_WAIT_LIMIT && sr_tok_pri_valid) ue_overdue_seen++;
    if (sr_tok_bub_valid && !lk_merge && m_bub_wait >= BUB_WAIT_LIMIT && sr_tok_pri_valid) begin
      bub_overdue_seen++;
    end

    if (verify && lk_merge && !sr_tok_pri_valid) verify_held++;
    if (contest) contest_seen++;
    if (winner == SRC_UE && verify) begin
      if (lk_merge) fail("read-verified column write granted beside a lookup");
      if (m_ue_wait >= BUB_WAIT_LIMIT) verify_forced++;
      else if (m_ue_wait < UE_WAIT_LIMIT) verify_natural++;
    end

    case (winner)
      SRC_PRI: tok_at_entry[cycle+TOK_ENTRY] = sr_tok_pri_data;
      SRC_UE:  tok_at_entry[cycle+TOK_ENTRY] = ue_tok_data;
      SRC_BUB: begin
        tok_at_entry[cycle+TOK_ENTRY] = sr_tok_bub_data;
        bub_at_entry[cycle+TOK_ENTRY] = 1'b1;
        if (pair && m_bub_wait == 0) pairs_natural++;
      end
      default: ;
    endcase

    // Forced bubble after 8 slots of waiting, for a bubble token or a
    // read-verified column write. A single one comes at least 8 cycles after
    // the last start, or 16 after a pair. An array injection forces two
    // adjacent cycles, 16 after the last start, and while it cannot, a
    // waiting read-verified write may still force a single one.
    bub_wants = sr_tok_bub_valid && winner != SRC_BUB && m_bub_wait + 1 >= BUB_WAIT_LIMIT &&
        !m_force_second;
    verify_wants = verify && winner != SRC_UE && m_ue_wait + 1 >= BUB_WAIT_LIMIT && !m_force_second;
    force_pair = bub_wants && pair && m_force_age + 1 >= PAIR_SPACING;
    force_allowed = m_force_age + 1 >= PAIR_SPACING ||
        (!m_last_pair && m_force_age + 1 >= FORCE_SPACING);
    force_next = force_pair || (force_allowed && (verify_wants || (bub_wants && !pair)));

    // independent waits
    ue_wait_run = (ue_tok_valid && !ue_go) ? ue_wait_run + 1 : 0;
    bub_wait_run = (sr_tok_bub_valid && !bub_go) ? bub_wait_run + 1 : 0;
    if (verify) begin
      if (ue_wait_run > verify_wait_worst) verify_wait_worst = ue_wait_run;
    end else if (ue_wait_run > ue_wait_worst) ue_wait_worst = ue_wait_run;
    if (bub_wait_run > bub_wait_worst) bub_wait_worst = bub_wait_run;
    // No 8 cycles hold two forced bubbles unless they are adjacent, and no
    // 16 hold three
    if (ss_forced_bubble) begin
      forced_bubbles++;
      if (last_force_cycle == cycle - 1) begin
        forced_pairs++;
        if (forced_prev2 > cycle - PAIR_SPACING) fail("three forced bubbles within 16 cycles");
      end else begin
        if (cycle - last_force_cycle < force_spacing_min) begin
          force_spacing_min = cycle - last_force_cycle;
        end
        if (forced_prev > cycle - PAIR_SPACING) fail("three forced bubbles within 16 cycles");
      end
      forced_prev2 = forced_prev;
      forced_prev = last_force_cycle;
      last_force_cycle = cycle;
    end

    check_bind_outputs();
    check_entry();
    check_bind_copy();

    // next-cycle rule state
    m_ue_wait = (ue_tok_valid && winner != SRC_UE) ? m_ue_wait + 1 : 0;
    m_bub_wait = (sr_tok_bub_valid && winner != SRC_BUB) ? m_bub_wait + 1 : 0;
    m_force_age = force_next ? 0 : m_force_age + 1;
    m_force = force_next || m_force_second;
    if (force_next) m_last_pair = force_pair;
    m_force_second = force_pair;
    if (contest) m_turn = !m_turn;
    m_hold = m_run && winner == SRC_BUB && pair;
    m_run = rst_n;

    taken_pri = pri_go;
    taken_ue = ue_go;
    taken_bub = bub_go;
    taken_lk = accept;
  endtask

  // ==========================================================================
  // Reset
  // ==========================================================================

  task automatic model_reset();
    accepted.delete();
    tok_at_entry.delete();
    bub_at_entry.delete();
    inj_at_entry.delete();
    inj_queue.delete();
    m_ue_wait = 0;
    m_bub_wait = 0;
    m_force_age = PAIR_SPACING;
    m_force = 1'b0;
    m_force_second = 1'b0;
    m_last_pair = 1'b0;
    m_hold = 1'b0;
    m_run = 1'b0;
    m_turn = 1'b0;
    pair_empty_at = -1;
    prev_pick = 1'b0;
    forced_prev = -1000;
    forced_prev2 = -1000;
    ue_wait_run = 0;
    bub_wait_run = 0;
    last_force_cycle = -1000;
    for (int p = 0; p < PAIRS; p++) begin
      m_bind_prof[p] = '0;
      m_bind_bound[p] = 1'b0;
      m_bind_wide[p] = 1'b0;
      m_bind_unknown[p] = 1'b0;
      m_bad_from[p] = -1;
    end
    m_hold_end = -1;
    expected_events.delete();
    observed_events.delete();
    pri_queue.delete();
    ue_queue.delete();
    s_lk_tvalid = 1'b0;
    rg_bind_inj_ss = 1'b0;
    ue_bind_lost = '0;
    ue_tok_valid = 1'b0;
    sr_tok_pri_valid = 1'b0;
    sr_tok_bub_valid = 1'b0;
    taken_pri = 1'b0;
    taken_ue = 1'b0;
    taken_bub = 1'b0;
    taken_lk = 1'b0;
  endtask

  // Reset in mid-traffic, held for a few cycles with init left high so the
  // scheduler alone must hold its readies low.
  task automatic pulse_reset(int hold);
    @(negedge clk);
    rst_n = 1'b0;
    model_reset();
    for (int n = 0; n < hold; n++) begin
      #1;
      if (ss_lk_ready || ue_tok_ready || sr_tok_pri_ready || sr_tok_bub_ready) begin
        fail("ready asserted in reset");
      end
      if (ss_slot_side != '0 || ss_slot_tok != '0 || ss_forced_bubble) fail("slot active in reset");
      if (ss_bind_bad || ss_bind_lost != '0 || ss_bind_err_valid || ss_bind_pick ||
          ss_bind_written != '0) begin
        fail("binding damage or event in reset");
      end
      @(negedge clk);
    end
  endtask

  // ==========================================================================
  // Traffic
  // ==========================================================================

  task automatic run_phase(string name, int cycles, phase_t ph, bit check_share);
    phase_slots   = 0;
    phase_accepts = 0;
    for (int n = 0; n < cycles; n++) begin
      if (n > 0 || rst_n) @(negedge clk);
      rst_n = 1'b1;
      cycle++;

      if (taken_pri) sr_tok_pri_valid = 1'b0;
      if (taken_ue) ue_tok_valid = 1'b0;
      if (taken_bub) sr_tok_bub_valid = 1'b0;
      if (taken_lk) s_lk_tvalid = 1'b0;
      acl_init_done = init_level;

      if (!s_lk_tvalid && $urandom_range(0, 99) < ph.lk_rate) begin
        s_lk_tvalid = 1'b1;
        s_lk_tdata  = random_beat();
        s_lk_tuser  = {14'($urandom), 4'($urandom_range(0, 5))};
      end
      ro_credit_ok = ($urandom_range(0, 99) < ph.credit_rate);
      if (!sr_tok_pri_valid && pri_queue.size() > 0) begin
        sr_tok_pri_valid = 1'b1;
        sr_tok_pri_data  = pri_queue.pop_front();
      end
      if (!ue_tok_valid && ue_queue.size() > 0) begin
        ue_tok_valid = 1'b1;
        ue_tok_data  = ue_queue.pop_front();
      end
      if (!sr_tok_pri_valid && $urandom_range(0, 99) < ph.pri_rate) begin
        sr_tok_pri_valid = 1'b1;
        sr_tok_pri_data  = random_token(SRC_PRI);
      end
      if (!ue_tok_valid && $urandom_range(0, 99) < ph.ue_rate) begin
        ue_tok_valid = 1'b1;
        ue_tok_data  = random_token(SRC_UE);
      end
      if (!sr_tok_bub_valid && $urandom_range(0, 99) < ph.bub_rate) begin
        sr_tok_bub_valid = 1'b1;
        sr_tok_bub_data  = random_token(SRC_BUB);
      end

      // injection port, with noise on its fields while idle
      rg_bind_inj_ss = 1'b0;
      rg_inj_addr = LOG_ADDR_W'($urandom);
      rg_inj_bit0 = 16'($urandom);
      rg_inj_bit1 = 16'($urandom);
      rg_inj_two = 1'($urandom);
      if (rst_n && inj_queue.size() > 0) begin
        bind_inj_t inj = inj_queue.pop_front();
        rg_bind_inj_ss = 1'b1;
        rg_inj_addr = bind_addr(inj.pair);
        rg_inj_bit0 = 16'(inj.bit0);
        rg_inj_bit1 = 16'(inj.bit1);
        rg_inj_two = inj.two;
        inj_at_entry[cycle+1] = inj;
      end
      ue_bind_lost = lost_mask_random ? PAIRS'($urandom) : '0;

      #1;
      check_cycle();
      if (cycle > WATCHDOG_CYCLES) begin
        fail("watchdog");
        return;
      end
    end

    if (name != "") begin
      $display("%-10s lookups %0d of %0d slots, forced bubbles so far %0d", name, phase_accepts,
               phase_slots, forced_bubbles);
    end
    if (check_share && phase_accepts * FORCE_SPACING < phase_slots * (FORCE_SPACING - 1)) begin
      fail($sformatf(
           "%s: lookups took %0d of %0d slots, under 7 in 8", name, phase_accepts, phase_slots));
    end
  endtask

  // ==========================================================================
  // Binding copy protection
  // ==========================================================================

  function automatic logic [TOK_W-1:0] bind_token(int pair, int prof, bit bound, bit wide);
    logic [TOK_W-1:0] tok = '0;
    tok[0+:TOK_KIND_W] = TK_BIND;
    tok[TB_PAIR+:PAIR_W] = PAIR_W'(pair);
    tok[TB_PROF+:PROF_W] = PROF_W'(prof);
    tok[TB_BOUND] = bound;
    tok[TB_WIDE] = wide;
    return tok;
  endfunction

  function automatic logic [TOK_W-1:0] inj_token(logic [ERR_TABLE_W-1:0] table_id, int pos,
                                                 int bit0, int bit1, bit two);
    logic [TOK_W-1:0] tok = '0;
    tok[0+:TOK_KIND_W] = TK_INJ;
    tok[TI_TABLE+:ERR_TABLE_W] = table_id;
    tok[TI_POS+:POS_W] = POS_W'(pos);
    tok[TI_BIT0+:WB_BIT_W] = WB_BIT_W'(bit0);
    tok[TI_BIT1+:WB_BIT_W] = WB_BIT_W'(bit1);
    tok[TI_TWO] = two;
    return tok;
  endfunction

  task automatic inj_push(int pair, int bit0, int bit1, bit two);
    bind_inj_t inj;
    inj.pair = pair;
    inj.bit0 = bit0;
    inj.bit1 = bit1;
    inj.two  = two;
    inj_queue.push_back(inj);
  endtask

  function automatic logic [TOK_W-1:0] verify_token(int word);
    logic [TOK_W-1:0] tok = '0;
    tok[0+:TOK_KIND_W] = TK_COLRV;
    tok[TC_PAIR+:PAIR_W] = PAIR_W'($urandom_range(0, PAIRS - 1));
    tok[TC_ROWEN+:2] = 2'($urandom_range(1, 3));
    tok[TC_SLOT+:SLOT_W] = SLOT_W'($urandom);
    tok[TC_WORD+:WORD_W] = WORD_W'(word);
    return tok;
  endfunction

  // Full lookup load with only directed tokens
  task automatic run_directed(int cycles);
    phase_t ph;
    ph = '{lk_rate: 100, credit_rate: 100, pri_rate: 0, ue_rate: 0, bub_rate: 0};
    run_phase("", cycles, ph, 0);
  endtask

  task automatic bind_all_pairs();
    for (int p = 0; p < PAIRS; p++) begin
      ue_queue.push_back(bind_token(p, p % 5, 1'b1, $urandom_range(0, 1) == 1));
    end
    run_directed(2 * PAIRS + 10);
  endtask

  // One flipped bit at every code position of every pair, each written back
  // before the next lands a few slots later
  task automatic test_bind_single();
    bind_all_pairs();
    for (int p = 0; p < PAIRS; p++) begin
      for (int b = 0; b < BIND_CODE_BITS; b++) begin
        inj_push(p, b, 0, 1'b0);
        run_directed(4);
      end
    end
    run_directed(20);
    compare_events("single-bit injection");

    // A two-bit injection that names one bit twice flips nothing. An
    // injection in the slot after a single-bit error meets it before its
    // write-back, so consecutive slots go to different pairs.
    inj_push(0, 4, 4, 1'b1);
    run_directed(4);
    if (PAIRS > 1) begin
      inj_push(0, 2, 0, 1'b0);
      inj_push(PAIRS - 1, 8, 0, 1'b0);
      inj_push(0, 9, 0, 1'b0);
    end
    run_directed(20);
    compare_events("back-to-back single-bit injection");
  endtask

  // Injections that must not touch the binding copy
  task automatic test_bind_ignored();
    inj_push(0, BIND_CODE_BITS, BIND_CODE_BITS + 3, 1'b1);
    inj_push(PAIRS - 1, 16'hFFFF, 40, 1'b0);
    pri_queue.push_back(inj_token(ET_CONFIG, 0, 1, 2, 1'b1));
    pri_queue.push_back(inj_token(ET_ARRAY, 0, 1, 2, 1'b1));
    pri_queue.push_back(inj_token(ET_ACTION, 0, 1, 2, 1'b1));
    run_directed(30);
    compare_events("injection outside the binding copy");
  endtask

  // A double-bit error marks every lookup until a bind of the pair has been
  // followed by the hold time
  task automatic test_bind_double();
    int pair = PAIRS - 1;
    int other = 0;

    // the engine's loss of the same pair holds the resend request back
    inj_push(pair, 1, 7, 1'b1);
    lost_mask_random = 1'b1;
    run_directed(100);
    lost_mask_random = 1'b0;
    run_directed(100);
    compare_events("double-bit injection");
    if (!ss_bind_bad) fail("double-bit damage not marked");

    // other pairs still correct and write back
    if (PAIRS > 1) begin
      inj_push(other, 5, 0, 1'b0);
      run_directed(10);
      compare_events("single-bit injection beside a damaged pair");
    end

    ue_queue.push_back(bind_token(pair, 3, 1'b1, 1'b0));
    run_directed(BIND_HOLD + 20);
    compare_events("bind of the damaged pair");
    if (ss_bind_bad) fail("damage mark left after the hold");

    // repair in the slot right after the damage
    inj_push(pair, 0, BIND_CODE_BITS - 1, 1'b1);
    ue_queue.push_back(bind_token(pair, 1, 1'b1, 1'b1));
    run_directed(BIND_HOLD + 20);
    compare_events("bind right after the damage");

    // two damaged pairs need two binds
    if (PAIRS > 1) begin
      inj_push(0, 3, 9, 1'b1);
      run_directed(4);
      inj_push(pair, 6, 10, 1'b1);
      run_directed(40);
      ue_queue.push_back(bind_token(0, 2, 1'b1, 1'b0));
      run_directed(BIND_HOLD + 40);
      if (!ss_bind_bad) fail("damage mark cleared with a pair still damaged");
      ue_queue.push_back(bind_token(pair, 4, 1'b0, 1'b0));
      run_directed(BIND_HOLD + 20);
      compare_events("two damaged pairs");
    end

    // a reset clears the damage
    inj_push(0, 2, 3, 1'b1);
    run_directed(20);
    compare_events("double-bit injection before reset");
    pulse_reset(2);
    run_directed(20);
    compare_events("after reset");
  endtask

  // ==========================================================================
  // Read-verified column writes
  // ==========================================================================

  // A lost record's rewrite sends one read-verified write per word back to
  // back. Under full lookup load each needs a forced bubble, and a scrub
  // stream that keeps a bubble token waiting contests the same slots.
  task automatic test_verify_burst();
    phase_t ph;
    int forced_before;
    int natural_before;
    int contest_before;
    int start;

    forced_before  = verify_forced;
    contest_before = contest_seen;
    for (int w = 0; w < WORDS; w++) ue_queue.push_back(verify_token(w));
    start = cycle;
    run_directed(WORDS * 2 * PAIR_SPACING);
    if (ue_queue.size() != 0 || ue_tok_valid) fail("read-verified burst not drained");
    if (verify_forced - forced_before < WORDS - 1) begin
      fail($sformatf(
           "burst of %0d read-verified writes under full load took %0d forced slots",
           WORDS,
           verify_forced - forced_before
           ));
    end
    $display("verify burst of %0d words: %0d forced, %0d cycles", WORDS,
             verify_forced - forced_before, cycle - start);

    ph = '{lk_rate: 100, credit_rate: 100, pri_rate: 20, ue_rate: 0, bub_rate: 100};
    for (int k = 0; k < 4; k++) begin
      for (int w = 0; w < WORDS; w++) ue_queue.push_back(verify_token(w));
      run_phase("", WORDS * 3 * PAIR_SPACING, ph, 1);
      if (ue_queue.size() != 0 || ue_tok_valid)
        fail("read-verified burst beside scrub not drained");
    end
    if (contest_seen - contest_before < 8) fail("contested empty slots not exercised");

    // Natural bubbles take the writes without forcing
    natural_before = verify_natural;
    ph = '{lk_rate: 50, credit_rate: 100, pri_rate: 0, ue_rate: 0, bub_rate: 0};
    for (int w = 0; w < WORDS; w++) ue_queue.push_back(verify_token(w));
    run_phase("", WORDS * 2 * PAIR_SPACING, ph, 0);
    if (verify_natural == natural_before) fail("no read-verified write took a natural bubble");
  endtask

  // ==========================================================================
  // Sequence
  // ==========================================================================

  initial begin
    phase_t ph;

    void'($urandom(SEED));
    errors = 0;
    cycle = 0;
    lookups_checked = 0;
    tokens_checked = 0;
    forced_bubbles = 0;
    ue_wait_worst = 0;
    bub_wait_worst = 0;
    last_force_cycle = -1000;
    force_spacing_min = 1000;
    pairs_checked = 0;
    pairs_natural = 0;
    forced_pairs = 0;
    lost_mask_random = 1'b0;
    ue_overdue_seen = 0;
    bub_overdue_seen = 0;
    bind_beside_lookup = 0;
    verify_rate = 0;
    verify_wait_worst = 0;
    verify_natural = 0;
    verify_forced = 0;
    verify_held = 0;
    contest_seen = 0;
    sec_events_checked = 0;
    ded_events_checked = 0;
    bad_cycles_checked = 0;

    for (int p = 0; p < PROFILES; p++) begin
      prof_ctrl[p] = 8'($urandom);
      prof_ctrl[p][1:0] = 2'($urandom_range(0, 2));
    end
    for (int i = 0; i < 32; i++) begin
      ranges[i][15:0] = 16'($urandom_range(0, 40000));
      ranges[i][31:16] = 16'($urandom_range(int'(ranges[i][15:0]), 65535));
      rg_range[i*RANGE_W+:RANGE_W] = ranges[i];
    end
    for (int p = 0; p < PROFILES; p++) rg_prof_ctrl[p*PROF_CTRL_W+:PROF_CTRL_W] = prof_ctrl[p];

    rst_n = 1'b0;
    acl_init_done = 1'b0;
    ro_credit_ok = 1'b1;
    s_lk_tdata = '0;
    s_lk_tuser = '0;
    ue_tok_data = '0;
    sr_tok_pri_data = '0;
    sr_tok_bub_data = '0;
    model_reset();
    repeat (3) @(negedge clk);

    // lookups held off until init is done; tokens already flow
    ph = '{lk_rate: 100, credit_rate: 100, pri_rate: 5, ue_rate: 20, bub_rate: 5};
    init_level = 1'b0;
    run_phase("init", 300, ph, 0);
    init_level = 1'b1;

    ph = '{lk_rate: 70, credit_rate: 100, pri_rate: 5, ue_rate: 25, bub_rate: 5};
    run_phase("line70", 20000, ph, 0);
    ph = '{lk_rate: 100, credit_rate: 100, pri_rate: 5, ue_rate: 25, bub_rate: 10};
    run_phase("saturated", 20000, ph, 1);
    ph = '{lk_rate: 100, credit_rate: 100, pri_rate: 60, ue_rate: 50, bub_rate: 20};
    run_phase("pressure", 20000, ph, 1);
    ph = '{lk_rate: 70, credit_rate: 60, pri_rate: 10, ue_rate: 20, bub_rate: 10};
    run_phase("credit", 20000, ph, 0);
    ph = '{lk_rate: 100, credit_rate: 100, pri_rate: 0, ue_rate: 0, bub_rate: 100};
    run_phase("bub-only", 10000, ph, 1);
    ph = '{lk_rate: 0, credit_rate: 100, pri_rate: 30, ue_rate: 30, bub_rate: 50};
    run_phase("idle", 5000, ph, 0);

    // the same mixes with read-verified column writes among the engine's
    verify_rate = 60;
    ph = '{lk_rate: 100, credit_rate: 100, pri_rate: 5, ue_rate: 25, bub_rate: 10};
    run_phase("verify-sat", 20000, ph, 1);
    ph = '{lk_rate: 100, credit_rate: 100, pri_rate: 60, ue_rate: 50, bub_rate: 20};
    run_phase("verify-prs", 20000, ph, 1);
    ph = '{lk_rate: 70, credit_rate: 60, pri_rate: 10, ue_rate: 20, bub_rate: 10};
    run_phase("verify-crd", 10000, ph, 0);
    verify_rate = 0;
    test_verify_burst();

    compare_events("random traffic");
    test_bind_single();
    test_bind_ignored();
    test_bind_double();

    // resets in mid-traffic, traffic offered in the first cycle after each
    ph = '{lk_rate: 100, credit_rate: 100, pri_rate: 40, ue_rate: 40, bub_rate: 40};
    for (int k = 0; k < 20; k++) begin
      run_phase("", 50 + $urandom_range(0, 200), ph, 0);
      pulse_reset($urandom_range(1, 4));
      s_lk_tvalid = 1'b1;
      s_lk_tdata = random_beat();
      sr_tok_pri_valid = 1'b1;
      sr_tok_pri_data = random_token(SRC_PRI);
      ue_tok_valid = 1'b1;
      ue_tok_data = random_token(SRC_UE);
      sr_tok_bub_valid = 1'b1;
      sr_tok_bub_data = random_token(SRC_BUB);
    end
    ph = '{lk_rate: 0, credit_rate: 100, pri_rate: 0, ue_rate: 0, bub_rate: 0};
    run_phase("drain", 20, ph, 0);
    compare_events("resets");

    $display("lookups checked %0d, tokens checked %0d, forced bubbles %0d", lookups_checked,
             tokens_checked, forced_bubbles);
    $display("worst update wait %0d, worst bubble wait %0d, closest forced bubbles %0d",
             ue_wait_worst, bub_wait_worst, force_spacing_min);
    $display("update over repair %0d, bubble over repair %0d, bind beside lookup %0d",
             ue_overdue_seen, bub_overdue_seen, bind_beside_lookup);

    $display("array injections with an empty next slot %0d (%0d natural), forced pairs %0d",
             pairs_checked, pairs_natural, forced_pairs);
    $display(
        "read-verified writes: %0d natural, %0d forced, %0d held beside a lookup, %0d contested, worst wait %0d",
        verify_natural, verify_forced, verify_held, contest_seen, verify_wait_worst);
    if (ue_wait_worst > UE_WAIT_BOUND) fail("update token waited past 6 slots");
    if (verify_natural < 10 || verify_forced < 10 || verify_held < 10 || contest_seen < 10) begin
      fail("read-verified column write cases not exercised");
    end
    if (pairs_checked < 200 || pairs_natural < 20 || forced_pairs < 20) begin
      fail("array injection pairs not exercised");
    end
    if (force_spacing_min < FORCE_SPACING) fail("two forced bubbles closer than 8 cycles");
    if (forced_bubbles < 100) fail("too few forced bubbles exercised");
    if (ue_overdue_seen < 10 || bub_overdue_seen < 10) fail("overdue cases not exercised");
    if (bind_beside_lookup < 10) fail("bind beside a lookup not exercised");
    if (lookups_checked < 50000) fail("too few lookups checked");
    $display("binding events checked: %0d single, %0d double, %0d marked cycles",
             sec_events_checked, ded_events_checked, bad_cycles_checked);
    if (sec_events_checked < PAIRS * BIND_CODE_BITS) fail("too few binding single-bit events");
    if (ded_events_checked < 3) fail("too few binding double-bit events");

    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED (%0d errors)", errors);
    $finish;
  end

  initial begin
    #(10 * WATCHDOG_CYCLES * 2);
    $display("ERROR watchdog expired");
    $display("TEST FAILED");
    $finish;
  end

endmodule
