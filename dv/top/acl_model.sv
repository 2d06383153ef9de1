// ============================================================================
// acl_model.sv: transaction-level reference model of the classifier
// ============================================================================

package acl_model_pkg;

  import acl_tb_pkg::*;

  typedef bit [383:0] key_t;

  localparam bit [1:0] KTYPE_NONE = 2'd3;
  localparam int ENUM_BITS_MAX = 12;
  localparam int LOG_DEPTH = 16;
  localparam int ERR_TABLES = 8;
  localparam int IRQ_BITS = 6;
  localparam bit [31:0] FEATURES_VALUE = 32'h0000_0011;
  localparam int unsigned VER_OPEN = 32'hFFFF_FFFF;

  // config word widths: data bits, then check bits
  localparam int CW_CTRL = 8 + 5;
  localparam int CW_RANGE = 32 + 7;
  localparam int CW_ACTION = 64 + 8;
  localparam int CW_STAGING = 32 + 7;
  localparam int CW_RIDMAP = 13 + 6;
  localparam bit [15:0] STAGING_OFFSET = 16'h0600;
  localparam int CW_SHADOW_META = 99 + 8;

  // ==========================================================================
  // Rule record
  // ==========================================================================

  // One version of one rule. A record is in the table for command versions
  // born <= v < died.
  class acl_rule;
    int unsigned            rid;
    bit              [ 3:0] prof;
    bit                     wide;
    bit              [15:0] prio;
    bit              [63:0] act;
    key_t                   value;
    key_t                   mask;
    longint unsigned        seq;
    int unsigned            born;
    int unsigned            died;
    int                     pos;

    function bit alive(int unsigned v);
      return born <= v && v < died;
    endfunction

    function bit hit_by(key_t key);
      return ((key ^ value) & mask) == '0;
    endfunction

    function acl_rule copy();
      acl_rule r = new();
      r.rid   = rid;
      r.prof  = prof;
      r.wide  = wide;
      r.prio  = prio;
      r.act   = act;
      r.value = value;
      r.mask  = mask;
      r.seq   = seq;
      r.born  = born;
      r.died  = died;
      r.pos   = pos;
      return r;
    endfunction
  endclass

  // ==========================================================================
  // Configuration registers seen by lookups
  // ==========================================================================

  class acl_cfg;
    bit [ 7:0] ctrl     [PROFILES];
    bit [63:0] miss     [PROFILES];
    bit [63:0] fail     [PROFILES];
    bit [31:0] range    [  RANGES];
    bit        dmg_ctrl [PROFILES];
    bit        dmg_miss [PROFILES];
    bit        dmg_fail [PROFILES];
    bit        dmg_range[  RANGES];

    function new();
      foreach (ctrl[p]) begin
        ctrl[p]     = '0;
        miss[p]     = '0;
        fail[p]     = '0;
        dmg_ctrl[p] = 1'b0;
        dmg_miss[p] = 1'b0;
        dmg_fail[p] = 1'b0;
      end
      foreach (range[i]) begin
        range[i]     = RANGE_RESET;
        dmg_range[i] = 1'b0;
      end
    endfunction

    function acl_cfg copy();
      acl_cfg c = new();
      c.ctrl      = ctrl;
      c.miss      = miss;
      c.fail      = fail;
      c.range     = range;
      c.dmg_ctrl  = dmg_ctrl;
      c.dmg_miss  = dmg_miss;
      c.dmg_fail  = dmg_fail;
      c.dmg_range = dmg_range;
      return c;
    endfunction

    function bit damaged(int p);
      bit any_range = 1'b0;
      foreach (dmg_range[i]) any_range |= dmg_range[i];
      return dmg_ctrl[p] || dmg_miss[p] || dmg_fail[p] || any_range;
    endfunction
  endclass

  // one allowed result: bits under care must match
  typedef struct {
    rs_beat_t r;
    rs_beat_t care;
  } cand_t;

  typedef struct {
    bit [2:0]  table_id;
    bit        kind;
    bit [23:0] addr;
    bit [23:0] addr_care;
  } log_entry_t;

  // ==========================================================================
  // Model
  // ==========================================================================

  class acl_model;

    // table history and current placement
    acl_rule                        prof_rules             [  PROFILES] [$];
    acl_rule                        rid_rule[int unsigned];
    acl_rule                        pos_rule               [ POSITIONS];
    bit                             pair_bound             [     PAIRS];
    bit              [         3:0] pair_prof              [     PAIRS];
    bit                             pair_wide              [     PAIRS];
    int unsigned                    cver_now;
    int unsigned                    cver_base;
    longint unsigned                seq_next;

    // configuration history
    acl_cfg                         cfg_hist               [         $];
    int unsigned                    gver_now;
    int unsigned                    gver_base;

    // registers outside the lookup path
    bit              [        31:0] staging;
    bit                             scrub_en;
    bit              [IRQ_BITS-1:0] irq_raw;
    bit              [IRQ_BITS-1:0] irq_enable;
    bit              [        31:0] err_sec                [ERR_TABLES];
    bit              [        31:0] err_ded                [ERR_TABLES];
    log_entry_t                     log_q                  [         $];
    bit              [        15:0] log_drops;
    bit              [        31:0] inj_ctrl;
    bit              [        31:0] inj_addr;
    bit              [        31:0] inj_bits;
    bit              [        31:0] stat_cmds;
    bit              [        31:0] stat_refused;

    bit              [        31:0] stat_moves;
    bit                             staging_dmg;
    bit                             moves_present;

    // one planned move of a rule, in the order the block makes them
    int                             plan_from              [         $];
    int                             plan_to                [         $];

    // lost records and the tables whose injection the test treats as built
    bit                             inject_present         [ERR_TABLES];
    bit                             rid_lost[int unsigned];
    bit                             rec_lost               [ POSITIONS];
    bit              [IRQ_BITS-1:0] irq_unknown;
    bit                             log_unknown;

    // set when the last command hit an open point of the datasheet
    bit                             last_ambiguous;
    int                             verbose;

    function new();
      verbose = 0;
      foreach (inject_present[t]) inject_present[t] = (t == int'(ET_CONFIG));
      moves_present = FEATURES_VALUE[0];
      reset();
    endfunction

    // ========================================================================
    // Reset
    // ========================================================================

    function void reset();
      foreach (prof_rules[p]) prof_rules[p].delete();
      rid_rule.delete();
      foreach (pos_rule[i]) pos_rule[i] = null;
      foreach (pair_bound[q]) begin
        pair_bound[q] = 1'b0;
        pair_prof[q]  = '0;
        pair_wide[q]  = 1'b0;
      end
      cver_now  = 0;
      cver_base = 0;
      seq_next  = 0;

      cfg_hist.delete();
      begin
        acl_cfg c = new();
        cfg_hist.push_back(c);
      end
      gver_now  = 0;
      gver_base = 0;

      staging    = '0;
      scrub_en   = 1'b1;
      irq_raw    = '0;
      irq_enable = '0;
      foreach (err_sec[t]) begin
        err_sec[t] = '0;
        err_ded[t] = '0;
      end
      log_q.delete();
      log_drops      = '0;
      inj_ctrl       = '0;
      inj_addr       = '0;
      inj_bits       = '0;
      stat_cmds      = '0;
      stat_refused   = '0;
      stat_moves     = '0;
      staging_dmg    = 1'b0;
      last_ambiguous = 1'b0;
      rid_lost.delete();
      foreach (rec_lost[i]) rec_lost[i] = 1'b0;
      irq_unknown = '0;
      log_unknown = 1'b0;
    endfunction

    // ========================================================================
    // Small helpers
    // ========================================================================

    function acl_cfg cfg_at(int unsigned g);
      return cfg_hist[g-gver_base];
    endfunction

    function acl_cfg cfg_now();
      return cfg_hist[cfg_hist.size()-1];
    endfunction

    function bit [1:0] ktype_of(int p);
      acl_cfg c = cfg_now();
      return c.ctrl[p][1:0];
    endfunction

    // key bits a row stores: the low KEY_BITS of each half
    static function key_t stored_bits(bit wide);
      key_t k = '0;
      for (int b = 0; b < KEY_BITS; b++) begin
        k[b] = 1'b1;
        if (wide) k[192+b] = 1'b1;
      end
      return k;
    endfunction

    static function bit [31:0] strobe_mask(bit [3:0] strb);
      bit [31:0] m;
      for (int i = 0; i < 4; i++) m[8*i+:8] = {8{strb[i]}};
      return m;
    endfunction

    function bit prof_bound(int p);
      foreach (pair_bound[q]) if (pair_bound[q] && pair_prof[q] == p) return 1'b1;
      return 1'b0;
    endfunction

    // ========================================================================
    // Key building
    // ========================================================================

    static function bit range_hit(lk_beat_t d, int i, bit [31:0] bounds);
      hdr_t        h = hdr_unpack(d);
      bit   [15:0] port = (i < RG_DPORT_FIRST) ? h.sport : h.dport;
      bit   [15:0] low = bounds[RANGE_LOW_LSB+:16];
      bit   [15:0] high = bounds[RANGE_HIGH_LSB+:16];
      return h.hvalid[HV_L4] && low <= port && port <= high;
    endfunction

    static function key_t build_key(lk_beat_t d, bit [7:0] ctrl, bit [31:0] hits);
      hdr_t        h = hdr_unpack(d);
      key_t        k = '0;
      bit   [11:0] vid = h.hvalid[HV_VLAN] ? h.vlan[VLAN_VID_LSB+:12] : 12'd0;
      bit   [ 2:0] pcp = h.hvalid[HV_VLAN] ? h.vlan[VLAN_PCP_LSB+:3] : 3'd0;
      bit   [ 7:0] tcpf = h.hvalid[HV_TCP] ? h.tcpf : 8'd0;
      bit          en_vlan = ctrl[PC_OPT_VLAN];
      bit          en_dscp = ctrl[PC_OPT_DSCP];
      bit          en_tcpf = ctrl[PC_OPT_TCPF];
      bit          en_inport = ctrl[PC_OPT_INPORT];

      case (ctrl[PC_KTYPE_LSB+:2])
        KTYPE_IPV4: begin
          k[K4_SIP_LSB+:32]   = h.sip[31:0];
          k[K4_DIP_LSB+:32]   = h.dip[31:0];
          k[K4_PROTO_LSB+:8]  = h.proto;
          k[K4_SPORT_LSB+:16] = h.sport;
          k[K4_DPORT_LSB+:16] = h.dport;
          if (en_dscp) k[K4_DSCP_LSB+:6] = h.dscp;
          if (en_tcpf) k[K4_TCPF_LSB+:8] = tcpf;
          if (en_vlan) begin
            k[K4_VID_LSB+:12] = vid;
            k[K4_PCP_LSB+:3]  = pcp;
          end
          if (en_inport) k[K4_INPORT_LSB+:8] = h.inport;
          k[K4_RANGE_LSB+:32] = hits;
        end
        KTYPE_L2: begin
          k[KL2_DMAC_LSB+:48]  = h.dmac;
          k[KL2_SMAC_LSB+:48]  = h.smac;
          k[KL2_ETYPE_LSB+:16] = h.etype;
          if (en_vlan) begin
            k[KL2_VID_LSB+:12] = vid;
            k[KL2_PCP_LSB+:3]  = pcp;
          end
          if (en_inport) k[KL2_INPORT_LSB+:8] = h.inport;
          if (en_dscp) k[KL2_DSCP_LSB+:6] = h.dscp;
          if (en_tcpf) k[KL2_TCPF_LSB+:8] = tcpf;
          k[KL2_RANGE_LSB+:32] = hits;
        end
        KTYPE_IPV6: begin
          k[K6_SIP_LSB+:128]  = h.sip;
          k[K6_DIP_LSB+:128]  = h.dip;
          k[K6_NH_LSB+:8]     = h.proto;
          k[K6_SPORT_LSB+:16] = h.sport;
          k[K6_DPORT_LSB+:16] = h.dport;
          if (en_dscp) k[K6_DSCP_LSB+:6] = h.dscp;
          if (en_tcpf) k[K6_TCPF_LSB+:8] = tcpf;
          if (en_vlan) begin
            k[K6_VID_LSB+:12] = vid;
            k[K6_PCP_LSB+:3]  = pcp;
          end
          if (en_inport) k[K6_INPORT_LSB+:8] = h.inport;
          k[K6_RANGE_LSB+:32] = hits;
        end
        default: k = '0;
      endcase
      return k;
    endfunction

    static function int range_lsb(bit [1:0] ktype);
      return (ktype == KTYPE_IPV6) ? K6_RANGE_LSB : K4_RANGE_LSB;
    endfunction

    function bit [31:0] range_hits(lk_beat_t d, acl_cfg c);
      bit [31:0] hits;
      for (int i = 0; i < RANGES; i++) hits[i] = range_hit(d, i, c.range[i]);
      return hits;
    endfunction

    // ========================================================================
    // Lookup answers
    // ========================================================================

    static function rs_beat_t result_beat(bit [63:0] act, int unsigned rid, int prof, int kind,
                                          int len);
      rs_beat_t r = '0;
      r[RS_ACT_LSB+:64]       = act;
      r[RS_RID_LSB+:RS_RID_W] = RS_RID_W'(rid);
      r[RS_PROF_LSB+:4]       = 4'(prof);
      r[RS_HIT]               = (kind == 0);
      r[RS_MISS]              = (kind == 1);
      r[RS_FAILSAFE]          = (kind == 2);
      r[RS_ERROR]             = (kind == 2);
      r[RS_LEN_LSB+:14]       = 14'(len);
      return r;
    endfunction

    static function void add_cand(ref cand_t q[$], input rs_beat_t r, input rs_beat_t care);
      foreach (q[i]) if (q[i].r == r && q[i].care == care) return;
      q.push_back('{r: r, care: care});
    endfunction

    static function string versions_str(int unsigned lo, int unsigned hi);
      return (lo == hi) ? $sformatf("%0d", lo) : $sformatf("%0d..%0d", lo, hi);
    endfunction

    // Every result allowed for a lookup taken at one command version in
    // [clo, chi] and, per register, any configuration version in [glo, ghi].
    function string candidates(lk_beat_t d, lk_user_t u, int unsigned clo, int unsigned chi,
                               int unsigned glo, int unsigned ghi, ref cand_t q[$]);
      int              prof = u[LK_USER_PROF_LSB+:4];
      int              len = u[LK_USER_LEN_LSB+:14];
      bit       [ 7:0] ctrls                         [     $];
      bit       [63:0] misses                        [     $];
      bit       [63:0] fails                         [     $];
      bit              fail_dmg                      [     $];
      bit              bad_can                       [     2];
      bit              hit_can                       [RANGES] [2];
      rs_beat_t        all_care;

      q.delete();
      if (clo > chi || chi > cver_now || clo < cver_base)
        return $sformatf(
            "command versions %0d..%0d outside %0d..%0d", clo, chi, cver_base, cver_now
        );
      if (glo > ghi || ghi > gver_now || glo < gver_base)
        return $sformatf(
            "register versions %0d..%0d outside %0d..%0d", glo, ghi, gver_base, gver_now
        );

      all_care = '1;
      bad_can  = '{1'b0, 1'b0};
      foreach (hit_can[i]) hit_can[i] = '{1'b0, 1'b0};
      for (int unsigned g = glo; g <= ghi; g++) begin
        acl_cfg c = cfg_at(g);
        bit     seen;
        seen = 1'b0;
        foreach (ctrls[i]) if (ctrls[i] == c.ctrl[prof]) seen = 1'b1;
        if (!seen) ctrls.push_back(c.ctrl[prof]);
        seen = 1'b0;
        foreach (misses[i]) if (misses[i] == c.miss[prof]) seen = 1'b1;
        if (!seen) misses.push_back(c.miss[prof]);
        seen = 1'b0;
        foreach (fails[i])
        if (fails[i] == c.fail[prof] && fail_dmg[i] == c.dmg_fail[prof]) seen = 1'b1;
        if (!seen) begin
          fails.push_back(c.fail[prof]);
          fail_dmg.push_back(c.dmg_fail[prof]);
        end
        bad_can[c.damaged(prof)] = 1'b1;
        for (int i = 0; i < RANGES; i++) hit_can[i][range_hit(d, i, c.range[i])] = 1'b1;
      end

      // damaged configuration
      if (bad_can[1]) begin
        foreach (fails[i]) begin
          rs_beat_t care = all_care;
          if (fail_dmg[i]) care[RS_ACT_LSB+:64] = '0;
          add_cand(q, result_beat(fails[i], 0, prof, 2, len), care);
        end
      end
      if (!bad_can[0]) return "";

      foreach (ctrls[ci]) begin
        bit      [ 1:0] ktype = ctrls[ci][PC_KTYPE_LSB+:2];
        int             roff = range_lsb(ktype);
        bit      [31:0] used = '0;
        bit      [31:0] base = '0;
        int             open_bits                          [$];
        acl_rule        hits_q                             [$];

        foreach (prof_rules[prof][i]) used |= prof_rules[prof][i].mask[roff+:32];
        for (int i = 0; i < RANGES; i++) begin
          if (hit_can[i][1] && !hit_can[i][0]) base[i] = 1'b1;
          else if (hit_can[i][1] && hit_can[i][0] && used[i]) open_bits.push_back(i);
        end
        if (open_bits.size() > ENUM_BITS_MAX)
          return $sformatf(
              "%0d range checkers changed under this lookup, too many to enumerate",
              open_bits.size()
          );

        for (int combo = 0; combo < (1 << open_bits.size()); combo++) begin
          bit   [31:0] hits = base;
          key_t        key;
          foreach (open_bits[b]) hits[open_bits[b]] = combo[b];
          key = build_key(d, ctrls[ci], hits);

          hits_q.delete();
          foreach (prof_rules[prof][i])
          if (prof_rules[prof][i].hit_by(key)) hits_q.push_back(prof_rules[prof][i]);

          for (int unsigned v = clo; v <= chi; v++) begin
            acl_rule winner = null;
            foreach (hits_q[i]) begin
              if (hits_q[i].alive(v)) begin
                winner = hits_q[i];
                break;
              end
            end
            if (winner != null)
              add_cand(q, result_beat(winner.act, winner.rid, prof, 0, len), all_care);
            else foreach (misses[i]) add_cand(q, result_beat(misses[i], 0, prof, 1, len), all_care);
          end
        end
      end
      return "";
    endfunction

    function rs_beat_t expected(lk_beat_t d, lk_user_t u, int unsigned cver, int unsigned gver);
      cand_t q[$];
      string err = candidates(d, u, cver, cver, gver, gver, q);
      if (err != "") $error("acl_model: %s", err);
      return (q.size() > 0) ? q[0].r : '0;
    endfunction

    function bit check(lk_beat_t d, lk_user_t u, rs_beat_t seen, int unsigned clo, int unsigned chi,
                       int unsigned glo, int unsigned ghi, output string reason);
      cand_t q[$];
      string err = candidates(d, u, clo, chi, glo, ghi, q);
      if (err != "") begin
        reason = err;
        return 1'b0;
      end
      foreach (q[i]) if (((seen ^ q[i].r) & q[i].care) == '0) return 1'b1;
      reason = $sformatf(
          "lookup prof=%0d len=%0d at table %s, registers %s\n  seen     %s",
          u[LK_USER_PROF_LSB+:4],
          u[LK_USER_LEN_LSB+:14],
          versions_str(
              clo, chi
          ),
          versions_str(
              glo, ghi
          ),
          rs_str(
              seen
          )
      );
      foreach (q[i]) reason = {reason, "\n  allowed  ", rs_str(q[i].r)};
      return 1'b0;
    endfunction

    // drop history that no lookup can refer to any more
    function void retire(int unsigned cver_min, int unsigned gver_min);
      if (cver_min > cver_now) cver_min = cver_now;
      if (gver_min > gver_now) gver_min = gver_now;
      if (cver_min > cver_base) begin
        foreach (prof_rules[p]) begin
          acl_rule keep[$];
          foreach (prof_rules[p][i])
          if (prof_rules[p][i].died > cver_min) keep.push_back(prof_rules[p][i]);
          prof_rules[p] = keep;
        end
        cver_base = cver_min;
      end
      while (gver_base < gver_min) begin
        void'(cfg_hist.pop_front());
        gver_base++;
      end
    endfunction

    // ========================================================================
    // Rule list upkeep
    // ========================================================================

    // rule order: higher priority first, then lower sequence number
    function void list_insert(acl_rule r);
      int at = prof_rules[r.prof].size();
      foreach (prof_rules[r.prof][i]) begin
        acl_rule o = prof_rules[r.prof][i];
        if (o.prio < r.prio || (o.prio == r.prio && o.seq > r.seq)) begin
          at = i;
          break;
        end
      end
      prof_rules[r.prof].insert(at, r);
    endfunction

    // positions of a profile in profile position order
    function void profile_positions(int prof, ref int pl[$]);
      pl.delete();
      for (int q = 0; q < PAIRS; q++) begin
        if (!pair_bound[q] || pair_prof[q] != prof) continue;
        for (int s = 0; s < SLOTS; s++) pl.push_back((2 * q) * SLOTS + s);
        if (!pair_wide[q]) for (int s = 0; s < SLOTS; s++) pl.push_back((2 * q + 1) * SLOTS + s);
      end
    endfunction

    // Placement of a rule of priority p, the old copy (or null) treated as
    // absent for the boundary. Returns the position or -1 with a status, and
    // leaves the moves it needs in plan_from and plan_to.
    function int place(int prof, bit [15:0] p, acl_rule old, bit wide, output bit [7:0] status,
                       output bit ambiguous);
      int pl[$];
      int n;
      int a = -1;
      int b;
      int mid;
      int pick;
      int down = -1;
      int up = -1;
      bit down_ok;
      bit up_ok;
      bit any_free = 1'b0;
      bit gap_free = 1'b0;

      ambiguous = 1'b0;
      status = ST_OK;
      plan_from.delete();
      plan_to.delete();
      profile_positions(prof, pl);
      n = pl.size();
      b = n;
      foreach (pl[i]) if (pos_rule[pl[i]] == null) any_free = 1'b1;
      if (!any_free) begin
        status = ST_TABLE_FULL;
        return -1;
      end

      foreach (pl[i]) begin
        acl_rule r = pos_rule[pl[i]];
        if (r == null || r == old) continue;
        if (r.prio >= p) a = i;
      end
      foreach (pl[i]) begin
        acl_rule r = pos_rule[pl[i]];
        if (r == null || r == old) continue;
        if (r.prio < p) begin
          b = i;
          break;
        end
      end
      if (b <= a) $fatal(1, "acl_model: rules of profile %0d out of order", prof);

      for (int i = a + 1; i < b; i++) if (pos_rule[pl[i]] == null) gap_free = 1'b1;
      if (gap_free) begin
        mid = (a + b) / 2;
        // The middle can be the old copy of a full modify. Every other
        // index of the gap is free, so the next index is taken, or the
        // previous one when the next lies outside the gap.
        if (pos_rule[pl[mid]] == null) pick = mid;
        else if (mid + 1 < b) pick = mid + 1;
        else pick = mid - 1;
        ambiguous = (pick != mid);
        if (position_lost(pl[pick], wide)) begin
          status = ST_LOST_RECORD;
          return -1;
        end
        return pl[pick];
      end

      if (!moves_present) begin
        status = ST_MOVE_NEEDED;
        return -1;
      end

      // Moves toward the nearest free index: down ends at A, up at A + 1.
      // A side whose chain holds a lost record, or whose free record is
      // damaged, gives way to the other.
      for (int i = a - 1; i >= 0 && down < 0; i--) if (pos_rule[pl[i]] == null) down = i;
      for (int i = a + 1; i < n && up < 0; i++) if (pos_rule[pl[i]] == null) up = i;
      down_ok = (down >= 0) && !position_lost(pl[down], wide);
      for (int i = down + 1; down_ok && i <= a; i++)
      if (record_lost(pos_rule[pl[i]])) down_ok = 1'b0;
      up_ok = (up >= 0) && !position_lost(pl[up], wide);
      for (int i = a + 1; up_ok && i < up; i++) if (record_lost(pos_rule[pl[i]])) up_ok = 1'b0;

      // fewer moves first, down on a tie
      if (down >= 0 && (up < 0 || a - down <= up - a - 1)) begin
        if (down_ok) up_ok = 1'b0;
      end else if (up_ok) down_ok = 1'b0;

      if (down_ok) begin
        for (int i = down + 1; i <= a; i++) begin
          plan_from.push_back(pl[i]);
          plan_to.push_back(pl[i-1]);
        end
        return pl[a];
      end
      if (up_ok) begin
        for (int i = up - 1; i > a; i--) begin
          plan_from.push_back(pl[i]);
          plan_to.push_back(pl[i+1]);
        end
        return pl[a+1];
      end
      status = ST_LOST_RECORD;
      return -1;
    endfunction

    // true when a full modify to prio would find its own old copy at the
    // gap middle
    function bit modify_is_ambiguous(int unsigned rid, bit [15:0] prio);
      bit [7:0] st;
      bit       amb;
      if (!rid_rule.exists(rid)) return 1'b0;
      void'(place(rid_rule[rid].prof, prio, rid_rule[rid], rid_rule[rid].wide, st, amb));
      return amb;
    endfunction

    function bit pair_empty(int q);
      for (int s = 0; s < 2 * SLOTS; s++) if (pos_rule[2*q*SLOTS+s] != null) return 1'b0;
      return 1'b1;
    endfunction

    // A wide rule keeps a shadow record in both rows of its pair.
    function bit position_lost(int pos, bit wide);
      return rec_lost[pos] || (wide && rec_lost[pos+SLOTS]);
    endfunction

    function bit record_lost(acl_rule r);
      return position_lost(r.pos, r.wide);
    endfunction

    // DELETE and full MODIFY write the old slot's record afresh, which
    // removes its double-bit error.
    function void clear_lost(acl_rule r);
      rec_lost[r.pos] = 1'b0;
      if (r.wide) rec_lost[r.pos+SLOTS] = 1'b0;
    endfunction

    // ========================================================================
    // Commands
    // ========================================================================

    function int unsigned command(cmd_beats_t beats, output cmd_beats_t cpl);
      cmd_beat_t          h = (beats.size() > 0) ? beats[0] : '0;
      bit          [ 7:0] op = h[CMD_OP_LSB+:8];
      bit          [15:0] tag = h[CMD_TAG_LSB+:16];
      int unsigned        rid = h[CMD_RID_LSB+:CMD_RID_W];
      int                 prof = h[CMD_PROF_LSB+:4];
      bit                 wide = h[CMD_WIDE];
      bit                 actonly = h[CMD_ACTONLY];
      bit                 unbind = h[CMD_UNBIND];
      int                 pair = h[CMD_PAIR_LSB+:CMD_PAIR_W];
      bit          [15:0] prio = h[CMD_PRIO_LSB+:16];
      bit          [63:0] act = h[CMD_ACT_LSB+:64];
      bit          [ 7:0] st = ST_OK;
      bit                 uses_rid;
      bit                 keyed;
      int                 need;
      int                 pos = -1;
      acl_rule            cur = null;
      cmd_beat_t          c = '0;

      cver_now++;
      last_ambiguous = 1'b0;
      uses_rid = op inside {OP_INSERT, OP_DELETE, OP_MODIFY, OP_READ};
      keyed = (op == OP_INSERT) || (op == OP_MODIFY && !actonly);
      need = keyed ? (wide ? 5 : 3) : 1;
      if (uses_rid && rid_rule.exists(rid)) cur = rid_rule[rid];

      // checks in datasheet order
      if (!(op inside {OP_INSERT, OP_DELETE, OP_MODIFY, OP_READ, OP_BIND, OP_FENCE}))
        st = ST_MALFORMED;
      else if (beats.size() != need) st = ST_MALFORMED;
      else if (uses_rid && rid >= RULE_IDS) st = ST_MALFORMED;
      else if (op == OP_BIND && pair >= PAIRS) st = ST_MALFORMED;
      else if (uses_rid && rid_lost.exists(rid)) st = ST_LOST_RECORD;
      else if (op == OP_INSERT && cur != null) st = ST_RID_IN_USE;
      else if (uses_rid && op != OP_INSERT && cur == null) st = ST_RID_UNKNOWN;
      else if (op == OP_MODIFY && cur.prof != prof) st = ST_MALFORMED;
      else if ((op == OP_READ || (op == OP_MODIFY && actonly)) && record_lost(cur))
        st = ST_LOST_RECORD;
      else if (keyed && wide != (ktype_of(prof) == KTYPE_IPV6)) st = ST_WRONG_WIDTH;
      else if (keyed) begin
        bit [7:0] pst;
        bit       amb;
        pos = place(prof, prio, cur, wide, pst, amb);
        st = pst;
        last_ambiguous = amb;
      end else if (op == OP_BIND && !pair_empty(pair)) st = ST_PAIR_NOT_EMPTY;

      // header
      c[CPL_OP_LSB+:8]     = op;
      c[CPL_STATUS_LSB+:8] = st;
      c[CPL_TAG_LSB+:16]   = tag;
      c[CPL_RID_LSB+:12]   = 12'(rid);
      cpl.delete();

      if (st == ST_OK) begin
        case (op)
          OP_INSERT, OP_MODIFY: begin
            if (keyed) begin
              acl_rule r = new();
              key_t    value;
              key_t    mask;
              if (wide) begin
                value = {beats[2][191:0], beats[1][191:0]};
                mask  = {beats[4][191:0], beats[3][191:0]};
              end else begin
                value = {192'd0, beats[1][191:0]};
                mask  = {192'd0, beats[2][191:0]};
              end
              r.rid   = rid;
              r.prof  = 4'(prof);
              r.wide  = wide;
              r.prio  = prio;
              r.act   = act;
              r.mask  = mask & stored_bits(wide);
              r.value = value & r.mask;
              r.seq   = seq_next++;
              r.born  = cver_now;
              r.died  = VER_OPEN;
              r.pos   = pos;
              foreach (plan_from[i]) begin
                acl_rule m = pos_rule[plan_from[i]];
                pos_rule[plan_to[i]] = m;
                pos_rule[plan_from[i]] = null;
                m.pos = plan_to[i];
              end
              c[CPL_MOVES_LSB+:8] = (plan_from.size() > 255) ? 8'd255 : 8'(plan_from.size());
              stat_moves += 32'(plan_from.size());
              if (cur != null) begin
                cur.died = cver_now;
                pos_rule[cur.pos] = null;
                clear_lost(cur);
              end
              pos_rule[pos] = r;
              rid_rule[rid] = r;
              list_insert(r);
            end else begin
              acl_rule r = cur.copy();
              r.act = act;
              r.born = cver_now;
              r.died = VER_OPEN;
              cur.died = cver_now;
              pos_rule[r.pos] = r;
              rid_rule[rid] = r;
              list_insert(r);
              pos = r.pos;
            end
            c[CPL_POS_LSB+:16] = 16'(pos);
          end
          OP_DELETE: begin
            cur.died = cver_now;
            pos_rule[cur.pos] = null;
            clear_lost(cur);
            rid_rule.delete(rid);
          end
          OP_READ: begin
            c[CPL_POS_LSB+:16]  = 16'(cur.pos);
            c[CPL_PRIO_LSB+:16] = cur.prio;
            c[CPL_PROF_LSB+:4]  = cur.prof;
            c[CPL_WIDE]         = cur.wide;
            c[CPL_ACT_LSB+:64]  = cur.act;
          end
          OP_BIND: begin
            pair_bound[pair] = !unbind;
            pair_prof[pair]  = unbind ? 4'd0 : 4'(prof);
            pair_wide[pair]  = !unbind && ktype_of(prof) == KTYPE_IPV6;
          end
          default: ;
        endcase
      end

      cpl.push_back(c);
      if (st == ST_OK && op == OP_READ) begin
        cmd_beats_t k = key_beats(cur.wide, cur.value, cur.mask);
        foreach (k[i]) cpl.push_back(k[i]);
      end

      stat_cmds++;
      if (st != ST_OK) begin
        stat_refused++;
        irq_raw[IRQ_CMD_REFUSED] = 1'b1;
      end
      if (verbose > 0) $display("acl_model: cmd %0d %s", cver_now, cpl_str(c));
      return cver_now;
    endfunction

    // ========================================================================
    // Registers
    // ========================================================================

    function void log_error(bit [2:0] table_id, bit kind, bit [23:0] addr, bit [23:0] addr_care);
      if (kind) begin
        if (err_ded[table_id] != '1) err_ded[table_id]++;
        irq_raw[IRQ_DED] = 1'b1;
      end else begin
        if (err_sec[table_id] != '1) err_sec[table_id]++;
        irq_raw[IRQ_SEC] = 1'b1;
      end
      if (log_q.size() < LOG_DEPTH)
        log_q.push_back('{table_id: table_id, kind: kind, addr: addr, addr_care: addr_care});
      else begin
        if (log_drops != '1) log_drops++;
        irq_raw[IRQ_LOG_OVERFLOW] = 1'b1;
      end
    endfunction

    // ========================================================================
    // Injection into the rule ID map and the rule shadow
    // ========================================================================

    // The datasheet gives no word layout for the rule shadow. Assumed here:
    // bank [23] is the row's low bit and word address [15:0] is
    // (row / 2) * SLOTS + slot for the slot's meta record.
    static function bit [23:0] shadow_addr(int row, int slot);
      return {row[0], 7'd0, 16'((row / 2) * SLOTS + slot)};
    endfunction

    function void inject_rule_tables(bit [2:0] table_id, int flips);
      int b0 = inj_bits[15:0];
      int b1 = inj_bits[31:16];
      int width = (table_id == ET_RIDMAP) ? CW_RIDMAP : CW_SHADOW_META;

      if (b0 >= width || (flips == 2 && b1 >= width)) begin
        $display("acl_model: note: injection bit beyond the word of table %0d is not modelled",
                 table_id);
        return;
      end
      if (table_id == ET_RIDMAP) begin
        int rid = inj_addr[11:0];
        if (flips == 2 && rid < RULE_IDS) rid_lost[rid] = 1'b1;
      end else begin
        int row = 2 * (inj_addr[15:0] / SLOTS) + inj_addr[23];
        int slot = inj_addr[15:0] % SLOTS;
        if (row >= ROWS) return;
        if (flips == 2) rec_lost[row*SLOTS+slot] = 1'b1;
        // the datasheet has shadow errors both logged and not reported
        irq_unknown[IRQ_SHADOW_LOST] = 1'b1;
        irq_unknown[IRQ_SEC] = 1'b1;
        irq_unknown[IRQ_DED] = 1'b1;
        log_unknown = 1'b1;
      end
    endfunction

    // ========================================================================
    // Injection into the configuration registers
    // ========================================================================

    function void inject(acl_cfg c);
      bit [15:0] off = inj_addr[15:0] & 16'hFFFC;
      int        b0 = inj_bits[15:0];
      int        b1 = inj_bits[31:16];
      bit        two = inj_ctrl[4];
      int        flips = two ? ((b0 == b1) ? 0 : 2) : 1;
      int        width;
      int        idx;
      bit [23:0] acare = 24'h00FFFF;
      bit        kind_dmg;

      if (!inject_present[inj_ctrl[2:0]] || flips == 0) return;
      if (inj_ctrl[2:0] inside {ET_RIDMAP, ET_SHADOW}) begin
        inject_rule_tables(inj_ctrl[2:0], flips);
        return;
      end
      if (inj_ctrl[2:0] != ET_CONFIG) begin
        $display("acl_model: note: injection into table %0d is not modelled", inj_ctrl[2:0]);
        return;
      end
      if (off == STAGING_OFFSET) begin
        if (b0 >= CW_STAGING || (two && b1 >= CW_STAGING)) begin
          $display("acl_model: note: injection bit beyond the staging register is not modelled");
          return;
        end
        if (staging_dmg) return;
        staging_dmg = (flips == 2);
        log_error(ET_CONFIG, flips == 2, {8'd0, off}, 24'h00FFFF);
        return;
      end
      if (off >= REG_RANGE_BASE && off < REG_RANGE_BASE + 4 * RANGES) begin
        idx   = (off - REG_RANGE_BASE) / 4;
        width = CW_RANGE;
      end else if (off >= REG_PROF_BASE && off < REG_PROF_BASE + REG_PROF_STRIDE * PROFILES) begin
        idx = (off - REG_PROF_BASE) / REG_PROF_STRIDE;
        case ((off - REG_PROF_BASE) % REG_PROF_STRIDE)
          REG_PROF_CTRL: width = CW_CTRL;
          REG_PROF_MISS_LO, REG_PROF_FAIL_LO: begin
            width = CW_ACTION;
            acare = 24'h00FFFB;
          end
          // the _HI offsets and the gaps of the block name no code word
          default: return;
        endcase
      end else return;
      if (b0 >= width || (two && b1 >= width)) begin
        $display("acl_model: note: injection bit beyond the word at %04h is not modelled", off);
        return;
      end

      kind_dmg = (flips == 2);
      if (off < REG_PROF_BASE) begin
        if (c.dmg_range[idx]) return;
        c.dmg_range[idx] = kind_dmg;
      end else begin
        case ((off - REG_PROF_BASE) % REG_PROF_STRIDE)
          REG_PROF_CTRL: begin
            if (c.dmg_ctrl[idx]) return;
            c.dmg_ctrl[idx] = kind_dmg;
          end
          REG_PROF_MISS_LO: begin
            if (c.dmg_miss[idx]) return;
            c.dmg_miss[idx] = kind_dmg;
          end
          default: begin
            if (c.dmg_fail[idx]) return;
            c.dmg_fail[idx] = kind_dmg;
          end
        endcase
      end
      log_error(ET_CONFIG, kind_dmg, {8'd0, off}, acare);
    endfunction

    function int unsigned reg_write(bit [15:0] addr, bit [31:0] data, bit [3:0] strb,
                                    output bit [1:0] resp);
      acl_cfg    c = cfg_now().copy();
      bit [15:0] a = addr & 16'hFFFC;
      bit [31:0] m = strobe_mask(strb);

      resp = RESP_OKAY;
      if (a >= REG_RANGE_BASE && a < REG_RANGE_BASE + 4 * RANGES) begin
        int i = (a - REG_RANGE_BASE) / 4;
        c.range[i] = (c.range[i] & ~m) | (data & m);
        if (strb == 4'hF) c.dmg_range[i] = 1'b0;
      end else if (a >= REG_PROF_BASE && a < REG_PROF_BASE + REG_PROF_STRIDE * PROFILES) begin
        int n = (a - REG_PROF_BASE) / REG_PROF_STRIDE;
        case ((a - REG_PROF_BASE) % REG_PROF_STRIDE)
          REG_PROF_CTRL: begin
            bit [7:0] nv = (c.ctrl[n] & ~m[7:0]) | (data[7:0] & m[7:0]);
            bit       locked = prof_bound(n) && !c.dmg_ctrl[n];
            if (nv[1:0] == KTYPE_NONE || (nv[1:0] != c.ctrl[n][1:0] && locked)) resp = RESP_SLVERR;
            else begin
              c.ctrl[n] = nv;
              if (strb[0]) c.dmg_ctrl[n] = 1'b0;
            end
          end
          REG_PROF_MISS_LO, REG_PROF_FAIL_LO: begin
            staging = (staging & ~m) | (data & m);
            if (strb == 4'hF) staging_dmg = 1'b0;
          end
          // a damaged staging register refuses every high half
          REG_PROF_MISS_HI: begin
            if (staging_dmg) resp = RESP_SLVERR;
            else begin
              c.miss[n] = {(c.miss[n][63:32] & ~m) | (data & m), staging};
              if (strb == 4'hF) c.dmg_miss[n] = 1'b0;
            end
          end
          REG_PROF_FAIL_HI: begin
            if (staging_dmg) resp = RESP_SLVERR;
            else begin
              c.fail[n] = {(c.fail[n][63:32] & ~m) | (data & m), staging};
              if (strb == 4'hF) c.dmg_fail[n] = 1'b0;
            end
          end
          default: ;
        endcase
      end else if (a >= REG_ERR_BASE && a < REG_ERR_BASE + 8 * ERR_TABLES) begin
        int t = (a - REG_ERR_BASE) / 8;
        if (a[2]) err_ded[t] = '0;
        else err_sec[t] = '0;
      end else begin
        case (a)
          REG_CTRL: begin
            if (strb[0]) begin
              scrub_en = data[0];
              if (data[1]) begin
                stat_cmds    = '0;
                stat_refused = '0;
                stat_moves   = '0;
              end
            end
          end
          REG_IRQ_RAW: irq_raw = irq_raw & ~(data[IRQ_BITS-1:0] & m[IRQ_BITS-1:0]);
          REG_IRQ_ENABLE:
          irq_enable = (irq_enable & ~m[IRQ_BITS-1:0]) | (data[IRQ_BITS-1:0] & m[IRQ_BITS-1:0]);
          REG_LOG_POP: if (log_q.size() > 0) void'(log_q.pop_front());
          REG_INJ_ADDR: inj_addr = (inj_addr & ~m) | (data & m);
          REG_INJ_BITS: inj_bits = (inj_bits & ~m) | (data & m);
          REG_INJ_CTRL: begin
            inj_ctrl = (inj_ctrl & ~m) | (data & m);
            if (inj_ctrl[31]) begin
              inject(c);
              inj_ctrl[31] = 1'b0;
            end
          end
          default: ;
        endcase
      end

      gver_now++;
      cfg_hist.push_back(c);
      return gver_now;
    endfunction

    // Expected read of the settled block (every command completed, every
    // write answered). Without settled, fields that commands and injections
    // change are left out.
    function void reg_read_expect(bit [15:0] addr, bit settled, output bit [31:0] data,
                                  output bit [31:0] care, output bit [1:0] resp);
      acl_cfg    c = cfg_now();
      bit [15:0] a = addr & 16'hFFFC;

      data = '0;
      care = '1;
      resp = RESP_OKAY;
      if (a >= REG_RANGE_BASE && a < REG_RANGE_BASE + 4 * RANGES) begin
        int i = (a - REG_RANGE_BASE) / 4;
        data = c.range[i];
        if (c.dmg_range[i]) care = '0;
      end else if (a >= REG_BIND_BASE && a < REG_BIND_BASE + 4 * 8) begin
        int q = (a - REG_BIND_BASE) / 4;
        if (q < PAIRS && pair_bound[q]) data = {22'd0, pair_wide[q], 1'b1, 4'd0, pair_prof[q]};
        if (!settled) care = '0;
      end else if (a >= REG_PROF_BASE && a < REG_PROF_BASE + REG_PROF_STRIDE * PROFILES) begin
        int n = (a - REG_PROF_BASE) / REG_PROF_STRIDE;
        case ((a - REG_PROF_BASE) % REG_PROF_STRIDE)
          REG_PROF_CTRL: begin
            data = {24'd0, c.ctrl[n]};
            care = 32'h0000_00F3;
            if (c.dmg_ctrl[n]) care = '0;
          end
          REG_PROF_MISS_LO: data = c.miss[n][31:0];
          REG_PROF_MISS_HI: data = c.miss[n][63:32];
          REG_PROF_FAIL_LO: data = c.fail[n][31:0];
          REG_PROF_FAIL_HI: data = c.fail[n][63:32];
          default: ;
        endcase
        if ((((a - REG_PROF_BASE) % REG_PROF_STRIDE) inside {REG_PROF_MISS_LO, REG_PROF_MISS_HI}
            && c.dmg_miss[n]) || (((a - REG_PROF_BASE) % REG_PROF_STRIDE) inside
            {REG_PROF_FAIL_LO, REG_PROF_FAIL_HI} && c.dmg_fail[n]))
          care = '0;
      end else if (a >= REG_ERR_BASE && a < REG_ERR_BASE + 8 * ERR_TABLES) begin
        int t = (a - REG_ERR_BASE) / 8;
        data = a[2] ? err_ded[t] : err_sec[t];
        if (!settled || (log_unknown && t != ET_CONFIG)) care = '0;
      end else begin
        case (a)
          REG_ID: data = ID_VALUE;
          REG_VERSION: data = VERSION_VALUE;
          REG_CONFIG: data = {8'(KEY_BITS), 4'd0, 4'(STRIDE), 8'($clog2(SLOTS)), 8'(ROWS)};
          REG_FEATURES: data = FEATURES_VALUE;
          REG_CTRL: begin
            data = {31'd0, scrub_en};
            care = 32'h0000_0002;
          end
          // INIT_DONE and ENGINE_BUSY depend on timing the model does not see
          REG_STATUS: begin
            data = {28'd0, log_q.size() > 0, 1'b0, 1'b0, 1'b0};
            care = settled ? 32'hFFFF_FFFC : 32'hFFFF_FFF4;
            if (log_unknown) care[3] = 1'b0;
          end
          REG_IRQ_RAW: begin
            data = {26'd0, irq_raw};
            care = ~{26'd0, irq_unknown};
            if (!settled) care = '0;
          end
          REG_IRQ_ENABLE: begin
            data = {26'd0, irq_enable};
            care = 32'h0000_003F;
          end
          REG_IRQ_PENDING: begin
            data = {26'd0, irq_raw & irq_enable};
            care = ~{26'd0, irq_unknown};
            if (!settled) care = '0;
          end
          REG_LOG_STATUS: begin
            data = {log_drops, 8'd0, 8'(log_q.size())};
            if (!settled || log_unknown) care = '0;
          end
          REG_LOG_HEAD0: begin
            if (log_q.size() > 0) data = {28'd0, log_q[0].kind, log_q[0].table_id};
            care = 32'hFFFF_000F;
            if (!settled || log_unknown) care = '0;
          end
          REG_LOG_HEAD1: begin
            if (log_q.size() > 0) begin
              data = {8'd0, log_q[0].addr};
              care = {8'hFF, log_q[0].addr_care};
            end
            if (!settled || log_unknown) care = '0;
          end
          REG_INJ_CTRL: begin
            data = {inj_ctrl[31], 26'd0, inj_ctrl[4], 1'b0, inj_ctrl[2:0]};
            care = 32'h0000_0017;
            if (settled) care[31] = 1'b1;
          end
          REG_INJ_ADDR: begin
            data = inj_addr;
            care = 32'h00FF_FFFF;
          end
          REG_INJ_BITS: data = inj_bits;
          REG_STAT_CMDS: begin
            data = stat_cmds;
            if (!settled) care = '0;
          end
          REG_STAT_REFUSED: begin
            data = stat_refused;
            if (!settled) care = '0;
          end
          REG_STAT_MOVES: begin
            data = stat_moves;
            if (!settled) care = '0;
          end
          REG_STAT_UPD_MAX, REG_STAT_BUBBLES, REG_STAT_LOOKUPS: care = '0;
          default: ;
        endcase
      end
    endfunction

    function bit reg_read_check(bit [15:0] addr, bit [31:0] data, bit [1:0] resp, bit settled,
                                output string reason);
      bit [31:0] exp_data;
      bit [31:0] care;
      bit [ 1:0] exp_resp;
      reg_read_expect(addr, settled, exp_data, care, exp_resp);
      if (resp == exp_resp && ((data ^ exp_data) & care) == '0) return 1'b1;
      reason = $sformatf(
          "read %04h: seen %08h resp %0d, expected %08h under %08h resp %0d",
          addr,
          data,
          resp,
          exp_data,
          care,
          exp_resp
      );
      return 1'b0;
    endfunction

    function bit irq_expected();
      return (irq_raw & irq_enable) != '0;
    endfunction

    function bit irq_known();
      return (irq_unknown & irq_enable) == '0;
    endfunction

    // ========================================================================
    // Queries for stimulus
    // ========================================================================

    function int rule_count(int prof);
      int n = 0;
      foreach (rid_rule[r]) if (rid_rule[r].prof == prof) n++;
      return n;
    endfunction

    function void rules_of(int prof, ref acl_rule q[$]);
      q.delete();
      foreach (rid_rule[r]) if (rid_rule[r].prof == prof) q.push_back(rid_rule[r]);
    endfunction

    function int free_positions(int prof);
      int pl[$];
      int n = 0;
      profile_positions(prof, pl);
      foreach (pl[i]) if (pos_rule[pl[i]] == null) n++;
      return n;
    endfunction

    function int position_count(int prof);
      int pl[$];
      profile_positions(prof, pl);
      return pl.size();
    endfunction

    function bit [7:0] prof_ctrl(int prof);
      acl_cfg c = cfg_now();
      return c.ctrl[prof];
    endfunction

    function bit [31:0] range_value(int i);
      acl_cfg c = cfg_now();
      return c.range[i];
    endfunction

  endclass

endpackage
