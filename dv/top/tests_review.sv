// ============================================================================
// tests_review.sv: review-case tests of the top level
// ============================================================================

// ============================================================================
// Common steps
// ============================================================================

bit rv_stop;

task automatic rv_status(string what, acl_cmd_item item, bit [7:0] expected);
  env_cmd_done(item);
  if (!item.cpl_seen) return;
  expect_eq({what, " status"}, longint'(item.cpl_beats[0][CPL_STATUS_LSB+:8]), longint'(expected));
endtask

task automatic rv_command(string what, cmd_beats_t beats, bit [7:0] expected);
  acl_cmd_item item;
  env_cmd_start(beats, item);
  rv_status(what, item, expected);
endtask

// a command whose status the model alone checks; LOST_RECORD answers counted
task automatic rv_command_any(cmd_beats_t beats, ref int lost);
  acl_cmd_item item;
  env_cmd_start(beats, item);
  env_cmd_done(item);
  if (item.cpl_seen && item.cpl_beats[0][CPL_STATUS_LSB+:8] == ST_LOST_RECORD) lost++;
endtask

function automatic cmd_beats_t rv_action_only(int rid, int prof, bit [63:0] act);
  cmd_t c = cmd_zero();
  c.op      = OP_MODIFY;
  c.tag     = 16'($urandom());
  c.rid     = 12'(rid);
  c.prof    = 4'(prof);
  c.actonly = 1'b1;
  c.act     = act;
  return cmd_pack(c);
endfunction

// injection into any table, done when GO reads 0
task automatic rv_inject(bit [2:0] table_id, bit [23:0] addr, int bit0, int bit1, bit two);
  acl_axil_write        w;
  bit            [31:0] data;
  bit            [ 1:0] resp;
  bit                   ok;
  longint               start;
  reg_wr(REG_INJ_ADDR, {8'd0, addr});
  reg_wr(REG_INJ_BITS, {16'(bit1), 16'(bit0)});
  axil.write(REG_INJ_CTRL, {1'b1, 26'd0, two, 1'b0, table_id}, 4'hF, w);
  start = sys.cycle;
  do begin
    axil.read(REG_INJ_CTRL, data, resp, ok);
    if (sys.cycle - start > 2000) begin
      env_fail($sformatf(
               "injection into table %0d at 0x%06h still busy after 2000 cycles", table_id, addr));
      return;
    end
  end while (ok && data[INJ_GO]);
  w.effect_by = sys.cycle;
  env_idle(8);
endtask

// ============================================================================
// Review case: full modify re-ranks a rule
// ============================================================================

// Rule X (SIP only) and rule Y (SIP and DIP) overlap. Key K1 matches both,
// key K2 only X, and rule Z (all wildcard, lowest) catches K2 if X vanished.
// Each round changes X by one command while K1 and K2 lookups run back to
// back, and every result is sorted into the table before or after it.
typedef struct {
  int        rid;
  bit [63:0] act;
} rv_answer_t;

int rv_old_only;
int rv_new_only;
int rv_in_window;

function automatic rv_answer_t rv_ans(int rid, bit [63:0] act);
  rv_answer_t a;
  a.rid = rid;
  a.act = act;
  return a;
endfunction

function automatic bit rv_is(rs_beat_t r, rv_answer_t a);
  return r[RS_HIT] && int'(r[RS_RID_LSB+:RS_RID_W]) == a.rid && r[RS_ACT_LSB+:64] == a.act;
endfunction

task automatic rv_sort_round(string what, acl_cmd_item item, acl_lk_item looks[$],
                             rv_answer_t old_k1, rv_answer_t new_k1, rv_answer_t old_k2,
                             rv_answer_t new_k2);
  bit seen_new = 1'b0;
  if (!item.cpl_seen) return;
  foreach (looks[i]) begin
    acl_lk_item l = looks[i];
    bit         k1 = (i % 2 == 0);
    bit         is_old;
    bit         is_new;
    if (!l.done) continue;
    is_old = rv_is(l.result, k1 ? old_k1 : old_k2);
    is_new = rv_is(l.result, k1 ? new_k1 : new_k2);
    checks++;
    if (!is_old && !is_new) begin
      env_fail(
          $sformatf(
          "%s: lookup %0d (K%0d) saw neither table: %s", what, l.seq, k1 ? 1 : 2, rs_str(l.result)
          ));
      continue;
    end
    if (l.accept > item.cpl_first_valid && !is_new)
      env_fail($sformatf(
               "%s: lookup %0d accepted after the completion saw the old table", what, l.seq));
    if (l.accept <= item.first_beat - CMD_OLD_WINDOW && !is_old)
      env_fail($sformatf(
               "%s: lookup %0d accepted %0d cycles before the command saw the new table",
               what,
               l.seq,
               item.first_beat - l.accept
               ));
    if (is_old && !is_new && seen_new)
      env_fail($sformatf(
               "%s: lookup %0d saw the old table after an earlier one saw the new", what, l.seq));
    if (is_new && !is_old) seen_new = 1'b1;
    if (is_old && !is_new) rv_old_only++;
    if (is_new && !is_old) rv_new_only++;
    if (l.accept > item.first_beat - CMD_OLD_WINDOW && l.accept <= item.cpl_first_valid)
      rv_in_window++;
  end
endtask

task automatic review_modify_rerank(int rounds);
  int           prof = 1;
  int           rid_x = 10;
  int           rid_y = 11;
  int           rid_z = 12;
  bit   [ 63:0] act_y = 64'h0000_0B0B_0000_0011;
  bit   [ 15:0] prio_y = 16'd100;
  bit   [ 15:0] prio_x = 16'd200;
  bit   [ 63:0] act_x = 64'h0000_0A0A_0000_0010;
  bit   [383:0] value_x = '0;
  bit   [383:0] mask_x = '0;
  bit   [383:0] value_y = '0;
  bit   [383:0] mask_y = '0;
  hdr_t         k1 = hdr_random();
  hdr_t         k2;
  int           kinds                           [3] = '{0, 0, 0};

  start_block();
  rnd_fields_init();
  rnd_status_count.delete();
  rnd_cmd_limit = 4;
  rv_old_only   = 0;
  rv_new_only   = 0;
  rv_in_window  = 0;
  reg_wr(reg_prof(prof, REG_PROF_CTRL), {24'd0, 6'd0, KTYPE_IPV4});
  set_action(prof, REG_PROF_MISS_LO, 64'h0000_0E0E_0000_00FF);
  rnd_bind(0, prof);
  rnd_wait_commands();

  k1.hvalid = 8'h0A;
  k2 = k1;
  k2.dip[0] = !k1.dip[0];
  value_x[K4_SIP_LSB+:32] = k1.sip[31:0];
  mask_x[K4_SIP_LSB+:32] = '1;
  value_y = value_x;
  mask_y = mask_x;
  value_y[K4_DIP_LSB+:32] = k1.dip[31:0];
  mask_y[K4_DIP_LSB+:32] = '1;

  rnd_issue(rnd_rule_cmd(OP_INSERT, rid_z, prof, 1'b0, 16'd0, 64'h0000_0F0F_0000_0012, '0, '0));
  rnd_issue(rnd_rule_cmd(OP_INSERT, rid_y, prof, 1'b0, prio_y, act_y, value_y, mask_y));
  rnd_issue(rnd_rule_cmd(OP_INSERT, rid_x, prof, 1'b0, prio_x, act_x, value_x, mask_x));
  rnd_wait_commands();

  for (int round = 0; round < rounds; round++) begin
    int                 kind = $urandom_range(2, 0);
    int                 lead = $urandom_range(60, 0);
    bit          [15:0] prio_new = prio_x;
    bit          [63:0] act_new = {32'h0000_0A0A, 16'(round), 16'h0010};
    cmd_beats_t         beats;
    acl_cmd_item        item;
    acl_lk_item         looks                                           [$];
    rv_answer_t         old_k1;
    rv_answer_t         new_k1;
    string              what;

    // 0: cross Y, 1: same priority (gap middle is the old copy), 2: action only
    if (round < 3) kind = round;
    kinds[kind]++;
    if (kind == 0) prio_new = (prio_x > prio_y) ? 16'd50 : 16'd200;
    if (kind == 2) beats = rv_action_only(rid_x, prof, act_new);
    else beats = rnd_rule_cmd(OP_MODIFY, rid_x, prof, 1'b0, prio_new, act_new, value_x, mask_x);
    what = $sformatf(
        "round %0d (%s, priority %0d to %0d)",
        round,
        (kind == 2) ? "action only" : "full modify",
        prio_x,
        prio_new
    );

    old_k1 = (prio_x > prio_y) ? rv_ans(rid_x, act_x) : rv_ans(rid_y, act_y);
    new_k1 = (prio_new > prio_y) ? rv_ans(rid_x, act_new) : rv_ans(rid_y, act_y);

    env_set_rs_ready((round % 4 == 3) ? 50 : 100);
    env_set_cpl_ready((round % 3 == 2) ? 30 : 100);
    rv_stop = 1'b0;
    fork
      begin
        int n = 0;
        while (!rv_stop || n % 2 == 1) begin
          while (lk.outstanding() > 4) @(posedge clk);
          looks.push_back(lk.send(hdr_pack((n % 2 == 0) ? k1 : k2), lk_user(prof, 64 + n % 2)));
          n++;
        end
      end
      begin
        env_idle(lead);
        env_cmd_start(beats, item);
        env_cmd_done(item);
        env_idle(40);
        rv_stop = 1'b1;
      end
    join
    env_drain();

    rv_status(what, item, ST_OK);
    rv_sort_round(what, item, looks, old_k1, new_k1, rv_ans(rid_x, act_x), rv_ans(rid_x, act_new));
    prio_x = prio_new;
    act_x  = act_new;
  end

  // the rule's own answer and place at rest
  rnd_issue(rnd_simple_cmd(OP_READ, rid_x));
  rnd_issue(rnd_simple_cmd(OP_READ, rid_y));
  rnd_wait_commands();
  $display("modify_rerank: %0d crossing, %0d same-priority and %0d action-only modifies", kinds[0],
           kinds[1], kinds[2]);
  $display("modify_rerank: lookups with the old table only %0d, new only %0d, in the window %0d",
           rv_old_only, rv_new_only, rv_in_window);
  checks++;
  if (rv_old_only == 0 || rv_new_only == 0 || rv_in_window == 0)
    env_fail("the lookups did not straddle the modifies");
endtask

// ============================================================================
// Review case: configuration protection with both pair kinds
// ============================================================================

localparam int RV_DAMAGE_HOLD = 128;
localparam bit [15:0] RV_STAGING = 16'h0600;

// an action as the model holds it
function automatic bit [63:0] rv_action(int prof, bit [15:0] lo_offset);
  acl_cfg c = model.cfg_now();
  return (lo_offset == REG_PROF_MISS_LO) ? c.miss[prof] : c.fail[prof];
endfunction

// One bit, then two bits into one register under traffic. While damaged the
// pair bindings must read unchanged and a bound control register must still
// refuse KTYPE 3. The rewrite's response must wait out the damage mark.
task automatic rv_damage(string what, bit [15:0] offset, int width, int prof, bit is_action,
                         bit bound_ctrl);
  bit            [31:0] data;
  bit            [31:0] rewrite = 32'd0;
  bit            [63:0] act = 64'd0;
  int                   b0 = $urandom_range(width - 1, 0);
  int                   b1 = (b0 + 1 + $urandom_range(width - 2, 0)) % width;
  acl_axil_write        w;
  longint               held;

  if (is_action) act = rv_action(prof, offset - reg_prof(prof, 16'h0));
  else if (offset < REG_PROF_BASE) rewrite = model.range_value((offset - REG_RANGE_BASE) / 4);
  else rewrite = {24'd0, model.prof_ctrl(prof)};

  rv_inject(ET_CONFIG, {8'd0, offset}, b0, b0, 1'b0);
  env_idle(300);
  reg_rd(REG_ERR_BASE + 8 * ET_CONFIG, data);
  reg_rd(REG_LOG_HEAD0, data);
  reg_rd(REG_LOG_HEAD1, data);
  reg_wr(REG_LOG_POP, 0);
  reg_rd(offset, data);

  rv_inject(ET_CONFIG, {8'd0, offset}, b0, b1, 1'b1);
  env_idle(400);
  for (int q = 0; q < PAIRS; q++) reg_rd(reg_bind(q), data);
  reg_rd(REG_ERR_BASE + 8 * ET_CONFIG + 4, data);
  reg_rd(REG_LOG_HEAD0, data);
  reg_rd(REG_LOG_HEAD1, data);
  reg_wr(REG_LOG_POP, 0);
  if (bound_ctrl) reg_wr(offset, {rewrite[31:2], 2'b11}, RESP_SLVERR);
  env_idle(200);

  // rewrite; an action is staged low half first
  if (is_action) begin
    reg_wr(offset, act[31:0]);
    axil.write(offset + 16'h4, act[63:32], 4'hF, w);
  end else axil.write(offset, rewrite, 4'hF, w);
  held = w.b_first - ((w.aw_handshake > w.w_handshake) ? w.aw_handshake : w.w_handshake);
  $display("pair_protect: %s, bits %0d and %0d, rewrite answered after %0d cycles", what, b0, b1,
           held);
  expect_eq({what, " rewrite response"}, longint'(w.resp), longint'(RESP_OKAY));
  checks++;
  if (held < RV_DAMAGE_HOLD)
    env_fail($sformatf(
             "%s: rewrite answered %0d cycles after it, before the damage mark cleared", what, held
             ));
  env_idle(300);
endtask

// Injections addressed to a _HI offset reach no code word and must count, log
// and change nothing.
task automatic rv_no_effect(string what, bit [15:0] offset);
  bit [31:0] sec_before;
  bit [31:0] ded_before;
  bit [31:0] log_before;
  bit [31:0] data;
  reg_rd(REG_ERR_BASE + 8 * ET_CONFIG, sec_before);
  reg_rd(REG_ERR_BASE + 8 * ET_CONFIG + 4, ded_before);
  reg_rd(REG_LOG_STATUS, log_before);
  rv_inject(ET_CONFIG, {8'd0, offset}, 0, 0, 1'b0);
  rv_inject(ET_CONFIG, {8'd0, offset}, 1, 2, 1'b1);
  env_idle(400);
  reg_rd(REG_ERR_BASE + 8 * ET_CONFIG, data);
  expect_eq({what, ": single-bit errors counted"}, longint'(data), longint'(sec_before));
  reg_rd(REG_ERR_BASE + 8 * ET_CONFIG + 4, data);
  expect_eq({what, ": double-bit errors counted"}, longint'(data), longint'(ded_before));
  reg_rd(REG_LOG_STATUS, data);
  expect_eq({what, ": log entries"}, longint'(data), longint'(log_before));
  for (int q = 0; q < PAIRS; q++) reg_rd(reg_bind(q), data);
endtask

// One bit, then two bits into the staging register. Two bits refuse every
// _HI write until a _LO register is written with every byte strobe.
task automatic rv_staging(int prof);
  bit [31:0] data;
  reg_wr(reg_prof(prof, REG_PROF_MISS_LO), 32'h5151_0C0C);
  rv_inject(ET_CONFIG, {8'd0, RV_STAGING}, 6, 6, 1'b0);
  reg_wr(reg_prof(prof, REG_PROF_MISS_HI), 32'h0000_7C7C);
  reg_rd(reg_prof(prof, REG_PROF_MISS_LO), data);
  expect_eq("low half staged through a single-bit error", longint'(data), longint'(32'h5151_0C0C));
  reg_rd(REG_LOG_HEAD1, data);
  reg_wr(REG_LOG_POP, 0);

  reg_wr(reg_prof(prof, REG_PROF_FAIL_LO), 32'h6262_0D0D);
  rv_inject(ET_CONFIG, {8'd0, RV_STAGING}, 3, 35, 1'b1);
  reg_wr(reg_prof(prof, REG_PROF_FAIL_HI), 32'h0000_8D8D, RESP_SLVERR);
  reg_wr(reg_prof(prof, REG_PROF_MISS_HI), 32'h0000_8D8D, RESP_SLVERR);
  reg_wr(reg_prof(prof, REG_PROF_MISS_LO), 32'h0000_AAAA, RESP_OKAY, 4'b0011);
  reg_wr(reg_prof(prof, REG_PROF_FAIL_HI), 32'h0000_8D8D, RESP_SLVERR);
  reg_rd(REG_ERR_BASE + 8 * ET_CONFIG + 4, data);
  reg_rd(REG_LOG_HEAD0, data);
  reg_rd(REG_LOG_HEAD1, data);
  reg_wr(REG_LOG_POP, 0);
  env_idle(200);
  reg_wr(reg_prof(prof, REG_PROF_FAIL_LO), 32'h7373_0E0E);
  reg_wr(reg_prof(prof, REG_PROF_FAIL_HI), 32'h0000_9E9E);
  env_idle(200);
endtask

task automatic review_pair_protect();
  int        prof_a = 1;
  int        prof_b = 2;
  int        prof_c = 3;
  bit [31:0] data;

  start_block();
  rnd_fields_init();
  rnd_profiles.delete();
  rnd_profiles.push_back(prof_a);
  rnd_profiles.push_back(prof_b);
  rnd_profiles.push_back(prof_c);
  rnd_status_count.delete();
  rnd_stop = 0;
  rnd_cmd_limit = 4;
  reg_wr(REG_IRQ_ENABLE, 32'h3F);
  rnd_setup_profile(prof_a, KTYPE_IPV4);
  rnd_setup_profile(prof_b, KTYPE_IPV6);
  rnd_setup_profile(prof_c, KTYPE_L2);
  for (int i = 0; i < RANGES; i++) rnd_range_rewrite(i);
  rnd_bind(0, prof_a);
  rnd_bind(PAIRS - 1, prof_b);
  for (int n = 0; n < 40; n++) rnd_command((n % 2) ? prof_b : prof_a, 60);
  rnd_wait_commands();
  for (int q = 0; q < PAIRS; q++) reg_rd(reg_bind(q), data);

  env_set_line_rate();
  fork
    rnd_lookups(85);
    begin
      // a narrow and a wide profile, then range checkers on both sides
      rv_damage("narrow profile control", reg_prof(prof_a, REG_PROF_CTRL), 8 + 5, prof_a, 1'b0,
                1'b1);
      rv_damage("wide profile control", reg_prof(prof_b, REG_PROF_CTRL), 8 + 5, prof_b, 1'b0, 1'b1);
      rv_damage("wide profile miss action", reg_prof(prof_b, REG_PROF_MISS_LO), 64 + 8, prof_b,
                1'b1, 1'b0);
      rv_damage("narrow profile fail-safe action", reg_prof(prof_a, REG_PROF_FAIL_LO), 64 + 8,
                prof_a, 1'b1, 1'b0);
      rv_damage("source port checker", reg_range(3), 32 + 7, 0, 1'b0, 1'b0);
      rv_damage("destination port checker", reg_range(RG_DPORT_FIRST + 1), 32 + 7, 0, 1'b0, 1'b0);

      // Injections that reach no code word. The BIND offsets reach the pair
      // binding copies and are tested by lost_binding_repair.
      rv_no_effect("miss action high half", reg_prof(prof_a, REG_PROF_MISS_HI));
      rv_no_effect("fail-safe action high half", reg_prof(prof_b, REG_PROF_FAIL_HI));

      // the staging register, through the unbound profile whose miss and
      // fail-safe actions every one of its lookups shows
      rv_staging(prof_c);

      // A staged low half survives an injection into another profile's
      // action and is taken by the next high half write.
      reg_wr(reg_prof(prof_c, REG_PROF_MISS_LO), 32'h5252_0C0C);
      rv_inject(ET_CONFIG, {8'd0, reg_prof(prof_a, REG_PROF_MISS_LO)}, 3, 40, 1'b1);
      reg_wr(reg_prof(prof_c, REG_PROF_MISS_HI), 32'h0000_7D7D);
      reg_rd(reg_prof(prof_c, REG_PROF_MISS_LO), data);
      expect_eq("miss action of the unbound profile, low half", longint'(data),
                longint'(32'h5252_0C0C));
      env_idle(300);
      set_action(prof_a, REG_PROF_MISS_LO, {$urandom(), $urandom()});
      env_idle(300);
      rnd_stop = 1;
    end
  join
  env_drain();
  rnd_check_at_rest();
  rnd_report(test_name);
endtask

// ============================================================================
// Review case: lost shadow records
// ============================================================================

function automatic bit [383:0] rv_sip_rule(hdr_t h, output bit [383:0] mask);
  bit [383:0] value = '0;
  mask = '0;
  value[K4_SIP_LSB+:32] = h.sip[31:0];
  mask[K4_SIP_LSB+:32] = '1;
  return value;
endfunction

// Double-bit errors in the shadow records of two rules while their lookups
// run. READ and action-only MODIFY of a lost rule must answer LOST_RECORD, a
// full MODIFY must rewrite it and a DELETE must remove it.
task automatic review_lost_record();
  int                 prof = 1;
  int                 rid_a = 201;
  int                 rid_x = 202;
  int                 rid_b = 203;
  hdr_t               h           [3];
  bit         [383:0] value;
  bit         [383:0] mask;
  acl_lk_item         looks       [$];
  int                 pos;

  model.inject_present[ET_SHADOW] = 1'b1;
  start_block();
  rnd_status_count.delete();
  rnd_cmd_limit = 4;
  reg_wr(REG_IRQ_ENABLE, 32'h3F);
  reg_wr(reg_prof(prof, REG_PROF_CTRL), {24'd0, 6'd0, KTYPE_IPV4});
  rnd_bind(0, prof);
  foreach (h[i]) begin
    h[i] = hdr_random();
    h[i].hvalid = 8'h0A;
    value = rv_sip_rule(h[i], mask);
    rnd_issue(rnd_rule_cmd(
              OP_INSERT,
              rid_a + i,
              prof,
              1'b0,
              16'(300 - 100 * i),
              {
                32'h0000_00A0, 32'(rid_a + i)
              },
              value,
              mask
              ));
  end
  rnd_wait_commands();

  env_set_lk_rate(60);
  rv_stop = 1'b0;
  fork
    while (!rv_stop) begin
      while (lk.outstanding() > 8) @(posedge clk);
      looks.push_back(lk.send(hdr_pack(h[$urandom_range(2, 0)]), lk_user(prof, 100)));
    end
    begin
      // lose X's record; the rule keeps answering lookups
      pos = model.rid_rule[rid_x].pos;
      rv_inject(ET_SHADOW, acl_model::shadow_addr(pos / SLOTS, pos % SLOTS), 0, 1, 1'b1);
      env_idle(200);
      rv_command("READ of the lost rule", rnd_simple_cmd(OP_READ, rid_x), ST_LOST_RECORD);
      rv_command("action-only MODIFY of the lost rule", rv_action_only(
                 rid_x, prof, 64'h0000_00B0_0000_0202), ST_LOST_RECORD);
      rv_command("READ of a neighbour", rnd_simple_cmd(OP_READ, rid_a), ST_OK);
      env_idle(200);

      // a full MODIFY rewrites it, after which it reads back
      value = rv_sip_rule(h[1], mask);
      rv_command("full MODIFY of the lost rule", rnd_rule_cmd(
                 OP_MODIFY, rid_x, prof, 1'b0, 16'd200, 64'h0000_00C0_0000_0202, value, mask),
                 ST_OK);
      rv_command("READ after the rewrite", rnd_simple_cmd(OP_READ, rid_x), ST_OK);
      rv_command("action-only MODIFY after the rewrite", rv_action_only(
                 rid_x, prof, 64'h0000_00D0_0000_0202), ST_OK);
      env_idle(200);

      // lose B's record; DELETE is still accepted
      pos = model.rid_rule[rid_b].pos;
      rv_inject(ET_SHADOW, acl_model::shadow_addr(pos / SLOTS, pos % SLOTS), 2, 5, 1'b1);
      env_idle(200);
      rv_command("READ of the second lost rule", rnd_simple_cmd(OP_READ, rid_b), ST_LOST_RECORD);
      rv_command("DELETE of the lost rule", rnd_simple_cmd(OP_DELETE, rid_b), ST_OK);
      rv_command("READ after the delete", rnd_simple_cmd(OP_READ, rid_b), ST_RID_UNKNOWN);
      env_idle(200);
      rv_stop = 1'b1;
    end
  join
  env_drain();
  model.inject_present[ET_SHADOW] = 1'b0;
  $display("lost_record: %0d lookups while records were lost and rewritten", looks.size());
endtask

// Double-bit error in the rule ID map entry of a rule in use and of a free
// rule ID: every rule command on either waits for the map scan and is
// answered from the rebuilt entry, while lookups keep hitting the rule. A
// single-bit error changes nothing.
task automatic review_lost_rid_map();
  int           prof = 1;
  int           rid_a = 301;
  int           rid_x = 302;
  int           rid_free = 333;
  int           lost_seen = 0;
  int           rebuilt_lost = 0;
  hdr_t         h                [2];
  bit   [383:0] value;
  bit   [383:0] mask;

  model.inject_present[ET_RIDMAP] = 1'b1;
  start_block();
  rnd_status_count.delete();
  rnd_cmd_limit = 4;
  reg_wr(reg_prof(prof, REG_PROF_CTRL), {24'd0, 6'd0, KTYPE_IPV4});
  rnd_bind(0, prof);
  foreach (h[i]) begin
    h[i] = hdr_random();
    h[i].hvalid = 8'h0A;
    value = rv_sip_rule(h[i], mask);
    rnd_issue(rnd_rule_cmd(
              OP_INSERT,
              rid_a + i,
              prof,
              1'b0,
              16'(200 - 100 * i),
              {
                32'h0000_00A1, 32'(rid_a + i)
              },
              value,
              mask
              ));
  end
  rnd_wait_commands();
  env_set_lk_rate(60);
  rv_stop = 1'b0;
  fork
    while (!rv_stop) begin
      while (lk.outstanding() > 8) @(posedge clk);
      void'(lk.send(hdr_pack(h[$urandom_range(1, 0)]), lk_user(prof, 80)));
    end
    begin
      rv_inject(ET_RIDMAP, 24'(rid_a), 4, 4, 1'b0);
      env_idle(100);
      rv_command("READ after a single-bit error", rnd_simple_cmd(OP_READ, rid_a), ST_OK);

      rv_inject(ET_RIDMAP, 24'(rid_x), 1, 7, 1'b1);
      rv_inject(ET_RIDMAP, 24'(rid_free), 0, 12, 1'b1);
      env_idle(100);
      value = rv_sip_rule(h[1], mask);
      rv_command("READ of the damaged entry", rnd_simple_cmd(OP_READ, rid_x), ST_OK);
      rv_command("INSERT of a free rule ID with a damaged entry", rnd_rule_cmd(
                 OP_INSERT, rid_free, prof, 1'b0, 16'd50, 64'h1, value, mask), ST_OK);

      rv_command_any(rv_action_only(rid_x, prof, 64'h0000_00B1_0000_0302), lost_seen);
      rv_command_any(rnd_rule_cmd(OP_MODIFY, rid_x, prof, 1'b0, 16'd100, 64'h1, value, mask),
                     lost_seen);
      rv_command_any(rnd_simple_cmd(OP_DELETE, rid_x), lost_seen);
      rv_command_any(rnd_rule_cmd(OP_INSERT, rid_x, prof, 1'b0, 16'd100, 64'h1, value, mask),
                     lost_seen);
      rv_command("READ of the healthy rule", rnd_simple_cmd(OP_READ, rid_a), ST_OK);
      expect_eq("later commands on the rebuilt entry answering LOST_RECORD", lost_seen, 0);

      // both entries rebuilt well within the wait
      env_idle(2000);
      rv_command_any(rnd_simple_cmd(OP_READ, rid_x), rebuilt_lost);
      rv_command_any(rnd_simple_cmd(OP_READ, rid_free), rebuilt_lost);
      expect_eq("commands on rebuilt entries answering LOST_RECORD", rebuilt_lost, 0);
      env_idle(200);
      rv_stop = 1'b1;
    end
  join
  env_drain();
  model.inject_present[ET_RIDMAP] = 1'b0;
endtask

// ============================================================================
// Moves under output stalls
// ============================================================================

// Profile 1 on every pair at 80%, then inserts one after another at the
// priority of the rule in the middle until one free position in 32 is left,
// so that most inserts move rules or make restoration move them. Lookups aim at the rules around the place
// while the result stream stalls, in long runs and then at random, so that
// the action, column and valid tokens of a move enter behind stalled slots.
task automatic review_move_after_stall(int inserts);
  int                 prof = 1;
  int                 positions;
  int                 target;
  int                 placed = 0;
  int                 middle;
  longint             took            [$];
  longint             moves_before;
  longint             restores_before;
  longint             restores_after;
  longint             moves;
  longint             accepted_before;
  longint             results_before;
  acl_rule            q               [$];
  bit          [15:0] prio;
  acl_cmd_item        item;

  upd_setup(prof, 1'b0, 80, positions, target);
  if (inserts > positions - target - positions / 32) inserts = positions - target - positions / 32;
  model.rules_of(prof, q);
  q.sort(r) with (r.prio);
  middle = q.size() / 2;
  prio   = q[middle].prio;
  foreach (q[i]) if (i >= middle - 12 && i <= middle + 12) upd_focus.push_back(q[i]);

  moves_before = upd_moves_reported();
  upd_restores(restores_before);
  accepted_before = env.lk.count_accepted;
  results_before  = env.rs.count;
  env_set_line_rate();
  env.rs.ready.mode = RDY_LONG;
  rnd_stop = 0;
  fork
    begin
      for (int n = 0; n < inserts; n++) begin
        int rid = upd_free_rid();
        if (n == inserts / 2) env_set_rs_ready(40);
        upd_one(upd_insert_cmd(prof, rid, prio), OP_INSERT, rid, took, item);
        if (upd_ok(item)) begin
          placed++;
          upd_focus.push_back(model.rid_rule[rid]);
        end
      end
      rnd_stop = 1;
    end
    upd_lookups(90);
  join
  env_set_rs_ready(100);
  env_drain();
  rnd_check_at_rest();
  upd_restores(restores_after);
  moves = upd_moves_reported() - moves_before + restores_after - restores_before;

  $display("move_after_stall: %0d of %0d inserts placed, %0d moves (%0d by restoration)", placed,
           inserts, moves, restores_after - restores_before);
  rnd_report("move_after_stall");
  expect_eq("inserts placed", placed, inserts);
  expect_eq("results equal accepted lookups", env.rs.count - results_before,
            env.lk.count_accepted - accepted_before);
  checks++;
  if (2 * moves < longint'(inserts))
    env_fail($sformatf("%0d inserts at one priority made only %0d moves", inserts, moves));
  upd_focus.delete();
endtask

// ============================================================================
// Dispatcher
// ============================================================================

task automatic review_test(input string name, output bit known);
  known = 1'b1;
  case (name)
    "modify_rerank":    review_modify_rerank(24);
    "pair_protect":     review_pair_protect();
    "lost_record":      review_lost_record();
    "lost_rid_map":     review_lost_rid_map();
    "move_after_stall": review_move_after_stall(48);
    default:            known = 1'b0;
  endcase
endtask
