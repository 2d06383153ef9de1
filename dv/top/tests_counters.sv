// ============================================================================
// tests_counters.sv: counter, snapshot and register tests
// ============================================================================

// ============================================================================
// Rules that count
// ============================================================================

localparam int CT_PROF = 1;

function automatic bit [31:0] ct_sip(int rid);
  return 32'h0A00_0000 | 32'(rid);
endfunction

function automatic bit [63:0] ct_action(int rid, int round = 0);
  bit [63:0] act = {16'hC0C0, 8'(round), 8'(rid >> 8), 8'(rid), 8'h00, 8'h00, 8'h00};
  act[ACT_PERMIT] = 1'b1;
  act[ACT_COUNT]  = 1'b1;
  return act;
endfunction

// rule rid matches its own source address exactly
function automatic cmd_beats_t ct_insert_cmd(int rid, int prio, bit [63:0] act);
  bit [383:0] value = '0;
  bit [383:0] mask = '0;
  value[K4_SIP_LSB+:32] = ct_sip(rid);
  mask[K4_SIP_LSB+:32]  = '1;
  return rnd_rule_cmd(OP_INSERT, rid, CT_PROF, 1'b0, 16'(prio), act, value, mask);
endfunction

function automatic acl_lk_item ct_look(int rid, int len = -1);
  hdr_t h = hdr_random();
  h.sip[31:0] = ct_sip(rid);
  if (len < 0) len = $urandom_range(1518, 60);
  return lk.send(hdr_pack(h), lk_user(CT_PROF, len));
endfunction

// The block must have counters. A build without them fails every counter
// test rather than passing it with zero counts.
task automatic ct_require();
  bit [31:0] data;
  bit [ 1:0] resp;
  bit        ok;
  axil.read(REG_FEATURES, data, resp, ok);
  checks++;
  if (!ok || !data[FT_COUNTERS])
    env_fail($sformatf("FEATURES reads %08h, the build has no counters to test", data));
endtask

task automatic ct_setup(int rules);
  start_block();
  rnd_fields_init();
  rnd_profiles.delete();
  rnd_profiles.push_back(CT_PROF);
  rnd_status_count.delete();
  rnd_cmd_limit = 4;
  ct_require();
  reg_wr(reg_prof(CT_PROF, REG_PROF_CTRL), 32'h0);
  set_action(CT_PROF, REG_PROF_MISS_LO, 64'hD0D0_0000_0000_0000);
  set_action(CT_PROF, REG_PROF_FAIL_LO, 64'hFA11_0000_0000_0000);
  rnd_bind(0, CT_PROF);
  rnd_wait_commands();
  for (int rid = 1; rid <= rules; rid++) rnd_issue(ct_insert_cmd(rid, 100 + rid, ct_action(rid)));
  rnd_wait_commands();
endtask

// ============================================================================
// Snapshots
// ============================================================================

int ct_snaps;

// Takes a snapshot and checks it once every lookup accepted before DONE was
// seen has been counted by the model.
task automatic ct_snapshot(int rid, bit clear, output bit [63:0] pkt, output bit [63:0] bytes);
  acl_axil_write        w;
  bit            [31:0] data;
  bit            [31:0] status;
  bit            [ 1:0] resp;
  bit                   ok;
  longint               t_from;
  longint               t_to;
  longint               start;
  string                reason;

  axil.write(REG_SNAP_CTRL, {1'b1, 14'd0, clear, 4'd0, 12'(rid)}, 4'hF, w);
  t_from = (w.aw_handshake > w.w_handshake) ? w.aw_handshake : w.w_handshake;
  start  = sys.cycle;
  do begin
    axil.read(REG_SNAP_STATUS, status, resp, ok);
    if (sys.cycle - start > 2000) begin
      env_fail($sformatf("snapshot of rule %0d not done after 2000 cycles", rid));
      return;
    end
  end while (ok && !status[0]);
  t_to = sys.cycle;
  axil.read(REG_SNAP_PKT_LO, data, resp, ok);
  pkt[31:0] = data;
  axil.read(REG_SNAP_PKT_HI, data, resp, ok);
  pkt[63:32] = data;
  axil.read(REG_SNAP_BYTE_LO, data, resp, ok);
  bytes[31:0] = data;
  axil.read(REG_SNAP_BYTE_HI, data, resp, ok);
  bytes[63:32] = data;

  start = sys.cycle;
  while (!sb.checked_through(
      t_to
  )) begin
    @(posedge clk);
    if (sys.cycle - start > 20000) begin
      env_fail("lookups before a snapshot not checked after 20000 cycles");
      return;
    end
  end
  checks++;
  ct_snaps++;
  if (!model.snap_check(rid, clear, t_from, t_to, pkt, bytes, status[1], reason)) env_fail(reason);
endtask

task automatic ct_snapshot_check(int rid, bit clear);
  bit [63:0] pkt;
  bit [63:0] bytes;
  ct_snapshot(rid, clear, pkt, bytes);
endtask

// ============================================================================
// Hits on consecutive cycles and at every distance
// ============================================================================

// Rule 1 hit on every cycle for thousands of cycles, then rules 1 to 4 hit
// with every spacing up to 40 lookups, so that read-modify-write forwarding
// meets every pipeline distance.
task automatic counter_repeat();
  bit [63:0] pkt;
  bit [63:0] bytes;
  int        seen;

  ct_setup(4);
  env_set_lk_rate(100);
  for (int n = 0; n < 4000; n++) begin
    void'(ct_look(1));
    if (n % 64 == 63) while (lk.outstanding() > 32) @(posedge clk);
  end
  env_drain();
  ct_snapshot(1, 1'b0, pkt, bytes);
  $display("counter_repeat: rule 1 counted %0d packets, %0d bytes after 4000 hits", pkt, bytes);
  expect_eq("packets of rule 1 after the run", longint'(pkt), 4000);

  for (int d = 1; d <= 40; d++) begin
    for (int k = 0; k < 6; k++) begin
      void'(ct_look(1 + (k % 2)));
      for (int i = 1; i < d; i++) void'(ct_look(3 + (i % 2)));
    end
    while (lk.outstanding() > 64) @(posedge clk);
  end
  env_drain();
  for (int rid = 1; rid <= 4; rid++) ct_snapshot_check(rid, 1'b1);
  for (int rid = 1; rid <= 4; rid++) begin
    ct_snapshot(rid, 1'b0, pkt, bytes);
    expect_eq($sformatf("rule %0d after a clearing snapshot", rid), longint'(pkt), 0);
  end
  seen = ct_snaps;
  $display("counter_repeat: %0d snapshots checked", seen);
endtask

// ============================================================================
// Snapshots under hits of the same rule
// ============================================================================

// Rule 1 is hit on every cycle while snapshots with and without clear are
// taken. Each hit must be counted exactly once, before or after a snapshot,
// so the clearing snapshots and the last one add up to every hit.
task automatic counter_snapshot();
  bit [63:0] pkt;
  bit [63:0] bytes;
  longint    total_pkt = 0;
  longint    hits = 0;
  acl_lk_item items[$];

  // a snapshot waits for a cycle with no counted hit, so a few are left
  ct_setup(2);
  env_set_lk_rate(97);
  rnd_stop = 0;
  fork
    begin
      while (!rnd_stop) begin
        while (lk.outstanding() > 24) @(posedge clk);
        items.push_back(ct_look(1));
      end
    end
    begin
      env_idle(200);
      for (int n = 0; n < 24; n++) begin
        bit clear = (n % 3 != 0);
        ct_snapshot(1, clear, pkt, bytes);
        if (clear) total_pkt += longint'(pkt);
        env_idle($urandom_range(120, 0));
      end
      rnd_stop = 1;
    end
  join
  env_drain();
  ct_snapshot(1, 1'b1, pkt, bytes);
  total_pkt += longint'(pkt);
  foreach (items[i]) if (items[i].done && items[i].result[RS_HIT]) hits++;
  $display("counter_snapshot: %0d hits, %0d counted over the clearing snapshots", hits, total_pkt);
  expect_eq("hits counted once over the snapshots", total_pkt, hits);
endtask

// ============================================================================
// INSERT clears while a flow hits the rule ID
// ============================================================================

// Rule 7 gathers a large count. It is deleted and inserted again with a new
// action while a flow matching it runs on every cycle; rule 9, lower and
// counting too, catches the flow in between. The new rule 7 must count only
// its own hits.
task automatic counter_insert_clear();
  bit         [ 63:0] pkt;
  bit         [ 63:0] bytes;
  bit         [383:0] value = '0;
  bit         [383:0] mask = '0;
  acl_lk_item         items        [$];
  int                 new_hits = 0;

  ct_setup(0);
  rnd_issue(ct_insert_cmd(7, 200, ct_action(7)));
  value[K4_SIP_LSB+:32] = ct_sip(7);
  mask[K4_SIP_LSB+:32]  = '1;
  rnd_issue(rnd_rule_cmd(OP_INSERT, 9, CT_PROF, 1'b0, 16'd10, ct_action(9), value, mask));
  rnd_wait_commands();
  env_set_lk_rate(100);
  for (int n = 0; n < 5000; n++) begin
    void'(ct_look(7));
    if (n % 64 == 63) while (lk.outstanding() > 32) @(posedge clk);
  end
  env_drain();
  ct_snapshot(7, 1'b0, pkt, bytes);
  expect_eq("count of rule 7 before the delete", longint'(pkt), 5000);

  for (int round = 1; round <= 3; round++) begin
    rnd_stop = 0;
    fork
      begin
        while (!rnd_stop) begin
          while (lk.outstanding() > 8) @(posedge clk);
          items.push_back(ct_look(7));
        end
      end
      begin
        env_idle(100);
        rnd_issue(rnd_simple_cmd(OP_DELETE, 7));
        env_idle($urandom_range(40, 0));
        rnd_issue(ct_insert_cmd(7, 200, ct_action(7, round)));
        rnd_wait_commands();
        env_idle(300);
        rnd_stop = 1;
      end
    join
    env_drain();
    ct_snapshot(7, 1'b0, pkt, bytes);
    $display("counter_clear_under_hits: round %0d, new rule 7 counted %0d packets", round, pkt);
  end
  foreach (items[i])
    if (items[i].done && items[i].result[RS_HIT] && items[i].result[RS_ACT_LSB+:64] == ct_action(
            7, 3
        ))
      new_hits++;
  expect_eq("count of the last rule 7", longint'(pkt), longint'(new_hits));
  ct_snapshot_check(9, 1'b0);
endtask

// ============================================================================
// Counter word errors
// ============================================================================

int ct_quiet_rid = -1;

// One flipped bit in a counter word under hits is corrected and changes no
// count. Two flipped bits restart that counter, set the sticky error of the
// rule ID and raise COUNTER_ERROR, while the other counter keeps its count.
// A hit within 4 cycles of an injection writes over it, so the injected rule
// ID is left alone from well before the injection until it is done.
task automatic ct_inject(int rid, bit bytes, int bit0, int bit1, bit two);
  ct_quiet_rid = rid;
  env_idle(LATENCY_LIMIT + 32);
  rv_inject(ET_COUNTER, {11'd0, bytes, 12'(rid)}, bit0, bit1, two);
  ct_quiet_rid = -1;
  env_idle(300);
endtask

task automatic counter_inject();
  bit [31:0] data;
  bit [63:0] pkt;
  bit [63:0] bytes;

  ct_setup(3);
  reg_wr(REG_IRQ_ENABLE, 32'h3F);
  env_set_line_rate();
  rnd_stop = 0;
  fork
    begin
      while (!rnd_stop) begin
        int rid = 1 + $urandom_range(2, 0);
        while (lk.outstanding() > 16) @(posedge clk);
        if (rid != ct_quiet_rid) void'(ct_look(rid));
        else @(posedge clk);
      end
    end
    begin
      env_idle(300);
      ct_inject(1, 1'b0, 5, 5, 1'b0);
      ct_inject(2, 1'b1, 70, 70, 1'b0);
      ct_inject(3, 1'b1, 3, 40, 1'b1);
      ct_inject(2, 1'b0, 0, 71, 1'b1);
      rnd_stop = 1;
    end
  join
  env_drain();
  for (int rid = 1; rid <= 3; rid++) ct_snapshot_check(rid, 1'b0);
  reg_rd(reg_err_sec(ET_COUNTER), data);
  reg_rd(reg_err_ded(ET_COUNTER), data);
  reg_rd(REG_LOG_STATUS, data);
  for (int n = 0; n < 4; n++) begin
    reg_rd(REG_LOG_HEAD0, data);
    reg_rd(REG_LOG_HEAD1, data);
    reg_wr(REG_LOG_POP, 0);
  end
  reg_rd(REG_IRQ_RAW, data);
  reg_rd(REG_IRQ_PENDING, data);
  checks++;
  if (sys.irq !== model.irq_expected()) env_fail("irq differs from IRQ_PENDING");

  // a clearing snapshot returns the error once and restarts both counters
  ct_snapshot_check(3, 1'b1);
  for (int n = 0; n < 100; n++) void'(ct_look(3, 64));
  env_drain();
  ct_snapshot(3, 1'b0, pkt, bytes);
  expect_eq("packets of rule 3 after the clearing snapshot", longint'(pkt), 100);
  expect_eq("bytes of rule 3 after the clearing snapshot", longint'(bytes), 6400);

  // an INSERT of rule ID 2 clears its error and counts from zero
  rnd_issue(rnd_simple_cmd(OP_DELETE, 2));
  rnd_issue(ct_insert_cmd(2, 102, ct_action(2, 1)));
  rnd_wait_commands();
  for (int n = 0; n < 50; n++) void'(ct_look(2, 100));
  env_drain();
  ct_snapshot(2, 1'b0, pkt, bytes);
  expect_eq("packets of rule 2 after its INSERT", longint'(pkt), 50);
  expect_eq("bytes of rule 2 after its INSERT", longint'(bytes), 5000);
endtask

// ============================================================================
// Reset under counted traffic
// ============================================================================

task automatic counter_reset();
  bit [63:0] pkt;
  bit [63:0] bytes;

  ct_setup(2);
  env_set_lk_rate(100);
  fork
    for (int n = 0; n < 3000; n++) begin
      while (lk.outstanding() > 16) @(posedge clk);
      void'(ct_look(1 + n % 2));
    end
    begin
      env_idle(1500);
      env.apply_reset(5);
    end
  join
  env.wait_init();
  env_idle(20);
  for (int rid = 1; rid <= 2; rid++) begin
    ct_snapshot(rid, 1'b0, pkt, bytes);
    expect_eq($sformatf("packets of rule %0d after reset", rid), longint'(pkt), 0);
  end

  // the same rules again count from zero
  reg_wr(reg_prof(CT_PROF, REG_PROF_CTRL), 32'h0);
  rnd_bind(0, CT_PROF);
  rnd_wait_commands();
  for (int rid = 1; rid <= 2; rid++) rnd_issue(ct_insert_cmd(rid, 100 + rid, ct_action(rid)));
  rnd_wait_commands();
  for (int n = 0; n < 500; n++) void'(ct_look(1 + n % 2, 100));
  env_drain();
  for (int rid = 1; rid <= 2; rid++) begin
    ct_snapshot(rid, 1'b1, pkt, bytes);
    expect_eq($sformatf("packets of rule %0d after reset and traffic", rid), longint'(pkt), 250);
    expect_eq($sformatf("bytes of rule %0d after reset and traffic", rid), longint'(bytes), 25000);
  end
endtask

// ============================================================================
// Registers
// ============================================================================

bit [15:0] rg_map[$];

function automatic void rg_map_init();
  bit [15:0] fixed[] = '{
      REG_ID,
      REG_VERSION,
      REG_CONFIG,
      REG_FEATURES,
      REG_CTRL,
      REG_STATUS,
      REG_IRQ_RAW,
      REG_IRQ_ENABLE,
      REG_IRQ_PENDING,
      REG_LOG_STATUS,
      REG_LOG_HEAD0,
      REG_LOG_HEAD1,
      REG_LOG_POP,
      REG_INJ_CTRL,
      REG_INJ_ADDR,
      REG_INJ_BITS,
      REG_SCRUB_IVL,
      REG_SCRUB_PASSES,
      REG_STAT_CMDS,
      REG_STAT_REFUSED,
      REG_STAT_MOVES,
      REG_STAT_UPD_MAX,
      REG_STAT_REBUILDS,
      REG_STAT_RBD_MAX,
      REG_STAT_BUBBLES,
      REG_STAT_LOOKUPS,
      REG_STAT_RESTORE,
      REG_SNAP_CTRL,
      REG_SNAP_STATUS,
      REG_SNAP_PKT_LO,
      REG_SNAP_PKT_HI,
      REG_SNAP_BYTE_LO,
      REG_SNAP_BYTE_HI
  };
  bit [15:0] prof_regs[] = '{
      REG_PROF_CTRL,
      REG_PROF_MISS_LO,
      REG_PROF_MISS_HI,
      REG_PROF_FAIL_LO,
      REG_PROF_FAIL_HI
  };
  rg_map.delete();
  foreach (fixed[i]) rg_map.push_back(fixed[i]);
  for (int i = 0; i < RANGES; i++) rg_map.push_back(reg_range(i));
  for (int q = 0; q < 8; q++) rg_map.push_back(reg_bind(q));
  for (int p = 0; p < PROFILES; p++)
  foreach (prof_regs[k]) rg_map.push_back(reg_prof(p, prof_regs[k]));
  for (int t = 0; t < 8; t++) begin
    rg_map.push_back(reg_err_sec(t));
    rg_map.push_back(reg_err_ded(t));
  end
endfunction

// offsets that name no register
bit [15:0] rg_holes[] = '{
    16'h0018,
    16'h001C,
    16'h002C,
    16'h0300,
    16'h0404,
    16'h0418,
    16'h0600,
    16'h0840,
    16'h0890,
    16'h090C,
    16'h0964,
    16'h0A18,
    16'h0FFC,
    16'hFFFC
};

task automatic rg_read_all();
  bit [31:0] data;
  foreach (rg_map[i]) reg_rd(rg_map[i], data);
  foreach (rg_holes[i]) reg_rd(rg_holes[i], data);
endtask

// RW registers take random data under random strobes, and every other
// register ignores the write (IRQ_RAW clears what is written as 1)
task automatic rg_write_all();
  bit [31:0] data;
  bit [ 1:0] resp;
  foreach (rg_map[i]) begin
    bit [15:0] a = rg_map[i];
    bit [31:0] v = $urandom();
    bit [ 3:0] strb = 4'($urandom_range(15, 1));
    // key types stay legal, GO bits and STATS_CLEAR are left alone
    if (a >= REG_PROF_BASE && a < REG_PROF_BASE + REG_PROF_STRIDE * PROFILES &&
        (a - REG_PROF_BASE) % REG_PROF_STRIDE == REG_PROF_CTRL)
      v[1:0] = 2'($urandom_range(2, 0));
    if (a inside {REG_INJ_CTRL, REG_SNAP_CTRL}) v[31] = 1'b0;
    if (a == REG_CTRL) v[1] = 1'b0;
    env_reg_write(a, v, strb, resp);
    reg_rd(a, data);
  end
  foreach (rg_holes[i]) begin
    env_reg_write(rg_holes[i], $urandom(), 4'hF, resp);
    reg_rd(rg_holes[i], data);
  end
endtask

task automatic registers();
  bit            [31:0] data;
  bit            [ 1:0] resp;
  bit                   ok;
  acl_axil_write        w;
  acl_cmd_item          item;
  longint               upd_max = 0;

  rg_map_init();

  // an access in the first cycle after reset, reads and writes together
  axil.max_delay = 0;
  env.apply_reset(9);
  fork
    begin
      axil.read(REG_FEATURES, data, resp, ok);
      checks++;
      if (!ok || axil.last_ar_handshake > env.logic_out_of_reset + 2)
        env_fail("read in the first cycle after reset not taken at once");
      expect_eq("FEATURES in the first cycle", longint'(data), longint'(model.features));
    end
    begin
      axil.write(REG_IRQ_ENABLE, 32'h3F, 4'hF, w);
      checks++;
      if (!w.done || w.w_handshake > env.logic_out_of_reset + 2)
        env_fail("write in the first cycle after reset not taken at once");
    end
  join
  axil.max_delay = 2;
  reg_rd(REG_IRQ_ENABLE, data);
  env.wait_init();

  // reset values, then access types under random data and strobes
  env.apply_reset(4);
  env.wait_init();
  rg_read_all();
  rg_write_all();
  rg_read_all();

  // W1C: a refused command raises CMD_REFUSED
  env_reg_write(REG_IRQ_RAW, 32'h3F, 4'hF, resp);
  env_reg_write(REG_IRQ_ENABLE, 32'h3F, 4'hF, resp);
  env_cmd_start(rnd_simple_cmd(OP_DELETE, 17), item);
  env_cmd_done(item);
  env_idle(4);
  reg_rd(REG_IRQ_RAW, data);
  reg_rd(REG_IRQ_PENDING, data);
  checks++;
  if (sys.irq !== 1'b1) env_fail("irq low with CMD_REFUSED pending");
  env_reg_write(REG_IRQ_RAW, 32'h0000_FFEF, 4'hF, resp);
  reg_rd(REG_IRQ_RAW, data);
  env_reg_write(REG_IRQ_RAW, 32'h0000_0010, 4'hE, resp);
  reg_rd(REG_IRQ_RAW, data);
  env_reg_write(REG_IRQ_RAW, 32'h0000_0010, 4'h1, resp);
  reg_rd(REG_IRQ_RAW, data);
  env_idle(2);
  checks++;
  if (sys.irq !== 1'b0) env_fail("irq high with nothing pending");

  // SLVERR: key type 3, key type change of a bound profile, and every high
  // half while the staging register holds a double-bit error
  reg_wr(reg_prof(2, REG_PROF_CTRL), 32'h3, RESP_SLVERR);
  reg_wr(reg_prof(2, REG_PROF_CTRL), 32'h0);
  rnd_issue(rnd_simple_cmd(OP_BIND, 0, 2, 0));
  rnd_wait_commands();
  reg_wr(reg_prof(2, REG_PROF_CTRL), 32'h2, RESP_SLVERR);
  reg_wr(reg_prof(2, REG_PROF_CTRL), 32'hF0);
  rv_inject(ET_CONFIG, 24'h0600, 1, 9, 1'b1);
  reg_wr(reg_prof(2, REG_PROF_MISS_HI), 32'h1, RESP_SLVERR);
  reg_wr(reg_prof(7, REG_PROF_FAIL_HI), 32'h1, RESP_SLVERR);
  reg_wr(reg_prof(2, REG_PROF_MISS_LO), 32'h5555, RESP_OKAY, 4'h3);
  reg_wr(reg_prof(2, REG_PROF_MISS_HI), 32'h1, RESP_SLVERR);
  reg_wr(reg_prof(2, REG_PROF_MISS_LO), 32'h5555_AAAA);
  reg_wr(reg_prof(2, REG_PROF_MISS_HI), 32'h1);
  reg_rd(reg_prof(2, REG_PROF_MISS_LO), data);
  reg_rd(reg_err_ded(ET_CONFIG), data);
  reg_wr(reg_err_ded(ET_CONFIG), 32'h0, RESP_OKAY, 4'h1);
  reg_rd(reg_err_ded(ET_CONFIG), data);
  reg_rd(REG_LOG_STATUS, data);
  reg_rd(REG_LOG_HEAD0, data);
  reg_rd(REG_LOG_HEAD1, data);
  reg_wr(REG_LOG_POP, 32'h0);
  reg_rd(REG_LOG_POP, data);
  reg_rd(REG_LOG_STATUS, data);

  // statistics: commands, refusals and lookups at rest, then cleared
  reg_wr(REG_CTRL, 32'h0000_0003);
  reg_rd(REG_CTRL, data);
  for (int n = 0; n < 6; n++) begin
    bit [383:0] value = '0;
    bit [383:0] mask = '0;
    value[K4_SIP_LSB+:32] = 32'(n);
    mask[K4_SIP_LSB+:32]  = '1;
    env_cmd_start(rnd_rule_cmd(OP_INSERT, 40 + n % 4, 2, 1'b0, 16'(n), rnd_action(), value, mask),
                  item);
    env_cmd_done(item);
    if (item.cpl_seen && item.cpl_first_valid - item.first_beat > upd_max)
      upd_max = item.cpl_first_valid - item.first_beat;
  end
  for (int n = 0; n < 300; n++) void'(lk.send(hdr_pack(hdr_random()), lk_user(n % 3, 64)));
  env_drain();
  reg_rd(REG_STAT_CMDS, data);
  reg_rd(REG_STAT_REFUSED, data);
  reg_rd(REG_STAT_LOOKUPS, data);
  reg_rd(REG_STAT_UPD_MAX, data);
  checks++;
  if (data == 0 || longint'(data) > upd_max + 1)
    env_fail($sformatf("STAT_UPD_MAX %0d, the longest command seen took %0d cycles", data, upd_max
             ));
  reg_wr(REG_CTRL, 32'h0000_0003);
  reg_rd(REG_CTRL, data);
  for (int i = 0; i < 10; i++) reg_rd(REG_STAT_CMDS + 16'(4 * i), data);
  rg_read_all();
endtask

// ============================================================================
// Dispatcher
// ============================================================================

task automatic counter_test(input string name, output bit known);
  known = 1'b1;
  case (name)
    "counter_repeat":           counter_repeat();
    "counter_snapshot":         counter_snapshot();
    "counter_clear_under_hits": counter_insert_clear();
    "counter_inject":           counter_inject();
    "counter_reset":            counter_reset();
    "registers":                registers();
    default:                    known = 1'b0;
  endcase
endtask
