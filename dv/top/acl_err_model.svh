// ============================================================================
// acl_err_model.svh: expected effects of injected table errors
// ============================================================================

// profile and mode of a pair binding
localparam int BIND_DATA_W = 6;

typedef enum int {
  ER_MODEL,
  ER_TAKEN,
  ER_WRONG
} er_verdict_e;

// what a double-bit error makes a lookup read
typedef enum int {
  ER_READ_NONE,
  ER_READ_WORD,
  ER_READ_ROW,
  ER_READ_WINNER,
  ER_READ_ALL,
  // the profile may be flagged, and an unflagged result goes to the model
  ER_MAY_FLAG
} er_reach_e;

// ============================================================================
// One injected error
// ============================================================================

class acl_err_event;
  string            name;
  bit        [ 2:0] table_id;
  int               flips;
  bit        [23:0] addr;
  int               bit0;
  int               bit1;
  bit               detect;

  // lookups that read the damaged word
  er_reach_e        reach;
  int               row;
  int               stage;
  int               word;
  int               rid;

  // injection window, then the cycle the repair was seen complete
  longint           from;
  longint           by;
  longint           closed;

  // flagged lookups attributed to this error
  int               fails;
  int               reads;
  longint           first_fail;
  longint           last_fail;
  longint           clean_read;

  // counted refusals by a full pending table or counter queue (section
  // 11.3, 12.3): each is counted in ERR and as a dropped log entry
  int               refused_min;
  int               refused_max;

  function new();
    closed     = -1;
    first_fail = -1;
    last_fail  = -1;
    clean_read = -1;
    row        = -1;
    rid        = -1;
  endfunction

  function longint flag_span();
    return (first_fail < 0) ? 0 : last_fail - first_fail + 1;
  endfunction
endclass

// one expected log entry
typedef struct {
  bit [2:0]  table_id;
  bit        kind;
  bit [11:0] syndrome;
  bit [11:0] syndrome_care;
  bit [23:0] addr;
  // a counter event that may find its queue full is logged or dropped
  bit        optional;
} er_log_t;

// ============================================================================
// Error model
// ============================================================================

class acl_err_model;
  acl_model           model;
  acl_err_event       events      [$];

  // expected counters, log entries and interrupt events since the last check
  int unsigned        sec         [8];
  int unsigned        ded         [8];
  er_log_t            log_q       [$];
  bit           [5:0] irq_events;

  // A word that finds the pending table full, or a counter event that finds
  // its queue full, is counted at once and as a dropped log entry; a word
  // that finds the table full again may be counted again (section 11.3).
  // sec and ded are the least counts, these the further counts allowed.
  int unsigned        sec_extra   [8];
  int unsigned        ded_extra   [8];
  int unsigned        drop_min;
  int unsigned        drop_max;
  // interrupt events that an error which may vanish unread would set
  bit           [5:0] irq_maybe;

  // a flagged lookup is allowed this long after the repair was seen done
  int                 close_margin     = 64;
  int                 messages;

  function new(acl_model model);
    this.model = model;
    clear();
  endfunction

  function void clear();
    events.delete();
    log_q.delete();
    clear_counts();
  endfunction

  // expected counts, log and events of one step
  function void clear_counts();
    log_q.delete();
    foreach (sec[t]) begin
      sec[t] = 0;
      ded[t] = 0;
      sec_extra[t] = 0;
      ded_extra[t] = 0;
    end
    drop_min   = 0;
    drop_max   = 0;
    irq_events = '0;
    irq_maybe  = '0;
  endfunction

  // The word of e may have been written over before any read found the
  // error (a priority index entry rewritten by a move), so it is counted and
  // logged once or not at all.
  function void may_vanish(acl_err_event e);
    if (e.flips == 1) begin
      sec[e.table_id]--;
      sec_extra[e.table_id]++;
      irq_maybe[IRQ_SEC] = 1'b1;
    end else begin
      ded[e.table_id]--;
      ded_extra[e.table_id]++;
      irq_maybe[IRQ_DED] = 1'b1;
    end
    for (int i = log_q.size() - 1; i >= 0; i--)
    if (log_q[i].table_id == e.table_id && log_q[i].addr == e.addr && !log_q[i].optional) begin
      log_q[i].optional = 1'b1;
      break;
    end
  endfunction

  // The error of e found the pending table (array, valid, action) full at
  // its first read, at least rmin and at most rmax times counted while
  // refused; it is logged and counted once more when an entry is free.
  function void refused(acl_err_event e, int rmin, int rmax);
    e.refused_min = rmin;
    e.refused_max = rmax;
    if (e.flips == 1) begin
      sec[e.table_id] += rmin;
      sec_extra[e.table_id] += rmax - rmin;
    end else begin
      ded[e.table_id] += rmin;
      ded_extra[e.table_id] += rmax - rmin;
    end
    drop_min += rmin;
    drop_max += rmax;
  endfunction

  // widens the refusals allowed for e to rmax
  function void refused_upto(acl_err_event e, int rmax);
    if (rmax <= e.refused_max) return;
    if (e.flips == 1) sec_extra[e.table_id] += rmax - e.refused_max;
    else ded_extra[e.table_id] += rmax - e.refused_max;
    drop_max += rmax - e.refused_max;
    e.refused_max = rmax;
  endfunction

  // A counter event that may find its queue of four full (section 12.3):
  // it is counted either way, and either logged or counted as dropped.
  function void queue_may_fill(acl_err_event e);
    foreach (log_q[i])
    if (log_q[i].table_id == e.table_id && log_q[i].addr == e.addr && !log_q[i].optional) begin
      log_q[i].optional = 1'b1;
      drop_max++;
      return;
    end
  endfunction

  // ==========================================================================
  // Code words
  // ==========================================================================

  // data bits of one word of each table in this build
  static function int data_width(bit [2:0] table_id, bit [23:0] addr = '0);
    bit [15:0] offset = addr[15:0];
    case (table_id)
      ET_ARRAY:   return SLOTS;
      ET_VALID:   return (SLOTS < 64) ? SLOTS : 64;
      ET_ACTION:  return 64 + $clog2(RULE_IDS);
      ET_SHADOW:  return (addr[2:0] == 3'd7) ? 99 : 64;
      ET_RIDMAP:  return $clog2(POSITIONS) + 1;
      ET_PRIO: begin
        if (addr[16]) return 32;
        if (addr[17]) return (SLOTS < 64) ? SLOTS : 64;
        return 16;
      end
      ET_COUNTER: return 64;
      default: begin
        // both copies of a pair binding, the engine's with bit 16 set
        if (addr[23:17] == '0 && offset >= REG_BIND_BASE && offset < REG_BIND_BASE + 4 * PAIRS)
          return BIND_DATA_W;
        if (offset >= REG_PROF_BASE && offset < REG_PROF_BASE + REG_PROF_STRIDE * PROFILES)
          case ((offset - REG_PROF_BASE) % REG_PROF_STRIDE)
            REG_PROF_CTRL: return 8;
            default:       return 64;
          endcase
        return 32;
      end
    endcase
  endfunction

  static function int hamming_width(int data_bits);
    int r = 1;
    while ((1 << r) < data_bits + r + 1) r++;
    return r;
  endfunction

  // code word position of an injection bit: data bits from position 3 up,
  // skipping powers of two, then the Hamming bits, then the overall parity
  static function int code_position(int data_bits, int index);
    int r = hamming_width(data_bits);
    int p = 2;
    if (index >= data_bits + r) return 0;
    if (index >= data_bits) return 1 << (index - data_bits);
    for (int k = 0; k <= index; k++) begin
      p++;
      while ((p & (p - 1)) == 0) p++;
    end
    return p;
  endfunction

  static function void syndrome_of(bit [2:0] table_id, bit [23:0] addr, int flips, int bit0,
                                   int bit1, output bit [11:0] syndrome, output bit [11:0] care);
    int d = data_width(table_id, addr);
    int r = hamming_width(d);
    int p0 = code_position(d, bit0);
    int p1 = code_position(d, bit1);
    care = 12'((1 << r) - 1);
    if (flips == 1) syndrome = 12'(p0);
    else syndrome = 12'(p0 ^ p1);
    if (flips == 1) begin
      syndrome[r] = 1'b1;
      care[r]     = 1'b1;
    end else care = 12'((1 << (r + 1)) - 1);
  endfunction

  // ==========================================================================
  // Injections
  // ==========================================================================

  // Records an injection whose error must be found, counted once and logged
  // once. The lookup reach is set by the test for double-bit errors.
  function acl_err_event add(string name, bit [2:0] table_id, bit [23:0] addr, int bit0, int bit1,
                             int flips, longint from, longint by, bit detect = 1'b1);
    acl_err_event e = new();
    er_log_t      l;
    e.name     = name;
    e.table_id = table_id;
    e.addr     = addr;
    e.bit0     = bit0;
    e.bit1     = bit1;
    e.flips    = flips;
    e.from     = from;
    e.by       = by;
    e.detect   = detect;
    e.reach    = ER_READ_NONE;
    events.push_back(e);
    if (!detect) return e;

    if (flips == 1) begin
      sec[table_id]++;
      irq_events[IRQ_SEC] = 1'b1;
    end else begin
      ded[table_id]++;
      irq_events[IRQ_DED] = 1'b1;
      if (table_id == ET_SHADOW) irq_events[IRQ_SHADOW_LOST] = 1'b1;
    end
    l.table_id = table_id;
    l.kind     = (flips == 2);
    l.addr     = addr;
    l.optional = 1'b0;
    syndrome_of(table_id, addr, flips, bit0, bit1, l.syndrome, l.syndrome_care);
    log_q.push_back(l);
    return e;
  endfunction

  function void reach_word(acl_err_event e, int row, int stage, int word);
    e.reach = ER_READ_WORD;
    e.row   = row;
    e.stage = stage;
    e.word  = word;
  endfunction

  function void reach_row(acl_err_event e, int row);
    e.reach = ER_READ_ROW;
    e.row   = row;
  endfunction

  // the action word of a rule whose place does not change while it is damaged
  function void reach_winner(acl_err_event e, int row, int rid);
    e.reach = ER_READ_WINNER;
    e.row   = row;
    e.rid   = rid;
  endfunction

  function void reach_all(acl_err_event e);
    e.reach = ER_READ_ALL;
  endfunction

  // ==========================================================================
  // Lookups
  // ==========================================================================

  function bit covers(acl_err_event e, int prof);
    int q;
    if (e.reach == ER_READ_ALL) return 1'b1;
    q = e.row / 2;
    return model.pair_bound[q] && int'(model.pair_prof[q]) == prof;
  endfunction

  // row key nibble that a lookup presents to the damaged stage
  function int nibble(acl_err_event e, acl_lk_item look, int unsigned ghi);
    acl_cfg c = model.cfg_at(ghi);
    int prof = look.user[LK_USER_PROF_LSB+:4];
    key_t key = acl_model::build_key(look.beat, c.ctrl[prof], model.range_hits(look.beat, c));
    bit [191:0] row_key = key[191:0];
    if (model.pair_wide[e.row/2] && e.row % 2 == 1) row_key = key[383:192];
    return int'(row_key[STRIDE*e.stage+:STRIDE]);
  endfunction

  // 1 when the lookup must read the damaged word, for every allowed answer
  function bit reads(acl_err_event e, acl_lk_item look, int unsigned clo, int unsigned chi,
                     int unsigned glo, int unsigned ghi);
    case (e.reach)
      ER_READ_WORD: return nibble(e, look, glo) == e.word && nibble(e, look, ghi) == e.word;
      ER_READ_ROW, ER_READ_ALL: return 1'b1;
      ER_READ_WINNER: begin
        cand_t q[$];
        if (model.candidates(look.beat, look.user, clo, chi, glo, ghi, q) != "") return 1'b0;
        if (q.size() == 0) return 1'b0;
        foreach (q[i]) begin
          if (!q[i].r[RS_HIT] || int'(q[i].r[RS_RID_LSB+:RS_RID_W]) != e.rid) return 1'b0;
        end
        return 1'b1;
      end
      default: return 1'b0;
    endcase
  endfunction

  // an action word error flags only lookups that the rule can win
  function bit may_win(acl_err_event e, acl_lk_item look, int unsigned clo, int unsigned chi,
                       int unsigned glo, int unsigned ghi);
    cand_t q[$];
    if (model.candidates(look.beat, look.user, clo, chi, glo, ghi, q) != "") return 1'b0;
    foreach (q[i]) if (q[i].r[RS_HIT] && int'(q[i].r[RS_RID_LSB+:RS_RID_W]) == e.rid) return 1'b1;
    return 1'b0;
  endfunction

  // A damage mark from the configuration table flags every result formed
  // while it is set, so lookups accepted up to the register window before
  // the injection can carry the flag as well.
  function longint first_flagged(acl_err_event e);
    return (e.table_id == ET_CONFIG) ? e.from - CFG_OLD_WINDOW : e.from;
  endfunction

  // Judges one result. A flagged result is taken here when an open error
  // allows it; any other result goes on to the model.
  function er_verdict_e judge(acl_lk_item look, rs_beat_t r, int unsigned clo, int unsigned chi,
                              int unsigned glo, int unsigned ghi, output string reason);
    int prof = look.user[LK_USER_PROF_LSB+:4];
    int len = look.user[LK_USER_LEN_LSB+:14];
    bit flagged = r[RS_FAILSAFE];
    bit allowed = 1'b0;
    bit unflagged_read = 1'b0;
    string which = "";

    reason = "";
    foreach (events[i]) begin
      acl_err_event e = events[i];
      bit           open;
      bit           is_read;
      if (e.flips != 2 || e.reach == ER_READ_NONE || !covers(e, prof)) continue;
      if (look.accept < first_flagged(e)) continue;
      open = (e.closed < 0 || look.accept <= e.closed + close_margin) &&
          (e.clean_read < 0 || look.accept < e.clean_read);
      is_read = look.accept >= e.by && reads(e, look, clo, chi, glo, ghi);
      if (is_read) e.reads++;
      if (flagged) begin
        if (!open) continue;
        if (e.reach == ER_READ_WINNER && !may_win(e, look, clo, chi, glo, ghi)) continue;
        allowed = 1'b1;
        e.fails++;
        if (e.first_fail < 0) e.first_fail = look.accept;
        e.last_fail = look.accept;
      end else if (is_read && e.clean_read < 0 && e.closed < 0) begin
        if (e.fails == 0) begin
          unflagged_read = 1'b1;
          which = e.name;
        end else e.clean_read = look.accept;
      end
    end

    if (unflagged_read) begin
      reason = $sformatf("lookup %0d read the word of %s without the error flag: %s", look.seq,
                         which, rs_str(r));
      return ER_WRONG;
    end
    if (!flagged || !allowed) return ER_MODEL;

    for (int unsigned g = glo; g <= ghi; g++) begin
      acl_cfg c = model.cfg_at(g);
      if (r == acl_model::result_beat(c.fail[prof], 0, prof, 2, len)) return ER_TAKEN;
    end
    reason = $sformatf("lookup %0d flagged with a wrong fail-safe answer: %s", look.seq, rs_str(r));
    return ER_WRONG;
  endfunction

  // ==========================================================================
  // Summary
  // ==========================================================================

  function longint worst_flag_span();
    longint worst = 0;
    foreach (events[i]) if (events[i].flag_span() > worst) worst = events[i].flag_span();
    return worst;
  endfunction

  function string summary(acl_err_event e);
    return $sformatf(
        "%s: table %0d addr %06h bits %0d/%0d, injected %0d to %0d, %0d reads, %0d flagged, flag span %0d cycles",
        e.name,
        e.table_id,
        e.addr,
        e.bit0,
        e.bit1,
        e.from,
        e.by,
        e.reads,
        e.fails,
        e.flag_span()
    );
  endfunction

endclass
