// ============================================================================
// acl_scoreboard.svh: in-order result and completion checks
// ============================================================================

class acl_scoreboard;
  virtual acl_sys_if       sys;
  acl_model                model;
  acl_lk_src               lk;
  acl_rs_sink              rs;
  acl_cmd_master           cmd;
  acl_cpl_sink             cpl;
  acl_axil_master          axil;
  acl_err_model            err_model;

  // history since reset: command k is command version k + 1
  acl_cmd_item             cmds             [$];
  cmd_beats_t              cpl_expected     [$];
  int                      cpl_next;

  // register writes since reset: write k is configuration version k + 1
  acl_axil_write           cfgs             [$];
  bit                [1:0] cfg_resp_expected[$];
  int                      cfg_resp_next;

  acl_lk_item              waiting          [$];

  // results that wait for the completions of the commands in their window
  acl_lk_item              unchecked        [$];

  // completion packets seen valid on the bus and not yet taken
  typedef struct {
    longint    first_valid;
    cmd_beat_t beat;
    bit        last;
    bit        applied;
  } cpl_bus_t;
  cpl_bus_t cpl_bus      [$];
  local bit cpl_bus_open;

  // first beats of the commands not yet given to the model
  typedef struct {
    longint    first_beat;
    cmd_beat_t beat;
    bit        last;
  } cmd_bus_t;
  cmd_bus_t     cmd_bus             [$];
  local bit     cmd_bus_mid;

  int           errors;
  int           max_messages             = 20;
  longint       results_checked;
  longint       completions_checked;
  longint       results_since_reset;

  // latency of every result, accept to first valid
  int           latency_min;
  int           latency_max;
  bit           latency_valid;

  local int     retire_count;

  // Command window bounds of the last lookup searched
  local longint mark_accept;
  local int     mark_cver_lo;
  local int     mark_cver_hi;

  function new(virtual acl_sys_if sys, acl_model model, acl_lk_src lk, acl_rs_sink rs,
               acl_cmd_master cmd, acl_cpl_sink cpl, acl_axil_master axil);
    this.sys   = sys;
    this.model = model;
    this.lk    = lk;
    this.rs    = rs;
    this.cmd   = cmd;
    this.cpl   = cpl;
    this.axil  = axil;
    void'($value$plusargs("sb_messages=%d", max_messages));
    clear();
  endfunction

  function void fail(string msg);
    errors++;
    if (errors <= max_messages) $display("ERROR: [%0d] %s", sys.cycle, msg);
    else if (errors == max_messages + 1) $display("[%0d] further errors not shown", sys.cycle);
  endfunction

  function void clear();
    cmds.delete();
    cpl_expected.delete();
    cpl_next = 0;
    cfgs.delete();
    cfg_resp_expected.delete();
    cfg_resp_next = 0;
    waiting.delete();
    unchecked.delete();
    cpl_bus.delete();
    cpl_bus_open = 0;
    cmd_bus.delete();
    cmd_bus_mid = 0;
    lk.accepted.delete();
    rs.received.delete();
    cmd.started.delete();
    cpl.received.delete();
    axil.writes.delete();
    results_since_reset = 0;
    mark_accept = 0;
    mark_cver_lo = 0;
    mark_cver_hi = 0;
    model.reset();
  endfunction

  function void clear_latency();
    latency_valid = 0;
    latency_min   = 0;
    latency_max   = 0;
  endfunction

  task run();
    bit in_reset = 0;
    forever begin
      @(posedge sys.clk);
      if (!sys.rst_n) begin
        if (!in_reset) clear();
        in_reset = 1;
        continue;
      end
      in_reset = 0;
      step();
    end
  endtask

  // ==========================================================================
  // Per-cycle work, in causal order
  // ==========================================================================

  function void step();
    watch_commands();
    watch_completions();
    take_commands();
    take_events();
    while (lk.accepted.size() > 0) begin
      waiting.push_back(lk.accepted.pop_front());
      model.lookup_accepted();
    end
    take_results();
    check_results();
    model.lookups_idle = lookups_settled();
  endfunction

  // A command reaches the model with its completion, because the block
  // chooses the place of a new rule and reports it there.
  local function void take_commands();
    while (cmd.started.size() > 0) cmds.push_back(cmd.started.pop_front());
  endfunction

  // Both streams are sampled here as well as by the master and the sink, so
  // the cycles that order BINDs against register writes are known in the
  // cycle they happen, whichever process runs first.
  local function void watch_commands();
    cmd_bus_t b;
    if (cmd.vif.tvalid !== 1'b1 || cmd.vif.tready !== 1'b1) return;
    if (!cmd_bus_mid) begin
      b.first_beat = sys.cycle;
      b.beat = cmd.vif.tdata;
      b.last = (cmd.vif.tlast === 1'b1);
      cmd_bus.push_back(b);
    end
    cmd_bus_mid = (cmd.vif.tlast !== 1'b1);
  endfunction

  local function void watch_completions();
    cpl_bus_t b;
    if (!cpl_bus_open && cpl.vif.tvalid === 1'b1) begin
      b.first_valid = sys.cycle;
      b.beat = cpl.vif.tdata;
      b.last = (cpl.vif.tlast === 1'b1);
      b.applied = 1'b0;
      cpl_bus.push_back(b);
      cpl_bus_open = 1;
    end
    if (cpl.vif.tvalid === 1'b1 && cpl.vif.tready === 1'b1 && cpl.vif.tlast === 1'b1)
      cpl_bus_open = 0;
  endfunction

  // A BIND takes effect for register reads and key type writes from the
  // first valid cycle of its completion, which the stream may hold.
  local function bit bind_at_valid();
    cmd_beat_t h;
    if (cpl_bus.size() == 0 || cpl_bus[0].applied || !cpl_bus[0].last) return 0;
    if (cpl_next >= cmds.size()) return 0;
    h = cmds[cpl_next].beats[0];
    return h[CMD_OP_LSB+:8] == OP_BIND;
  endfunction

  function longint write_time(acl_axil_write w);
    return (w.aw_handshake > w.w_handshake) ? w.aw_handshake : w.w_handshake;
  endfunction

  // Completions and register writes go to the model in the order of their
  // cycles, and a completion ahead of a write of the same cycle. A write of
  // this cycle may be seen only in the next one, which keeps that order.
  local function void take_events();
    longint t_cpl;
    bit     have_cpl;
    bit     have_write;
    forever begin
      have_cpl = 0;
      if (bind_at_valid()) begin
        t_cpl = cpl_bus[0].first_valid;
        have_cpl = 1;
      end else if (cpl.received.size() > 0) begin
        t_cpl = cpl.received[0].last_handshake;
        have_cpl = 1;
      end
      have_write = axil.writes.size() > 0;
      if (!have_cpl && !have_write) break;
      if (have_cpl && (!have_write || t_cpl <= write_time(axil.writes[0]))) take_completion();
      else take_write();
    end
    take_responses();
  endfunction

  // BINDs whose first beat came by cycle t and whose completion is not yet
  // valid hold the key type of their profile
  local function void set_holds(longint t);
    cmd_beat_t h;
    foreach (model.ktype_hold[p]) model.ktype_hold[p] = 1'b0;
    foreach (cmd_bus[i]) begin
      h = cmd_bus[i].beat;
      if (cmd_bus[i].first_beat > t) break;
      if (h[CMD_OP_LSB+:8] != OP_BIND || h[CMD_UNBIND] || !cmd_bus[i].last) continue;
      if (h[CMD_PAIR_LSB+:CMD_PAIR_W] >= PAIRS) continue;
      model.ktype_hold[h[CMD_PROF_LSB+:4]] = 1'b1;
    end
  endfunction

  local function void take_write();
    acl_axil_write w = axil.writes.pop_front();
    bit [1:0] resp;
    int unsigned version;
    set_holds(write_time(w));
    version = model.reg_write(w.addr, w.data, w.strb, resp);
    cfgs.push_back(w);
    cfg_resp_expected.push_back(resp);
    if (version != cfgs.size())
      fail($sformatf("model register version %0d, expected %0d", version, cfgs.size()));
  endfunction

  // responses arrive later than the data handshake
  local function void take_responses();
    while (cfg_resp_next < cfgs.size() && (cfgs[cfg_resp_next].done || cfgs[cfg_resp_next].aborted))
    begin
      if (cfgs[cfg_resp_next].done && cfgs[cfg_resp_next].resp != cfg_resp_expected[cfg_resp_next])
        fail($sformatf(
             "write 0x%04h data %08h strb %h: bresp %0d, expected %0d",
             cfgs[cfg_resp_next].addr,
             cfgs[cfg_resp_next].data,
             cfgs[cfg_resp_next].strb,
             cfgs[cfg_resp_next].resp,
             cfg_resp_expected[cfg_resp_next]
             ));
      cfg_resp_next++;
    end
  endfunction

  // A BIND completion given to the model at its first valid cycle is only
  // compared with the packet taken later.
  local function void take_completion();
    acl_cpl_item item;
    if (bind_at_valid()) begin
      item = new();
      item.first_valid = cpl_bus[0].first_valid;
      item.beats.push_back(cpl_bus[0].beat);
      cpl_bus[0].applied = 1'b1;
      apply_completion(item);
      return;
    end
    item = cpl.received.pop_front();
    if (cpl_bus.size() == 0) begin
      fail($sformatf("completion taken but never seen valid: %s", cpl_str(item.beats[0])));
      apply_completion(item);
      return;
    end
    if (cpl_bus[0].first_valid != item.first_valid)
      fail($sformatf(
           "completion first valid at %0d on the bus, %0d at the sink",
           cpl_bus[0].first_valid,
           item.first_valid
           ));
    if (cpl_bus[0].applied) begin
      if (item.beats.size() != 1 || item.beats[0] != cpl_bus[0].beat)
        fail($sformatf(
             "completion changed while valid: first %s, taken %s (%0d beats)",
             cpl_str(
                 cpl_bus[0].beat
             ),
             cpl_str(
                 item.beats[0]
             ),
             item.beats.size()
             ));
      cmds[cpl_next-1].cpl_last_handshake = item.last_handshake;
    end else apply_completion(item);
    void'(cpl_bus.pop_front());
  endfunction

  local function void apply_completion(acl_cpl_item item);
    cmd_beats_t expected;
    string      reason;
    string      text;
    if (cpl_next >= cmds.size()) begin
      fail($sformatf("completion with no command outstanding: %s", cpl_str(item.beats[0])));
      return;
    end
    if (!model.command_cpl(cmds[cpl_next].beats, item.beats, expected, reason)) begin
      text = $sformatf(
          "completion %0d (%0d beats) differs from the model (%0d beats): %s\n",
          cpl_next,
          item.beats.size(),
          expected.size(),
          reason
      );
      text = {text, $sformatf("  command: %s\n", cmd_str(cmds[cpl_next].beats[0]))};
      text = {text, $sformatf("  seen:     %s\n", cpl_str(item.beats[0]))};
      if (expected.size() > 0) text = {text, $sformatf("  expected: %s", cpl_str(expected[0]))};
      for (int i = 1; i < item.beats.size() || i < expected.size(); i++) begin
        if (i < item.beats.size())
          text = {text, $sformatf("\n  seen beat %0d:     %064h", i, item.beats[i])};
        if (i < expected.size())
          text = {text, $sformatf("\n  expected beat %0d: %064h", i, expected[i])};
      end
      fail(text);
    end
    cpl_expected.push_back(expected);
    cmds[cpl_next].version = int'(model.cver_now);
    if (model.cver_now != cpl_next + 1)
      fail($sformatf("model command version %0d, expected %0d", model.cver_now, cpl_next + 1));
    cmds[cpl_next].cpl_first_valid = item.first_valid;
    if (item.last_handshake > 0) cmds[cpl_next].cpl_last_handshake = item.last_handshake;
    cmds[cpl_next].cpl_seen  = 1;
    cmds[cpl_next].cpl_beats = item.beats;
    completions_checked++;
    cpl_next++;
    if (cmd_bus.size() > 0) void'(cmd_bus.pop_front());
  endfunction

  // ==========================================================================
  // Version windows of one lookup
  // ==========================================================================

  // An injection is done when GO reads 0, which can be after the write
  // response, so its new side starts where the test saw GO clear.
  function longint new_from(acl_axil_write w);
    if (w.addr[15:2] == REG_INJ_CTRL[15:2] && w.data[INJ_GO] && w.strb[3]) return w.effect_by;
    return w.b_first;
  endfunction

  // Commands are only appended, and a command's first beat and completion
  // never change once recorded, so both command bounds only grow with the
  // accept cycle and with time. A search for a lookup accepted no earlier
  // than the last one searched resumes at that lookup's bounds.
  function void windows(longint accept, output int cver_lo, output int cver_hi, output int gver_lo,
                        output int gver_hi);
    cver_lo = 0;
    cver_hi = 0;
    if (accept >= mark_accept) begin
      cver_lo = mark_cver_lo;
      cver_hi = mark_cver_hi;
    end
    while (cver_lo < cmds.size() && cmds[cver_lo].cpl_seen && cmds[cver_lo].cpl_first_valid < accept)
    cver_lo++;
    while (cver_hi < cmds.size() && cmds[cver_hi].first_beat < accept + longint'(CMD_OLD_WINDOW))
    cver_hi++;
    if (accept >= mark_accept) begin
      mark_accept  = accept;
      mark_cver_lo = cver_lo;
      mark_cver_hi = cver_hi;
    end

    gver_lo = 0;
    while (gver_lo < cfgs.size() && new_from(
        cfgs[gver_lo]
    ) >= 0 && new_from(
        cfgs[gver_lo]
    ) < accept)
    gver_lo++;
    gver_hi = 0;
    while (gver_hi < cfgs.size() && cfgs[gver_hi].w_handshake < accept + longint'(CFG_OLD_WINDOW))
    gver_hi++;
  endfunction

  local function void take_results();
    acl_rs_item item;
    acl_lk_item look;
    int latency;
    while (rs.received.size() > 0) begin
      item = rs.received.pop_front();
      results_since_reset++;
      if (waiting.size() == 0) begin
        fail($sformatf("result with no lookup outstanding: %s", rs_str(item.beat)));
        continue;
      end
      look = waiting.pop_front();
      look.result = item.beat;
      look.result_cycle = item.first_valid;
      look.done = 1;

      latency = int'(item.first_valid - look.accept);
      if (!latency_valid) begin
        latency_min   = latency;
        latency_max   = latency;
        latency_valid = 1;
      end
      if (latency < latency_min) latency_min = latency;
      if (latency > latency_max) latency_max = latency;

      check_fields(look, item.beat);
      unchecked.push_back(look);
    end
  endfunction

  // Checks results in order once every command that their window can
  // include has completed, and counts their hits.
  local function void check_results();
    acl_lk_item look;
    int cver_lo, cver_hi, gver_lo, gver_hi;
    string reason;
    while (unchecked.size() > 0) begin
      look = unchecked[0];
      windows(look.accept, cver_lo, cver_hi, gver_lo, gver_hi);
      if (cver_hi > cpl_next) break;
      void'(unchecked.pop_front());
      if (cver_lo > cver_hi || gver_lo > gver_hi)
        fail($sformatf(
             "lookup %0d: empty version window c[%0d,%0d] g[%0d,%0d]",
             look.seq,
             cver_lo,
             cver_hi,
             gver_lo,
             gver_hi
             ));
      else if (err_model != null && err_model.judge(
              look, look.result, cver_lo, cver_hi, gver_lo, gver_hi, reason
          ) != ER_MODEL) begin
        if (reason != "") fail(reason);
      end else if (!model.check(
              look.beat, look.user, look.result, cver_lo, cver_hi, gver_lo, gver_hi, reason
          ))
        fail($sformatf(
             "lookup %0d accepted at %0d, result at %0d, c[%0d,%0d] g[%0d,%0d]: %s",
             look.seq,
             look.accept,
             look.result_cycle,
             cver_lo,
             cver_hi,
             gver_lo,
             gver_hi,
             reason
             ));
      else
        model.count_result(look.user, look.result, cver_lo, cver_hi, look.accept,
                           look.result_cycle);
      results_checked++;

      if (++retire_count == 64) begin
        retire_count = 0;
        if (unchecked.size() > 0) windows(unchecked[0].accept, cver_lo, cver_hi, gver_lo, gver_hi);
        else if (waiting.size() > 0) windows(waiting[0].accept, cver_lo, cver_hi, gver_lo, gver_hi);
        else windows(sys.cycle, cver_lo, cver_hi, gver_lo, gver_hi);
        model.retire(cver_lo, gver_lo);
      end
    end
  endfunction

  // format rules that hold for every result
  local function void check_fields(acl_lk_item look, rs_beat_t r);
    int kinds = int'(r[RS_HIT]) + int'(r[RS_MISS]) + int'(r[RS_FAILSAFE]);
    if (kinds != 1)
      fail($sformatf("lookup %0d: %0d of HIT/MISS/FAIL set: %s", look.seq, kinds, rs_str(r)));
    if (r[RS_ERROR] != r[RS_FAILSAFE])
      fail($sformatf("lookup %0d: ERR differs from FAIL: %s", look.seq, rs_str(r)));
    if (r[RS_PROF_LSB+:4] != look.user[LK_USER_PROF_LSB+:4] ||
        r[RS_LEN_LSB+:14] != look.user[LK_USER_LEN_LSB+:14])
      fail($sformatf("lookup %0d: profile or length not echoed: %s", look.seq, rs_str(r)));
    if (r[RS_DATA_W-1:RS_USED_W] != '0)
      fail($sformatf("lookup %0d: reserved result bits set: %s", look.seq, rs_str(r)));
  endfunction

  // ==========================================================================
  // Queries for tests
  // ==========================================================================

  function bit commands_settled();
    return cmd.idle() && cmd.started.size() == 0 && cpl_next == cmds.size() && !cpl.busy() &&
        cpl.received.size() == 0 && cpl_bus.size() == 0;
  endfunction

  function bit lookups_settled();
    return lk.outstanding() == 0 && lk.accepted.size() == 0 && waiting.size() == 0 &&
        rs.received.size() == 0 && unchecked.size() == 0;
  endfunction

  // every lookup accepted up to cycle t has been checked and counted
  function bit checked_through(longint t);
    if (lk.accepted.size() > 0 && lk.accepted[0].accept <= t) return 0;
    if (waiting.size() > 0 && waiting[0].accept <= t) return 0;
    return unchecked.size() == 0 || unchecked[0].accept > t;
  endfunction

  function int commands_outstanding();
    return cmds.size() - cpl_next;
  endfunction

endclass
