// ============================================================================
// tests_random.sv: random traffic and review-case tests of the top level
// ============================================================================

// ============================================================================
// Key fields
// ============================================================================

// one key field: key position, width, source bits in the lookup beat, the
// profile option that enables it (-1 for none) and the header-valid flag it
// needs (-1 for none)
typedef struct {
  int klsb;
  int width;
  int blsb;
  int opt;
  int hv;
} rnd_field_t;

rnd_field_t rnd_fields[3][$];
bit [127:0] rnd_pool[3][$][$];

function automatic rnd_field_t rnd_fld(int klsb, int width, int blsb, int opt = -1, int hv = -1);
  rnd_field_t f;
  f.klsb  = klsb;
  f.width = width;
  f.blsb  = blsb;
  f.opt   = opt;
  f.hv    = hv;
  return f;
endfunction

// value pools per field make rules overlap, so priority order matters
function automatic void rnd_fields_init();
  foreach (rnd_fields[t]) rnd_fields[t].delete();
  rnd_fields[KTYPE_IPV4].push_back(rnd_fld(K4_SIP_LSB, 32, LK_SIP_LSB));
  rnd_fields[KTYPE_IPV4].push_back(rnd_fld(K4_DIP_LSB, 32, LK_DIP_LSB));
  rnd_fields[KTYPE_IPV4].push_back(rnd_fld(K4_PROTO_LSB, 8, LK_PROTO_LSB));
  rnd_fields[KTYPE_IPV4].push_back(rnd_fld(K4_SPORT_LSB, 16, LK_SPORT_LSB));
  rnd_fields[KTYPE_IPV4].push_back(rnd_fld(K4_DPORT_LSB, 16, LK_DPORT_LSB));
  rnd_fields[KTYPE_IPV4].push_back(rnd_fld(K4_DSCP_LSB, 6, LK_DSCP_LSB, PC_OPT_DSCP));
  rnd_fields[KTYPE_IPV4].push_back(rnd_fld(K4_TCPF_LSB, 8, LK_TCPF_LSB, PC_OPT_TCPF, HV_TCP));
  rnd_fields[KTYPE_IPV4].push_back(
      rnd_fld(K4_VID_LSB, 12, LK_VLAN_LSB + VLAN_VID_LSB, PC_OPT_VLAN, HV_VLAN));
  rnd_fields[KTYPE_IPV4].push_back(
      rnd_fld(K4_PCP_LSB, 3, LK_VLAN_LSB + VLAN_PCP_LSB, PC_OPT_VLAN, HV_VLAN));
  rnd_fields[KTYPE_IPV4].push_back(rnd_fld(K4_INPORT_LSB, 8, LK_INPORT_LSB, PC_OPT_INPORT));

  rnd_fields[KTYPE_L2].push_back(rnd_fld(KL2_DMAC_LSB, 48, LK_DMAC_LSB));
  rnd_fields[KTYPE_L2].push_back(rnd_fld(KL2_SMAC_LSB, 48, LK_SMAC_LSB));
  rnd_fields[KTYPE_L2].push_back(rnd_fld(KL2_ETYPE_LSB, 16, LK_ETYPE_LSB));
  rnd_fields[KTYPE_L2].push_back(
      rnd_fld(KL2_VID_LSB, 12, LK_VLAN_LSB + VLAN_VID_LSB, PC_OPT_VLAN, HV_VLAN));
  rnd_fields[KTYPE_L2].push_back(rnd_fld(
                                 KL2_PCP_LSB, 3, LK_VLAN_LSB + VLAN_PCP_LSB, PC_OPT_VLAN, HV_VLAN));
  rnd_fields[KTYPE_L2].push_back(rnd_fld(KL2_INPORT_LSB, 8, LK_INPORT_LSB, PC_OPT_INPORT));
  rnd_fields[KTYPE_L2].push_back(rnd_fld(KL2_DSCP_LSB, 6, LK_DSCP_LSB, PC_OPT_DSCP));
  rnd_fields[KTYPE_L2].push_back(rnd_fld(KL2_TCPF_LSB, 8, LK_TCPF_LSB, PC_OPT_TCPF, HV_TCP));

  rnd_fields[KTYPE_IPV6].push_back(rnd_fld(K6_SIP_LSB, 128, LK_SIP_LSB));
  rnd_fields[KTYPE_IPV6].push_back(rnd_fld(K6_DIP_LSB, 128, LK_DIP_LSB));
  rnd_fields[KTYPE_IPV6].push_back(rnd_fld(K6_NH_LSB, 8, LK_PROTO_LSB));
  rnd_fields[KTYPE_IPV6].push_back(rnd_fld(K6_SPORT_LSB, 16, LK_SPORT_LSB));
  rnd_fields[KTYPE_IPV6].push_back(rnd_fld(K6_DPORT_LSB, 16, LK_DPORT_LSB));
  rnd_fields[KTYPE_IPV6].push_back(rnd_fld(K6_DSCP_LSB, 6, LK_DSCP_LSB, PC_OPT_DSCP));
  rnd_fields[KTYPE_IPV6].push_back(rnd_fld(K6_TCPF_LSB, 8, LK_TCPF_LSB, PC_OPT_TCPF, HV_TCP));
  rnd_fields[KTYPE_IPV6].push_back(
      rnd_fld(K6_VID_LSB, 12, LK_VLAN_LSB + VLAN_VID_LSB, PC_OPT_VLAN, HV_VLAN));
  rnd_fields[KTYPE_IPV6].push_back(
      rnd_fld(K6_PCP_LSB, 3, LK_VLAN_LSB + VLAN_PCP_LSB, PC_OPT_VLAN, HV_VLAN));
  rnd_fields[KTYPE_IPV6].push_back(rnd_fld(K6_INPORT_LSB, 8, LK_INPORT_LSB, PC_OPT_INPORT));

  foreach (rnd_fields[t]) begin
    rnd_pool[t].delete();
    foreach (rnd_fields[t][f]) begin
      bit [127:0] values[$];
      for (int i = 0; i < 4; i++)
      values.push_back({$urandom(), $urandom(), $urandom(), $urandom()});
      rnd_pool[t].push_back(values);
    end
  end
endfunction

function automatic bit [127:0] rnd_bits(int width);
  bit [127:0] v = {$urandom(), $urandom(), $urandom(), $urandom()};
  return (width >= 128) ? v : (v & ((128'd1 << width) - 1));
endfunction

// ============================================================================
// Rules and the lookups that hit them
// ============================================================================

function automatic int rnd_range_lsb(bit [1:0] ktype);
  return (ktype == KTYPE_IPV6) ? K6_RANGE_LSB : K4_RANGE_LSB;
endfunction

// priorities: a few shared values make ties, the rest spread over 16 bits
function automatic bit [15:0] rnd_prio();
  int r = $urandom_range(99, 0);
  if (r < 35) return 16'(100 * $urandom_range(3, 1));
  if (r < 45) return 16'($urandom_range(3, 0));
  return 16'($urandom());
endfunction

function automatic bit [63:0] rnd_action();
  return {$urandom(), $urandom()};
endfunction

// value and mask over the fields the profile puts in its key
function automatic void rnd_rule_key(bit [7:0] ctrl, output bit [383:0] value,
                                     output bit [383:0] mask);
  bit [1:0] ktype = ctrl[1:0];
  int       roff = rnd_range_lsb(ktype);
  value = '0;
  mask  = '0;
  foreach (rnd_fields[ktype][f]) begin
    rnd_field_t         fd = rnd_fields[ktype][f];
    int                 r = $urandom_range(99, 0);
    bit         [127:0] v;
    int                 keep;
    if (fd.opt >= 0 && !ctrl[fd.opt]) continue;
    v = ($urandom_range(99, 0) < 80) ? rnd_pool[ktype][f][$urandom_range(3, 0)] :
        rnd_bits(fd.width);
    if (r < 45) continue;
    keep = (r < 75) ? fd.width : $urandom_range(fd.width, 1);
    for (int b = 0; b < fd.width; b++) begin
      if (b >= fd.width - keep) begin
        mask[fd.klsb+b]  = 1'b1;
        value[fd.klsb+b] = v[b];
      end
    end
  end

  // port ranges: require a checker to hit, now and then to miss
  if ($urandom_range(99, 0) < 20) begin
    int i = $urandom_range(RANGES - 1, 0);
    mask[roff+i]  = 1'b1;
    value[roff+i] = ($urandom_range(99, 0) < 85);
  end
  // an all-wildcard rule now and then
  if ($urandom_range(99, 0) < 3) begin
    value = '0;
    mask  = '0;
  end
endfunction

// A lookup beat whose key matches the rule on every cared bit it can reach.
// A near miss flips one of the copied bits.
function automatic lk_beat_t rnd_beat_for(acl_rule r, bit [7:0] ctrl, bit near = 1'b0);
  lk_beat_t       d = hdr_pack(hdr_random());
  bit       [1:0] ktype = ctrl[1:0];
  int             roff = rnd_range_lsb(ktype);
  bit             port_cared                  [2];
  int             copied                      [$];

  port_cared = '{1'b0, 1'b0};
  foreach (rnd_fields[ktype][f]) begin
    rnd_field_t fd = rnd_fields[ktype][f];
    bit         cared = 1'b0;
    for (int b = 0; b < fd.width; b++) begin
      if (r.mask[fd.klsb+b]) begin
        d[fd.blsb+b] = r.value[fd.klsb+b];
        cared = 1'b1;
        copied.push_back(fd.blsb + b);
      end
    end
    if (cared && fd.hv >= 0) d[LK_HVALID_LSB+fd.hv] = 1'b1;
    if (cared && fd.blsb == LK_SPORT_LSB) port_cared[0] = 1'b1;
    if (cared && fd.blsb == LK_DPORT_LSB) port_cared[1] = 1'b1;
  end

  for (int i = 0; i < RANGES; i++) begin
    bit [31:0] bounds = model.range_value(i);
    bit [15:0] low = bounds[RANGE_LOW_LSB+:16];
    bit [15:0] high = bounds[RANGE_HIGH_LSB+:16];
    int        side = (i < RG_DPORT_FIRST) ? 0 : 1;
    if (!r.mask[roff+i]) continue;
    if (r.value[roff+i]) begin
      d[LK_HVALID_LSB+HV_L4] = 1'b1;
      if (!port_cared[side] && low <= high) begin
        d[((side==1)?LK_DPORT_LSB : LK_SPORT_LSB)+:16] = 16'($urandom_range(high, low));
        port_cared[side] = 1'b1;
      end
    end
  end
  if (near && copied.size() > 0) begin
    int b = copied[rnd_pick(copied.size())];
    d[b] = !d[b];
  end
  return d;
endfunction

// ============================================================================
// Test state
// ============================================================================

int rnd_profiles[$];
int rnd_cmd_limit = 4;
acl_cmd_item rnd_inflight[$];
acl_lk_item rnd_aimed[$];
int rnd_status_count[bit [7:0]];
int rnd_lk_aimed = 0;
int rnd_lk_aimed_hits = 0;
longint rnd_upd_max = 0;
int rnd_upd_slow = 0;
bit rnd_stop;

function automatic int rnd_pick(int n);
  return (n <= 1) ? 0 : $urandom_range(n - 1, 0);
endfunction

function automatic bit [1:0] rnd_ktype_of(int prof);
  bit [7:0] ctrl = model.prof_ctrl(prof);
  return ctrl[1:0];
endfunction

// mostly a bound profile, so that commands reach the table
function automatic int rnd_cmd_profile();
  int bound[$];
  foreach (rnd_profiles[i]) if (model.prof_bound(rnd_profiles[i])) bound.push_back(rnd_profiles[i]);
  if (bound.size() > 0 && $urandom_range(99, 0) < 90) return bound[rnd_pick(bound.size())];
  return rnd_profiles[rnd_pick(rnd_profiles.size())];
endfunction

function automatic int rnd_pair_of(acl_rule r);
  return (r.pos / SLOTS) / 2;
endfunction

// ============================================================================
// Commands
// ============================================================================

// completions are counted, and the oldest waited for past the in-flight limit
task automatic rnd_issue(cmd_beats_t beats);
  acl_cmd_item item;
  while (rnd_inflight.size() > 0 && (rnd_inflight[0].cpl_seen || rnd_inflight.size() >= rnd_cmd_limit))
  begin
    rnd_retire_one();
  end
  env_cmd_start(beats, item);
  rnd_inflight.push_back(item);
endtask

task automatic rnd_retire_one();
  acl_cmd_item item = rnd_inflight.pop_front();
  env_cmd_done(item);
  if (item.cpl_seen) begin
    bit [7:0] st = item.cpl_beats[0][CPL_STATUS_LSB+:8];
    longint took = item.cpl_first_valid - item.first_beat;
    rnd_status_count[st] = rnd_status_count.exists(st) ? rnd_status_count[st] + 1 : 1;
    if (took > rnd_upd_max) rnd_upd_max = took;
    if (took > longint'(UPDATE_LIMIT)) rnd_upd_slow++;
  end
endtask

task automatic rnd_wait_commands();
  while (rnd_inflight.size() > 0) rnd_retire_one();
endtask

function automatic cmd_beats_t rnd_rule_cmd(bit [7:0] op, int rid, int prof, bit wide,
                                            bit [15:0] prio, bit [63:0] act, bit [383:0] value,
                                            bit [383:0] mask);
  cmd_t c = cmd_zero();
  c.op    = op;
  c.tag   = 16'($urandom());
  c.rid   = 12'(rid);
  c.prof  = 4'(prof);
  c.wide  = wide;
  c.prio  = prio;
  c.act   = act;
  c.value = value;
  c.mask  = mask;
  return cmd_pack(c);
endfunction

function automatic cmd_beats_t rnd_simple_cmd(bit [7:0] op, int rid, int prof = 0, int pair = 0,
                                              bit unbind = 1'b0);
  cmd_t c = cmd_zero();
  c.op     = op;
  c.tag    = 16'($urandom());
  c.rid    = 12'(rid);
  c.prof   = 4'(prof);
  c.pair   = 4'(pair);
  c.unbind = unbind;
  return cmd_pack(c);
endfunction

function automatic int rnd_free_rid();
  for (int tries = 0; tries < 64; tries++) begin
    int rid = $urandom_range(RULE_IDS - 1, 0);
    if (!model.rid_rule.exists(rid)) return rid;
  end
  return $urandom_range(RULE_IDS - 1, 0);
endfunction

function automatic acl_rule rnd_some_rule(int prof);
  int count = model.rule_count(prof);
  if (count == 0) return null;
  return model.rule_at(prof, rnd_pick(count));
endfunction

// one random command on profile prof, steered toward the fill target
task automatic rnd_command(int prof, int fill_target_pct);
  bit      [  7:0] ctrl = model.prof_ctrl(prof);
  bit              wide = (ctrl[1:0] == KTYPE_IPV6);
  int              positions = model.position_count(prof);
  int              rules = model.rule_count(prof);
  int              fill_pct = (positions > 0) ? (100 * rules) / positions : 100;
  int              insert_w = (fill_pct < fill_target_pct) ? 55 : 20;
  int              delete_w = (fill_pct < fill_target_pct) ? 10 : 40;
  int              r = $urandom_range(insert_w + delete_w + 29, 0);
  bit      [383:0] value;
  bit      [383:0] mask;
  acl_rule         old;

  if (r < insert_w) begin
    int rid = rnd_free_rid();
    bit w = wide;
    if ($urandom_range(99, 0) < 3) begin
      old = rnd_some_rule(prof);
      if (old != null) rid = old.rid;
    end
    if ($urandom_range(99, 0) < 3) w = !wide;
    rnd_rule_key(ctrl, value, mask);
    rnd_issue(rnd_rule_cmd(OP_INSERT, rid, prof, w, rnd_prio(), rnd_action(), value, mask));
    return;
  end
  r -= insert_w;

  if (r < delete_w) begin
    old = rnd_some_rule(prof);
    rnd_issue(
        rnd_simple_cmd(
        OP_DELETE, (old != null && $urandom_range(99, 0) < 95) ? int'(old.rid) : rnd_free_rid()));
    return;
  end
  r -= delete_w;

  // full modify of a rule the settled table holds
  if (r < 8) begin
    bit [15:0] prio = rnd_prio();
    rnd_wait_commands();
    old = rnd_some_rule(prof);
    if (old == null) return;
    rnd_rule_key(ctrl, value, mask);
    rnd_issue(rnd_rule_cmd(
              OP_MODIFY,
              old.rid,
              ($urandom_range(
                  99, 0
              ) < 3) ? prof ^ 1 : prof,
              wide,
              prio,
              rnd_action(),
              value,
              mask
              ));
    return;
  end
  r -= 8;

  if (r < 8) begin
    cmd_t c = cmd_zero();
    old       = rnd_some_rule(prof);
    c.op      = OP_MODIFY;
    c.tag     = 16'($urandom());
    c.rid     = 12'((old != null) ? int'(old.rid) : rnd_free_rid());
    c.prof    = 4'(prof);
    c.actonly = 1'b1;
    c.act     = rnd_action();
    rnd_issue(cmd_pack(c));
    return;
  end
  r -= 8;

  if (r < 7) begin
    old = rnd_some_rule(prof);
    rnd_issue(rnd_simple_cmd(OP_READ, (old != null) ? int'(old.rid) : rnd_free_rid()));
    return;
  end
  r -= 7;

  if (r < 3) begin
    rnd_issue(rnd_simple_cmd(OP_FENCE, 0));
    return;
  end

  // malformed: unknown opcode, a beat too few or too many
  begin
    cmd_beats_t b;
    rnd_rule_key(ctrl, value, mask);
    b = rnd_rule_cmd(OP_INSERT, rnd_free_rid(), prof, wide, rnd_prio(), rnd_action(), value, mask);
    case ($urandom_range(
        2, 0
    ))
      0: b[0][CMD_OP_LSB+:8] = ($urandom_range(1, 0) == 1) ? 8'h00 : 8'($urandom_range(255, 7));
      1: void'(b.pop_back());
      default: b.push_back(b[1]);
    endcase
    rnd_issue(b);
  end
endtask

// ============================================================================
// Lookups
// ============================================================================

// keeps the lookup queue short so that stimulus follows the table
task automatic rnd_lookups(int aim_pct);
  while (!rnd_stop) begin
    acl_rule    r = null;
    int         prof;
    lk_beat_t   d;
    acl_lk_item item;
    int         len = $urandom_range(1518, 60);

    while (lk.outstanding() > 16) @(posedge clk);
    if ($urandom_range(4, 0) == 0) len = $urandom_range(16383, 0);

    prof = rnd_profiles[rnd_pick(rnd_profiles.size())];
    if ($urandom_range(99, 0) < aim_pct) r = rnd_some_rule(prof);
    if (r != null) begin
      d = rnd_beat_for(r, model.prof_ctrl(prof), $urandom_range(99, 0) < 10);
    end else begin
      d = hdr_pack(hdr_random());
      if ($urandom_range(99, 0) < 10) prof = $urandom_range(PROFILES - 1, 0);
    end
    item = lk.send(d, lk_user(prof, len));
    if (r != null) rnd_aimed.push_back(item);
  end
endtask

// ============================================================================
// Registers under traffic
// ============================================================================

task automatic rnd_range_rewrite(int i);
  bit [15:0] low = 16'($urandom());
  bit [15:0] high = 16'($urandom());
  if ($urandom_range(99, 0) < 80 && low > high) {low, high} = {high, low};
  if ($urandom_range(99, 0) < 30) high = low + 16'($urandom_range(64, 0));
  reg_wr(reg_range(i), {high, low});
endtask

task automatic rnd_register_activity();
  while (!rnd_stop) begin
    int        prof = rnd_profiles[rnd_pick(rnd_profiles.size())];
    bit [ 7:0] ctrl = model.prof_ctrl(prof);
    bit [31:0] data;
    env_idle($urandom_range(400, 50));
    case ($urandom_range(
        9, 0
    ))
      0, 1, 2: rnd_range_rewrite($urandom_range(RANGES - 1, 0));
      3: set_action(prof, REG_PROF_MISS_LO, rnd_action());
      4: set_action(prof, REG_PROF_FAIL_LO, rnd_action());
      // options change freely; the key type change is refused while bound
      5: reg_wr(reg_prof(prof, REG_PROF_CTRL), {24'd0, 4'($urandom()), 2'b00, ctrl[1:0]});
      6: begin
        bit [1:0] k = 2'($urandom_range(2, 0));
        if (k != ctrl[1:0] && model.prof_bound(prof))
          reg_wr(reg_prof(prof, REG_PROF_CTRL), {24'd0, ctrl[7:2], k}, RESP_SLVERR);
      end
      7: reg_rd(reg_range($urandom_range(RANGES - 1, 0)), data);
      8:
      reg_rd(reg_prof(prof, 16'(8 * $urandom_range(2, 0) + (($urandom_range(1, 0) == 1) ? 4 : 0))),
             data);
      default: reg_rd(reg_bind($urandom_range(PAIRS - 1, 0)), data);
    endcase
  end
endtask

// ============================================================================
// Setup and checks at rest
// ============================================================================

task automatic rnd_setup_profile(int prof, bit [1:0] ktype);
  reg_wr(reg_prof(prof, REG_PROF_CTRL), {24'd0, 4'($urandom()), 2'b00, ktype});
  set_action(prof, REG_PROF_MISS_LO, rnd_action());
  set_action(prof, REG_PROF_FAIL_LO, rnd_action());
endtask

task automatic rnd_bind(int pair, int prof);
  rnd_issue(rnd_simple_cmd(OP_BIND, 0, prof, pair));
endtask

// empties a pair with deletes and binds it to another profile, or unbinds it
task automatic rnd_rebind(int pair);
  acl_rule q                                                  [$];
  int      prof = rnd_profiles[rnd_pick(rnd_profiles.size())];
  foreach (model.rid_rule[rid]) begin
    if (rnd_pair_of(model.rid_rule[rid]) == pair) q.push_back(model.rid_rule[rid]);
  end
  // a bind before the deletes is refused while the pair holds rules
  if (q.size() > 0 && $urandom_range(1, 0) == 1) rnd_bind(pair, prof);
  foreach (q[i]) rnd_issue(rnd_simple_cmd(OP_DELETE, q[i].rid));
  rnd_wait_commands();
  if (!model.prof_bound(prof) && $urandom_range(1, 0) == 1)
    rnd_setup_profile(prof, 2'($urandom_range(2, 0)));
  if ($urandom_range(4, 0) == 0) rnd_issue(rnd_simple_cmd(OP_BIND, 0, 0, pair, 1'b1));
  else rnd_bind(pair, prof);
  rnd_wait_commands();
endtask

// reads back every rule and the registers that commands change
task automatic rnd_check_at_rest();
  bit [31:0] data;
  int        rids [$];
  env_drain();
  foreach (model.rid_rule[rid]) rids.push_back(rid);
  foreach (rids[i]) rnd_issue(rnd_simple_cmd(OP_READ, rids[i]));
  rnd_wait_commands();
  env_drain();
  for (int q = 0; q < PAIRS; q++) reg_rd(reg_bind(q), data);
  reg_rd(REG_STAT_CMDS, data);
  reg_rd(REG_STAT_REFUSED, data);
  reg_rd(REG_IRQ_RAW, data);
  reg_rd(REG_STATUS, data);
endtask

task automatic rnd_report_status(string name);
  int total = 0;
  foreach (rnd_status_count[s]) total += rnd_status_count[s];
  foreach (rnd_status_count[s])
    $display(
        "%s: status %-14s %6d (%0.1f%%)",
        name,
        status_name(
            s
        ),
        rnd_status_count[s],
        100.0 * rnd_status_count[s] / ((total > 0) ? total : 1)
    );
endtask

task automatic rnd_report(string name);
  rnd_report_status(name);
  foreach (rnd_aimed[i]) begin
    if (!rnd_aimed[i].done) continue;
    rnd_lk_aimed++;
    if (rnd_aimed[i].result[RS_HIT]) rnd_lk_aimed_hits++;
  end
  rnd_aimed.delete();
  $display("%s: aimed lookups %0d, hits %0d (%0.1f%%), longest command %0d cycles", name,
           rnd_lk_aimed, rnd_lk_aimed_hits,
           100.0 * rnd_lk_aimed_hits / ((rnd_lk_aimed > 0) ? rnd_lk_aimed : 1), rnd_upd_max);
  checks++;
  if (rnd_lk_aimed == 0 || rnd_lk_aimed_hits * 5 < rnd_lk_aimed)
    env_fail("fewer than one aimed lookup in five hit a rule, the stimulus is not doing its job");
endtask

// ============================================================================
// Random mix
// ============================================================================

// profiles: one per pair or two pairs on one, narrow and wide mixed; then
// phases of commands, lookups and register writes at the same time
task automatic rnd_mix(int phases, int cmds_per_phase, int fill_target_pct);
  int profile_count = (PAIRS > 2) ? 5 : 3;

  start_block();
  rnd_fields_init();
  rnd_profiles.delete();
  rnd_status_count.delete();
  rnd_stop = 0;
  reg_wr(REG_IRQ_ENABLE, 32'h3F);

  for (int i = 0; i < profile_count; i++) begin
    int prof = 1 + 3 * i;
    rnd_profiles.push_back(prof);
    rnd_setup_profile(prof, (i == 1) ? KTYPE_IPV6 : 2'($urandom_range(2, 0)));
  end
  for (int i = 0; i < RANGES; i++) rnd_range_rewrite(i);
  // the last profile is left unbound at first
  for (int q = 0; q < PAIRS; q++) rnd_bind(q, rnd_profiles[q%(profile_count-1)]);
  rnd_wait_commands();

  for (int phase = 0; phase < phases; phase++) begin
    int cmd_gap = $urandom_range(30, 0);
    int rs_mode = $urandom_range(3, 0);
    case (rs_mode)
      0: env_set_rs_ready(100);
      1: env_set_rs_ready($urandom_range(90, 30));
      2: rs.ready.mode = RDY_LONG;
      default: env_set_rs_ready(60);
    endcase
    env_set_line_rate();
    env_set_cpl_ready(($urandom_range(1, 0) == 1) ? 100 : $urandom_range(90, 20));
    cmd.gap_pct   = cmd_gap;
    rnd_cmd_limit = $urandom_range(8, 1);

    if (phase > 0) rnd_rebind(rnd_pick(PAIRS));

    rnd_stop = 0;
    fork
      begin
        for (int n = 0; n < cmds_per_phase; n++) rnd_command(rnd_cmd_profile(), fill_target_pct);
        rnd_wait_commands();
        rnd_stop = 1;
      end
      rnd_lookups(85);
      rnd_register_activity();
    join
    env_set_rs_ready(100);
    env_set_cpl_ready(100);
    rnd_check_at_rest();
    foreach (rnd_profiles[i]) begin
      int prof = rnd_profiles[i];
      $display("phase %0d: profile %0d holds %0d rules in %0d positions", phase, prof,
               model.rule_count(prof), model.position_count(prof));
    end
  end
  rnd_report(test_name);
endtask

// ============================================================================
// Review case: pair binding ordered with lookups
// ============================================================================

// Delete R, the only rule of pair 0 (profile A), then bind pair 0 to profile
// B while B lookups that match R are in flight. No B lookup may return R,
// and after the bind no A lookup may return B's rule.
task automatic review_bind_order(int rounds);
  int                 prof_a = 1;
  int                 prof_b = 2;
  int                 rid_r = 77;
  int                 rid_s = 78;
  bit         [383:0] value = '0;
  bit         [383:0] mask = '0;
  hdr_t               h = hdr_random();
  acl_lk_item         b_items          [$];
  acl_lk_item         a_items          [$];
  int                 b_hits_r = 0;
  int                 a_hits_s = 0;
  int                 b_hits_s = 0;

  start_block();
  rnd_fields_init();
  rnd_status_count.delete();
  rnd_cmd_limit = 8;
  reg_wr(reg_prof(prof_a, REG_PROF_CTRL), {24'd0, 8'h00});
  reg_wr(reg_prof(prof_b, REG_PROF_CTRL), {24'd0, 8'h00});
  set_action(prof_a, REG_PROF_MISS_LO, 64'hAAAA_0000_0000_0001);
  set_action(prof_b, REG_PROF_MISS_LO, 64'hBBBB_0000_0000_0001);
  h.hvalid = 8'h0A;
  value[K4_SIP_LSB+:32] = h.sip[31:0];
  mask[K4_SIP_LSB+:32] = '1;

  for (int round = 0; round < rounds; round++) begin
    int lead = $urandom_range(40, 0);
    env_set_rs_ready((round % 3 == 0) ? 100 : $urandom_range(90, 20));
    env_set_cpl_ready((round % 2 == 0) ? 100 : $urandom_range(60, 10));
    cmd.gap_pct = $urandom_range(20, 0);

    // pair 0 on A holding only R
    rnd_bind(0, prof_a);
    rnd_issue(rnd_rule_cmd(
              OP_INSERT, rid_r, prof_a, 1'b0, 16'(100), 64'hDEAD_0000_0000_0077, value, mask));
    rnd_wait_commands();

    // B and A lookups that match R, back to back, with delete and bind
    // sent together somewhere in the stream
    env_set_lk_rate(100);
    fork
      for (int n = 0; n < 300; n++) begin
        while (lk.outstanding() > 8) @(posedge clk);
        b_items.push_back(lk.send(hdr_pack(h), lk_user(prof_b, 100)));
        if (n % 3 == 0) a_items.push_back(lk.send(hdr_pack(h), lk_user(prof_a, 100)));
      end
      begin
        env_idle(lead);
        rnd_issue(rnd_simple_cmd(OP_DELETE, rid_r));
        rnd_issue(rnd_simple_cmd(OP_BIND, 0, prof_b, 0));
        // then B gets its own rule in the same pair, which A must never see
        rnd_issue(rnd_rule_cmd(
                  OP_INSERT, rid_s, prof_b, 1'b0, 16'(100), 64'hBEEF_0000_0000_0078, value, mask));
        rnd_wait_commands();
      end
    join

    // empty the pair again for the next round
    rnd_issue(rnd_simple_cmd(OP_DELETE, rid_s));
    rnd_wait_commands();
    env_drain();
  end

  foreach (b_items[i]) begin
    if (!b_items[i].done) continue;
    if (b_items[i].result[RS_HIT] && int'(b_items[i].result[RS_RID_LSB+:RS_RID_W]) == rid_r)
      b_hits_r++;
    if (b_items[i].result[RS_HIT] && int'(b_items[i].result[RS_RID_LSB+:RS_RID_W]) == rid_s)
      b_hits_s++;
  end
  foreach (a_items[i])
    if (a_items[i].done && a_items[i].result[RS_HIT] &&
      int'(a_items[i].result[RS_RID_LSB+:RS_RID_W]) == rid_s)
      a_hits_s++;
  $display("bind_after_delete: %0d B lookups, %0d returned R; %0d A lookups, %0d returned S;",
           b_items.size(), b_hits_r, a_items.size(), a_hits_s);
  $display("bind_after_delete: %0d B lookups returned B's own rule S", b_hits_s);
  expect_eq("B lookups that returned A's deleted rule", longint'(b_hits_r), 0);
  expect_eq("A lookups that returned B's rule", longint'(a_hits_s), 0);
  // the stimulus must have reached the new binding, or the test shows nothing
  checks++;
  if (b_hits_s == 0) env_fail("no B lookup hit B's own rule; the bind was never exercised");
endtask

// ============================================================================
// Review case: configuration protection
// ============================================================================

// waits until the injection's GO bit reads 0 and marks where it took effect
task automatic rcfg_inject(bit [15:0] offset, int bit0, int bit1, bit two);
  acl_axil_write w;
  bit [31:0] data;
  bit [1:0] resp;
  bit ok;
  longint start;
  reg_wr(REG_INJ_ADDR, {16'd0, offset});
  reg_wr(REG_INJ_BITS, {16'(bit1), 16'(bit0)});
  axil.write(REG_INJ_CTRL, {1'b1, 26'd0, two, 1'b0, ET_CONFIG}, 4'hF, w);
  start = sys.cycle;
  do begin
    axil.read(REG_INJ_CTRL, data, resp, ok);
    if (sys.cycle - start > 2000) begin
      env_fail($sformatf("injection into 0x%04h still busy after 2000 cycles", offset));
      return;
    end
  end while (data[INJ_GO]);
  w.effect_by = sys.cycle;
  env_idle(8);
endtask

// one register under traffic: one bit changes nothing, two bits give
// fail-safe results until the register is rewritten
task automatic rcfg_case(bit [15:0] offset, int width, bit [31:0] rewrite_value,
                         bit [15:0] rewrite_hi, bit is_action);
  bit [31:0] data;
  int        b0 = $urandom_range(width - 1, 0);
  int        b1 = (b0 + 1 + $urandom_range(width - 2, 0)) % width;

  rcfg_inject(offset, b0, b0, 1'b0);
  env_idle(300);
  reg_rd(REG_ERR_BASE + 8 * ET_CONFIG, data);
  reg_rd(REG_ERR_BASE + 8 * ET_CONFIG + 4, data);
  reg_rd(REG_LOG_STATUS, data);
  reg_rd(REG_LOG_HEAD0, data);
  reg_rd(REG_LOG_HEAD1, data);
  reg_wr(REG_LOG_POP, 0);
  reg_rd(offset, data);

  rcfg_inject(offset, b0, b1, 1'b1);
  env_idle(400);
  reg_rd(REG_ERR_BASE + 8 * ET_CONFIG + 4, data);
  reg_rd(REG_LOG_HEAD0, data);
  reg_rd(REG_LOG_HEAD1, data);
  reg_wr(REG_LOG_POP, 0);
  reg_rd(REG_IRQ_RAW, data);
  reg_wr(REG_IRQ_RAW, 32'h3);

  // rewrite: a 64-bit action needs its staged low half and its high half
  if (is_action) begin
    reg_wr(offset & 16'hFFF8, rewrite_value);
    reg_wr((offset & 16'hFFF8) + 4, {16'd0, rewrite_hi});
  end else reg_wr(offset, rewrite_value);
  env_idle(300);
endtask

task automatic review_cfg_protect(bit ranges);
  int        prof_a = 1;
  int        prof_b = 2;
  int        prof_c = 3;
  bit [31:0] r5;
  bit [ 7:0] ctrl_a;

  start_block();
  rnd_fields_init();
  rnd_profiles.delete();
  rnd_profiles.push_back(prof_a);
  rnd_profiles.push_back(prof_b);
  rnd_profiles.push_back(prof_c);
  rnd_stop = 0;
  rnd_cmd_limit = 4;
  reg_wr(REG_IRQ_ENABLE, 32'h3F);
  rnd_setup_profile(prof_a, KTYPE_IPV4);
  rnd_setup_profile(prof_b, KTYPE_L2);
  rnd_setup_profile(prof_c, KTYPE_IPV4);
  for (int i = 0; i < RANGES; i++) rnd_range_rewrite(i);
  rnd_bind(0, prof_a);
  rnd_bind(1, prof_b);
  for (int n = 0; n < 40; n++) rnd_command((n % 2 == 1) ? prof_b : prof_a, 60);
  rnd_wait_commands();
  r5 = model.range_value(5);
  ctrl_a = model.prof_ctrl(prof_a);

  env_set_line_rate();
  fork
    rnd_lookups(85);
    begin
      if (ranges) begin
        rcfg_case(reg_range(5), 32 + 7, r5, 0, 1'b0);
        rcfg_case(reg_range(20), 32 + 7, 32'h0400_0100, 0, 1'b0);
      end else begin
        rcfg_case(reg_prof(prof_a, REG_PROF_CTRL), 8 + 5, {24'd0, ctrl_a}, 0, 1'b0);
        rcfg_case(reg_prof(prof_a, REG_PROF_MISS_LO), 64 + 8, 32'h1234_5678, 16'h9ABC, 1'b1);
        rcfg_case(reg_prof(prof_b, REG_PROF_FAIL_LO), 64 + 8, 32'h0BAD_F00D, 16'h5AFE, 1'b1);
      end
      rnd_stop = 1;
    end
  join
  env_drain();
  rnd_check_at_rest();
  rnd_report(test_name);
endtask

// ============================================================================
// Review case: equal priorities
// ============================================================================

// Fills a profile with rules of one priority, refills half of it with a
// burst of mixed priorities up to a full table, then runs delete and insert
// pairs at the run's priority near 90% of the table. No insert with a free
// position in its profile may be refused. The update limit is stated for
// 90% fill at 1 M updates/s (datasheet section 16), so it holds in the
// first and last phases, and the burst to a full table is measured only.
task automatic review_equal_prio();
  int prof = 1;
  int positions;
  int placed = 0;
  int first_refusal = -1;
  longint held_max;
  int held_slow;
  longint burst_max;
  int burst_slow;
  bit [383:0] value;
  bit [383:0] mask;

  start_block();
  rnd_fields_init();
  rnd_status_count.delete();
  rnd_profiles.delete();
  rnd_profiles.push_back(prof);
  rnd_cmd_limit = 1;
  rnd_setup_profile(prof, KTYPE_IPV4);
  for (int q = 0; q < PAIRS; q++) rnd_bind(q, prof);
  rnd_wait_commands();
  positions = model.position_count(prof);
  if (positions == 0) begin
    env_fail("the profile has no positions after its binds");
    return;
  end
  env_set_line_rate();

  // one run of equal priority from an empty table
  for (int n = 0; n < positions; n++) begin
    int held = model.rule_count(prof);
    rnd_rule_key(model.prof_ctrl(prof), value, mask);
    rnd_issue(rnd_rule_cmd(OP_INSERT, 1000 + n, prof, 1'b0, 16'(500), rnd_action(), value, mask));
    rnd_wait_commands();
    void'(lk.send(hdr_pack(hdr_random()), lk_user(prof, 64)));
    if (model.rule_count(prof) > held) placed++;
    else if (first_refusal < 0) first_refusal = n;
  end
  $display("equal_priority_fill: %0d of %0d equal-priority inserts placed, first refusal at %0d",
           placed, positions, first_refusal);

  // a table mostly of spread priorities with one long equal run
  held_max = rnd_upd_max;
  held_slow = rnd_upd_slow;
  rnd_upd_max = 0;
  rnd_upd_slow = 0;
  begin
    int rids[$];
    foreach (model.rid_rule[rid]) rids.push_back(rid);
    foreach (rids[i]) if (i % 2 == 0) rnd_issue(rnd_simple_cmd(OP_DELETE, rids[i]));
    rnd_cmd_limit = 4;
    for (int n = 0; n < positions; n++) begin
      rnd_rule_key(model.prof_ctrl(prof), value, mask);
      rnd_issue(rnd_rule_cmd(
                OP_INSERT,
                2000 + n,
                prof,
                1'b0,
                ($urandom_range(
                    1, 0
                ) == 1) ? 16'(500) : rnd_prio(),
                rnd_action(),
                value,
                mask
                ));
    end
    rnd_wait_commands();
  end
  burst_max = rnd_upd_max;
  burst_slow = rnd_upd_slow;
  rnd_upd_max = held_max;
  rnd_upd_slow = held_slow;

  // delete and insert pairs at the run's priority
  rnd_cmd_limit = 1;
  for (int n = 0; n < 4 * positions; n++) begin
    acl_rule r = rnd_some_rule(prof);
    if (r != null && (100 * model.rule_count(prof) >= 90 * positions || n % 2 == 1))
      rnd_issue(rnd_simple_cmd(OP_DELETE, int'(r.rid)));
    rnd_rule_key(model.prof_ctrl(prof), value, mask);
    rnd_issue(rnd_rule_cmd(
              OP_INSERT, rnd_free_rid(), prof, 1'b0, 16'(500), rnd_action(), value, mask));
    rnd_wait_commands();
    void'(lk.send(hdr_pack(hdr_random()), lk_user(prof, 64)));
  end
  env_drain();

  // every status is checked by the model, which takes no 0x08 (MOVE_NEEDED
  // is no status of the datasheet any more)
  rnd_report_status(test_name);
  measure_count("equal_prio_update_max", rnd_upd_max, "cycles", longint'(UPDATE_LIMIT),
                rnd_upd_max <= longint'(UPDATE_LIMIT));
  $display("equal_priority_fill: %0d commands took more than %0d cycles", rnd_upd_slow,
           UPDATE_LIMIT);
  $display("MEASURE equal_prio_burst_update_max %0d cycles (no limit)", burst_max);
  $display(
      "equal_priority_fill: %0d commands of the burst to a full table took more than %0d cycles",
      burst_slow, UPDATE_LIMIT);
endtask

// ============================================================================
// Update load
// ============================================================================

// Insert order for rules of distinct, falling priorities (index 0 highest):
// every insert lands on the gap middle between rules already placed, so the
// fill needs no move. The gap is given by the positions a and b around it.
function automatic void rnd_fill_order(int a, int b, int first, int last, ref int order[$]);
  int count = last - first + 1;
  int free = b - a - 1;
  int middle = (a + b) / 2;
  int left_free = middle - a - 1;
  int pick;
  if (count <= 0) return;
  pick = first + ((free > 1) ? ((count - 1) * left_free) / (free - 1) : 0);
  order.push_back(pick);
  rnd_fill_order(a, middle, first, pick - 1, order);
  rnd_fill_order(middle, b, pick + 1, last, order);
endfunction

// ============================================================================
// Dispatcher
// ============================================================================

task automatic random_test(input string name, output bit known);
  known = 1'b1;
  case (name)
    "rand_small_mix":      rnd_mix(4, 400, 90);
    "rand_small_fill":     rnd_mix(3, 600, 100);
    "rand_small_light":    rnd_mix(3, 200, 40);
    "rand_full_mix":       rnd_mix(1, 800, 90);
    "bind_after_delete":   review_bind_order(12);
    "cfg_inject_range":    review_cfg_protect(1'b1);
    "cfg_inject_profile":  review_cfg_protect(1'b0);
    "equal_priority_fill": review_equal_prio();
    "update_rate_small":   update_load(name, 1500, 90, 1'b0);
    "update_rate_wide":    update_load(name, 1500, 90, 1'b1);
    default:               known = 1'b0;
  endcase
endtask
