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
  localparam bit [31:0] FEATURES_VALUE = 32'h0000_001F;
  localparam int unsigned VER_OPEN = 32'hFFFF_FFFF;
  localparam bit [31:0] SCRUB_IVL_RESET = 32'd360_000;
  localparam bit [7:0] ST_NONE = 8'hFF;

  // config word widths: data bits, then check bits
  localparam int CW_CTRL = 8 + 5;
  localparam int CW_RANGE = 32 + 7;
  localparam int CW_ACTION = 64 + 8;
  localparam int CW_STAGING = 32 + 7;
  localparam int CW_RIDMAP = 13 + 6;
  localparam bit [15:0] STAGING_OFFSET = 16'h0600;
  localparam int CW_SHADOW_META = 99 + 8;
  localparam int CW_SHADOW_KEY = 64 + 8;
  localparam int CW_COUNTER = 64 + 8;

  // ==========================================================================
  // Rule record
  // ==========================================================================

  // One version of one rule. A record is in the table for command versions
  // born <= v < died. The epoch is the version of the INSERT whose counter
  // clear the rule still counts from.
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
    // another rule has since been reported at pos
    bit                     moved;
    int unsigned            epoch;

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
      r.moved = moved;
      r.epoch = epoch;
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

  // one counted hit: the cycles between which the counter took it
  typedef struct {
    longint t_lo;
    longint t_hi;
    int     len;
    bit     maybe;
  } hit_t;

  // ==========================================================================
  // Counters of one rule ID
  // ==========================================================================

  // Hits since the last INSERT of the rule ID, less what clearing snapshots
  // took. A double-bit error restarts one counter at a time the model does
  // not see, so that count is open until the next clear.
  class acl_counter;
    int unsigned     epoch;
    hit_t            hits       [$];
    longint unsigned taken_pkt;
    longint unsigned taken_byte;
    bit              pkt_open;
    bit              byte_open;
    bit              err;
  endclass

  // ==========================================================================
  // Model
  // ==========================================================================

  class acl_model;

    // table history and current placement
    acl_rule                        prof_rules                  [  PROFILES]          [$];
    acl_rule                        rid_rule[int unsigned];
    bit                             pair_bound                  [     PAIRS];
    bit              [         3:0] pair_prof                   [     PAIRS];
    bit                             pair_wide                   [     PAIRS];
    int unsigned                    cver_now;
    int unsigned                    cver_base;
    longint unsigned                seq_next;

    // current rules of each profile in rule ID order, rebuilt after a command
    acl_rule                        prof_current                [  PROFILES]          [$];
    bit                             prof_current_stale;

    // every record of the profiles' lists by rule ID
    acl_rule                        rid_records[int unsigned]                         [$];

    // range checker bits that any record of a profile's list cares about
    bit              [        31:0] prof_used_v4                [  PROFILES];
    bit              [        31:0] prof_used_v6                [  PROFILES];
    bit                             prof_used_stale             [  PROFILES];

    // configuration history
    acl_cfg                         cfg_hist                    [         $];
    int unsigned                    gver_now;
    int unsigned                    gver_base;

    // registers outside the lookup path
    bit              [        31:0] staging;
    bit                             scrub_en;
    bit              [IRQ_BITS-1:0] irq_raw;
    bit              [IRQ_BITS-1:0] irq_enable;
    bit              [        31:0] err_sec                     [ERR_TABLES];
    bit              [        31:0] err_ded                     [ERR_TABLES];
    log_entry_t                     log_q                       [         $];
    bit              [        15:0] log_drops;
    bit              [        31:0] inj_ctrl;
    bit              [        31:0] inj_addr;
    bit              [        31:0] inj_bits;
    bit              [        31:0] stat_cmds;
    bit              [        31:0] stat_refused;

    bit              [        31:0] stat_moves;
    bit              [        31:0] stat_lookups;
    bit              [        31:0] scrub_ivl;
    bit                             staging_dmg;
    bit              [        31:0] features;

    // counters and the snapshot registers
    acl_counter                     counters[int unsigned];
    bit              [        31:0] snap_ctrl;

    bit                             snap_taken;

    // set by the scoreboard while no lookup is queued or in flight
    bit                             lookups_idle;
    bit                             stat_lookups_known;
    bit                             rebuild_possible;
    bit                             restore_possible;

    // lost records and the tables whose injection the test treats as built
    bit                             inject_present              [ERR_TABLES];
    bit                             rid_lost[int unsigned];
    // damaged map entries whose scan may have met a lost record
    bit                             rid_stuck[int unsigned];
    bit                             rec_lost                    [ POSITIONS];
    // A placement word of the pair over the lost record of a position that
    // holds no valid rule, not yet past its rebuild bound. The test sets and
    // clears it, because the bound is a time.
    bit                             placement_wait              [     PAIRS];
    // A chain of moves in flight changes positions without a report, so a
    // double-bit injection at a position it passes through may take the
    // record of any rule the chain moves there, or a stale copy that the
    // next move writes over. The block's answer to a READ then decides.
    int unsigned                    chain_rids[int]                                   [$];
    bit                             rid_loss_open[int unsigned];
    bit                             rid_rec_lost[int unsigned];
    // Such an injection may also have lost the record of a position that
    // held no valid rule. Placement can refuse over it until the block
    // places a rule there or, for a lost key word, until the test has seen
    // the scrub rewrite it. A record whose meta word is lost is rewritten
    // only while the occupancy bits of its position and of the even row of
    // its pair are clear, which moves make unknown here, so it stays open.
    bit                             rec_free_lost[int];
    bit                             rec_free_meta[int];
    bit              [IRQ_BITS-1:0] irq_unknown;
    bit                             log_unknown;
    // shadow errors injected but not yet known to be read (shadow_read())
    int                             shadow_unread;
    // counter error events that may have found their queue full, so each is
    // either logged or counted as dropped (section 12.3)
    int                             log_flex;
    bit                             counter_err_ids[bit                       [12:0]];

    // Profiles held by a BIND between its first beat and its completion's
    // first valid cycle. The scoreboard sets them before each reg_write(),
    // because the model sees a BIND only once its completion is valid.
    bit                             ktype_hold                  [  PROFILES];

    // set when the last command hit an open point of the datasheet
    bit                             last_ambiguous;
    int                             verbose;

    function new();
      verbose  = 0;
      features = FEATURES_VALUE;
      foreach (inject_present[t]) inject_present[t] = (t == int'(ET_CONFIG));
      inject_present[ET_COUNTER] = features[FT_COUNTERS];
      reset();
    endfunction

    // ========================================================================
    // Reset
    // ========================================================================

    function void reset();
      foreach (prof_rules[p]) prof_rules[p].delete();
      rid_rule.delete();
      rid_records.delete();
      foreach (prof_used_stale[p]) prof_used_stale[p] = 1'b1;
      prof_current_stale = 1'b1;
      foreach (ktype_hold[p]) ktype_hold[p] = 1'b0;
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
      log_drops    = '0;
      inj_ctrl     = '0;
      inj_addr     = '0;
      inj_bits     = '0;
      stat_cmds    = '0;
      stat_refused = '0;
      stat_moves   = '0;
      stat_lookups = '0;
      scrub_ivl    = features[FT_SCRUB] ? SCRUB_IVL_RESET : '0;
      counters.delete();
      restore_possible   = 1'b0;
      snap_ctrl          = '0;
      snap_taken         = 1'b0;
      lookups_idle       = 1'b1;
      stat_lookups_known = 1'b1;
      rebuild_possible   = 1'b0;
      staging_dmg        = 1'b0;
      last_ambiguous     = 1'b0;
      rid_lost.delete();
      rid_stuck.delete();
      foreach (rec_lost[i]) rec_lost[i] = 1'b0;
      foreach (placement_wait[i]) placement_wait[i] = 1'b0;
      chain_rids.delete();
      rid_loss_open.delete();
      rid_rec_lost.delete();
      rec_free_lost.delete();
      rec_free_meta.delete();
      irq_unknown = '0;
      log_unknown = 1'b0;
      shadow_unread = 0;
      log_flex = 0;
      counter_err_ids.delete();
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
        int             open_bits                          [ $];
        acl_rule        winners                            [];

        used = range_bits_used(prof, ktype);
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

          winners_of(prof, key, clo, chi, winners);
          for (int unsigned v = clo; v <= chi; v++) begin
            acl_rule winner = winners[v-clo];
            if (winner != null)
              add_cand(q, result_beat(winner.act, winner.rid, prof, 0, len), all_care);
            else foreach (misses[i]) add_cand(q, result_beat(misses[i], 0, prof, 1, len), all_care);
          end
        end
      end
      return "";
    endfunction

    // Range checker bits that some record of the profile's list cares
    // about, for the key type's range field
    function bit [31:0] range_bits_used(int prof, bit [1:0] ktype);
      if (prof_used_stale[prof]) begin
        prof_used_v4[prof] = '0;
        prof_used_v6[prof] = '0;
        foreach (prof_rules[prof][i]) begin
          prof_used_v4[prof] |= prof_rules[prof][i].mask[K4_RANGE_LSB+:32];
          prof_used_v6[prof] |= prof_rules[prof][i].mask[K6_RANGE_LSB+:32];
        end
        prof_used_stale[prof] = 1'b0;
      end
      return (range_lsb(ktype) == K6_RANGE_LSB) ? prof_used_v6[prof] : prof_used_v4[prof];
    endfunction

    // For every version v in [clo, chi], the first record of the list alive
    // at v that the key hits, or null. The walk stops once every version has
    // its record, and records alive at none of them are not compared.
    function void winners_of(int prof, key_t key, int unsigned clo, int unsigned chi,
                             ref acl_rule winners[]);
      int open_count = int'(chi - clo) + 1;
      winners = new[open_count];
      foreach (prof_rules[prof][i]) begin
        acl_rule     o = prof_rules[prof][i];
        int unsigned first;
        int unsigned last;
        if (o.born > chi || o.died <= clo) continue;
        if (!o.hit_by(key)) continue;
        first = (o.born > clo) ? o.born : clo;
        last  = (o.died - 1 < chi) ? o.died - 1 : chi;
        for (int unsigned v = first; v <= last; v++) begin
          if (winners[v-clo] == null) begin
            winners[v-clo] = o;
            open_count--;
          end
        end
        if (open_count == 0) break;
      end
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
          prof_used_stale[p] = 1'b1;
        end
        rid_records.delete();
        foreach (prof_rules[p]) foreach (prof_rules[p][i]) record_put(prof_rules[p][i]);
        cver_base = cver_min;
      end
      while (gver_base < gver_min) begin
        void'(cfg_hist.pop_front());
        gver_base++;
      end
    endfunction

    // ========================================================================
    // Rule order
    // ========================================================================

    // The list of a profile holds every record in the block's order, so the
    // records alive at one version, read in list order, are the profile's
    // order at that version.
    function int list_index(acl_rule r);
      foreach (prof_rules[r.prof][i]) if (prof_rules[r.prof][i] == r) return i;
      return -1;
    endfunction

    function acl_rule alive_rule(int prof, int unsigned rid, int unsigned v);
      foreach (prof_rules[prof][i]) begin
        acl_rule o = prof_rules[prof][i];
        if (o.rid == rid && o.alive(v)) return o;
      end
      return null;
    endfunction

    // last rule alive at v with priority p or higher, skipping one record
    function acl_rule last_at_or_above(int prof, bit [15:0] p, int unsigned v, acl_rule skip);
      acl_rule pred = null;
      foreach (prof_rules[prof][i]) begin
        acl_rule o = prof_rules[prof][i];
        if (o == skip || !o.alive(v)) continue;
        if (o.prio < p) break;
        pred = o;
      end
      return pred;
    endfunction

    function void record_put(acl_rule r);
      rid_records[r.rid].push_back(r);
    endfunction

    // puts r right after pred, or at the head when pred is null
    function void list_put(acl_rule r, acl_rule pred);
      int at = (pred == null) ? 0 : list_index(pred) + 1;
      prof_rules[r.prof].insert(at, r);
      prof_used_stale[r.prof] = 1'b1;
    endfunction

    // Empty when the records alive at v keep priority order around r.
    function string order_fault(acl_rule r, int unsigned v);
      bit ahead = 1'b1;
      foreach (prof_rules[r.prof][i]) begin
        acl_rule o = prof_rules[r.prof][i];
        if (o == r) begin
          ahead = 1'b0;
          continue;
        end
        if (!o.alive(v)) continue;
        if (ahead && o.prio < r.prio)
          return $sformatf(
              "rule %0d of priority %0d would come after rule %0d of priority %0d",
              r.rid,
              r.prio,
              o.rid,
              o.prio
          );
        if (!ahead && o.prio > r.prio)
          return $sformatf(
              "rule %0d of priority %0d would come ahead of rule %0d of priority %0d",
              r.rid,
              r.prio,
              o.rid,
              o.prio
          );
      end
      return "";
    endfunction

    // ========================================================================
    // Positions
    // ========================================================================

    // positions of a profile in profile position order
    function void profile_positions(int prof, ref int pl[$]);
      pl.delete();
      for (int q = 0; q < PAIRS; q++) begin
        if (!pair_bound[q] || pair_prof[q] != prof) continue;
        for (int s = 0; s < SLOTS; s++) pl.push_back((2 * q) * SLOTS + s);
        if (!pair_wide[q]) for (int s = 0; s < SLOTS; s++) pl.push_back((2 * q + 1) * SLOTS + s);
      end
    endfunction

    function bit position_of_profile(int prof, int pos);
      int q = (pos / SLOTS) / 2;
      if (pos < 0 || pos >= POSITIONS || !pair_bound[q] || pair_prof[q] != prof) return 1'b0;
      return !pair_wide[q] || (pos / SLOTS) % 2 == 0;
    endfunction

    // Positions are the last ones the block reported (INSERT, MODIFY, READ).
    // Moves and restoration change them without a report, so a position is
    // used only where a status may go either way.
    function bit pair_empty(int q);
      foreach (rid_rule[r])
      if (rid_rule[r].pos >= 0 && (rid_rule[r].pos / SLOTS) / 2 == q) return 1'b0;
      return 1'b1;
    endfunction

    // The rules of the profile's other pairs cannot fill them, so the pair
    // must hold a rule.
    function bit pair_surely_held(int q);
      int prof = pair_prof[q];
      int others = 0;
      int rules = rule_count(prof);
      for (int k = 0; k < PAIRS; k++)
      if (k != q && pair_bound[k] && pair_prof[k] == prof)
        others += pair_wide[k] ? SLOTS : 2 * SLOTS;
      return rules > others;
    endfunction

    // A chain never moves a rule into a pair that holds none, so an insert
    // can find no usable free position while such a pair exists.
    function bit profile_has_empty_pair(int prof);
      int pairs = 0;
      bit open = 1'b0;
      for (int q = 0; q < PAIRS; q++) begin
        if (!pair_bound[q] || pair_prof[q] != prof) continue;
        pairs++;
        if (!pair_surely_held(q)) open = 1'b1;
      end
      return pairs > 1 && open;
    endfunction

    function bit pair_surely_empty(int q);
      return !pair_bound[q] || rule_count(pair_prof[q]) == 0;
    endfunction

    // A wide rule keeps a shadow record in both rows of its pair.
    function bit position_lost(int pos, bit wide);
      if (pos < 0 || pos >= POSITIONS) return 1'b0;
      return rec_lost[pos] || (wide && pos + SLOTS < POSITIONS && rec_lost[pos+SLOTS]);
    endfunction

    function bit record_lost(acl_rule r);
      return (!r.moved && position_lost(r.pos, r.wide)) || rid_rec_lost.exists(r.rid);
    endfunction

    function bit any_record_lost();
      foreach (rec_lost[i]) if (rec_lost[i]) return 1'b1;
      return rid_rec_lost.num() > 0 || rid_loss_open.num() > 0;
    endfunction

    function bit rule_loss_of(int prof);
      foreach (rid_loss_open[rid])
      if (rid_rule.exists(rid) && int'(rid_rule[rid].prof) == prof) return 1'b1;
      foreach (rid_rec_lost[rid])
      if (rid_rule.exists(rid) && int'(rid_rule[rid].prof) == prof) return 1'b1;
      return 1'b0;
    endfunction

    // The rules a chain in flight can move through pos, for the next
    // double-bit injection there
    function void chain_through(int pos, int unsigned rids[$]);
      chain_rids[pos] = rids;
    endfunction

    // A wide pair lists only its even row, so the odd row's records are
    // looked up beside it.
    function bit profile_has_lost(int prof);
      int pl[$];
      profile_positions(prof, pl);
      foreach (pl[i]) begin
        bit wide = pair_wide[(pl[i]/SLOTS)/2];
        if (position_lost(pl[i], wide)) return 1'b1;
        if (rec_free_lost.exists(pl[i]) || (wide && rec_free_lost.exists(pl[i] + SLOTS)))
          return 1'b1;
      end
      return rule_loss_of(prof);
    endfunction

    function bit profile_waits(int prof);
      for (int q = 0; q < PAIRS; q++)
      if (placement_wait[q] && pair_bound[q] && int'(pair_prof[q]) == prof) return 1'b1;
      return 1'b0;
    endfunction

    // The shadow side rewrote the lost record of a position that holds no
    // valid rule with the unknown state (datasheet 11.6).
    function void record_unknown(int pos);
      if (pos < 0 || pos >= POSITIONS) return;
      if (!rec_free_meta.exists(pos)) rec_free_lost.delete(pos);
      foreach (rid_rule[rid]) begin
        acl_rule r = rid_rule[rid];
        if (!r.moved && (r.pos == pos || (r.wide && r.pos + SLOTS == pos))) return;
      end
      rec_lost[pos] = 1'b0;
    endfunction

    // A position holds one valid rule, so a rule last reported where the
    // block now reports another has moved away, and a loss found at that
    // position is no longer taken as its loss.
    function void position_reported(acl_rule r);
      r.moved = 1'b0;
      foreach (rid_rule[rid]) begin
        acl_rule o = rid_rule[rid];
        if (o.rid == r.rid || o.pos < 0) continue;
        if (o.pos == r.pos || (o.wide && o.pos + SLOTS == r.pos) ||
            (r.wide && r.pos + SLOTS == o.pos))
          o.moved = 1'b1;
      end
    endfunction

    // A READ or action-only MODIFY answers OK only while the rule's record
    // is whole (datasheet 9.3 check 5). A move puts a rule only on a position
    // whose record is whole and writes the record there (10.3, 10.4), so a
    // rule seen at a new position also clears a loss left there.
    function void record_seen(acl_rule r);
      if (r.pos < 0 || r.pos >= POSITIONS) return;
      rec_lost[r.pos] = 1'b0;
      if (r.wide && r.pos + SLOTS < POSITIONS) rec_lost[r.pos+SLOTS] = 1'b0;
    endfunction

    // DELETE and full MODIFY write the old slot's record afresh, which
    // removes its double-bit error.
    function void clear_lost(acl_rule r);
      if (r.pos < 0 || r.pos >= POSITIONS) return;
      rid_loss_open.delete(r.rid);
      rid_rec_lost.delete(r.rid);
      rec_lost[r.pos] = 1'b0;
      if (r.wide && r.pos + SLOTS < POSITIONS) rec_lost[r.pos+SLOTS] = 1'b0;
    endfunction

    // ========================================================================
    // Commands
    // ========================================================================

    // Runs one command without the block's completion. The new rule of an
    // INSERT or full MODIFY goes after the last rule of its priority or
    // higher, and cpl names that rule in PRED, with POS and MOVES zero.
    function int unsigned command(cmd_beats_t beats, output cmd_beats_t cpl);
      cmd_beats_t none;
      string      reason;
      void'(run_command(beats, 1'b0, none, cpl, reason));
      return cver_now;
    endfunction

    // Runs one command with the block's completion and checks it. Where the
    // datasheet leaves a choice to the block (the predecessor, position and
    // moves of a new rule, a status that depends on positions), the
    // completion decides it if the choice is legal. Returns 0 with a reason
    // when the completion differs from every allowed one; cpl is then the
    // model's own answer, and the model follows it.
    function bit command_cpl(cmd_beats_t beats, cmd_beats_t seen, output cmd_beats_t cpl,
                             output string reason);
      return run_command(beats, 1'b1, seen, cpl, reason);
    endfunction

    function bit run_command(cmd_beats_t beats, bit have_seen, cmd_beats_t seen,
                             output cmd_beats_t cpl, output string reason);
      cmd_beat_t          h = (beats.size() > 0) ? beats[0] : '0;
      cmd_beat_t          s = (have_seen && seen.size() > 0) ? seen[0] : '0;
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
      bit          [ 7:0] alt_st                                            [$];
      bit                 uses_rid;
      bit                 keyed;
      bit                 map_lost;
      int                 need;
      acl_rule            cur = null;
      cmd_beat_t          c = '0;
      string              fault = "";

      cver_now++;
      last_ambiguous = 1'b0;

      // A command on a damaged map entry is answered from the entry that the
      // scan rebuilds. Only a scan that meets a lost record leaves it damaged,
      // and once that may have happened the block's answer is taken until it
      // answers otherwise.
      uses_rid = op inside {OP_INSERT, OP_DELETE, OP_MODIFY, OP_READ};
      if (uses_rid && rid_lost.exists(rid) && any_record_lost()) rid_stuck[rid] = 1'b1;
      map_lost = uses_rid && rid_stuck.exists(rid) &&
          !(have_seen && s[CPL_STATUS_LSB+:8] != ST_LOST_RECORD);
      keyed = (op == OP_INSERT) || (op == OP_MODIFY && !actonly);
      need = keyed ? (wide ? 5 : 3) : 1;
      if (uses_rid && rid_rule.exists(rid)) cur = rid_rule[rid];

      // checks in datasheet order
      if (!(op inside {OP_INSERT, OP_DELETE, OP_MODIFY, OP_READ, OP_BIND, OP_FENCE}))
        st = ST_MALFORMED;
      else if (beats.size() != need) st = ST_MALFORMED;
      else if (uses_rid && rid >= RULE_IDS) st = ST_MALFORMED;
      else if (op == OP_BIND && pair >= PAIRS) st = ST_MALFORMED;
      else if (map_lost) st = ST_LOST_RECORD;
      else if (op == OP_INSERT && cur != null) st = ST_RID_IN_USE;
      else if (uses_rid && op != OP_INSERT && cur == null) st = ST_RID_UNKNOWN;
      else if (op == OP_MODIFY && cur.prof != prof) st = ST_MALFORMED;
      else if ((op == OP_READ || (op == OP_MODIFY && actonly)) && record_lost(cur))
        st = ST_LOST_RECORD;
      else if (keyed && wide != (ktype_of(prof) == KTYPE_IPV6)) st = ST_WRONG_WIDTH;
      else if (keyed && position_count(prof) - rule_count(prof) <= 0) st = ST_TABLE_FULL;
      else if (keyed) begin
        // the block chooses the place, so these depend on positions
        if (profile_has_empty_pair(prof)) alt_st.push_back(ST_TABLE_FULL);
        if (profile_has_lost(prof) || profile_waits(prof)) alt_st.push_back(ST_LOST_RECORD);
      end else if (op == OP_BIND && placement_wait[pair] && pair_surely_empty(pair)) begin
        alt_st.push_back(ST_PAIR_NOT_EMPTY);
      end else if (op == OP_BIND && pair_bound[pair] && !pair_surely_empty(pair)) begin
        if (pair_surely_held(pair)) st = ST_PAIR_NOT_EMPTY;
        else begin
          st = pair_empty(pair) ? ST_OK : ST_PAIR_NOT_EMPTY;
          alt_st.push_back((st == ST_OK) ? ST_PAIR_NOT_EMPTY : ST_OK);
        end
      end
      if ((op == OP_READ || (op == OP_MODIFY && actonly)) && st == ST_OK && rid_loss_open.exists(
              rid
          ))
        alt_st.push_back(ST_LOST_RECORD);
      if (have_seen && s[CPL_STATUS_LSB+:8] != st)
        foreach (alt_st[i]) if (alt_st[i] == s[CPL_STATUS_LSB+:8]) st = alt_st[i];
      if ((op == OP_READ || (op == OP_MODIFY && actonly)) && rid_loss_open.exists(
              rid
          ) && st inside {ST_OK, ST_LOST_RECORD}) begin
        rid_loss_open.delete(rid);
        if (st == ST_LOST_RECORD) rid_rec_lost[rid] = 1'b1;
      end
      if (uses_rid && rid_lost.exists(rid) && !(st inside {ST_LOST_RECORD, ST_MALFORMED})) begin
        rid_lost.delete(rid);
        rid_stuck.delete(rid);
      end
      last_ambiguous       = (alt_st.size() > 0);

      // header
      c[CPL_OP_LSB+:8]     = op;
      c[CPL_STATUS_LSB+:8] = st;
      c[CPL_TAG_LSB+:16]   = tag;
      c[CPL_RID_LSB+:12]   = 12'(rid);
      cpl.delete();

      if (st == ST_OK) begin
        case (op)
          OP_INSERT, OP_MODIFY: begin
            if (keyed) fault = put_rule(beats, cur, have_seen, s, c);
            else begin
              acl_rule r = cur.copy();
              r.act = act;
              r.born = cver_now;
              r.died = VER_OPEN;
              cur.died = cver_now;
              rid_rule[rid] = r;
              prof_current_stale = 1'b1;
              list_put(r, cur);
              record_put(r);
              fault = take_position(r, have_seen, s, c);
            end
          end
          OP_DELETE: begin
            cur.died = cver_now;
            clear_lost(cur);
            rid_rule.delete(rid);
            prof_current_stale = 1'b1;
          end
          OP_READ: begin
            fault               = take_position(cur, have_seen, s, c);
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

      reason = fault;
      if (!have_seen) return 1'b1;
      if (seen.size() != cpl.size())
        reason = {
          reason,
          $sformatf(
              "%s%0d completion beats, expected %0d",
              (reason == "") ? "" : "; ",
              seen.size(),
              cpl.size()
          )
        };
      else
        foreach (cpl[i])
        if (cpl[i] != seen[i])
          reason = {reason, $sformatf("%sbeat %0d differs", (reason == "") ? "" : "; ", i)};
      return reason == "";
    endfunction

    // New copy of an INSERT or full MODIFY. The completion's PRED places it,
    // and the place must keep priority order. Without a completion, or with
    // a wrong PRED, the rule goes after the last rule of its priority or
    // higher.
    function string put_rule(cmd_beats_t beats, acl_rule cur, bit have_seen, cmd_beat_t s,
                             inout cmd_beat_t c);
      cmd_beat_t   h = beats[0];
      acl_rule     r = new();
      acl_rule     pred;
      bit          wide = h[CMD_WIDE];
      int unsigned pred_rid = s[CPL_PRED_LSB+:CPL_PRED_W];
      string       fault = "";
      key_t        value;
      key_t        mask;

      if (wide) begin
        value = {beats[2][191:0], beats[1][191:0]};
        mask  = {beats[4][191:0], beats[3][191:0]};
      end else begin
        value = {192'd0, beats[1][191:0]};
        mask  = {192'd0, beats[2][191:0]};
      end
      r.rid   = h[CMD_RID_LSB+:CMD_RID_W];
      r.prof  = h[CMD_PROF_LSB+:4];
      r.wide  = wide;
      r.prio  = h[CMD_PRIO_LSB+:16];
      r.act   = h[CMD_ACT_LSB+:64];
      r.mask  = mask & stored_bits(wide);
      r.value = value & r.mask;
      r.seq   = seq_next++;
      r.born  = cver_now;
      r.died  = VER_OPEN;
      r.pos   = -1;
      r.epoch = cver_now;

      if (cur != null) begin
        r.epoch  = cur.epoch;
        cur.died = cver_now;
        clear_lost(cur);
      end else counter_clear(r.rid, cver_now);
      rid_rule[r.rid] = r;
      prof_current_stale = 1'b1;
      restore_possible = 1'b1;

      pred = last_at_or_above(r.prof, r.prio, cver_now, r);
      if (have_seen) begin
        if (!s[CPL_PRED_VALID]) begin
          if (pred_rid != 0) fault = "PRED set with PREDV clear";
          else pred = null;
        end else if (pred_rid == r.rid) fault = "PRED names the rule itself";
        else begin
          acl_rule named = alive_rule(r.prof, pred_rid, cver_now);
          if (named == null)
            fault = $sformatf("PRED names rule %0d, not in profile %0d", pred_rid, r.prof);
          else pred = named;
        end
      end
      list_put(r, pred);
      record_put(r);
      if (fault == "") fault = order_fault(r, cver_now);
      if (fault != "") begin
        // keep the model in priority order for the commands that follow
        prof_rules[r.prof].delete(list_index(r));
        prof_used_stale[r.prof] = 1'b1;
        pred = last_at_or_above(r.prof, r.prio, cver_now, r);
        list_put(r, pred);
      end

      c[CPL_PRED_VALID]           = (pred != null);
      c[CPL_PRED_LSB+:CPL_PRED_W] = (pred != null) ? CPL_PRED_W'(pred.rid) : '0;
      c[CPL_MOVES_LSB+:8]         = have_seen ? s[CPL_MOVES_LSB+:8] : 8'd0;
      stat_moves += 32'(c[CPL_MOVES_LSB+:8]);
      if (have_seen && !position_of_profile(r.prof, s[CPL_POS_LSB+:16]))
        fault = {
          fault,
          $sformatf(
              "%sPOS %0d is not a position of profile %0d",
              (fault == "") ? "" : "; ",
              s[CPL_POS_LSB+:16],
              r.prof
          )
        };
      else if (have_seen) begin
        r.pos = s[CPL_POS_LSB+:16];
        c[CPL_POS_LSB+:16] = s[CPL_POS_LSB+:16];
        // Placement never takes a position whose record is lost (datasheet
        // 9.3 check 9) and writes the new record there, so the position is
        // whole from now on.
        position_reported(r);
        clear_lost(r);
        rec_free_lost.delete(r.pos);
        rec_free_meta.delete(r.pos);
        if (r.wide) begin
          rec_free_lost.delete(r.pos + SLOTS);
          rec_free_meta.delete(r.pos + SLOTS);
        end
      end
      return fault;
    endfunction

    // POS of an action-only MODIFY or READ: the rule's current place, which
    // the model learns from it
    function string take_position(acl_rule r, bit have_seen, cmd_beat_t s, inout cmd_beat_t c);
      int pos = s[CPL_POS_LSB+:16];
      c[CPL_POS_LSB+:16] = (r.pos >= 0) ? 16'(r.pos) : 16'd0;
      if (!have_seen) return "";
      if (!position_of_profile(r.prof, pos))
        return $sformatf("POS %0d is not a position of profile %0d", pos, r.prof);
      r.pos = pos;
      position_reported(r);
      record_seen(r);
      c[CPL_POS_LSB+:16] = 16'(pos);
      return "";
    endfunction

    // ========================================================================
    // Counters
    // ========================================================================

    function acl_counter counter_of(int unsigned rid);
      if (!counters.exists(rid)) begin
        acl_counter k = new();
        counters[rid] = k;
      end
      return counters[rid];
    endfunction

    // An INSERT clears the counters and the error bit in the slot that
    // makes the rule valid.
    function void counter_clear(int unsigned rid, int unsigned v);
      acl_counter k = counter_of(rid);
      k.epoch      = v;
      k.taken_pkt  = 0;
      k.taken_byte = 0;
      k.pkt_open   = 1'b0;
      k.byte_open  = 1'b0;
      k.err        = 1'b0;
      k.hits.delete();
    endfunction

    // Counts one result that the scoreboard has checked against the table
    // versions clo to chi. The counter took it between cycles t_lo (lookup
    // accepted) and t_hi (result valid). A hit of an earlier rule with the
    // same ID is before that rule's INSERT and was cleared; where either
    // rule can give the result, the hit may or may not count.
    function void count_result(lk_user_t u, rs_beat_t seen, int unsigned clo, int unsigned chi,
                               longint t_lo, longint t_hi);
      int                 prof = u[LK_USER_PROF_LSB+:4];
      int unsigned        rid = seen[RS_RID_LSB+:RS_RID_W];
      bit          [63:0] act = seen[RS_ACT_LSB+:64];
      bit                 now_epoch = 1'b0;
      bit                 old_epoch = 1'b0;
      acl_counter         k;

      if (!features[FT_COUNTERS] || !seen[RS_HIT] || !act[ACT_COUNT]) return;
      k = counter_of(rid);
      if (!rid_records.exists(rid)) return;
      foreach (rid_records[rid][i]) begin
        acl_rule o = rid_records[rid][i];
        if (o.prof != prof || o.act != act || o.born > chi || o.died <= clo) continue;
        if (o.epoch >= k.epoch) now_epoch = 1'b1;
        else old_epoch = 1'b1;
      end
      if (!now_epoch) return;
      k.hits.push_back('{t_lo: t_lo, t_hi: t_hi, len: seen[RS_LEN_LSB+:14], maybe: old_epoch});
    endfunction

    // Range of the count at a snapshot taken between cycles t_from and t_to.
    function void counter_range(acl_counter k, longint t_from, longint t_to, output longint pkt_lo,
                                output longint pkt_hi, output longint byte_lo,
                                output longint byte_hi);
      pkt_lo  = -longint'(k.taken_pkt);
      pkt_hi  = pkt_lo;
      byte_lo = -longint'(k.taken_byte);
      byte_hi = byte_lo;
      foreach (k.hits[i]) begin
        if (k.hits[i].t_lo > t_to) continue;
        pkt_hi += 1;
        byte_hi += k.hits[i].len;
        if (k.hits[i].maybe || k.hits[i].t_hi >= t_from) continue;
        pkt_lo += 1;
        byte_lo += k.hits[i].len;
      end
      if (pkt_lo < 0) pkt_lo = 0;
      if (byte_lo < 0) byte_lo = 0;
    endfunction

    // Checks a snapshot of one rule ID taken between cycles t_from (the
    // SNAP_CTRL write) and t_to (DONE seen), and takes the values of a
    // clearing snapshot off the count. Call it once every lookup accepted
    // by t_to has been counted, and before a later INSERT of the rule ID.
    function bit snap_check(int unsigned rid, bit clear, longint t_from, longint t_to,
                            bit [63:0] pkt, bit [63:0] bytes, bit err, output string reason);
      acl_counter k;
      longint pkt_lo, pkt_hi, byte_lo, byte_hi;
      reason = "";
      if (!features[FT_COUNTERS]) begin
        if (pkt != 0 || bytes != 0 || err)
          reason = $sformatf(
              "snapshot of rule %0d reads %0d/%0d/%0b in a build without counters",
              rid,
              pkt,
              bytes,
              err
          );
        return reason == "";
      end
      k = counter_of(rid);
      counter_range(k, t_from, t_to, pkt_lo, pkt_hi, byte_lo, byte_hi);
      if (err != k.err)
        reason = $sformatf(
            "snapshot of rule %0d: counter error %0b, expected %0b", rid, err, k.err
        );
      if ((!k.pkt_open && (longint'(pkt) < pkt_lo || longint'(pkt) > pkt_hi)) ||
          (!k.byte_open && (longint'(bytes) < byte_lo || longint'(bytes) > byte_hi)))
        reason = {
          reason,
          $sformatf(
              "%ssnapshot of rule %0d: %0d packets and %0d bytes, expected %0d..%0d and %0d..%0d",
              (reason == "") ? "" : "; ",
              rid,
              pkt,
              bytes,
              pkt_lo,
              pkt_hi,
              byte_lo,
              byte_hi
          )
        };
      if (clear) begin
        // the count restarts at the snapshot; open counts start over from
        // the hits the model knows to be after it
        if (k.pkt_open || k.byte_open) begin
          longint unsigned before_pkt = 0;
          longint unsigned before_byte = 0;
          foreach (k.hits[i]) begin
            if (k.hits[i].t_hi < t_from) begin
              before_pkt += 1;
              before_byte += k.hits[i].len;
            end else if (k.hits[i].t_lo <= t_to) k.hits[i].maybe = 1'b1;
          end
          k.taken_pkt  = k.pkt_open ? before_pkt : k.taken_pkt + pkt;
          k.taken_byte = k.byte_open ? before_byte : k.taken_byte + bytes;
          k.pkt_open   = 1'b0;
          k.byte_open  = 1'b0;
        end else begin
          k.taken_pkt += pkt;
          k.taken_byte += bytes;
        end
        k.err = 1'b0;
      end
      return reason == "";
    endfunction

    // One or two flipped bits in the packet ([12] 0) or byte ([12] 1)
    // counter of a rule ID. The first read reports the error, and a double
    // error restarts that counter from zero at that read.
    function void inject_counter(int flips);
      int unsigned rid = inj_addr[11:0];
      bit          bytes = inj_addr[12];
      int          b0 = inj_bits[15:0];
      int          b1 = inj_bits[31:16];
      acl_counter  k;
      if (b0 >= CW_COUNTER || (flips == 2 && b1 >= CW_COUNTER) || inj_addr[23:13] != 0) begin
        $display("acl_model: note: counter injection outside the table is not modelled");
        return;
      end
      k = counter_of(rid);
      log_error(ET_COUNTER, flips == 2, {11'd0, bytes, 12'(rid)}, 24'h001FFF);
      // An event that finds its queue of four full is counted in ERR[6] and
      // as dropped instead of logged. Only a run of five consecutive rule IDs
      // with errors can fill a queue, so from then on every counter event
      // may go either way: ERR[6] stays exact, the log count and the dropped
      // count are not compared, and LOG_OVERFLOW may be set.
      counter_err_ids[{bytes, 12'(rid)}] = 1'b1;
      if (log_flex > 0) log_flex++;
      else begin
        int run = 1;
        for (int d = 1; d < 5 && rid >= d && counter_err_ids.exists({bytes, 12'(rid - d)}); d++)
        run++;
        for (
            int d = 1;
            d < 5 && rid + d < RULE_IDS && counter_err_ids.exists({bytes, 12'(rid + d)});
            d++
        )
        run++;
        if (run >= 5) log_flex = run;
      end
      if (log_flex > 0) irq_unknown[IRQ_LOG_OVERFLOW] = 1'b1;
      if (flips == 2) begin
        if (bytes) k.byte_open = 1'b1;
        else k.pkt_open = 1'b1;
        k.err = 1'b1;
        irq_raw[IRQ_COUNTER_ERR] = 1'b1;
      end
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

    // Shadow log address: [23] bank (the row within its pair), [15:3]
    // pair x slots + slot, [2:0] word (key words from 0, the meta record 7).
    // A reduced build numbers records with its own slot count, as it does
    // positions.
    static function bit [23:0] shadow_addr(int row, int slot, int word = 7);
      return {row[0], 7'd0, 13'((row / 2) * SLOTS + slot), 3'(word)};
    endfunction

    function void inject_rule_tables(bit [2:0] table_id, int flips);
      int b0 = inj_bits[15:0];
      int b1 = inj_bits[31:16];
      int width = (table_id == ET_RIDMAP) ? CW_RIDMAP :
          (inj_addr[2:0] == 3'd7) ? CW_SHADOW_META : CW_SHADOW_KEY;

      if (b0 >= width || (flips == 2 && b1 >= width)) begin
        $display("acl_model: note: injection bit beyond the word of table %0d is not modelled",
                 table_id);
        return;
      end
      if (table_id == ET_RIDMAP) begin
        int rid = inj_addr[11:0];
        if (flips == 2 && rid < RULE_IDS) begin
          rid_lost[rid] = 1'b1;
          if (any_record_lost()) rid_stuck[rid] = 1'b1;
        end
      end else begin
        int row = 2 * (inj_addr[15:3] / SLOTS) + inj_addr[23];
        int slot = inj_addr[15:3] % SLOTS;
        if (row >= ROWS || slot >= SLOTS) return;
        if (flips == 2 && chain_rids.exists(row * SLOTS + slot) && !rec_lost[row*SLOTS+slot]) begin
          foreach (chain_rids[row*SLOTS+slot][i]) begin
            int unsigned rid = chain_rids[row*SLOTS+slot][i];
            if (rid_rule.exists(rid)) rid_loss_open[rid] = 1'b1;
          end
          chain_rids.delete(row * SLOTS + slot);
          rec_free_lost[row*SLOTS+slot] = 1'b1;
          if (inj_addr[2:0] == 3'd7) rec_free_meta[row*SLOTS+slot] = 1'b1;
          // a stale copy written over is never reported
          irq_unknown[IRQ_SHADOW_LOST] = 1'b1;
          irq_unknown[IRQ_DED] = 1'b1;
          log_unknown = 1'b1;
          shadow_unread++;
          return;
        end
        // A marked lost record reports nothing until it is written. Any
        // other error is reported by the first read that finds it, and no
        // shadow report is dropped on its way to the table (section 11.3),
        // so it is counted and logged once, and a lost record sets
        // SHADOW_LOST once. The model logs it now; its registers are
        // compared once the test has declared every such word read.
        if (rec_lost[row*SLOTS+slot]) return;
        if (flips == 2) begin
          rec_lost[row*SLOTS+slot] = 1'b1;
          irq_raw[IRQ_SHADOW_LOST] = 1'b1;
          foreach (rid_lost[rid]) rid_stuck[rid] = 1'b1;
        end
        log_error(ET_SHADOW, flips == 2, inj_addr[23:0], 24'hFFFFFF);
        shadow_unread++;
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

      if (inj_ctrl[2:0] inside {ET_ARRAY, ET_VALID, ET_ACTION, ET_SHADOW})
        rebuild_possible = features[FT_SCRUB];
      if (!inject_present[inj_ctrl[2:0]] || flips == 0) return;
      if (inj_ctrl[2:0] inside {ET_RIDMAP, ET_SHADOW}) begin
        inject_rule_tables(inj_ctrl[2:0], flips);
        return;
      end
      if (inj_ctrl[2:0] == ET_COUNTER) begin
        inject_counter(flips);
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
            bit       locked = (prof_bound(n) || ktype_hold[n]) && !c.dmg_ctrl[n];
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
                stat_cmds          = '0;
                stat_refused       = '0;
                stat_moves         = '0;
                stat_lookups       = '0;
                stat_lookups_known = lookups_idle;
                restore_possible   = rule_count_all() > 0;
              end
            end
          end
          REG_SCRUB_IVL: if (features[FT_SCRUB]) scrub_ivl = (scrub_ivl & ~m) | (data & m);
          REG_SNAP_CTRL: begin
            if (features[FT_COUNTERS]) begin
              snap_ctrl = (snap_ctrl & ~m) | (data & m);
              if (snap_ctrl[31]) snap_taken = 1'b1;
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
        data = bind_value(q);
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
        if (!settled || (log_unknown_now() && t != ET_CONFIG)) care = '0;
      end else begin
        case (a)
          REG_ID: data = ID_VALUE;
          REG_VERSION: data = VERSION_VALUE;
          REG_CONFIG: data = {8'(KEY_BITS), 4'd0, 4'(STRIDE), 8'($clog2(SLOTS)), 8'(ROWS)};
          REG_FEATURES: data = features;
          // SCRUB_EN of a build without the scrubber is left open
          REG_CTRL: begin
            data = {31'd0, scrub_en};
            care = features[FT_SCRUB] ? 32'h0000_0003 : 32'h0000_0002;
          end
          // INIT_DONE and ENGINE_BUSY depend on timing the model does not see
          REG_STATUS: begin
            data = {28'd0, log_q.size() > 0, 1'b0, 1'b0, 1'b0};
            care = settled ? 32'hFFFF_FFFC : 32'hFFFF_FFF4;
            if (log_unknown_now() || log_flex > 0) care[3] = 1'b0;
            if (rebuild_possible) care[2] = 1'b0;
          end
          REG_IRQ_RAW: begin
            data = {26'd0, irq_raw};
            care = ~{26'd0, irq_unknown_now()};
            if (!settled) care = '0;
          end
          REG_IRQ_ENABLE: begin
            data = {26'd0, irq_enable};
            care = 32'h0000_003F;
          end
          REG_IRQ_PENDING: begin
            data = {26'd0, irq_raw & irq_enable};
            care = ~{26'd0, irq_unknown_now()};
            if (!settled) care = '0;
          end
          REG_LOG_STATUS: begin
            data = {log_drops, 8'd0, 8'(log_q.size())};
            if (!settled || log_unknown_now() || log_flex > 0) care = '0;
          end
          REG_LOG_HEAD0: begin
            if (log_q.size() > 0) data = {28'd0, log_q[0].kind, log_q[0].table_id};
            care = 32'hFFFF_000F;
            if (!settled || log_unknown_now() || log_flex > 0) care = '0;
          end
          REG_LOG_HEAD1: begin
            if (log_q.size() > 0) begin
              data = {8'd0, log_q[0].addr};
              care = {8'hFF, log_q[0].addr_care};
            end
            if (!settled || log_unknown_now() || log_flex > 0) care = '0;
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
          // restoration follows inserts and deletes without a report
          REG_STAT_RESTORE: if (restore_possible) care = '0;
          REG_STAT_LOOKUPS: begin
            data = stat_lookups;
            if (!lookups_idle || !stat_lookups_known) care = '0;
          end
          REG_STAT_REBUILDS, REG_STAT_RBD_MAX: if (rebuild_possible) care = '0;
          REG_SCRUB_IVL: data = scrub_ivl;
          REG_SCRUB_PASSES: if (features[FT_SCRUB]) care = '0;
          REG_SNAP_CTRL: begin
            data = {15'd0, snap_ctrl[16], 4'd0, snap_ctrl[11:0]};
            care = 32'h0001_0FFF;
          end
          // DONE and the values follow timing and hits; snap_check()
          // compares them
          REG_SNAP_STATUS, REG_SNAP_PKT_LO, REG_SNAP_PKT_HI, REG_SNAP_BYTE_LO, REG_SNAP_BYTE_HI:
          if (snap_taken) care = '0;
          REG_STAT_UPD_MAX, REG_STAT_BUBBLES: care = '0;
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

    function void lookup_accepted();
      stat_lookups++;
    endfunction

    function bit irq_expected();
      return (irq_raw & irq_enable) != '0;
    endfunction

    function bit irq_known();
      return (irq_unknown_now() & irq_enable) == '0;
    endfunction

    // The test has seen every shadow word injected so far read by the
    // block (a command on the rule, a rebuild or a scrub pass), so its
    // count, log entry and interrupt bits are now settled.
    function void shadow_read();
      shadow_unread = 0;
    endfunction

    function bit [IRQ_BITS-1:0] irq_unknown_now();
      bit [IRQ_BITS-1:0] u = irq_unknown;
      if (shadow_unread > 0) begin
        u[IRQ_SHADOW_LOST] = 1'b1;
        u[IRQ_SEC] = 1'b1;
        u[IRQ_DED] = 1'b1;
        u[IRQ_LOG_OVERFLOW] = 1'b1;
      end
      return u;
    endfunction

    function bit log_unknown_now();
      return log_unknown || shadow_unread > 0;
    endfunction

    // ========================================================================
    // Queries for stimulus
    // ========================================================================

    function int rule_count_all();
      return rid_rule.num();
    endfunction

    function void sort_current();
      if (!prof_current_stale) return;
      foreach (prof_current[p]) prof_current[p].delete();
      foreach (rid_rule[r]) prof_current[rid_rule[r].prof].push_back(rid_rule[r]);
      prof_current_stale = 1'b0;
    endfunction

    function int rule_count(int prof);
      sort_current();
      return prof_current[prof].size();
    endfunction

    // rules of the profile in rule ID order
    function void rules_of(int prof, ref acl_rule q[$]);
      sort_current();
      q = prof_current[prof];
    endfunction

    // the k-th rule of rules_of()
    function acl_rule rule_at(int prof, int k);
      sort_current();
      return prof_current[prof][k];
    endfunction

    // Empty when the reported positions of the profile's rules follow its
    // rule order. Only meaningful right after every rule has been read back
    // with no move in between, because moves change positions unreported.
    function string position_order_fault(int prof);
      acl_rule last = null;
      foreach (prof_rules[prof][i]) begin
        acl_rule o = prof_rules[prof][i];
        if (!o.alive(cver_now) || o.pos < 0) continue;
        if (last != null && o.pos <= last.pos)
          return $sformatf(
              "rule %0d (priority %0d) at position %0d follows rule %0d (priority %0d) at %0d",
              o.rid,
              o.prio,
              o.pos,
              last.rid,
              last.prio,
              last.pos
          );
        last = o;
      end
      return "";
    endfunction

    function int free_positions(int prof);
      return position_count(prof) - rule_count(prof);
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

    // BIND[q] as read once every completion given to the model is valid
    function bit [31:0] bind_value(int q);
      if (q >= PAIRS || !pair_bound[q]) return '0;
      return {22'd0, pair_wide[q], 1'b1, 4'd0, pair_prof[q]};
    endfunction

  endclass

endpackage
