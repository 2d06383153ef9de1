// ============================================================================
// acl_directed.svh: directed tests and measurements of the top level
// ============================================================================

typedef struct {
  int         rid;
  int         prof;
  bit         wide;
  int         prio;
  bit [63:0]  act;
  bit [383:0] value;
  bit [383:0] mask;
} rule_t;

typedef enum int {
  F_SIP4,
  F_DIP4,
  F_SIP6,
  F_DIP6,
  F_PROTO,
  F_SPORT,
  F_DPORT,
  F_DSCP,
  F_TCPF,
  F_VID,
  F_PCP,
  F_INPORT,
  F_DMAC,
  F_SMAC,
  F_ETYPE
} field_e;

// option bit of a profile that enables the field, or -1
typedef struct {
  field_e field;
  int     lsb;
  int     width;
  int     option;
} key_field_t;

localparam int WANT_ANY = -3;
localparam int WANT_MISS = -1;
localparam int WANT_FAIL = -2;

localparam int OPT_VLAN = 0;
localparam int OPT_DSCP = 1;
localparam int OPT_TCPF = 2;
localparam int OPT_INPORT = 3;

localparam int HV_ALL = (1 << HV_VLAN) | (1 << HV_IPV4) | (1 << HV_IPV6) | (1 << HV_L4) | (1 << HV_TCP);

class acl_directed;
  acl_env     env;

  // lookups with hand-written expectations, checked by settle()
  acl_lk_item lk_mine       [$];
  string      lk_note       [$];
  int         lk_want       [$];
  int         refused_count;
  longint     init_cycles;

  function new(acl_env env);
    this.env = env;
  endfunction

  task start_cmd(cmd_beats_t beats, output acl_cmd_item item);
    item = env.cmd_start(beats);
  endtask

  // ============================================================================
  // Register access
  // ============================================================================

  task reg_wr(bit [15:0] addr, bit [31:0] data, bit [1:0] expect_resp = RESP_OKAY,
              bit [3:0] strb = 4'hF);
    bit [1:0] resp;
    env.reg_write(addr, data, strb, resp);
    env.expect_eq($sformatf("bresp of write 0x%04h", addr), longint'(resp), longint'(expect_resp));
  endtask

  task reg_rd(bit [15:0] addr, output bit [31:0] data);
    bit [1:0] resp;
    env.reg_read(addr, data, resp);
    env.expect_eq($sformatf("rresp of read 0x%04h", addr), longint'(resp), longint'(RESP_OKAY));
  endtask

  task reg_expect(bit [15:0] addr, bit [31:0] expected, bit [31:0] care = '1);
    bit [31:0] data;
    reg_rd(addr, data);
    env.expect_eq($sformatf("register 0x%04h", addr), longint'({data & care}), longint'({
                  expected & care}));
  endtask

  task set_action(int prof, bit [15:0] lo_offset, bit [63:0] act);
    reg_wr(reg_prof(prof, lo_offset), act[31:0]);
    reg_wr(reg_prof(prof, lo_offset + 16'h4), act[63:32]);
  endtask

  // options: VLAN, DSCP, TCPF, INPORT in bits 0 to 3
  task set_profile(int prof, bit [1:0] ktype, bit [3:0] options, bit [63:0] miss, bit [63:0] fail);
    reg_wr(reg_prof(prof, REG_PROF_CTRL), {24'h0, options, 2'b00, ktype});
    set_action(prof, REG_PROF_MISS_LO, miss);
    set_action(prof, REG_PROF_FAIL_LO, fail);
  endtask

  // ============================================================================
  // Commands
  // ============================================================================

  task cmd_raw(cmd_beats_t beats, bit [7:0] expect_status, output acl_cmd_item item);
    start_cmd(beats, item);
    env.cmd_done(item);
    if (item.cpl_seen)
      env.expect_eq($sformatf("status of %s", cmd_str(beats[0])),
                    longint'(item.cpl_beats[0][CPL_STATUS_LSB+:8]), longint'(expect_status));
  endtask

  task cmd_do(cmd_t c, bit [7:0] expect_status = ST_OK);
    acl_cmd_item item;
    cmd_raw(cmd_pack(c), expect_status, item);
  endtask

  function cmd_t cmd_rule(bit [7:0] op, int rid, int prof, bit wide, int prio, bit [63:0] act,
                          bit [383:0] value, bit [383:0] mask);
    cmd_t c = cmd_zero();
    c.op    = op;
    c.tag   = 16'($urandom());
    c.rid   = 12'(rid);
    c.prof  = 4'(prof);
    c.wide  = wide;
    c.prio  = 16'(prio);
    c.act   = act;
    c.value = value & mask;
    c.mask  = mask;
    return c;
  endfunction

  task insert(int rid, int prof, bit wide, int prio, bit [63:0] act, bit [383:0] value,
              bit [383:0] mask, bit [7:0] expect_status = ST_OK);
    cmd_do(cmd_rule(OP_INSERT, rid, prof, wide, prio, act, value, mask), expect_status);
  endtask

  task modify(int rid, int prof, bit wide, int prio, bit [63:0] act, bit [383:0] value,
              bit [383:0] mask, bit [7:0] expect_status = ST_OK);
    cmd_do(cmd_rule(OP_MODIFY, rid, prof, wide, prio, act, value, mask), expect_status);
  endtask

  task modify_action(int rid, int prof, bit [63:0] act, bit [7:0] expect_status = ST_OK);
    cmd_t c = cmd_rule(OP_MODIFY, rid, prof, 1'b0, 0, act, '0, '0);
    c.actonly = 1'b1;
    cmd_do(c, expect_status);
  endtask

  task delete_rule(int rid, bit [7:0] expect_status = ST_OK);
    cmd_do(cmd_rule(OP_DELETE, rid, 0, 1'b0, 0, '0, '0, '0), expect_status);
  endtask

  task bind_pair(int pair, int prof, bit [7:0] expect_status = ST_OK);
    cmd_t c = cmd_rule(OP_BIND, 0, prof, 1'b0, 0, '0, '0, '0);
    c.pair = 4'(pair);
    cmd_do(c, expect_status);
  endtask

  task unbind_pair(int pair, bit [7:0] expect_status = ST_OK);
    cmd_t c = cmd_rule(OP_BIND, 0, 0, 1'b0, 0, '0, '0, '0);
    c.pair   = 4'(pair);
    c.unbind = 1'b1;
    cmd_do(c, expect_status);
  endtask

  task fence();
    cmd_do(cmd_rule(OP_FENCE, 0, 0, 1'b0, 0, '0, '0, '0), ST_OK);
  endtask

  // reads a rule back and compares it with what was written
  task read_expect(int rid, int prof, bit wide, int prio, bit [63:0] act, bit [383:0] value,
                   bit [383:0] mask);
    acl_cmd_item item;
    cmd_beats_t  expected_keys;
    cmd_raw(cmd_pack(cmd_rule(OP_READ, rid, 0, 1'b0, 0, '0, '0, '0)), ST_OK, item);
    if (!item.cpl_seen) return;
    expected_keys =
        key_beats(wide, value & mask & stored_key_bits(wide), mask & stored_key_bits(wide));
    env.expect_eq($sformatf("read rule %0d beats", rid), longint'(item.cpl_beats.size()),
                  longint'(expected_keys.size()) + 1);
    env.expect_eq($sformatf("read rule %0d priority", rid),
                  longint'(item.cpl_beats[0][CPL_PRIO_LSB+:16]), longint'(prio));
    env.expect_eq($sformatf("read rule %0d profile", rid),
                  longint'(item.cpl_beats[0][CPL_PROF_LSB+:4]), longint'(prof));
    env.expect_eq($sformatf("read rule %0d width", rid), longint'(item.cpl_beats[0][CPL_WIDE]),
                  longint'(wide));
    env.expect_eq($sformatf("read rule %0d action", rid),
                  longint'(item.cpl_beats[0][CPL_ACT_LSB+:64]), longint'(act));
    foreach (expected_keys[i])
      if (i + 1 < item.cpl_beats.size())
        env.expect_true($sformatf("read rule %0d key beat %0d", rid, i),
                        item.cpl_beats[i+1] == expected_keys[i]);
  endtask

  // key bits a row stores: all of them except in the proof build
  function bit [383:0] stored_key_bits(bit wide);
    bit [383:0] bits = '0;
    bits[KEY_BITS-1:0] = '1;
    if (wide) bits[192+:KEY_BITS] = '1;
    return bits;
  endfunction

  // ============================================================================
  // Keys and headers
  // ============================================================================

  // sets one field of a rule: value bits and a full mask
  function void put(inout bit [383:0] value, inout bit [383:0] mask, input int lsb, input int width,
                    input bit [127:0] field);
    for (int i = 0; i < width; i++) begin
      value[lsb+i] = field[i];
      mask[lsb+i]  = 1'b1;
    end
  endfunction


  function bit [63:0] act_of(int rid);
    return {32'hA000_0000 | 32'(rid), 8'h00, 8'(rid), 8'(rid >> 8), 8'h01};
  endfunction

  // ============================================================================
  // Lookups with their own expectations
  // ============================================================================



  function acl_lk_item look(hdr_t h, int prof, int want = WANT_ANY, string note = "", int len = 0);
    acl_lk_item item;
    if (len == 0) len = 64 + $urandom_range(1400, 0);
    item = env.lk.send(hdr_pack(h), lk_user(prof, len));
    if (want != WANT_ANY) begin
      lk_mine.push_back(item);
      lk_want.push_back(want);
      lk_note.push_back(note);
    end
    return item;
  endfunction

  // waits for every lookup and checks the hand-written expectations
  task settle();
    env.drain();
    foreach (lk_mine[i]) begin
      env.checks++;
      if (!lk_mine[i].done)
        env.fail($sformatf("%s: lookup %0d has no result", lk_note[i], lk_mine[i].seq));
      else if (lk_want[i] == WANT_MISS && !lk_mine[i].result[RS_MISS])
        env.fail($sformatf("%s: expected a miss, got %s", lk_note[i], rs_str(lk_mine[i].result)));
      else if (lk_want[i] == WANT_FAIL && !(lk_mine[i].result[RS_FAILSAFE] && lk_mine[i].result[RS_ERROR]))
        env.fail($sformatf("%s: expected fail-safe, got %s", lk_note[i], rs_str(lk_mine[i].result)
                 ));
      else if (lk_want[i] >= 0 && !(lk_mine[i].result[RS_HIT] &&
                                    int'(lk_mine[i].result[RS_RID_LSB+:RS_RID_W]) == lk_want[i]))
        env.fail($sformatf(
                 "%s: expected rule %0d, got %s", lk_note[i], lk_want[i], rs_str(lk_mine[i].result)
                 ));
    end
    lk_mine.delete();
    lk_want.delete();
    lk_note.delete();
  endtask

  // ============================================================================
  // Bring-up
  // ============================================================================

  task start_block();
    env.apply_reset();
    env.wait_init();
  endtask

  function void measure(string name, real value, string unit, real limit, bit pass);
    $display("MEASURE %s %0.2f %s limit %0.2f %s", name, value, unit, limit,
             pass ? "PASS" : "FAIL");
    env.checks++;
    if (!pass) env.fail($sformatf("measurement %s out of its limit", name));
  endfunction

  function void measure_count(string name, longint value, string unit, longint limit, bit pass);
    $display("MEASURE %s %0d %s limit %0d %s", name, value, unit, limit, pass ? "PASS" : "FAIL");
    env.checks++;
    if (!pass) env.fail($sformatf("measurement %s out of its limit", name));
  endfunction

  // ============================================================================
  // reset_only
  // ============================================================================

  task test_reset_only();
    bit [31:0] data;
    bit [1:0] resp;
    bit ok;
    acl_axil_write w;
    acl_cmd_item fence_item;
    acl_lk_item early;
    longint lk_open = -1;
    longint cmd_open = -1;
    longint status_zero_ar[$];
    bit [31:0] config_value;

    for (int round = 0; round < 2; round++) begin
      env.axil.max_delay = 0;
      env.apply_reset(round == 0 ? 20 : 7);

      // Every input is offered by the first cycle out of reset. The register
      // port must take its read and write in the first or second cycle, while
      // the lookup and the command wait for the end of init.
      early = look(hdr_random(), 0);
      start_cmd(cmd_pack(cmd_rule(OP_FENCE, 0, 0, 1'b0, 0, '0, '0, '0)), fence_item);
      fork
        begin
          bit [31:0] id;
          bit [ 1:0] id_resp;
          env.axil.read(REG_ID, id, id_resp, ok);
          env.expect_true("first read answered", ok);
          env.expect_eq("ID read in the first cycle", longint'(id), longint'(ID_VALUE));
          $display("reset_only: read address taken %0d cycles after the logic left reset",
                   env.axil.last_ar_handshake - env.logic_out_of_reset);
          env.expect_true("read address taken at once after reset",
                          env.axil.last_ar_handshake > env.logic_out_of_reset &&
                          env.axil.last_ar_handshake <= env.logic_out_of_reset + 2);
        end
        begin
          env.axil.write(reg_range(3), 32'h0400_0100, 4'hF, w);
          env.expect_true("first write answered", w.done);
          env.expect_eq("first write response", longint'(w.resp), longint'(RESP_OKAY));
          env.expect_true("write address and data taken at once after reset",
                          w.aw_handshake > env.logic_out_of_reset &&
                          w.aw_handshake <= env.logic_out_of_reset + 2 &&
                          w.w_handshake > env.logic_out_of_reset &&
                          w.w_handshake <= env.logic_out_of_reset + 2);
        end
      join

      // ready levels through init, with STATUS polled alongside
      lk_open  = -1;
      cmd_open = -1;
      status_zero_ar.delete();
      fork
        begin
          longint start = env.sys.cycle;
          while ((lk_open < 0 || cmd_open < 0) && env.sys.cycle - start < longint'(INIT_LIMIT) + 2000) begin
            @(posedge env.sys.clk);
            if (lk_open < 0 && env.lk_vif.tready === 1'b1) lk_open = env.sys.cycle;
            if (cmd_open < 0 && env.cmd_vif.tready === 1'b1) cmd_open = env.sys.cycle;
          end
        end
        begin
          bit [31:0] status;
          bit [1:0] status_resp;
          bit status_ok;
          do begin
            env.axil.read(REG_STATUS, status, status_resp, status_ok);
            if (status_ok && !status[STATUS_INIT_DONE])
              status_zero_ar.push_back(env.axil.last_ar_handshake);
          end while (status_ok && !status[STATUS_INIT_DONE]);
        end
      join
      env.axil.max_delay = 2;

      env.expect_true("s_lk_tready rose after reset", lk_open >= 0);
      env.expect_true("s_cmd_tready rose after reset", cmd_open >= 0);
      init_cycles = ((lk_open > cmd_open) ? lk_open : cmd_open) - env.logic_out_of_reset;
      measure(round == 0 ? "init_cycles" : "init_cycles_second_reset", real'(init_cycles), "cycles",
              real'(INIT_LIMIT), init_cycles <= longint'(INIT_LIMIT));
      foreach (status_zero_ar[i])
      env.expect_true($sformatf(
                      "STATUS.INIT_DONE read 0 at cycle %0d after an input opened at %0d",
                      status_zero_ar[i],
                      lk_open
                      ), status_zero_ar[i] <= lk_open && status_zero_ar[i] <= cmd_open);
      env.expect_true("STATUS.INIT_DONE read 0 at least once during init",
                      status_zero_ar.size() > 0);

      // the held lookup and command go at the first ready edge
      env.cmd_done(fence_item);
      settle();
      env.expect_true("early lookup answered", early.done);
      env.expect_eq("early lookup accepted at the first ready edge", early.accept, lk_open);
      env.expect_eq("early command accepted at the first ready edge", fence_item.first_beat,
                    cmd_open);
      env.expect_true("early lookup is a miss with action 0",
                      early.result[RS_MISS] && early.result[RS_ACT_LSB+:64] == 0);

      // reset values
      reg_expect(REG_ID, ID_VALUE);
      reg_expect(REG_VERSION, VERSION_VALUE);
      config_value = 32'(ROWS) << CF_ROWS_LSB | 32'($clog2(SLOTS)) << CF_SLOTS_LOG_LSB |
          32'(STRIDE) << CF_STRIDE_LSB | 32'(KEY_BITS) << CF_KEY_BITS_LSB;
      reg_expect(REG_CONFIG, config_value);
      reg_expect(REG_STATUS, 32'h1, 32'h1);
      reg_expect(REG_IRQ_RAW, 0);
      reg_expect(REG_IRQ_ENABLE, 0);
      reg_expect(REG_IRQ_PENDING, 0);
      for (int i = 0; i < RANGES; i++)
      reg_expect(reg_range(i), i == 3 ? 32'h0400_0100 : RANGE_RESET);
      for (int p = 0; p < PAIRS; p++) reg_expect(reg_bind(p), 0);
      for (int p = 0; p < PROFILES; p++) begin
        reg_expect(reg_prof(p, REG_PROF_CTRL), 0);
        reg_expect(reg_prof(p, REG_PROF_MISS_LO), 0);
        reg_expect(reg_prof(p, REG_PROF_MISS_HI), 0);
        reg_expect(reg_prof(p, REG_PROF_FAIL_LO), 0);
        reg_expect(reg_prof(p, REG_PROF_FAIL_HI), 0);
      end
      for (int t = 0; t < 8; t++) begin
        reg_expect(reg_err_sec(t), 0);
        reg_expect(reg_err_ded(t), 0);
      end
      reg_expect(REG_LOG_STATUS, 0);
      reg_expect(REG_LOG_HEAD0, 0);
      reg_expect(REG_LOG_HEAD1, 0);
      reg_expect(REG_INJ_CTRL, 0);
      reg_expect(REG_INJ_ADDR, 0);
      reg_expect(REG_INJ_BITS, 0);
      reg_expect(REG_STAT_REFUSED, 0);
      reg_expect(REG_STAT_MOVES, 0);
      env.expect_eq("irq after reset", longint'(env.sys.irq), 0);

      // leave changes behind for the next reset to clear
      set_profile(5, KTYPE_L2, 4'hF, 64'h1234_5678_9ABC_DEF0, 64'h0FED_CBA9_8765_4321);
      reg_wr(REG_IRQ_ENABLE, 32'h3F);
      bind_pair(0, 5);
      reg_expect(reg_bind(0), 32'h5 | 32'h1 << BD_BOUND);
    end
  endtask

  // ============================================================================
  // Rule sets
  // ============================================================================


  function rule_t rule(int rid, int prof, bit wide, int prio, bit [383:0] value, bit [383:0] mask);
    rule_t r;
    r.rid   = rid;
    r.prof  = prof;
    r.wide  = wide;
    r.prio  = prio;
    r.act   = act_of(rid);
    r.value = value & mask;
    r.mask  = mask;
    return r;
  endfunction

  task insert_rule(rule_t r, bit [7:0] expect_status = ST_OK);
    insert(r.rid, r.prof, r.wide, r.prio, r.act, r.value, r.mask, expect_status);
  endtask

  // Inserts rules with distinct priorities median first, so every insert
  // finds an open gap and no rule has to move.
  task insert_balanced(rule_t rules[$]);
    rule_t sorted[$];
    int order[$];
    int lo[$];
    int hi[$];
    sorted = rules;
    sorted.sort(r) with (-r.prio);
    lo.push_back(0);
    hi.push_back(sorted.size() - 1);
    while (lo.size() > 0) begin
      int a = lo.pop_front();
      int b = hi.pop_front();
      int m;
      if (a > b) continue;
      m = (a + b + 1) / 2;
      order.push_back(m);
      lo.push_back(a);
      hi.push_back(m - 1);
      lo.push_back(m + 1);
      hi.push_back(b);
    end
    foreach (order[i]) insert_rule(sorted[order[i]]);
  endtask

  // ============================================================================
  // Header fields by key type
  // ============================================================================




  function void hdr_set(inout hdr_t h, input field_e f, input bit [127:0] v);
    case (f)
      F_SIP4:   h.sip[31:0] = v[31:0];
      F_DIP4:   h.dip[31:0] = v[31:0];
      F_SIP6:   h.sip = v;
      F_DIP6:   h.dip = v;
      F_PROTO:  h.proto = v[7:0];
      F_SPORT:  h.sport = v[15:0];
      F_DPORT:  h.dport = v[15:0];
      F_DSCP:   h.dscp = v[5:0];
      F_TCPF:   h.tcpf = v[7:0];
      F_VID:    h.vlan[11:0] = v[11:0];
      F_PCP:    h.vlan[15:13] = v[2:0];
      F_INPORT: h.inport = v[7:0];
      F_DMAC:   h.dmac = v[47:0];
      F_SMAC:   h.smac = v[47:0];
      default:  h.etype = v[15:0];
    endcase
  endfunction

  function key_field_t kf(field_e f, int lsb, int width, int option = -1);
    key_field_t k;
    k.field  = f;
    k.lsb    = lsb;
    k.width  = width;
    k.option = option;
    return k;
  endfunction

  task key_fields(bit [1:0] ktype, output key_field_t q[$], output int range_lsb,
                  output int used_bits);
    q.delete();
    case (ktype)
      KTYPE_IPV4: begin
        q.push_back(kf(F_SIP4, K4_SIP_LSB, 32));
        q.push_back(kf(F_DIP4, K4_DIP_LSB, 32));
        q.push_back(kf(F_PROTO, K4_PROTO_LSB, 8));
        q.push_back(kf(F_SPORT, K4_SPORT_LSB, 16));
        q.push_back(kf(F_DPORT, K4_DPORT_LSB, 16));
        q.push_back(kf(F_DSCP, K4_DSCP_LSB, 6, OPT_DSCP));
        q.push_back(kf(F_TCPF, K4_TCPF_LSB, 8, OPT_TCPF));
        q.push_back(kf(F_VID, K4_VID_LSB, 12, OPT_VLAN));
        q.push_back(kf(F_PCP, K4_PCP_LSB, 3, OPT_VLAN));
        q.push_back(kf(F_INPORT, K4_INPORT_LSB, 8, OPT_INPORT));
        range_lsb = K4_RANGE_LSB;
        used_bits = 141;
      end
      KTYPE_L2: begin
        q.push_back(kf(F_DMAC, KL2_DMAC_LSB, 48));
        q.push_back(kf(F_SMAC, KL2_SMAC_LSB, 48));
        q.push_back(kf(F_ETYPE, KL2_ETYPE_LSB, 16));
        q.push_back(kf(F_VID, KL2_VID_LSB, 12, OPT_VLAN));
        q.push_back(kf(F_PCP, KL2_PCP_LSB, 3, OPT_VLAN));
        q.push_back(kf(F_INPORT, KL2_INPORT_LSB, 8, OPT_INPORT));
        q.push_back(kf(F_DSCP, KL2_DSCP_LSB, 6, OPT_DSCP));
        q.push_back(kf(F_TCPF, KL2_TCPF_LSB, 8, OPT_TCPF));
        range_lsb = KL2_RANGE_LSB;
        used_bits = 149;
      end
      default: begin
        q.push_back(kf(F_SIP6, K6_SIP_LSB, 128));
        q.push_back(kf(F_DIP6, K6_DIP_LSB, 128));
        q.push_back(kf(F_PROTO, K6_NH_LSB, 8));
        q.push_back(kf(F_SPORT, K6_SPORT_LSB, 16));
        q.push_back(kf(F_DPORT, K6_DPORT_LSB, 16));
        q.push_back(kf(F_DSCP, K6_DSCP_LSB, 6, OPT_DSCP));
        q.push_back(kf(F_TCPF, K6_TCPF_LSB, 8, OPT_TCPF));
        q.push_back(kf(F_VID, K6_VID_LSB, 12, OPT_VLAN));
        q.push_back(kf(F_PCP, K6_PCP_LSB, 3, OPT_VLAN));
        q.push_back(kf(F_INPORT, K6_INPORT_LSB, 8, OPT_INPORT));
        range_lsb = K6_RANGE_LSB;
        used_bits = 333;
      end
    endcase
  endtask

  // ============================================================================
  // key_types: every key type and optional field
  // ============================================================================

  // from key_types.txt: field values by key type, checkers and port probes
  bit           [127:0] kt_value[string];
  int                   kt_range         [$];
  bit           [ 31:0] kt_bounds        [$];
  acl_case_line         kt_probes        [$];

  function string ktype_word(bit [1:0] ktype);
    case (ktype)
      KTYPE_IPV4: return "ipv4";
      KTYPE_IPV6: return "ipv6";
      default:    return "l2";
    endcase
  endfunction

  function bit [1:0] ktype_of_word(string word);
    if (word == "ipv6") return KTYPE_IPV6;
    if (word == "l2") return KTYPE_L2;
    return KTYPE_IPV4;
  endfunction

  task read_key_types();
    acl_case_line lines[$];
    if (!acl_cases::read("key_types.txt", lines)) env.abort("key_types.txt not read");
    foreach (lines[i]) begin
      acl_case_line l = lines[i];
      string op = l.word(0);
      case (op)
        "value": kt_value[{l.word(1), " F_", l.word(2)}] = l.hex(3);
        "range": begin
          kt_range.push_back(l.dec(1));
          kt_bounds.push_back({16'(l.dec(3)), 16'(l.dec(2))});
        end
        "probe": kt_probes.push_back(l);
        default: env.fail($sformatf("%s: unknown line %s", l.where(), l.word(0)));
      endcase
    end
  endtask

  task key_type_phase(bit [1:0] ktype, int prof_plain, int prof_opt);
    key_field_t fields[$];
    int range_lsb;
    int used_bits;
    bit [127:0] values[$];
    bit wide = (ktype == KTYPE_IPV6);
    rule_t plain_rules[$];
    rule_t opt_rules[$];
    bit [383:0] v;
    bit [383:0] m;
    hdr_t h0;
    hdr_t h;
    int base_plain = 100 + 64 * prof_plain;
    int base_opt = 100 + 64 * prof_opt;
    int n;
    int checks_at;
    bit [127:0] zero_sel;
    bit [127:0] zero_opt;

    key_fields(ktype, fields, range_lsb, used_bits);
    n = fields.size();
    checks_at = n + kt_range.size();
    set_profile(prof_plain, ktype, 4'h0, 64'hDEAD_0000_0000_0000 | 64'(prof_plain),
                64'hFA11_0000_0000_0000 | 64'(prof_plain));
    set_profile(prof_opt, ktype, 4'hF, 64'hDEAD_0000_0000_0000 | 64'(prof_opt),
                64'hFA11_0000_0000_0000 | 64'(prof_opt));
    bind_pair(0, prof_plain);
    bind_pair(1, prof_opt);

    // one rule per field, in both profiles
    foreach (fields[i]) begin
      string name = {ktype_word(ktype), " ", fields[i].field.name()};
      if (!kt_value.exists(name)) env.fail($sformatf("key_types.txt gives no value for %s", name));
      values.push_back(kt_value.exists(name) ? kt_value[name] : 128'h2);
      v = '0;
      m = '0;
      put(v, m, fields[i].lsb, fields[i].width, values[i]);
      plain_rules.push_back(rule(base_plain + i, prof_plain, wide, 100 + i, v, m));
      opt_rules.push_back(rule(base_opt + i, prof_opt, wide, 100 + i, v, m));
    end

    // one rule per range checker hit bit
    foreach (kt_range[k]) begin
      v = '0;
      m = '0;
      put(v, m, range_lsb + kt_range[k], 1, 1);
      plain_rules.push_back(rule(base_plain + n + k, prof_plain, wide, 200 + k, v, m));
      opt_rules.push_back(rule(base_opt + n + k, prof_opt, wide, 200 + k, v, m));
    end

    // unused key bits read as zero: first field plus every unused bit at zero
    zero_sel = values[0] ^ 128'h4;
    v = '0;
    m = '0;
    put(v, m, fields[0].lsb, fields[0].width, zero_sel);
    for (int b = used_bits; b < range_lsb; b++) m[b] = 1'b1;
    if (!wide) for (int b = KEY_NARROW_W; b < KEY_WIDE_W; b++) m[b] = 1'b0;
    plain_rules.push_back(rule(base_plain + checks_at, prof_plain, wide, 240, v, m));
    opt_rules.push_back(rule(base_opt + checks_at, prof_opt, wide, 240, v, m));

    // optional fields read as zero when disabled: second field plus those at zero
    zero_opt = values[1] ^ 128'h4;
    v = '0;
    m = '0;
    put(v, m, fields[1].lsb, fields[1].width, zero_opt);
    foreach (fields[i]) if (fields[i].option >= 0) put(v, m, fields[i].lsb, fields[i].width, 0);
    plain_rules.push_back(rule(base_plain + checks_at + 1, prof_plain, wide, 241, v, m));
    opt_rules.push_back(rule(base_opt + checks_at + 1, prof_opt, wide, 241, v, m));

    foreach (kt_range[k]) reg_wr(reg_range(kt_range[k]), kt_bounds[k]);
    insert_balanced(plain_rules);
    insert_balanced(opt_rules);

    // base header: every field one off its rule, so nothing matches
    h0 = hdr_random();
    h0.sport = 16'hA123;
    h0.dport = 16'hA456;
    foreach (fields[i]) hdr_set(h0, fields[i].field, values[i] ^ 128'h1);
    h0.hvalid = 8'(HV_ALL);
    void'(look(h0, prof_plain, WANT_MISS, "base header, plain profile"));
    void'(look(h0, prof_opt, WANT_MISS, "base header, profile with options"));

    foreach (fields[i]) begin
      h = h0;
      hdr_set(h, fields[i].field, values[i]);
      h.ecn = 2'($urandom());
      void'(look(
          h, prof_opt, base_opt + i, $sformatf("field %s with options", fields[i].field.name())
      ));
      void'(look(
          h,
          prof_plain,
          fields[i].option >= 0 ? WANT_MISS : base_plain + i,
          $sformatf(
              "field %s without options", fields[i].field.name())
      ));

      // VID and PCP need the VLAN flag, TCP flags need the TCP flag
      if (fields[i].field inside {F_VID, F_PCP}) begin
        h.hvalid[HV_VLAN] = 1'b0;
        void'(look(
            h, prof_opt, WANT_MISS, $sformatf("field %s, VLAN flag clear", fields[i].field.name())
        ));
      end
      if (fields[i].field == F_TCPF) begin
        h.hvalid[HV_TCP] = 1'b0;
        void'(look(h, prof_opt, WANT_MISS, "TCP flags, TCP flag clear"));
      end
    end

    // range checker bounds, inclusive, and the L4 flag
    foreach (kt_probes[p]) begin
      acl_case_line l = kt_probes[p];
      bit destination = (l.word(1) == "dport");
      int hit_rule = -1;
      foreach (kt_range[k]) if ((kt_range[k] >= RG_DPORT_FIRST) == destination) hit_rule = n + k;
      if (hit_rule < 0) env.fail($sformatf("%s: no range checker on that port", l.where()));
      h = h0;
      if (destination) h.dport = 16'(l.dec(2));
      else h.sport = 16'(l.dec(2));
      h.hvalid[HV_L4] = (l.dec(3) != 0);
      void'(look(h, prof_plain, (l.dec(4) != 0) ? base_plain + hit_rule : WANT_MISS, l.where()));
      void'(look(
          h, prof_opt, (l.dec(4) != 0) ? base_opt + hit_rule : WANT_MISS, {l.where(), ", options"}
      ));
    end

    h = h0;
    hdr_set(h, fields[0].field, zero_sel);
    h.ecn = 2'b11;
    void'(look(h, prof_plain, base_plain + checks_at, "unused key bits are zero"));
    void'(look(h, prof_opt, base_opt + checks_at, "unused key bits are zero, options"));

    h = h0;
    hdr_set(h, fields[1].field, zero_opt);
    void'(look(h, prof_plain, base_plain + checks_at + 1, "disabled options are zero"));
    void'(look(h, prof_opt, WANT_MISS, "enabled options are not zero"));

    // flags clear: the optional fields drop out with options on
    h.hvalid = 8'h00;
    h.dscp   = 0;
    h.inport = 0;
    void'(look(h, prof_opt, base_opt + checks_at + 1, "options enabled, fields zero, flags clear"));

    settle();

    // leave both pairs empty and unbound
    foreach (plain_rules[i]) delete_rule(plain_rules[i].rid);
    foreach (opt_rules[i]) delete_rule(opt_rules[i].rid);
    unbind_pair(0);
    unbind_pair(1);
    void'(look(h0, prof_plain, WANT_MISS, "after unbind"));
    settle();
  endtask

  task test_key_types();
    start_block();
    read_key_types();
    key_type_phase(KTYPE_IPV4, 1, 2);
    key_type_phase(KTYPE_IPV6, 3, 4);
    key_type_phase(KTYPE_L2, 5, 6);
  endtask

  // ============================================================================
  // Simple rules on addresses
  // ============================================================================

  // IPv4 rule on the source address, and on the destination when use_dip is set
  function rule_t v4_rule(int rid, int prof, int prio, bit [31:0] sip, bit [31:0] dip,
                          bit use_dip = 0);
    bit [383:0] v = '0;
    bit [383:0] m = '0;
    put(v, m, K4_SIP_LSB, 32, 128'(sip));
    if (use_dip) put(v, m, K4_DIP_LSB, 32, 128'(dip));
    return rule(rid, prof, 1'b0, prio, v, m);
  endfunction

  function rule_t v6_rule(int rid, int prof, int prio, bit [127:0] sip, bit [127:0] dip);
    bit [383:0] v = '0;
    bit [383:0] m = '0;
    put(v, m, K6_SIP_LSB, 128, sip);
    put(v, m, K6_DIP_LSB, 128, dip);
    return rule(rid, prof, 1'b1, prio, v, m);
  endfunction

  function rule_t l2_rule(int rid, int prof, int prio, bit [47:0] dmac);
    bit [383:0] v = '0;
    bit [383:0] m = '0;
    put(v, m, KL2_DMAC_LSB, 48, 128'(dmac));
    return rule(rid, prof, 1'b0, prio, v, m);
  endfunction

  function hdr_t v4_hdr(bit [31:0] sip, bit [31:0] dip);
    hdr_t h = hdr_random();
    h.sip[31:0] = sip;
    h.dip[31:0] = dip;
    return h;
  endfunction

  function hdr_t v6_hdr(bit [127:0] sip, bit [127:0] dip);
    hdr_t h = hdr_random();
    h.sip = sip;
    h.dip = dip;
    return h;
  endfunction

  function hdr_t l2_hdr(bit [47:0] dmac);
    hdr_t h = hdr_random();
    h.dmac = dmac;
    return h;
  endfunction

  function bit [127:0] addr6(int n);
    return {32'h2001_0db8, 32'h0, 32'(n * 7919), 32'(n)};
  endfunction

  // ============================================================================
  // pair_mix: narrow and wide pairs, bind, unbind and rebind
  // ============================================================================

  task test_pair_mix();
    rule_t v4[$];
    rule_t v6[$];
    rule_t l2[$];
    bit [31:0] data;

    start_block();
    set_profile(1, KTYPE_IPV4, 4'h0, 64'hD1, 64'hF1);
    set_profile(3, KTYPE_IPV6, 4'h0, 64'hD3, 64'hF3);
    set_profile(5, KTYPE_L2, 4'h0, 64'hD5, 64'hF5);

    // narrow pair 0, wide pair 1
    bind_pair(0, 1);
    bind_pair(1, 3);
    reg_expect(reg_bind(0), 32'h1 | 32'h1 << BD_BOUND);
    reg_expect(reg_bind(1), 32'h3 | 32'h1 << BD_BOUND | 32'h1 << BD_WIDE);
    for (int i = 0; i < 12; i++)
      v4.push_back(v4_rule(300 + i, 1, 50 + 3 * i, 32'h0A00_0000 + i, 0));
    for (int i = 0; i < 12; i++)
      v6.push_back(v6_rule(400 + i, 3, 50 + 3 * i, addr6(i), addr6(i + 100)));
    insert_balanced(v4);
    insert_balanced(v6);
    foreach (v4[i]) void'(look(v4_hdr(32'h0A00_0000 + i, 0), 1, 300 + i, "narrow rule"));
    foreach (v6[i]) void'(look(v6_hdr(addr6(i), addr6(i + 100)), 3, 400 + i, "wide rule"));
    void'(look(v6_hdr(addr6(3), addr6(104)), 3, WANT_MISS, "wide rule, other half differs"));
    void'(look(v4_hdr(32'h0A00_0002, 0), 3, WANT_MISS, "narrow key on the wide profile"));
    void'(look(v4_hdr(32'h0A00_0002, 0), 5, WANT_MISS, "profile with no pair"));
    settle();

    // a pair holding rules keeps its binding
    bind_pair(0, 5, ST_PAIR_NOT_EMPTY);
    unbind_pair(0, ST_PAIR_NOT_EMPTY);
    bind_pair(1, 1, ST_PAIR_NOT_EMPTY);
    reg_expect(reg_bind(0), 32'h1 | 32'h1 << BD_BOUND);
    reg_expect(reg_bind(1), 32'h3 | 32'h1 << BD_BOUND | 32'h1 << BD_WIDE);
    foreach (v4[i])
      void'(look(v4_hdr(32'h0A00_0000 + i, 0), 1, 300 + i, "narrow rule after refusals"));

    // key type of a bound profile is fixed, other fields are not
    reg_wr(reg_prof(3, REG_PROF_CTRL), 32'h0, RESP_SLVERR);
    reg_wr(reg_prof(7, REG_PROF_CTRL), 32'h3, RESP_SLVERR);
    reg_expect(reg_prof(7, REG_PROF_CTRL), 0);
    reg_wr(reg_prof(3, REG_PROF_CTRL), 32'h1 | 32'h1 << PC_OPT_INPORT);
    reg_expect(reg_prof(3, REG_PROF_CTRL), 32'h1 | 32'h1 << PC_OPT_INPORT);
    reg_wr(reg_prof(3, REG_PROF_CTRL), 32'h1);
    settle();

    // empty and unbind pair 0, then rebind it wide to the IPv6 profile
    foreach (v4[i]) delete_rule(v4[i].rid);
    unbind_pair(0);
    reg_expect(reg_bind(0), 0);
    void'(look(v4_hdr(32'h0A00_0002, 0), 1, WANT_MISS, "profile whose pair was unbound"));
    bind_pair(0, 3);
    reg_expect(reg_bind(0), 32'h3 | 32'h1 << BD_BOUND | 32'h1 << BD_WIDE);

    // two wide pairs on one profile: a higher priority copy lands ahead
    insert_rule(v6_rule(420, 3, 500, addr6(2), addr6(102)));
    insert_rule(v6_rule(421, 3, 10, addr6(5), addr6(105)));
    insert_rule(v6_rule(422, 3, 400, addr6(30), addr6(130)));
    foreach (v6[i])
      void'(look(v6_hdr(addr6(i), addr6(i + 100)), 3, i == 2 ? 420 : 400 + i, "two wide pairs"));
    void'(look(v6_hdr(addr6(30), addr6(130)), 3, 422, "rule in the rebound pair"));
    settle();

    // mixed again: pair 0 narrow L2 beside wide pair 1
    delete_rule(420);
    delete_rule(421);
    delete_rule(422);
    unbind_pair(0);
    bind_pair(0, 5);
    reg_expect(reg_bind(0), 32'h5 | 32'h1 << BD_BOUND);
    for (int i = 0; i < 20; i++)
      l2.push_back(l2_rule(500 + i, 5, 20 + i, 48'h0200_0000_0000 + 48'(i)));
    insert_balanced(l2);
    foreach (l2[i]) void'(look(l2_hdr(48'h0200_0000_0000 + 48'(i)), 5, 500 + i, "L2 rule"));
    foreach (v6[i])
      void'(look(v6_hdr(addr6(i), addr6(i + 100)), 3, 400 + i, "wide rule beside L2"));
    settle();

    // unbind a pair while the other keeps serving lookups
    foreach (l2[i]) delete_rule(l2[i].rid);
    unbind_pair(0);
    bind_pair(0, 1);
    insert_rule(v4_rule(310, 1, 7, 32'h0A00_0010, 0));
    void'(look(v4_hdr(32'h0A00_0010, 0), 1, 310, "narrow rule after rebind"));
    void'(look(l2_hdr(48'h0200_0000_0003), 5, WANT_MISS, "L2 profile after unbind"));
    settle();
    reg_rd(reg_bind(1), data);
  endtask

  // ============================================================================
  // rule_order: wildcard, repeats, ties and modifies
  // ============================================================================

  // IPv4 rule from case words: source and destination address, * for any
  function rule_t case_rule(acl_case_line l, int first);
    bit [383:0] v = '0;
    bit [383:0] m = '0;
    rule_t r;
    if (!l.any(first + 3)) put(v, m, K4_SIP_LSB, 32, l.hex(first + 3));
    if (!l.any(first + 4)) put(v, m, K4_DIP_LSB, 32, l.hex(first + 4));
    r = rule(l.dec(first), l.dec(first + 1), 1'b0, l.dec(first + 2), v, m);
    if (l.count() > first + 5) r.act = 64'(l.hex(first + 5));
    return r;
  endfunction

  function hdr_t case_hdr(acl_case_line l, int first);
    hdr_t h = hdr_random();
    if (!l.any(first)) h.sip[31:0] = 32'(l.hex(first));
    if (!l.any(first + 1)) h.dip[31:0] = 32'(l.hex(first + 1));
    return h;
  endfunction

  // runs the commands and lookups of one case file
  task run_case(string name);
    acl_case_line lines[$];
    if (!acl_cases::read(name, lines)) env.abort($sformatf("%s not read", name));
    foreach (lines[i]) begin
      acl_case_line l = lines[i];
      string op = l.word(0);
      rule_t r;
      case (op)
        "profile":
        set_profile(l.dec(1), ktype_of_word(l.word(2)), 4'h0, 64'(l.hex(3)), 64'(l.hex(4)));
        "bind": bind_pair(l.dec(1), l.dec(2));
        "insert": insert_rule(case_rule(l, 1));
        "modify": begin
          r = case_rule(l, 1);
          modify(r.rid, r.prof, r.wide, r.prio, r.act, r.value, r.mask);
        end
        "action": modify_action(l.dec(1), l.dec(2), 64'(l.hex(3)));
        "delete": delete_rule(l.dec(1));
        "read": begin
          r = case_rule(l, 1);
          read_expect(r.rid, r.prof, r.wide, r.prio, r.act, r.value, r.mask);
        end
        "lookup": begin
          int want = (l.word(4) == "miss") ? WANT_MISS : l.dec(4);
          int count = (l.count() > 5) ? l.dec(5) : 1;
          for (int k = 0; k < count; k++) void'(look(case_hdr(l, 2), l.dec(1), want, l.where()));
        end
        "burst": case_burst(l);
        "settle": settle();
        default: env.fail($sformatf("%s: unknown line %s", l.where(), l.word(0)));
      endcase
    end
  endtask

  // lookups offered back to back; most must be accepted on consecutive cycles
  task case_burst(acl_case_line l);
    acl_lk_item burst[$];
    int back_to_back = 0;
    env.set_lk_rate(100);
    for (int k = 0; k < l.dec(5); k++)
      burst.push_back(look(case_hdr(l, 2), l.dec(1), l.dec(4), l.where()));
    settle();
    for (int k = 1; k < burst.size(); k++)
      if (burst[k].accept == burst[k-1].accept + 1 && burst[k].result[RS_HIT] &&
          burst[k-1].result[RS_HIT])
        back_to_back++;
    $display("%s: %0d hits of one rule in the cycle after another", l.where(), back_to_back);
    env.expect_true($sformatf("%s: hits of one rule on consecutive cycles", l.where()),
                    back_to_back >= 3 * burst.size() / 4);
  endtask

  task test_rule_order();
    start_block();
    run_case("rule_order.txt");
  endtask

  // ============================================================================
  // delete_inflight: changes while matching keys are in the pipeline
  // ============================================================================

  // Returns the rule IDs seen in order with repeats folded, and checks that
  // they follow the expected sequence of states.
  task check_sequence(acl_lk_item items[$], int states[$], string what);
    int seen[$];
    int state = 0;
    int value;
    foreach (items[i]) begin
      if (!items[i].done) continue;
      value = items[i].result[RS_HIT] ? int'(items[i].result[RS_RID_LSB+:RS_RID_W]) : WANT_MISS;
      while (state < states.size() && states[state] != value) state++;
      env.checks++;
      if (state == states.size()) begin
        env.fail($sformatf("%s: lookup %0d answered %0d out of order", what, items[i].seq, value));
        return;
      end
      if (seen.size() == 0 || seen[$] != value) seen.push_back(value);
    end
    $display("%s: answers in order %p", what, seen);

    // the change must land inside the stream, or nothing was in flight
    env.expect_true($sformatf("%s: stream starts before the change and ends after it", what),
                    seen.size() > 0 && seen[0] == states[0] && seen[$] == states[$]);
  endtask

  task stream_during(hdr_t h, int prof, int count, output acl_lk_item items[$]);
    items.delete();
    for (int i = 0; i < count; i++) items.push_back(look(h, prof));
  endtask

  task test_delete_inflight();
    bit [31:0] a = 32'h0A0A_0A0A;
    acl_lk_item items[$];
    acl_cmd_item item;

    start_block();
    set_profile(1, KTYPE_IPV4, 4'h0, 64'hD1, 64'hF1);
    bind_pair(0, 1);
    insert_rule(v4_rule(30, 1, 10, a, 0));
    insert(31, 1, 1'b0, 5, act_of(31), '0, '0);

    for (int round = 0; round < 4; round++) begin
      env.set_lk_rate((round % 2 == 1) ? 100 : 70);

      // delete under a stream of hits: rule 30, then the fallback
      stream_during(v4_hdr(a, 0), 1, 600, items);
      env.idle(100 + 37 * round);
      delete_rule(30);
      settle();
      check_sequence(items, '{30, 31}, "delete in flight");

      // insert under the stream: fallback, then the new rule
      stream_during(v4_hdr(a, 0), 1, 600, items);
      env.idle(90 + 41 * round);
      insert_rule(v4_rule(30, 1, 10, a, 0));
      settle();
      check_sequence(items, '{31, 30}, "insert in flight");
    end

    // two deletes back to back: rule, fallback, miss
    stream_during(v4_hdr(a, 0), 1, 800, items);
    env.idle(120);
    start_cmd(cmd_pack(cmd_rule(OP_DELETE, 30, 0, 1'b0, 0, '0, '0, '0)), item);
    delete_rule(31);
    settle();
    check_sequence(items, '{30, 31, WANT_MISS}, "two deletes in flight");

    // full modify to a key the stream no longer matches
    insert_rule(v4_rule(30, 1, 10, a, 0));
    insert(31, 1, 1'b0, 5, act_of(31), '0, '0);
    stream_during(v4_hdr(a, 0), 1, 600, items);
    env.idle(150);
    modify(30, 1, 1'b0, 10, act_of(30), v4_rule(30, 1, 10, ~a, 0).value, v4_rule(30, 1, 10, ~a, 0
           ).mask);
    settle();
    check_sequence(items, '{30, 31}, "full modify in flight");
  endtask

  // ============================================================================
  // refusals: every refusal status, each leaving the tables as they were
  // ============================================================================


  task refuse(cmd_beats_t beats, bit [7:0] status);
    acl_cmd_item item;
    cmd_raw(beats, status, item);
    refused_count++;
  endtask

  function cmd_beats_t beats_cut(cmd_beats_t q, int count);
    cmd_beats_t r;
    for (int i = 0; i < count; i++) r.push_back(i < q.size() ? q[i] : cmd_beat_t'({8{$urandom()}}));
    return r;
  endfunction

  task check_unchanged(rule_t narrow, rule_t wide, string what);
    hdr_t h4 = v4_hdr(narrow.value[K4_SIP_LSB+:32], 0);
    hdr_t h6 = v6_hdr(wide.value[K6_SIP_LSB+:128], wide.value[K6_DIP_LSB+:128]);
    void'(look(h4, narrow.prof, narrow.rid, {what, ", narrow rule"}));
    void'(look(h6, wide.prof, wide.rid, {what, ", wide rule"}));
    settle();
    read_expect(narrow.rid, narrow.prof, 1'b0, narrow.prio, narrow.act, narrow.value, narrow.mask);
    read_expect(wide.rid, wide.prof, 1'b1, wide.prio, wide.act, wide.value, wide.mask);
    reg_expect(reg_bind(0), 32'h1 | 32'h1 << BD_BOUND);
    reg_expect(reg_bind(1), 32'h3 | 32'h1 << BD_BOUND | 32'h1 << BD_WIDE);
  endtask

  task test_refusals();
    rule_t r1;
    rule_t r2;
    rule_t extra;
    rule_t fill[$];
    cmd_t c;
    int lo[$];
    int hi[$];
    bit [7:0] bad_ops[4] = '{8'h00, 8'h07, 8'h80, 8'hFF};
    int narrow_counts[4] = '{1, 2, 4, 5};
    int wide_counts[3] = '{1, 3, 6};
    int equal_count = $clog2(2 * SLOTS);
    rule_t over;

    start_block();
    refused_count = 0;
    set_profile(1, KTYPE_IPV4, 4'h0, 64'hD1, 64'hF1);
    set_profile(3, KTYPE_IPV6, 4'h0, 64'hD3, 64'hF3);
    set_profile(5, KTYPE_L2, 4'h0, 64'hD5, 64'hF5);
    set_profile(7, KTYPE_IPV4, 4'h0, 64'hD7, 64'hF7);
    bind_pair(0, 1);
    bind_pair(1, 3);
    r1 = v4_rule(1, 1, 10, 32'h0B0B_0B0B, 0);
    r2 = v6_rule(2, 3, 10, addr6(7), addr6(8));
    insert_rule(r1);
    insert_rule(r2);
    check_unchanged(r1, r2, "start");

    // rule ID in use, wrong width, no position
    refuse(cmd_pack(cmd_rule(OP_INSERT, 1, 1, 1'b0, 20, act_of(9), r1.value, r1.mask)),
           ST_RID_IN_USE);
    refuse(cmd_pack(cmd_rule(OP_INSERT, 1, 1, 1'b1, 20, act_of(9), r2.value, r2.mask)),
           ST_RID_IN_USE);
    refuse(cmd_pack(cmd_rule(OP_INSERT, 3, 1, 1'b1, 20, act_of(3), r2.value, r2.mask)),
           ST_WRONG_WIDTH);
    refuse(cmd_pack(cmd_rule(OP_INSERT, 3, 3, 1'b0, 20, act_of(3), r1.value, r1.mask)),
           ST_WRONG_WIDTH);
    refuse(cmd_pack(cmd_rule(OP_INSERT, 3, 7, 1'b1, 20, act_of(3), r2.value, r2.mask)),
           ST_WRONG_WIDTH);
    refuse(cmd_pack(cmd_rule(OP_INSERT, 3, 7, 1'b0, 20, act_of(3), r1.value, r1.mask)),
           ST_TABLE_FULL);
    refuse(cmd_pack(cmd_rule(OP_MODIFY, 1, 1, 1'b1, 20, act_of(1), r2.value, r2.mask)),
           ST_WRONG_WIDTH);
    check_unchanged(r1, r2, "after in-use, width and no-position refusals");

    // unknown rule IDs
    refuse(cmd_pack(cmd_rule(OP_DELETE, 99, 0, 1'b0, 0, '0, '0, '0)), ST_RID_UNKNOWN);
    refuse(cmd_pack(cmd_rule(OP_READ, 99, 0, 1'b0, 0, '0, '0, '0)), ST_RID_UNKNOWN);
    refuse(cmd_pack(cmd_rule(OP_MODIFY, 99, 1, 1'b0, 20, act_of(99), r1.value, r1.mask)),
           ST_RID_UNKNOWN);
    c = cmd_rule(OP_MODIFY, 99, 1, 1'b0, 0, act_of(99), '0, '0);
    c.actonly = 1'b1;
    refuse(cmd_pack(c), ST_RID_UNKNOWN);
    check_unchanged(r1, r2, "after unknown rule IDs");

    // malformed: opcodes
    foreach (bad_ops[i]) begin
      c = cmd_rule(bad_ops[i], 1, 1, 1'b0, 0, '0, '0, '0);
      refuse(cmd_pack(c), ST_MALFORMED);
    end

    // malformed: beat counts
    foreach (narrow_counts[i])
      refuse(beats_cut(
             cmd_pack(
                 cmd_rule(OP_INSERT, 3, 1, 1'b0, 20, act_of(3), r1.value, r1.mask)
             ),
             narrow_counts[i]
             ), ST_MALFORMED);
    foreach (wide_counts[i])
      refuse(beats_cut(
             cmd_pack(
                 cmd_rule(OP_INSERT, 3, 3, 1'b1, 20, act_of(3), r2.value, r2.mask)
             ),
             wide_counts[i]
             ), ST_MALFORMED);
    refuse(beats_cut(cmd_pack(cmd_rule(OP_INSERT, 3, 3, 1'b0, 20, act_of(3), r2.value, r2.mask)), 5
           ), ST_MALFORMED);
    refuse(beats_cut(cmd_pack(cmd_rule(OP_INSERT, 1, 1, 1'b0, 20, act_of(1), r1.value, r1.mask)), 2
           ), ST_MALFORMED);
    refuse(beats_cut(cmd_pack(cmd_rule(OP_DELETE, 1, 0, 1'b0, 0, '0, '0, '0)), 2), ST_MALFORMED);
    refuse(beats_cut(cmd_pack(cmd_rule(OP_READ, 1, 0, 1'b0, 0, '0, '0, '0)), 3), ST_MALFORMED);
    refuse(beats_cut(cmd_pack(cmd_rule(OP_FENCE, 0, 0, 1'b0, 0, '0, '0, '0)), 2), ST_MALFORMED);
    refuse(beats_cut(cmd_pack(cmd_rule(OP_MODIFY, 1, 1, 1'b0, 20, act_of(1), r1.value, r1.mask)), 1
           ), ST_MALFORMED);
    c = cmd_rule(OP_MODIFY, 1, 1, 1'b0, 0, act_of(5), '0, '0);
    c.actonly = 1'b1;
    refuse(beats_cut(cmd_pack(c), 3), ST_MALFORMED);
    c = cmd_rule(OP_BIND, 0, 5, 1'b0, 0, '0, '0, '0);
    c.pair = 4'd0;
    refuse(beats_cut(cmd_pack(c), 2), ST_MALFORMED);

    // malformed: pair and rule ID out of range, modify with another profile
    c.pair = 4'(PAIRS);
    refuse(cmd_pack(c), ST_MALFORMED);
    c.pair   = 4'd15;
    c.unbind = 1'b1;
    refuse(cmd_pack(c), ST_MALFORMED);
    if (RULE_IDS < 4096)
      refuse(cmd_pack(cmd_rule(OP_INSERT, RULE_IDS, 1, 1'b0, 20, act_of(3), r1.value, r1.mask)),
             ST_MALFORMED);
    refuse(cmd_pack(cmd_rule(OP_MODIFY, 1, 3, 1'b1, 20, act_of(1), r2.value, r2.mask)),
           ST_MALFORMED);
    c = cmd_rule(OP_MODIFY, 1, 2, 1'b0, 0, act_of(5), '0, '0);
    c.actonly = 1'b1;
    refuse(cmd_pack(c), ST_MALFORMED);
    check_unchanged(r1, r2, "after malformed commands");

    // pairs holding rules
    bind_pair(0, 5, ST_PAIR_NOT_EMPTY);
    bind_pair(0, 1, ST_PAIR_NOT_EMPTY);
    unbind_pair(0, ST_PAIR_NOT_EMPTY);
    bind_pair(1, 1, ST_PAIR_NOT_EMPTY);
    refused_count += 4;
    check_unchanged(r1, r2, "after binds on pairs with rules");

    // Equal priorities close their gap before the table is full. Moves place
    // the next insert and modify; the datasheet has no refusal for a
    // placement that needs moves (MOVE_NEEDED is gone), so it must succeed.
    for (int i = 0; i < equal_count; i++) insert_rule(v4_rule(40 + i, 1, 10, 32'h0C00_0000 + i, 0));
    over = v4_rule(39, 1, 10, 32'h0C00_0039, 0);
    insert_rule(over);
    modify(1, 1, 1'b0, 10, r1.act, r1.value, r1.mask);
    void'(look(v4_hdr(32'h0C00_0039, 0), 1, 39, "rule placed by moves"));
    check_unchanged(r1, r2, "after an insert and a modify placed by moves");
    delete_rule(39);
    for (int i = 0; i < equal_count; i++) delete_rule(40 + i);

    // fill the wide profile exactly, without moves
    delete_rule(2);
    lo.push_back(-1);
    hi.push_back(SLOTS);
    while (lo.size() > 0) begin
      int a = lo.pop_front();
      int b = hi.pop_front();
      int m;
      if (b - a <= 1) continue;
      m = (a + b) / 2;
      fill.push_back(v6_rule(1000 + m, 3, 1000 - m, addr6(200 + m), addr6(300 + m)));
      lo.push_back(a);
      hi.push_back(m);
      lo.push_back(m);
      hi.push_back(b);
    end
    foreach (fill[i]) insert_rule(fill[i]);
    extra = v6_rule(999, 3, 500, addr6(999), addr6(998));
    refuse(cmd_pack(cmd_rule(OP_INSERT, 999, 3, 1'b1, 500, extra.act, extra.value, extra.mask)),
           ST_TABLE_FULL);
    refuse(cmd_pack(cmd_rule(OP_MODIFY, fill[0].rid, 3, 1'b1, 1, act_of(5), extra.value, extra.mask)
           ), ST_TABLE_FULL);
    refuse(cmd_pack(cmd_rule(OP_INSERT, 999, 3, 1'b0, 500, extra.act, r1.value, r1.mask)),
           ST_WRONG_WIDTH);
    refuse(cmd_pack(
           cmd_rule(OP_INSERT, fill[3].rid, 3, 1'b1, 500, extra.act, extra.value, extra.mask)),
           ST_RID_IN_USE);
    modify_action(fill[0].rid, 3, 64'h5555_0000_0000_0001);
    foreach (fill[i])
      void'(look(
          v6_hdr(
              addr6(200 + fill[i].rid - 1000), addr6(300 + fill[i].rid - 1000)
          ),
          3,
          fill[i].rid,
          "full wide profile"
      ));
    void'(look(v6_hdr(addr6(999), addr6(998)), 3, WANT_MISS, "refused rule is absent"));
    settle();

    // a freed position takes the next insert
    delete_rule(fill[5].rid);
    insert_rule(v6_rule(
                fill[5].rid,
                3,
                fill[5].prio,
                addr6(
                    200 + fill[5].rid - 1000
                ),
                addr6(
                    300 + fill[5].rid - 1000)
                ));
    void'(look(
        v6_hdr(
            addr6(200 + fill[5].rid - 1000), addr6(300 + fill[5].rid - 1000)
        ),
        3,
        fill[5].rid,
        "re-inserted into the freed position"
    ));
    settle();

    // refusals are counted
    reg_expect(REG_STAT_REFUSED, refused_count);
    reg_expect(REG_STAT_CMDS, env.sb.cmds.size());
    reg_expect(REG_IRQ_RAW, 32'h1 << IRQ_CMD_REFUSED, 32'h1 << IRQ_CMD_REFUSED);
    reg_wr(REG_IRQ_RAW, 32'h1 << IRQ_CMD_REFUSED);
    reg_expect(REG_IRQ_RAW, 0, 32'h1 << IRQ_CMD_REFUSED);
  endtask

  // ============================================================================
  // Shared table for traffic tests
  // ============================================================================

  // IPv4 profile 1 on pair 0 and L2 profile 5 on the last pair, with rules on
  // addresses, ports and range checkers and a wildcard at the bottom of each
  task load_traffic_table(int rules_per_profile = 24);
    rule_t v4[$];
    rule_t l2[$];
    bit [383:0] v;
    bit [383:0] m;
    set_profile(1, KTYPE_IPV4, 4'h0, 64'hD1D1_0000_0000_0001, 64'hF1F1_0000_0000_0001);
    set_profile(5, KTYPE_L2, 4'hF, 64'hD5D5_0000_0000_0005, 64'hF5F5_0000_0000_0005);
    bind_pair(0, 1);
    bind_pair(PAIRS - 1, 5);
    for (int i = 0; i < rules_per_profile; i++) begin
      v = '0;
      m = '0;
      case (i % 3)
        0: put(v, m, K4_SIP_LSB, 32, {96'd0, 32'h0A01_0000 + 32'(i)});
        1: begin
          put(v, m, K4_DPORT_LSB, 16, {112'd0, 16'(100 + i)});
          put(v, m, K4_PROTO_LSB, 8, 6);
        end
        default: put(v, m, K4_RANGE_LSB + (i % 32), 1, 1);
      endcase
      v4.push_back(rule(2000 + i, 1, 1'b0, 100 + i, v, m));
      l2.push_back(l2_rule(2100 + i, 5, 100 + i, 48'h0200_0000_1000 + 48'(i)));
    end
    v4.push_back(rule(2099, 1, 1'b0, 1, '0, '0));
    insert_balanced(v4);
    insert_balanced(l2);
  endtask

  // a header that hits the traffic table often, on profile 1 or 5
  function hdr_t traffic_hdr(output int prof);
    hdr_t h = hdr_random();
    int   pick = $urandom_range(7, 0);
    h.sport = 16'($urandom_range(4095, 0));
    h.dport = 16'($urandom_range(140, 90));
    h.proto = ($urandom_range(1, 0) == 1) ? 8'd6 : 8'd17;
    h.hvalid[HV_L4] = ($urandom_range(7, 0) != 0);
    h.sip[31:0] = 32'h0A01_0000 + 32'($urandom_range(30, 0));
    h.dmac = 48'h0200_0000_1000 + 48'($urandom_range(30, 0));
    prof = (pick < 5) ? 1 : (pick < 7) ? 5 : 9;
    return h;
  endfunction

  task queue_traffic(int count);
    int   prof;
    hdr_t h;
    for (int i = 0; i < count; i++) begin
      h = traffic_hdr(prof);
      void'(look(h, prof));
    end
  endtask

  task random_ranges();
    for (int i = 0; i < RANGES; i++) begin
      int low = $urandom_range(3000, 0);
      int high = low + $urandom_range(1500, 0);
      reg_wr(reg_range(i), {16'(high), 16'(low)});
    end
  endtask

  // ============================================================================
  // range_rewrite: range checkers and actions rewritten under traffic
  // ============================================================================

  task test_range_rewrite();
    bit traffic_done;

    start_block();
    random_ranges();
    load_traffic_table(40);
    env.set_line_rate();
    queue_traffic(12000);

    while (env.lk.outstanding() > 200) begin
      int pick = $urandom_range(9, 0);
      if (pick < 6) begin
        int index = $urandom_range(RANGES - 1, 0);
        int low = $urandom_range(3500, 0);
        int high = ($urandom_range(9, 0) == 0) ? low - 1 : low + $urandom_range(1500, 0);
        reg_wr(reg_range(index), {16'(high), 16'(low)});
      end else if (pick < 8) begin
        // miss action: both halves together through the staging register
        int prof = (pick == 6) ? 1 : 5;
        set_action(prof, REG_PROF_MISS_LO, {$urandom(), $urandom()});
      end else if (pick == 8) begin
        // a low half staged for one profile is committed by another's high half
        reg_wr(reg_prof(5, REG_PROF_MISS_LO), $urandom());
        reg_wr(reg_prof(1, REG_PROF_MISS_HI), $urandom());
      end else begin
        // a low half alone changes nothing that lookups use
        reg_wr(reg_prof(1, REG_PROF_MISS_LO), $urandom());
        env.idle(50);
        reg_wr(reg_prof(1, REG_PROF_MISS_HI), $urandom());
      end
      env.idle($urandom_range(150, 5));
    end
    settle();
    for (int i = 0; i < RANGES; i++) begin
      bit [31:0] data;
      reg_rd(reg_range(i), data);
    end
    for (int p = 0; p < PROFILES; p++) begin
      bit [31:0] data;
      reg_rd(reg_prof(p, REG_PROF_MISS_LO), data);
      reg_rd(reg_prof(p, REG_PROF_MISS_HI), data);
    end
  endtask

  // ============================================================================
  // reset_traffic: reset in mid-traffic, mid-command and under backpressure
  // ============================================================================

  task send_random_commands(int count);
    acl_cmd_item item;
    for (int i = 0; i < count; i++) begin
      int rid = 2500 + $urandom_range(15, 0);
      if ($urandom_range(1, 0) == 1)
        start_cmd(cmd_pack(
                  cmd_rule(
                      OP_INSERT,
                      rid,
                      1,
                      1'b0,
                      $urandom_range(
                          300, 0
                      ),
                      act_of(
                          rid
                      ),
                      v4_rule(
                          rid, 1, 0, 32'h0A01_0000 + $urandom_range(30, 0), 0
                      ).value,
                      v4_rule(
                          rid, 1, 0, 0, 0).mask)
                  ), item);
      else start_cmd(cmd_pack(cmd_rule(OP_DELETE, rid, 0, 1'b0, 0, '0, '0, '0)), item);
    end
  endtask

  task quiet_restart();
    bit [31:0] data;
    bit [1:0] resp;
    bit ok;
    lk_mine.delete();
    lk_want.delete();
    lk_note.delete();
    env.apply_reset(5 + $urandom_range(10, 0));

    // an access in the first cycle out of reset
    env.axil.max_delay = 0;
    env.axil.read(REG_ID, data, resp, ok);
    env.axil.max_delay = 2;
    env.expect_true("read right after reset answered", ok);
    env.expect_eq("ID right after reset", longint'(data), longint'(ID_VALUE));
    env.wait_init();
  endtask

  task test_reset_traffic();
    acl_cmd_item item;
    bit [31:0] data;

    for (int round = 0; round < 3; round++) begin
      start_block();
      random_ranges();
      load_traffic_table(30);

      // reset with lookups and commands in flight
      env.set_line_rate();
      queue_traffic(4000);
      send_random_commands(20);
      env.idle($urandom_range(900, 300));
      quiet_restart();
      env.expect_eq("lookups dropped by reset", longint'(env.lk.outstanding()), 0);
      reg_expect(reg_bind(0), 0);
      reg_expect(reg_prof(1, REG_PROF_CTRL), 0);
      reg_expect(reg_range(0), RANGE_RESET);
      read_missing(2000);
      random_ranges();
      load_traffic_table(30);
      queue_traffic(3000);
      send_random_commands(20);
      settle();

      // reset between the beats of a wide insert
      set_profile(3, KTYPE_IPV6, 4'h0, 64'hD3, 64'hF3);
      unbind_pair(0, ST_PAIR_NOT_EMPTY);
      env.cmd.gap_pct = 85;
      start_cmd(cmd_pack(cmd_rule(OP_INSERT, 2600, 3, 1'b1, 5, act_of(2600), '1, '1)), item);
      begin
        longint start = env.sys.cycle;
        while (!(item.first_beat >= 0 && !item.sent) && env.sys.cycle - start < 1000)
        @(posedge env.sys.clk);
        env.expect_true("wide insert caught between beats", item.first_beat >= 0 && !item.sent);
      end
      quiet_restart();
      env.cmd.gap_pct = 0;
      read_missing(2600);
      reg_expect(reg_prof(3, REG_PROF_CTRL), 0);

      // reset with results held by the sink and the input stopped
      load_traffic_table(30);
      env.rs.ready.mode = RDY_NEVER;
      env.set_lk_rate(100);
      queue_traffic(300);
      env.idle(400);
      env.expect_true("results held at the output", env.rs_vif.tvalid === 1'b1);
      quiet_restart();
      env.rs.ready.mode = RDY_ALWAYS;
      env.idle(200);
      env.expect_eq("results after reset with nothing sent", env.sb.results_since_reset, 0);
      load_traffic_table(10);
      queue_traffic(500);
      settle();
      reg_rd(REG_STATUS, data);
    end
  endtask

  task read_missing(int rid);
    acl_cmd_item item;
    cmd_raw(cmd_pack(cmd_rule(OP_READ, rid, 0, 1'b0, 0, '0, '0, '0)), ST_RID_UNKNOWN, item);
  endtask

  // ============================================================================
  // backpressure: output stalls with the input at line rate and in bursts
  // ============================================================================

  task test_backpressure();
    longint accepted_before;
    longint results_before;

    start_block();
    random_ranges();
    load_traffic_table(30);
    accepted_before = env.lk.count_accepted;
    results_before  = env.rs.count;

    // line rate into a sink that takes half the cycles
    env.set_line_rate();
    env.set_rs_ready(50);
    queue_traffic(4000);
    send_random_commands(30);
    settle();

    // bursts into long stalls
    env.set_lk_rate(100);
    env.rs.ready.mode = RDY_LONG;
    queue_traffic(5000);
    settle();

    // line rate, short random stalls, commands with completion backpressure
    env.set_line_rate();
    env.set_rs_ready(85);
    env.set_cpl_ready(30);
    env.cmd.gap_pct = 30;
    queue_traffic(5000);
    send_random_commands(40);
    settle();

    // bursts into a nearly closed sink
    env.set_lk_rate(100);
    env.set_rs_ready(5);
    queue_traffic(1500);
    settle();

    env.expect_eq("results equal accepted lookups", env.rs.count - results_before,
                  env.lk.count_accepted - accepted_before);
    $display("backpressure: %0d lookups accepted, %0d results",
             env.lk.count_accepted - accepted_before, env.rs.count - results_before);
  endtask

  // ============================================================================
  // cfg_protect: one and two bit errors in configuration registers
  // ============================================================================

  // Flips bits of one configuration word and waits until GO reads 0. The
  // lookups that must see the damage start after that read.
  task inject_config(bit [15:0] offset, int bit0, int bit1, bit two);
    acl_axil_write w;
    bit [31:0] data;
    bit [1:0] resp;
    bit ok;
    longint start;
    reg_wr(REG_INJ_ADDR, 32'(offset));
    reg_wr(REG_INJ_BITS, {16'(bit1), 16'(bit0)});
    env.axil.write(REG_INJ_CTRL, 32'(ET_CONFIG) | 32'(two) << INJ_TWO | 32'h1 << INJ_GO, 4'hF, w);
    env.expect_eq("injection write response", longint'(w.resp), longint'(RESP_OKAY));
    start = env.sys.cycle;
    do begin
      env.axil.read(REG_INJ_CTRL, data, resp, ok);
    end while (ok && data[INJ_GO] && env.sys.cycle - start < 2000);
    env.expect_true("injection done", ok && !data[INJ_GO]);
    w.effect_by = env.axil.last_r_handshake;
  endtask

  task expect_log(bit kind, bit [15:0] offset, int count);
    reg_expect(REG_LOG_STATUS, 32'(count), 32'hFF);
    reg_expect(REG_LOG_HEAD0, 32'(ET_CONFIG) | 32'(kind) << LH0_KIND, 32'hF);
    reg_expect(REG_LOG_HEAD1, 32'(offset), 32'hFF_FFFF);
    reg_wr(REG_LOG_POP, 32'h1);
  endtask

  task look_both(string what, bit fail_v4, bit fail_l2);
    // no range checker hits without the L4 flag, so only rule 2000 matches
    hdr_t h = v4_hdr(32'h0A01_0000, 0);
    h.hvalid[HV_L4] = 1'b0;
    h.dport = 16'hF000;
    h.proto = 8'd17;
    void'(look(h, 1, fail_v4 ? WANT_FAIL : 2000, {what, ", IPv4 profile"}));
    void'(look(l2_hdr(48'h0200_0000_1001), 5, fail_l2 ? WANT_FAIL : 2101, {what, ", L2 profile"}));
  endtask

  task test_cfg_protect();
    bit [31:0] range4 = {16'd2000, 16'd1000};
    bit [15:0] range_offset = reg_range(4);
    bit [15:0] ctrl1 = reg_prof(1, REG_PROF_CTRL);
    bit [15:0] ctrl5 = reg_prof(5, REG_PROF_CTRL);
    bit [15:0] miss5 = reg_prof(5, REG_PROF_MISS_LO);
    bit [63:0] miss5_value = 64'hD5D5_0000_0000_0005;
    int miss_bits[3] = '{7, 40, CFG_ACT_DATA_W + 2};
    int sec = 0;

    start_block();
    random_ranges();
    reg_wr(range_offset, range4);
    load_traffic_table(30);
    reg_wr(REG_IRQ_ENABLE, 32'h3F);
    env.set_line_rate();

    // single-bit errors: data bit and check bit of a range checker, a profile
    // control bit; traffic runs through each
    queue_traffic(1500);
    inject_config(range_offset, 5, 0, 0);
    sec++;
    env.idle(300);
    reg_expect(range_offset, range4);
    reg_expect(reg_err_sec(int'(ET_CONFIG)), sec);
    reg_expect(reg_err_ded(int'(ET_CONFIG)), 0);
    expect_log(0, range_offset, 1);
    reg_expect(REG_IRQ_RAW, 32'h1 << IRQ_SEC, 32'h1 << IRQ_SEC);
    env.expect_eq("irq after a single-bit error", longint'(env.sys.irq), 1);
    reg_wr(REG_IRQ_RAW, 32'h3F);
    reg_expect(REG_IRQ_RAW, 0);
    reg_expect(REG_IRQ_PENDING, 0);
    env.expect_eq("irq cleared", longint'(env.sys.irq), 0);

    queue_traffic(1500);
    inject_config(range_offset, CFG_RANGE_DATA_W + 3, 0, 0);
    sec++;
    env.idle(300);
    reg_expect(range_offset, range4);
    reg_expect(reg_err_sec(int'(ET_CONFIG)), sec);
    expect_log(0, range_offset, 1);

    queue_traffic(1500);
    inject_config(ctrl1, 0, 0, 0);
    sec++;
    env.idle(300);
    reg_expect(ctrl1, 32'(KTYPE_IPV4));
    reg_expect(reg_err_sec(int'(ET_CONFIG)), sec);
    expect_log(0, ctrl1, 1);
    look_both("after single-bit errors", 0, 0);
    settle();

    // double-bit error in a range checker: every profile fails safe
    queue_traffic(1000);
    inject_config(range_offset, 1, 17, 1);
    env.idle(200);
    for (int i = 0; i < 20; i++) look_both("range checker with two flipped bits", 1, 1);
    reg_expect(reg_err_ded(int'(ET_CONFIG)), 1);
    expect_log(1, range_offset, 1);
    reg_expect(REG_IRQ_RAW, 32'h1 << IRQ_DED, 32'h1 << IRQ_DED);
    settle();
    queue_traffic(1500);
    reg_wr(range_offset, range4);
    settle();
    look_both("range checker rewritten", 0, 0);
    settle();

    // double-bit error in a profile control register: only that profile fails
    queue_traffic(1000);
    inject_config(ctrl5, 5, 6, 1);
    env.idle(200);
    for (int i = 0; i < 20; i++) look_both("L2 profile control with two flipped bits", 0, 1);
    reg_expect(reg_err_ded(int'(ET_CONFIG)), 2);
    expect_log(1, ctrl5, 1);
    settle();

    // fail-safe action rewritten under traffic while the profile fails
    queue_traffic(4000);
    for (int i = 0; i < 12; i++) begin
      set_action(5, REG_PROF_FAIL_LO, {$urandom(), $urandom()});
      env.idle($urandom_range(120, 10));
    end
    settle();
    look_both("still failing until the control register is rewritten", 0, 1);
    settle();
    reg_wr(ctrl5, 32'(KTYPE_L2) | 32'hF << PC_OPT_VLAN);
    look_both("L2 profile control rewritten", 0, 0);
    queue_traffic(1500);
    settle();

    // miss action word, addressed by its low offset: one bit in each half
    // and one check bit, then two bits
    sec = 0;
    reg_wr(reg_err_sec(int'(ET_CONFIG)), 0);
    reg_wr(reg_err_ded(int'(ET_CONFIG)), 0);
    foreach (miss_bits[i]) begin
      queue_traffic(800);
      inject_config(miss5, miss_bits[i], 0, 0);
      sec++;
      env.idle(200);
      reg_expect(miss5, miss5_value[31:0]);
      reg_expect(miss5 + 16'h4, miss5_value[63:32]);
      reg_expect(reg_err_sec(int'(ET_CONFIG)), sec);
      expect_log(0, miss5, 1);
    end
    settle();
    queue_traffic(800);
    inject_config(miss5, 3, 50, 1);
    env.idle(200);
    for (int i = 0; i < 10; i++) look_both("L2 miss action with two flipped bits", 0, 1);
    reg_expect(reg_err_ded(int'(ET_CONFIG)), 1);
    expect_log(1, miss5, 1);
    settle();

    // the low half alone is only staged, the high half rewrites the word
    reg_wr(miss5, miss5_value[31:0]);
    look_both("L2 miss action low half staged", 0, 1);
    settle();
    reg_wr(miss5 + 16'h4, miss5_value[63:32]);
    look_both("L2 miss action rewritten", 0, 0);
    queue_traffic(1500);
    settle();
  endtask

  // ============================================================================
  // rate_line: sustained rate at line-rate offered load
  // ============================================================================

  task test_rate_line();
    int  count = (SLOTS >= 256) ? 6000 : 20000;
    real per_cycle;
    real mpps;
    real offered = 300.0;

    start_block();
    random_ranges();
    load_traffic_table(40);
    env.rs.clear_stats();
    env.lk.clear_stats();

    // Offered 1% above line rate, so a block that keeps up measures above the
    // limit whatever the rounding of the arrival pattern.
    env.lk.mode = LK_RATE;
    env.lk.rate = offered / CLK_MHZ;
    queue_traffic(count);
    settle();

    per_cycle = real'(env.rs.count - 1) / real'(env.rs.last_handshake - env.rs.first_handshake);
    mpps = per_cycle * CLK_MHZ;
    $display("rate_line: offered %0.1f Mpps, %0d results, largest input backlog %0d", offered,
             env.rs.count, env.lk.max_backlog);
    measure("rate_line_results_per_cycle", per_cycle, "results/cycle", LINE_MPPS / CLK_MHZ,
            per_cycle >= LINE_MPPS / CLK_MHZ);
    measure("rate_line", mpps, "Mpps", LINE_MPPS, mpps >= LINE_MPPS);
    env.expect_eq("every lookup accepted", env.lk.count_accepted, longint'(count));
    env.expect_eq("every accepted lookup answered", env.rs.count, env.lk.count_accepted);
  endtask

  // ============================================================================
  // latency: accept to result valid with the sink always ready
  // ============================================================================

  task test_latency();
    start_block();
    random_ranges();
    load_traffic_table(20);
    env.sb.clear_latency();

    // sparse, back to back, at line rate, and beside commands
    for (int i = 0; i < 20; i++) begin
      queue_traffic(1);
      env.idle(LATENCY_LIMIT + 50);
    end
    env.set_lk_rate(100);
    queue_traffic(1000);
    settle();
    env.set_line_rate();
    queue_traffic(3000);
    send_random_commands(30);
    settle();
    env.set_lk_rate(100);
    queue_traffic(2000);
    send_random_commands(30);
    settle();

    env.expect_true("latency recorded", env.sb.latency_valid);
    $display("latency: min %0d max %0d cycles over %0d results", env.sb.latency_min,
             env.sb.latency_max, env.sb.results_checked);
    env.expect_eq("latency is fixed (largest minus smallest)",
                  longint'(env.sb.latency_max) - longint'(env.sb.latency_min), 0);
    measure("latency", real'(env.sb.latency_max), "cycles", real'(LATENCY_LIMIT),
            env.sb.latency_max <= LATENCY_LIMIT && env.sb.latency_max == env.sb.latency_min);
  endtask

  // ============================================================================
  // rid_range: rule IDs at and past the build's count
  // ============================================================================

  task test_rid_range();
    rule_t r;
    start_block();
    set_profile(1, KTYPE_IPV4, 4'h0, 64'hD1, 64'hF1);
    bind_pair(0, 1);
    r = v4_rule(RULE_IDS - 1, 1, 10, 32'h0000_0ABC, 0);
    insert_rule(r);
    void'(look(v4_hdr(32'h0000_0ABC, 0), 1, RULE_IDS - 1, "highest rule ID"));
    settle();
    if (RULE_IDS < 4096) begin
      refuse(cmd_pack(cmd_rule(OP_INSERT, RULE_IDS, 1, 1'b0, 20, act_of(3), r.value, r.mask)),
             ST_MALFORMED);
      refuse(cmd_pack(cmd_rule(OP_INSERT, 4095, 1, 1'b0, 20, act_of(3), r.value, r.mask)),
             ST_MALFORMED);
      refuse(cmd_pack(cmd_rule(OP_DELETE, RULE_IDS, 0, 1'b0, 0, '0, '0, '0)), ST_MALFORMED);
      refuse(cmd_pack(cmd_rule(OP_READ, RULE_IDS + 3, 0, 1'b0, 0, '0, '0, '0)), ST_MALFORMED);
      refuse(cmd_pack(cmd_rule(OP_MODIFY, RULE_IDS, 1, 1'b0, 20, act_of(3), r.value, r.mask)),
             ST_MALFORMED);
    end
    void'(look(v4_hdr(32'h0000_0ABC, 0), 1, RULE_IDS - 1, "highest rule ID after refusals"));
    settle();
    read_expect(r.rid, 1, 1'b0, 10, r.act, r.value, r.mask);
    delete_rule(RULE_IDS - 1);
    void'(look(v4_hdr(32'h0000_0ABC, 0), 1, WANT_MISS, "deleted"));
    settle();
  endtask

  // ============================================================================
  // Dispatcher
  // ============================================================================

  task run(string name, output bit known);
    known = 1;
    case (name)
      "reset_only":      test_reset_only();
      "key_types":       test_key_types();
      "pair_mix":        test_pair_mix();
      "rule_order":      test_rule_order();
      "delete_inflight": test_delete_inflight();
      "refusals":        test_refusals();
      "range_rewrite":   test_range_rewrite();
      "reset_traffic":   test_reset_traffic();
      "backpressure":    test_backpressure();
      "cfg_protect":     test_cfg_protect();
      "rate_line":       test_rate_line();
      "latency":         test_latency();
      "rid_range":       test_rid_range();
      default:           known = 0;
    endcase
  endtask

endclass
