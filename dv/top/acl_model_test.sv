// ============================================================================
// acl_model_test.sv: hand-worked checks of the reference model
// ============================================================================

module tb_acl_model;

  import acl_tb_pkg::*;
  import acl_model_pkg::*;

  localparam int PRED_MODEL = -2;
  localparam int PRED_NONE = -1;

  acl_model m;
  int       errors = 0;
  int       checks = 0;
  int       g;  // latest register version
  int       c;  // latest command version

  // ==========================================================================
  // Expected values written from the datasheet tables
  // ==========================================================================

  // result beat: 63:0 action, 75:64 RID, 79:76 profile, 80 HIT, 81 MISS,
  // 82 FAIL, 83 ERR, 97:84 length
  function automatic rs_beat_t res(bit [63:0] act, int rid, int prof, string kind, int len);
    rs_beat_t r = '0;
    r[63:0]  = act;
    r[75:64] = 12'(rid);
    r[79:76] = 4'(prof);
    r[80]    = (kind == "hit");
    r[81]    = (kind == "miss");
    r[82]    = (kind == "fail");
    r[83]    = (kind == "fail");
    r[97:84] = 14'(len);
    return r;
  endfunction

  // command header: 7:0 op, 31:16 tag, 43:32 RID, 47:44 profile, 48 WIDE,
  // 49 ACTONLY, 50 UNBIND, 59:56 pair, 79:64 priority, 191:128 action
  function automatic cmd_beat_t hdr(bit [7:0] op, int tag, int rid, int prof, bit wide, bit actonly,
                                    bit unbind, int pair, int prio, bit [63:0] act);
    cmd_beat_t b = '0;
    b[7:0]     = op;
    b[31:16]   = 16'(tag);
    b[43:32]   = 12'(rid);
    b[47:44]   = 4'(prof);
    b[48]      = wide;
    b[49]      = actonly;
    b[50]      = unbind;
    b[59:56]   = 4'(pair);
    b[79:64]   = 16'(prio);
    b[191:128] = act;
    return b;
  endfunction

  // ==========================================================================
  // Check helpers
  // ==========================================================================

  function automatic void expect_eq(string what, logic [255:0] seen, logic [255:0] exp);
    checks++;
    if (seen !== exp) begin
      errors++;
      $display("FAIL %s: seen %h expected %h", what, seen, exp);
    end
  endfunction

  // A completion as the block would send it: for an INSERT or full MODIFY
  // answered OK, the test chooses the predecessor (PRED_MODEL for the rule
  // the model would name itself, PRED_NONE for the head of the order), the
  // position and the moves.
  function automatic cmd_beat_t block_cpl(cmd_beat_t h, bit [7:0] status, int pos = 0,
                                          int moves = 0, int pred = PRED_MODEL);
    cmd_beat_t b = '0;
    int        p = pred;
    b[7:0]   = h[7:0];
    b[15:8]  = status;
    b[31:16] = h[31:16];
    b[43:32] = h[43:32];
    if (status != ST_OK) return b;
    if (pred == PRED_MODEL) begin
      acl_rule old = m.rid_rule.exists(h[43:32]) ? m.rid_rule[h[43:32]] : null;
      acl_rule r = m.last_at_or_above(h[47:44], h[79:64], m.cver_now, old);
      p = (r == null) ? PRED_NONE : int'(r.rid);
    end
    b[55:48] = 8'(moves);
    b[79:64] = 16'(pos);
    if (p >= 0) begin
      b[127]     = 1'b1;
      b[123:112] = 12'(p);
    end
    return b;
  endfunction

  // gives the model a completion and expects it to be taken or refused
  function automatic cmd_beats_t answer(string what, cmd_beats_t beats, cmd_beats_t seen,
                                        bit accept = 1'b1);
    cmd_beats_t cpl;
    string      reason;
    bit         ok = m.command_cpl(beats, seen, cpl, reason);
    c = m.cver_now;
    checks++;
    if (ok != accept) begin
      errors++;
      $display("FAIL %s: completion %s (%s)", what, ok ? "taken" : "refused", reason);
    end
    return cpl;
  endfunction

  function automatic cmd_beats_t answer_one(string what, cmd_beats_t beats, cmd_beat_t b,
                                            bit accept = 1'b1);
    cmd_beats_t seen;
    seen.push_back(b);
    return answer(what, beats, seen, accept);
  endfunction

  // Sends one command and compares status, moves (55:48) and, if given,
  // position. An INSERT or full MODIFY answered OK with a position is
  // answered by the test as the block, with the predecessor pred.
  function automatic cmd_beats_t send(string what, cmd_beats_t beats, bit [7:0] status,
                                      int pos = -1, int moves = 0, int pred = PRED_MODEL);
    cmd_beats_t cpl;
    cmd_beat_t  h = beats[0];
    bit         keyed = h[7:0] == OP_INSERT || (h[7:0] == OP_MODIFY && !h[49]);
    if (keyed && status == ST_OK && pos >= 0)
      cpl = answer_one(what, beats, block_cpl(h, ST_OK, pos, moves, pred));
    else c = m.command(beats, cpl);
    expect_eq({what, " status"}, 256'(cpl[0][15:8]), 256'(status));
    expect_eq({what, " tag"}, 256'(cpl[0][31:16]), 256'(beats[0][31:16]));
    expect_eq({what, " moves"}, 256'(cpl[0][55:48]), 256'(moves));
    if (pos >= 0) expect_eq({what, " position"}, 256'(cpl[0][79:64]), 256'(pos));
    if (status != ST_OK) expect_eq({what, " refused fields"}, 256'(cpl[0][255:48]), 256'(0));
    if (!keyed || status != ST_OK)
      expect_eq({what, " no predecessor"}, 256'(cpl[0][127:112]), 256'(0));
    return cpl;
  endfunction

  function automatic cmd_beats_t narrow_cmd(bit [7:0] op, int rid, int prof, int prio,
                                            bit [63:0] act, bit [191:0] value, bit [191:0] mask);
    cmd_beats_t q;
    q.push_back(hdr(op, rid + 16'h100, rid, prof, 1'b0, 1'b0, 1'b0, 0, prio, act));
    q.push_back(cmd_beat_t'(value));
    q.push_back(cmd_beat_t'(mask));
    return q;
  endfunction

  function automatic cmd_beats_t wide_cmd(bit [7:0] op, int rid, int prof, int prio, bit [63:0] act,
                                          bit [383:0] value, bit [383:0] mask);
    cmd_beats_t q;
    q.push_back(hdr(op, rid + 16'h200, rid, prof, 1'b1, 1'b0, 1'b0, 0, prio, act));
    q.push_back(cmd_beat_t'(value[191:0]));
    q.push_back(cmd_beat_t'(value[383:192]));
    q.push_back(cmd_beat_t'(mask[191:0]));
    q.push_back(cmd_beat_t'(mask[383:192]));
    return q;
  endfunction

  function automatic cmd_beats_t one(bit [7:0] op, int rid, int prof = 0, int pair = 0,
                                     bit unbind = 1'b0, bit actonly = 1'b0, bit [63:0] act = '0);
    cmd_beats_t q;
    q.push_back(hdr(op, 16'h7000 + rid, rid, prof, 1'b0, actonly, unbind, pair, 0, act));
    return q;
  endfunction

  function automatic void wr(bit [15:0] addr, bit [31:0] data, bit [1:0] resp_exp = 2'b00,
                             bit [3:0] strb = 4'hF);
    bit [1:0] resp;
    g = m.reg_write(addr, data, strb, resp);
    expect_eq($sformatf("write %04h response", addr), 256'(resp), 256'(resp_exp));
  endfunction

  function automatic void rd(bit [15:0] addr, bit [31:0] exp, bit [31:0] care = '1);
    bit [31:0] data;
    bit [31:0] mcare;
    bit [ 1:0] resp;
    m.reg_read_expect(addr, 1'b1, data, mcare, resp);
    expect_eq($sformatf("read %04h", addr), 256'(data & care), 256'(exp & care));
    expect_eq($sformatf("read %04h response", addr), 256'(resp), 256'(0));
  endfunction

  // lookup at the latest versions
  function automatic void look(string what, lk_beat_t d, int prof, int len, rs_beat_t exp);
    lk_user_t u = '0;
    string    reason;
    u[3:0]  = 4'(prof);
    u[17:4] = 14'(len);
    expect_eq({what, " result"}, 256'(m.expected(d, u, c, g)), 256'(exp));
    checks++;
    if (!m.check(d, u, exp, c, c, g, g, reason)) begin
      errors++;
      $display("FAIL %s: check refused the expected result: %s", what, reason);
    end
  endfunction

  // check() over version ranges, expecting accept or refuse
  function automatic void window(string what, lk_beat_t d, int prof, rs_beat_t seen, int clo,
                                 int chi, int glo, int ghi, bit accept);
    lk_user_t u = '0;
    string    reason;
    bit       ok;
    u[3:0] = 4'(prof);
    ok = m.check(d, u, seen, clo, chi, glo, ghi, reason);
    checks++;
    if (ok != accept) begin
      errors++;
      $display("FAIL %s: check gave %0b, expected %0b (%s)", what, ok, accept, reason);
    end
  endfunction

  // IPv4 beat: SIP in 287:256, DIP in 159:128, protocol 391:384, ports
  // 415:400 and 431:416, header-valid flags 455:448
  function automatic lk_beat_t v4(bit [31:0] sip, bit [31:0] dip, bit [7:0] proto, bit [15:0] sport,
                                  bit [15:0] dport, bit [7:0] hv = 8'h0A);
    lk_beat_t d = '0;
    d[287:256] = sip;
    d[159:128] = dip;
    d[391:384] = proto;
    d[415:400] = sport;
    d[431:416] = dport;
    d[455:448] = hv;
    return d;
  endfunction

  // ==========================================================================
  // Cases
  // ==========================================================================

  task automatic case_registers();
    m.reset();
    g = 0;
    c = 0;
    rd(16'h0000, 32'h4457_4143);
    rd(16'h0004, 32'h0001_0000);
    // small build: 4 rows, 32 slots, 4-bit stride, 192-bit row key
    rd(16'h0008, 32'hC004_0504);
    rd(16'h000C, 32'h0000_001F);
    rd(16'h0100, 32'h0000_FFFF);
    rd(16'h017C, 32'h0000_FFFF);
    rd(16'h0200, 32'h0);
    rd(16'h0400, 32'h0, 32'hF3);
    rd(16'h0FF0, 32'h0);
    rd(16'h0A08, 32'h0);

    // byte strobes and ignored address bits
    wr(16'h0104, 32'h1234_5678, 2'b00, 4'b0101);
    rd(16'h0104, 32'h0034_FF78);
    wr(16'h0107, 32'hAB00_0000, 2'b00, 4'b1000);
    rd(16'h0104, 32'hAB34_FF78);

    // shared staging register of the action halves
    wr(16'h0428, 32'hAAAA_0001);  // PROF[1].MISS_LO
    rd(16'h0428, 32'h0);
    wr(16'h0454, 32'hBBBB_0002);  // PROF[2].FAIL_HI
    rd(16'h0450, 32'hAAAA_0001);
    rd(16'h0454, 32'hBBBB_0002);
    rd(16'h0428, 32'h0);
    wr(16'h042C, 32'hCCCC_0003);  // PROF[1].MISS_HI takes the same staged half
    rd(16'h0428, 32'hAAAA_0001);
    rd(16'h042C, 32'hCCCC_0003);

    // key type 3 refused
    wr(16'h0420, 32'h0000_0003, 2'b10);
    rd(16'h0420, 32'h0, 32'hF3);
    wr(16'h0420, 32'h0000_00B2);
    rd(16'h0420, 32'h0000_00B2, 32'hF3);

    // feature registers present, unmapped writes ignored
    rd(16'h0920, 32'd360_000);
    wr(16'h0920, 32'h1234);
    rd(16'h0920, 32'h1234);
    wr(16'h0A00, 32'h8000_0001);
    rd(16'h0A00, 32'h0000_0001, 32'h0001_0FFF);
    wr(16'h0030, 32'hFFFF_FFFF);
    rd(16'h0030, 32'h0);
    wr(16'h0024, 32'hFFFF_FFFF);
    rd(16'h0024, 32'h0000_003F);
  endtask

  task automatic case_keys();
    key_t            k;
    lk_beat_t        d;
    bit       [31:0] hits = 32'h8000_0001;

    // IPv4 with every option off: DSCP, TCP flags, VLAN and port stay zero
    d = v4(32'h0A00_0001, 32'hC0A8_0102, 8'd6, 16'd1234, 16'd80, 8'h1B);
    d[397:392] = 6'h2E;
    d[439:432] = 8'h12;
    d[127:112] = 16'hA00F;
    d[447:440] = 8'h33;
    k = acl_model::build_key(d, 8'h00, hits);
    expect_eq("ipv4 key, no options", 256'(k[191:0]), 256'({
              32'h8000_0001,
              19'd0,
              8'd0,
              3'd0,
              12'd0,
              8'd0,
              6'd0,
              16'd80,
              16'd1234,
              8'd6,
              32'hC0A8_0102,
              32'h0A00_0001
              }));
    // every option on; VLAN and TCP flags valid
    k = acl_model::build_key(d, 8'hF0, hits);
    expect_eq("ipv4 key, all options", 256'(k[191:0]), 256'({
              32'h8000_0001,
              19'd0,
              8'h33,
              3'd5,
              12'h00F,
              8'h12,
              6'h2E,
              16'd80,
              16'd1234,
              8'd6,
              32'hC0A8_0102,
              32'h0A00_0001
              }));
    // VLAN and TCP flags dropped when their header-valid flags are clear
    d[455:448] = 8'h0A;
    k = acl_model::build_key(d, 8'hF0, hits);
    expect_eq("ipv4 key, no VLAN or TCP", 256'(k[191:0]), 256'({
              32'h8000_0001,
              19'd0,
              8'h33,
              3'd0,
              12'h000,
              8'h00,
              6'h2E,
              16'd80,
              16'd1234,
              8'd6,
              32'hC0A8_0102,
              32'h0A00_0001
              }));

    // L2: DMAC, SMAC, EtherType, VID, PCP, port, DSCP, TCP flags
    d = '0;
    d[47:0]    = 48'h0011_2233_4455;
    d[95:48]   = 48'h6677_8899_AABB;
    d[111:96]  = 16'h8100;
    d[127:112] = 16'h6ABC;
    d[397:392] = 6'h0A;
    d[439:432] = 8'h02;
    d[447:440] = 8'h07;
    d[455:448] = 8'h11;
    k = acl_model::build_key(d, 8'hF2, hits);
    expect_eq("l2 key", 256'(k[191:0]), 256'({
              32'h8000_0001,
              11'd0,
              8'h02,
              6'h0A,
              8'h07,
              3'd3,
              12'hABC,
              16'h8100,
              48'h6677_8899_AABB,
              48'h0011_2233_4455
              }));
    k = acl_model::build_key(d, 8'h02, hits);
    expect_eq("l2 key, no options", 256'(k[191:0]), 256'({
              32'h8000_0001,
              11'd0,
              8'h00,
              6'h00,
              8'h00,
              3'd0,
              12'h000,
              16'h8100,
              48'h6677_8899_AABB,
              48'h0011_2233_4455
              }));

    // IPv6: full addresses, next header, ports, options, range hits at 383:352
    d = '0;
    d[383:256] = 128'h2001_0DB8_0000_0000_0000_0000_0000_0001;
    d[255:128] = 128'hFE80_0000_0000_0000_0000_0000_0000_0002;
    d[391:384] = 8'd17;
    d[415:400] = 16'd53;
    d[431:416] = 16'd5353;
    d[397:392] = 6'h01;
    d[439:432] = 8'hFF;
    d[127:112] = 16'h2005;
    d[447:440] = 8'h09;
    d[455:448] = 8'h1D;
    k = acl_model::build_key(d, 8'hF1, hits);
    expect_eq("ipv6 sip", 256'(k[127:0]), 256'(128'h2001_0DB8_0000_0000_0000_0000_0000_0001));
    expect_eq("ipv6 dip", 256'(k[255:128]), 256'(128'hFE80_0000_0000_0000_0000_0000_0000_0002));
    expect_eq("ipv6 tail", 256'(k[383:256]), 256'({
              32'h8000_0001, 19'd0, 8'h09, 3'd1, 12'h005, 8'hFF, 6'h01, 16'd5353, 16'd53, 8'd17}));
  endtask

  task automatic case_ranges();
    lk_beat_t d;
    bit [31:0] r;
    r = 32'h07D0_03E8;  // low 1000, high 2000
    d = v4(0, 0, 0, 16'd1500, 16'd3000);
    expect_eq("sport checker hit", 256'(acl_model::range_hit(d, 3, r)), 256'(1));
    expect_eq("dport checker miss", 256'(acl_model::range_hit(d, 19, r)), 256'(0));
    d = v4(0, 0, 0, 16'd1000, 16'd2000);
    expect_eq("low bound inclusive", 256'(acl_model::range_hit(d, 0, r)), 256'(1));
    expect_eq("high bound inclusive", 256'(acl_model::range_hit(d, 16, r)), 256'(1));
    d = v4(0, 0, 0, 16'd999, 16'd2001);
    expect_eq("below low", 256'(acl_model::range_hit(d, 0, r)), 256'(0));
    expect_eq("above high", 256'(acl_model::range_hit(d, 16, r)), 256'(0));
    d = v4(0, 0, 0, 16'd1500, 16'd1500, 8'h02);
    expect_eq("no L4 flag", 256'(acl_model::range_hit(d, 0, r)), 256'(0));
    d = v4(0, 0, 0, 16'hFFFF, 16'h0000);
    expect_eq("reset value never hits", 256'(acl_model::range_hit(d, 0, 32'h0000_FFFF)), 256'(0));
  endtask

  task automatic case_placement_and_order();
    cmd_beats_t cpl;
    bit [191:0] any_mask = '0;
    bit [191:0] sip_mask = 192'hFFFF_FFFF;
    lk_beat_t d;

    m.reset();
    g = 0;
    c = 0;
    // profile 1 IPv4; pair 0 narrow: 64 positions, rows 0 and 1
    void'(send("bind 0 to 1", one(OP_BIND, 0, 1, 0), ST_OK));
    rd(16'h0200, 32'h0000_0101);
    look("empty profile misses", v4(1, 2, 6, 3, 4), 1, 64, res(0, 0, 1, "miss", 64));

    // first rule: A = -1, B = 64, floor(63 / 2) = 31
    void'(send(
        "insert 10", narrow_cmd(OP_INSERT, 10, 1, 100, 64'hA10, 192'h0A00_0001, sip_mask), ST_OK, 31
    ));
    // tie: A = 31, B = 64 -> 47 (row 1 slot 15)
    void'(send(
        "insert 11",
        narrow_cmd(
            OP_INSERT, 11, 1, 100, 64'hA11, 192'h0A00_0000, 192'hFFFF_FF00
        ),
        ST_OK,
        47
    ));
    // higher: A = -1, B = 31 -> 15
    void'(send(
        "insert 12",
        narrow_cmd(
            OP_INSERT, 12, 1, 200, 64'hA12, 192'h0B00_0000, 192'hFF00_0000
        ),
        ST_OK,
        15
    ));
    // lower: A = 47, B = 64 -> 55
    void'(send("insert 13", narrow_cmd(OP_INSERT, 13, 1, 50, 64'hA13, 0, any_mask), ST_OK, 55));

    d = v4(32'h0A00_0001, 0, 0, 0, 0);
    look("tie goes to the earlier insert", d, 1, 70, res(64'hA10, 10, 1, "hit", 70));
    look("second of the tie", v4(32'h0A00_0007, 0, 0, 0, 0), 1, 71, res(64'hA11, 11, 1, "hit", 71));
    look("higher priority", v4(32'h0B12_3456, 0, 0, 0, 0), 1, 72, res(64'hA12, 12, 1, "hit", 72));
    look("all-wildcard rule", v4(32'h0C00_0000, 9, 9, 9, 9), 1, 73, res(64'hA13, 13, 1, "hit", 73));
    look("other profile misses", d, 2, 74, res(0, 0, 2, "miss", 74));

    // read: value with wildcard bits zero
    cpl = send("read 11", one(OP_READ, 11), ST_OK, 47);
    expect_eq("read beats", 256'(cpl.size()), 256'(3));
    expect_eq("read prio", 256'(cpl[0][95:80]), 256'(100));
    expect_eq("read prof", 256'(cpl[0][99:96]), 256'(1));
    expect_eq("read wide", 256'(cpl[0][100]), 256'(0));
    expect_eq("read action", 256'(cpl[0][191:128]), 256'(64'hA11));
    expect_eq("read value", cpl[1], 256'(192'h0A00_0000));
    expect_eq("read mask", cpl[2], 256'(192'hFFFF_FF00));

    // delete: the tie's second rule takes over
    void'(send("delete 10", one(OP_DELETE, 10), ST_OK));
    look("after delete", d, 1, 75, res(64'hA11, 11, 1, "hit", 75));
    void'(send("delete 10 again", one(OP_DELETE, 10), ST_RID_UNKNOWN));

    // equal priority after an action-only modify keeps its place:
    // 14 at prio 100 goes after 11 (A = 47, B = 55 -> 51)
    void'(send(
        "insert 14", narrow_cmd(OP_INSERT, 14, 1, 100, 64'hA14, 192'h0A00_0001, sip_mask), ST_OK, 51
    ));
    void'(send("modify 11 action", one(OP_MODIFY, 11, 1, 0, 0, 1, 64'hB11), ST_OK, 47));
    look("action-only modify keeps place", d, 1, 76, res(64'hB11, 11, 1, "hit", 76));

    // full modify at the same priority ranks as a new insert; old copy
    // absent: A = 51 (14), B = 55 (13) -> 53
    void'(send(
        "modify 11 full",
        narrow_cmd(
            OP_MODIFY, 11, 1, 100, 64'hC11, 192'h0A00_0000, 192'hFFFF_FF00
        ),
        ST_OK,
        53
    ));
    look("full modify re-ranks", d, 1, 77, res(64'hA14, 14, 1, "hit", 77));
    look("full modify new action", v4(32'h0A00_0009, 0, 0, 0, 0), 1, 78, res(
         64'hC11, 11, 1, "hit", 78));

    // full modify to the top: A = -1, B = 15 (12 at 200 is below 300) -> 7
    void'(send("modify 13 up", narrow_cmd(OP_MODIFY, 13, 1, 300, 64'hD13, 0, any_mask), ST_OK, 7));
    look("catch-all now first", d, 1, 79, res(64'hD13, 13, 1, "hit", 79));

    // proof the checker can refuse
    window("wrong action refused", d, 1, res(64'hD14, 13, 1, "hit", 0), c, c, g, g, 1'b0);
    window("wrong flag refused", d, 1, res(64'hD13, 13, 1, "miss", 0), c, c, g, g, 1'b0);
    window("wrong length refused", d, 1, res(64'hD13, 13, 1, "hit", 5), c, c, g, g, 1'b0);
    begin
      rs_beat_t r = res(64'hD13, 13, 1, "hit", 0);
      r[100] = 1'b1;
      window("reserved bit refused", d, 1, r, c, c, g, g, 1'b0);
    end
  endtask

  task automatic case_refusals();
    cmd_beats_t q;
    int         c0;

    m.reset();
    g = 0;
    c = 0;
    wr(16'h0420, 32'h0000_0000);  // profile 1 IPv4
    wr(16'h0440, 32'h0000_0001);  // profile 2 IPv6
    wr(16'h0460, 32'h0000_0002);  // profile 3 L2 (never bound)
    void'(send("bind 0 to 1", one(OP_BIND, 0, 1, 0), ST_OK));
    void'(send("bind 1 to 2", one(OP_BIND, 0, 2, 1), ST_OK));
    rd(16'h0204, 32'h0000_0302);

    // MALFORMED: opcode, beat count, pair range, modify of another profile
    void'(send("opcode 0", one(8'h00, 1), ST_MALFORMED));
    void'(send("opcode 7", one(8'h07, 1), ST_MALFORMED));
    q = narrow_cmd(OP_INSERT, 20, 1, 10, 64'h1, 0, 0);
    void'(q.pop_back());
    void'(send("insert short", q, ST_MALFORMED));
    q = narrow_cmd(OP_INSERT, 20, 1, 10, 64'h1, 0, 0);
    q.push_back('0);
    void'(send("insert long", q, ST_MALFORMED));
    q = narrow_cmd(OP_INSERT, 20, 1, 10, 64'h1, 0, 0);
    q[0][48] = 1'b1;
    void'(send("wide header, narrow beats", q, ST_MALFORMED));
    q = one(OP_DELETE, 20);
    q.push_back('0);
    void'(send("delete two beats", q, ST_MALFORMED));
    void'(send("bind pair 2", one(OP_BIND, 0, 1, 2), ST_MALFORMED));
    void'(send("bind pair 15", one(OP_BIND, 0, 1, 15), ST_MALFORMED));

    void'(send("insert 20", narrow_cmd(OP_INSERT, 20, 1, 10, 64'h20, 0, 0), ST_OK, 31));
    void'(send(
        "modify 20 as profile 3", narrow_cmd(OP_MODIFY, 20, 3, 10, 64'h20, 0, 0), ST_MALFORMED
    ));
    // MALFORMED before RID_IN_USE
    q = narrow_cmd(OP_INSERT, 20, 1, 10, 64'h1, 0, 0);
    void'(q.pop_back());
    void'(send("in use and short", q, ST_MALFORMED));
    // RID checks
    void'(send("insert in use", narrow_cmd(OP_INSERT, 20, 1, 10, 64'h1, 0, 0), ST_RID_IN_USE));
    void'(send(
        "insert in use, wrong width", wide_cmd(OP_INSERT, 20, 1, 10, 64'h1, 0, 0), ST_RID_IN_USE
    ));
    void'(send("read unknown", one(OP_READ, 21), ST_RID_UNKNOWN));
    void'(send("modify unknown", one(OP_MODIFY, 21, 1, 0, 0, 1), ST_RID_UNKNOWN));
    void'(send(
        "modify unknown, other profile", narrow_cmd(OP_MODIFY, 21, 3, 1, 1, 0, 0), ST_RID_UNKNOWN
    ));
    // WRONG_WIDTH before TABLE_FULL
    void'(send("wide into IPv4", wide_cmd(OP_INSERT, 21, 1, 10, 64'h1, 0, 0), ST_WRONG_WIDTH));
    void'(send("narrow into IPv6", narrow_cmd(OP_INSERT, 21, 2, 10, 64'h1, 0, 0), ST_WRONG_WIDTH));
    void'(send(
        "wide modify of narrow", wide_cmd(OP_MODIFY, 20, 1, 10, 64'h1, 0, 0), ST_WRONG_WIDTH
    ));
    void'(send("unbound L2 profile", narrow_cmd(OP_INSERT, 21, 3, 10, 64'h1, 0, 0), ST_TABLE_FULL));
    void'(send(
        "wide into unbound L2", wide_cmd(OP_INSERT, 21, 3, 10, 64'h1, 0, 0), ST_WRONG_WIDTH
    ));
    // PAIR_NOT_EMPTY
    void'(send("rebind busy pair", one(OP_BIND, 0, 3, 0), ST_PAIR_NOT_EMPTY));
    void'(send("unbind busy pair", one(OP_BIND, 0, 0, 0, 1), ST_PAIR_NOT_EMPTY));
    // SLVERR: key type change of a bound profile; options alone are fine
    wr(16'h0420, 32'h0000_0002, 2'b10);
    rd(16'h0420, 32'h0, 32'hF3);
    wr(16'h0420, 32'h0000_0090);
    rd(16'h0420, 32'h0000_0090, 32'hF3);
    wr(16'h0420, 32'h0000_0000);

    // halve the gap above 20 (31) until it closes:
    // 15, 7, 3, 1, 0, then none left above position 0
    void'(send("insert 21", narrow_cmd(OP_INSERT, 21, 1, 20, 64'h21, 0, 0), ST_OK, 15));
    void'(send("insert 22", narrow_cmd(OP_INSERT, 22, 1, 30, 64'h22, 0, 0), ST_OK, 7));
    void'(send("insert 23", narrow_cmd(OP_INSERT, 23, 1, 40, 64'h23, 0, 0), ST_OK, 3));
    void'(send("insert 24", narrow_cmd(OP_INSERT, 24, 1, 50, 64'h24, 0, 0), ST_OK, 1));
    void'(send("insert 25", narrow_cmd(OP_INSERT, 25, 1, 60, 64'h25, 0, 0), ST_OK, 0));
    // an insert above all then needs moves, and the datasheet
    // gives no refusal for it: MOVE_NEEDED (0x08) is no status any more, so
    // the model refuses it and places the rule itself, which is deleted again
    q = narrow_cmd(OP_INSERT, 26, 1, 70, 64'h26, 0, 0);
    void'(answer_one("insert 26 above all, status 0x08", q, block_cpl(q[0], 8'h08), 1'b0));
    void'(send("delete 26 placed by the model", one(OP_DELETE, 26), ST_OK));
    void'(send("insert 26 below", narrow_cmd(OP_INSERT, 26, 1, 5, 64'h26, 0, 0), ST_OK, 47));
    look("refusals changed nothing", v4(1, 2, 3, 4, 5), 1, 64, res(64'h25, 25, 1, "hit", 64));

    // TABLE_FULL on the wide profile (pair 1, positions 64 to 95): index i
    // gets priority 1000 - i, inserted in the order of successive gap
    // middles so that every insert lands exactly on its index
    begin
      int lo[$];
      int hi[$];
      lo.push_back(-1);
      hi.push_back(32);
      while (lo.size() > 0) begin
        int a = lo.pop_front();
        int b = hi.pop_front();
        int i = (a + b) / 2;
        if (b - a < 2) continue;
        void'(send(
            $sformatf(
                "fill wide %0d", i
            ),
            wide_cmd(
                OP_INSERT, 100 + i, 2, 1000 - i, 64'(i), 0, 0
            ),
            ST_OK,
            64 + i
        ));
        lo.push_back(a);
        hi.push_back(i);
        lo.push_back(i);
        hi.push_back(b);
      end
    end
    c0 = c;
    void'(send("wide table full", wide_cmd(OP_INSERT, 200, 2, 1000, 64'h1, 0, 0), ST_TABLE_FULL));
    void'(send(
        "wide full modify of full table",
        wide_cmd(
            OP_MODIFY, 100, 2, 1000, 64'h1, 0, 0
        ),
        ST_TABLE_FULL
    ));
    void'(send(
        "wide action-only modify of full table", one(OP_MODIFY, 100, 2, 0, 0, 1, 64'h99), ST_OK
    ));
    void'(send("fence", one(OP_FENCE, 0), ST_OK));
    rd(16'h0944, 32'd24);  // refusals in this case
    // no lost record, so LOST_RECORD is wrong; the model then inserts 28
    q = narrow_cmd(OP_INSERT, 28, 1, 1, 64'h28, 0, 0);
    void'(answer_one("no record lost", q, block_cpl(q[0], ST_LOST_RECORD), 1'b0));
    void'(send("delete 28", one(OP_DELETE, 28), ST_OK));
  endtask

  task automatic case_wide();
    bit [383:0] value = '0;
    bit [383:0] mask = '0;
    lk_beat_t d = '0;
    cmd_beats_t cpl;

    m.reset();
    g = 0;
    c = 0;
    wr(16'h04A0, 32'h0000_0001);  // profile 5 IPv6
    void'(send("bind 1 to 5", one(OP_BIND, 0, 5, 1), ST_OK));
    // wide pair: 32 positions, first at floor(31 / 2) = 15 -> row 2 slot 15
    value[263:256] = 8'd17;
    mask[263:256]  = 8'hFF;
    value[295:280] = 16'd53;
    mask[295:280]  = 16'hFFFF;
    value[7:0]     = 8'h55;
    void'(send("wide insert", wide_cmd(OP_INSERT, 7, 5, 9, 64'h7, value, mask), ST_OK, 79));
    d[391:384] = 8'd17;
    d[431:416] = 16'd53;
    look("wide hit on the odd half", d, 5, 100, res(64'h7, 7, 5, "hit", 100));
    d[431:416] = 16'd54;
    look("wide miss on the odd half", d, 5, 100, res(0, 0, 5, "miss", 100));
    cpl = send("wide read", one(OP_READ, 7), ST_OK, 79);
    expect_eq("wide read beats", 256'(cpl.size()), 256'(5));
    expect_eq("wide read value low", cpl[1], 256'(0));
    expect_eq("wide read value high", cpl[2], 256'({16'd53, 16'd0, 8'd17, 64'd0}));
    expect_eq("wide read mask high", cpl[4], 256'({16'hFFFF, 16'd0, 8'hFF, 64'd0}));
    // unbind refused while the rule is there; allowed after delete
    void'(send("unbind full pair", one(OP_BIND, 0, 0, 1, 1), ST_PAIR_NOT_EMPTY));
    void'(send("delete 7", one(OP_DELETE, 7), ST_OK));
    void'(send("unbind empty pair", one(OP_BIND, 0, 0, 1, 1), ST_OK));
    rd(16'h0204, 32'h0, 32'h100);
    wr(16'h04A0, 32'h0000_0000);  // key type change allowed once unbound
  endtask

  task automatic case_windows();
    lk_beat_t         d = v4(32'h0A00_0001, 0, 0, 16'd1500, 0);
    bit       [191:0] mask = '0;
    int               c1;
    int               g1;
    int               g2;

    m.reset();
    g = 0;
    c = 0;
    wr(16'h0428, 32'h0000_00AA);
    wr(16'h042C, 32'h0000_0000);  // PROF[1] miss action 0xAA
    void'(send("bind", one(OP_BIND, 0, 1, 0), ST_OK));
    c1 = c;
    // rule needs source-port checker 2 (key bit 162)
    mask[162] = 1'b1;
    void'(send("insert 30", narrow_cmd(OP_INSERT, 30, 1, 1, 64'h30, 192'(1) << 162, mask), ST_OK));
    g1 = g;
    wr(16'h0108, 32'h07D0_03E8);  // RANGE[2] = 1000..2000
    g2 = g;

    look("range rule hits", d, 1, 0, res(64'h30, 30, 1, "hit", 0));
    window("old table allowed", d, 1, res(64'hAA, 0, 1, "miss", 0), c1, c, g2, g2, 1'b1);
    window("old table not allowed", d, 1, res(64'hAA, 0, 1, "miss", 0), c, c, g2, g2, 1'b0);
    window("old range allowed", d, 1, res(64'hAA, 0, 1, "miss", 0), c, c, g1, g2, 1'b1);
    window("old range not allowed", d, 1, res(64'hAA, 0, 1, "miss", 0), c, c, g2, g2, 1'b0);
    window("new answer in window", d, 1, res(64'h30, 30, 1, "hit", 0), c1, c, g1, g2, 1'b1);
    window("other miss action refused", d, 1, res(64'hAB, 0, 1, "miss", 0), c1, c, g1, g2, 1'b0);
    window("future version refused", d, 1, res(64'h30, 30, 1, "hit", 0), c, c + 1, g, g, 1'b0);
    // miss action written in two steps: the staged half alone changes nothing
    wr(16'h0428, 32'h0000_00BB);
    window("staged half unseen", v4(0, 0, 0, 0, 0), 1, res(64'hAA, 0, 1, "miss", 0), c, c, g, g,
           1'b1);
    wr(16'h042C, 32'h0000_0001);
    window("both halves at once", v4(0, 0, 0, 0, 0), 1, res(64'h1_0000_00BB, 0, 1, "miss", 0), c, c,
           g, g, 1'b1);
    window("never half new", v4(0, 0, 0, 0, 0), 1, res(64'h0_0000_00BB, 0, 1, "miss", 0), c, c,
           g - 2, g, 1'b0);
  endtask

  task automatic case_injection();
    lk_beat_t d = v4(32'h0A00_0001, 0, 0, 0, 0);

    m.reset();
    g = 0;
    c = 0;
    wr(16'h0024, 32'h0000_003F);
    wr(16'h0430, 32'h0000_1111);
    wr(16'h0434, 32'h0000_2222);  // PROF[1] fail-safe 0x2222_0000_1111
    void'(send("bind", one(OP_BIND, 0, 1, 0), ST_OK));
    void'(send("insert", narrow_cmd(OP_INSERT, 40, 1, 1, 64'h40, 0, 0), ST_OK));

    // one bit in RANGE[5]: corrected, counted, logged
    wr(16'h0904, 32'h0000_0114);
    wr(16'h0908, 32'h0000_0003);
    wr(16'h0900, 32'h8000_0007);
    look("single bit changes nothing", d, 1, 9, res(64'h40, 40, 1, "hit", 9));
    rd(16'h0838, 32'd1);
    rd(16'h083C, 32'd0);
    rd(16'h0880, 32'h0000_0001);
    rd(16'h0884, 32'h0000_0007, 32'hF);
    rd(16'h0888, 32'h0000_0114);
    rd(16'h0020, 32'h0000_0001);
    rd(16'h0014, 32'h0000_0008, 32'hC);
    expect_eq("irq after SEC", 256'(m.irq_expected()), 256'(1));

    // two bits in RANGE[5] (data bit 3 and check bit 33): every profile damaged
    wr(16'h0908, 32'h0021_0003);
    wr(16'h0900, 32'h8000_0017);
    look("range DED gives fail-safe", d, 1, 9, res(64'h2222_0000_1111, 0, 1, "fail", 9));
    look("range DED hits unbound profiles too", d, 4, 9, res(0, 0, 4, "fail", 9));
    rd(16'h083C, 32'd1);
    rd(16'h0880, 32'h0000_0002);
    wr(16'h088C, 32'h0);
    rd(16'h0884, 32'h0000_000F, 32'hF);
    rd(16'h0020, 32'h0000_0003);
    wr(16'h0020, 32'h0000_0001);
    rd(16'h0020, 32'h0000_0002);
    // rewrite clears the mark
    wr(16'h0114, 32'h0000_FFFF);
    look("rewrite clears damage", d, 1, 9, res(64'h40, 40, 1, "hit", 9));

    // two bits in PROF[1].FAIL: only profile 1, fail-safe action unknown
    wr(16'h0904, 32'h0000_0430);
    wr(16'h0908, 32'h0040_0000);
    wr(16'h0900, 32'h8000_0017);
    look("other profile unaffected", d, 4, 9, res(0, 0, 4, "miss", 9));
    window("damaged fail-safe action: flags only", d, 1, res(64'h1234, 0, 1, "fail", 0), c, c, g, g,
           1'b1);
    window("damaged profile must not hit", d, 1, res(64'h40, 40, 1, "hit", 0), c, c, g, g, 1'b0);
    rd(16'h083C, 32'd2);

    // ERR registers clear on any write; injection into an absent table is ignored
    wr(16'h083C, 32'h0);
    rd(16'h083C, 32'd0);
    wr(16'h0900, 32'h8000_0000);
    rd(16'h0800, 32'd0);
    rd(16'h0900, 32'h0);
  endtask

  task automatic case_completion_fields();
    cmd_beats_t cpl;
    cmd_beats_t q;

    m.reset();
    g = 0;
    c = 0;
    wr(16'h0440, 32'h0000_0001);  // profile 2 IPv6

    // BIND and FENCE return the header RID field and nothing else
    cpl = send("bind with RID", one(OP_BIND, 12'hABC, 2, 1), ST_OK);
    expect_eq("bind RID", 256'(cpl[0][43:32]), 256'(12'hABC));
    expect_eq("bind other fields", 256'(cpl[0][255:44]), 256'(0));
    cpl = send("fence with RID", one(OP_FENCE, 12'h123), ST_OK);
    expect_eq("fence RID", 256'(cpl[0][43:32]), 256'(12'h123));
    expect_eq("fence other fields", 256'(cpl[0][255:44]), 256'(0));
    rd(16'h0204, 32'h0000_0302);

    // a refused command returns OP, STATUS, TAG and RID only
    q = wide_cmd(OP_INSERT, 9, 2, 7, 64'hFFFF, '1, '1);
    void'(send("insert 9", q, ST_OK, 79));
    cpl = send("insert 9 again", q, ST_RID_IN_USE);
    expect_eq("refused RID", 256'(cpl[0][43:32]), 256'(9));
    expect_eq("refused op", 256'(cpl[0][7:0]), 256'(OP_INSERT));
    cpl = send("delete 9", one(OP_DELETE, 9), ST_OK);
    expect_eq("delete fields", 256'(cpl[0][255:44]), 256'(0));

    // an unbound pair reads zero in every field
    void'(send("unbind", one(OP_BIND, 0, 2, 1, 1), ST_OK));
    rd(16'h0204, 32'h0);
    rd(16'h0200, 32'h0);
  endtask

  task automatic case_damaged_ctrl();
    m.reset();
    g = 0;
    c = 0;
    wr(16'h0420, 32'h0000_0000);
    void'(send("bind", one(OP_BIND, 0, 1, 0), ST_OK));
    wr(16'h0420, 32'h0000_0002, 2'b10);

    // two bits in PROF[1].CTRL: the key type may change, but never to 3
    wr(16'h0904, 32'h0000_0420);
    wr(16'h0908, 32'h0001_0000);
    wr(16'h0900, 32'h8000_0017);
    wr(16'h0420, 32'h0000_0003, 2'b10);
    wr(16'h0420, 32'h0000_0002);
    rd(16'h0420, 32'h0000_0002, 32'hF3);
    // repaired, so bound rules apply again
    wr(16'h0420, 32'h0000_0000, 2'b10);

    // BIND registers and _HI offsets hold no code word
    wr(16'h0904, 32'h0000_0200);
    wr(16'h0900, 32'h8000_0017);
    wr(16'h0904, 32'h0000_042C);
    wr(16'h0900, 32'h8000_0017);
    rd(16'h083C, 32'd1);
    rd(16'h0880, 32'h0000_0001);
    rd(16'h0200, 32'h0000_0101);
    look("no damage from a _HI injection", v4(0, 0, 0, 0, 0), 1, 3, res(0, 0, 1, "miss", 3));
  endtask

  // A BIND in flight holds the key type of its profile, and after its
  // completion the bound pair holds it
  task automatic case_bind_hold();
    m.reset();
    g = 0;
    c = 0;
    m.ktype_hold[2] = 1'b1;
    wr(16'h0440, 32'h0000_0001, 2'b10);
    rd(16'h0440, 32'h0000_0000, 32'hF3);
    wr(16'h0440, 32'h0000_0010);
    wr(16'h0460, 32'h0000_0001);
    rd(16'h0460, 32'h0000_0001, 32'hF3);

    // completion valid
    m.ktype_hold[2] = 1'b0;
    void'(send("bind 1 to 2", one(OP_BIND, 0, 2, 1), ST_OK));
    rd(16'h0204, 32'h0000_0102);
    wr(16'h0440, 32'h0000_0011, 2'b10);
    void'(send("unbind 1", one(OP_BIND, 0, 0, 1, 1), ST_OK));
    rd(16'h0204, 32'h0000_0000);
    wr(16'h0440, 32'h0000_0011);

    // a write ahead of the first beat gives the width
    void'(send("bind 1 to 2 again", one(OP_BIND, 0, 2, 1), ST_OK));
    rd(16'h0204, 32'h0000_0302);
    wr(16'h0440, 32'h0000_0010, 2'b10);
    rd(16'h0440, 32'h0000_0011, 32'hF3);
  endtask

  task automatic case_lost_records();
    cmd_beats_t cpl;
    cmd_beat_t  refused;
    lk_beat_t   d = v4(32'h0A00_0001, 0, 0, 0, 0);

    m.reset();
    g = 0;
    c = 0;
    void'(send("bind", one(OP_BIND, 0, 1, 0), ST_OK));
    void'(send("insert 70", narrow_cmd(OP_INSERT, 70, 1, 100, 64'h70, 0, 0), ST_OK, 31));
    void'(send("insert 71", narrow_cmd(OP_INSERT, 71, 1, 50, 64'h71, 0, 0), ST_OK, 47));

    // absent table: ignored
    wr(16'h0904, 32'd70);
    wr(16'h0908, 32'h0001_0000);
    wr(16'h0900, 32'h8000_0014);
    void'(send("read 70, injection absent", one(OP_READ, 70), ST_OK, 31));

    // rule ID map: one bit is corrected, and two bits are rebuilt by the
    // scan before the command is answered
    m.inject_present[ET_RIDMAP] = 1'b1;
    m.inject_present[ET_SHADOW] = 1'b1;
    wr(16'h0908, 32'h0000_0005);
    wr(16'h0900, 32'h8000_0004);
    void'(send("read 70 after one bit", one(OP_READ, 70), ST_OK, 31));
    wr(16'h0908, 32'h0012_0005);
    wr(16'h0900, 32'h8000_0014);
    cpl = one(OP_READ, 70);
    cpl.push_back('0);
    void'(send("malformed first", cpl, ST_MALFORMED));
    // a refused READ still gives the model its position
    cpl = one(OP_READ, 70);
    refused = block_cpl(cpl[0], ST_LOST_RECORD);
    refused[79:64] = 16'd31;
    void'(answer_one("map rebuilt, not lost", cpl, refused, 1'b0));
    wr(16'h0900, 32'h8000_0014);
    void'(send("read 70, map rebuilt", one(OP_READ, 70), ST_OK, 31));
    wr(16'h0904, 32'd900);
    wr(16'h0900, 32'h8000_0014);
    void'(send("bind is not a rule command", one(OP_BIND, 900, 1, 0), ST_PAIR_NOT_EMPTY));
    void'(send("read unused, map rebuilt", one(OP_READ, 900), ST_RID_UNKNOWN));

    // shadow record of rule 71 (row 1, slot 15)
    wr(16'h0904, {8'd0, acl_model::shadow_addr(1, 15)});
    wr(16'h0908, 32'h0003_0000);
    wr(16'h0900, 32'h8000_0013);
    void'(send("read 71, record lost", one(OP_READ, 71), ST_LOST_RECORD));
    void'(send(
        "action-only 71, record lost", one(OP_MODIFY, 71, 1, 0, 0, 1, 64'h2), ST_LOST_RECORD
    ));
    void'(send(
        "modify 71 other profile first", one(OP_MODIFY, 71, 2, 0, 0, 1, 64'h2), ST_MALFORMED
    ));
    void'(send(
        "wrong width before the record", wide_cmd(OP_MODIFY, 71, 1, 5, 64'h2, 0, 0), ST_WRONG_WIDTH
    ));
    look("record loss leaves lookups alone", d, 1, 9, res(64'h70, 70, 1, "hit", 9));

    // a map scan that meets a lost record leaves the entry damaged
    wr(16'h0904, 32'd70);
    wr(16'h0908, 32'h0012_0005);
    wr(16'h0900, 32'h8000_0014);
    void'(send("read 70, map lost", one(OP_READ, 70), ST_LOST_RECORD));
    void'(send("delete 70, map lost", one(OP_DELETE, 70), ST_LOST_RECORD));
    void'(send("action-only 70, map lost", one(OP_MODIFY, 70, 1, 0, 0, 1, 64'h1), ST_LOST_RECORD));
    void'(send(
        "modify 70 other profile, map lost",
        narrow_cmd(
            OP_MODIFY, 70, 3, 1, 1, 0, 0
        ),
        ST_LOST_RECORD
    ));
    void'(send("insert 70, map lost", narrow_cmd(OP_INSERT, 70, 1, 1, 1, 0, 0), ST_LOST_RECORD));
    look("map loss leaves lookups alone", d, 1, 9, res(64'h70, 70, 1, "hit", 9));
    wr(16'h0908, 32'h0003_0000);
    // full modify rewrites it: A = 31, B = 64 -> 47 is its own copy -> 48
    void'(send("full modify 71", narrow_cmd(OP_MODIFY, 71, 1, 50, 64'h72, 0, 0), ST_OK, 48));
    void'(send("read 71 restored", one(OP_READ, 71), ST_OK, 48));
    void'(send("action-only 71 restored", one(OP_MODIFY, 71, 1, 0, 0, 1, 64'h73), ST_OK, 48));

    // a lost record in the profile lets the block refuse a placement
    wr(16'h0904, {8'd0, acl_model::shadow_addr(1, 7)});
    wr(16'h0900, 32'h8000_0013);
    cpl = narrow_cmd(OP_INSERT, 72, 1, 75, 64'h1, 0, 0);
    void'(answer_one("insert near a lost slot refused", cpl, block_cpl(cpl[0], ST_LOST_RECORD)));
    cpl = narrow_cmd(OP_INSERT, 74, 1, 75, 64'h1, 0, 0);
    void'(answer_one(
        "insert near a lost slot not full", cpl, block_cpl(cpl[0], ST_TABLE_FULL), 1'b0
    ));
    void'(send("delete 74", one(OP_DELETE, 74), ST_OK));
    void'(send("insert elsewhere", narrow_cmd(OP_INSERT, 72, 1, 200, 64'h1, 0, 0), ST_OK, 15));
    // DELETE of a lost rule is accepted and frees its slot
    wr(16'h0904, {8'd0, acl_model::shadow_addr(0, 15)});
    wr(16'h0900, 32'h8000_0013);
    void'(send("read 72, record lost", one(OP_READ, 72), ST_LOST_RECORD));
    void'(send("delete 72", one(OP_DELETE, 72), ST_OK));
    void'(send(
        "insert onto the freed slot", narrow_cmd(OP_INSERT, 73, 1, 200, 64'h1, 0, 0), ST_OK, 15
    ));
    m.inject_present[ET_RIDMAP] = 1'b0;
    m.inject_present[ET_SHADOW] = 1'b0;
  endtask

  task automatic case_free_order();
    int         placed                            [8] = '{83, 84, 85, 86, 88, 89, 91, 92};
    lk_beat_t   d = v4(32'h0A00_0001, 0, 0, 0, 0);
    cmd_beats_t q;
    cmd_beats_t seen;
    cmd_beat_t  b;

    m.reset();
    g = 0;
    c = 0;
    void'(send("bind 0 to 1", one(OP_BIND, 0, 1, 0), ST_OK));
    void'(send("bind 1 to 2", one(OP_BIND, 0, 2, 1), ST_OK));

    // equal priorities go wherever the block reports them
    void'(send(
        "insert 80", narrow_cmd(OP_INSERT, 80, 1, 100, 64'h80, 0, 0), ST_OK, 31, 0, PRED_NONE
    ));
    void'(send(
        "insert 81 ahead of 80",
        narrow_cmd(
            OP_INSERT, 81, 1, 100, 64'h81, 0, 0
        ),
        ST_OK,
        30,
        1,
        PRED_NONE
    ));
    look("tie won by the rule placed ahead", d, 1, 8, res(64'h81, 81, 1, "hit", 8));
    void'(send(
        "insert 82 between", narrow_cmd(OP_INSERT, 82, 1, 100, 64'h82, 0, 0), ST_OK, 31, 1, 81
    ));
    void'(send("delete 81", one(OP_DELETE, 81), ST_OK));
    look("middle of the tie next", d, 1, 8, res(64'h82, 82, 1, "hit", 8));

    // the order must keep priorities, else the model keeps its own
    q = narrow_cmd(OP_INSERT, 83, 1, 50, 64'h83, 0, 0);
    void'(answer_one(
        "lower priority at the head", q, block_cpl(q[0], ST_OK, 10, 0, PRED_NONE), 1'b0
    ));
    look("refused place not used", d, 1, 8, res(64'h82, 82, 1, "hit", 8));
    q = narrow_cmd(OP_INSERT, 84, 1, 200, 64'h84, 0, 0);
    void'(answer_one("higher priority behind", q, block_cpl(q[0], ST_OK, 40, 0, 82), 1'b0));
    look("model put the higher rule first", d, 1, 8, res(64'h84, 84, 1, "hit", 8));
    q = narrow_cmd(OP_INSERT, 85, 1, 100, 64'h85, 0, 0);
    void'(answer_one("PRED of an unknown rule", q, block_cpl(q[0], ST_OK, 12, 0, 999), 1'b0));
    void'(send(
        "insert 90 in profile 2",
        narrow_cmd(
            OP_INSERT, 90, 2, 100, 64'h90, 0, 0
        ),
        ST_OK,
        80,
        0,
        PRED_NONE
    ));
    q = narrow_cmd(OP_INSERT, 86, 1, 100, 64'h86, 0, 0);
    void'(answer_one("PRED in another profile", q, block_cpl(q[0], ST_OK, 12, 0, 90), 1'b0));
    q = narrow_cmd(OP_MODIFY, 80, 1, 100, 64'h80, 0, 0);
    void'(answer_one("PRED of the rule itself", q, block_cpl(q[0], ST_OK, 13, 0, 80), 1'b0));
    q = narrow_cmd(OP_INSERT, 88, 1, 10, 64'h88, 0, 0);
    b = block_cpl(q[0], ST_OK, 50, 0, PRED_NONE);
    b[123:112] = 12'd80;
    void'(answer_one("PRED without PREDV", q, b, 1'b0));
    q = narrow_cmd(OP_INSERT, 89, 1, 10, 64'h89, 0, 0);
    void'(answer_one("POS in another profile's pair", q, block_cpl(q[0], ST_OK, 70), 1'b0));
    q = narrow_cmd(OP_INSERT, 91, 1, 10, 64'h91, 0, 0);
    b = block_cpl(q[0], ST_RID_IN_USE);
    b[127] = 1'b1;
    void'(answer_one("PREDV on a refusal", q, b, 1'b0));
    q = narrow_cmd(OP_INSERT, 92, 1, 10, 64'h92, 0, 0);
    void'(answer_one("status not allowed", q, block_cpl(q[0], ST_TABLE_FULL), 1'b0));
    foreach (placed[i]) void'(send("delete", one(OP_DELETE, placed[i]), ST_OK));

    // a full MODIFY places its new copy among its ties anew, an action-only
    // MODIFY keeps the place
    void'(send("insert 93", narrow_cmd(OP_INSERT, 93, 1, 100, 64'h93, 0, 0), ST_OK, 33, 0, 80));
    void'(send(
        "modify 93 to the head",
        narrow_cmd(
            OP_MODIFY, 93, 1, 100, 64'h94, 0, 0
        ),
        ST_OK,
        1,
        4,
        PRED_NONE
    ));
    look("re-placed copy first", d, 1, 8, res(64'h94, 93, 1, "hit", 8));
    void'(send("action-only 93", one(OP_MODIFY, 93, 1, 0, 0, 1, 64'h95), ST_OK, 1));
    look("action-only keeps the head", d, 1, 8, res(64'h95, 93, 1, "hit", 8));
    void'(send(
        "modify 93 last", narrow_cmd(OP_MODIFY, 93, 1, 100, 64'h96, 0, 0), ST_OK, 35, 0, 80
    ));
    look("re-placed copy last", d, 1, 8, res(64'h82, 82, 1, "hit", 8));
    window("old copy allowed in the window", d, 1, res(64'h95, 93, 1, "hit", 0), c - 1, c, g, g,
           1'b1);
    window("old copy gone after", d, 1, res(64'h95, 93, 1, "hit", 0), c, c, g, g, 1'b0);

    // READ reports the current place, which must be one of the profile
    q = one(OP_READ, 80);
    b = block_cpl(q[0], ST_OK);
    b[55:48] = 8'd0;
    b[79:64] = 16'd40;
    b[95:80] = 16'd100;
    b[99:96] = 4'd1;
    b[191:128] = 64'h80;
    b[127:112] = '0;
    seen.delete();
    seen.push_back(b);
    seen.push_back('0);
    seen.push_back('0);
    void'(answer("read 80 after a move", q, seen));
    seen[0][79:64] = 16'd100;
    void'(answer("read 80 in another pair", q, seen, 1'b0));
    void'(send("read 80 learned", one(OP_READ, 80), ST_OK, 40));

    // STAT_MOVES also counts restoration moves, so it is not predicted
    rd(16'h0948, 32'd0, 32'd0);
  endtask

  task automatic case_lost_placement();
    cmd_beats_t q;

    m.reset();
    g = 0;
    c = 0;
    void'(send("bind 0 to 1", one(OP_BIND, 0, 1, 0), ST_OK));
    void'(send("bind 1 to 1", one(OP_BIND, 0, 1, 1), ST_OK));
    void'(send("insert 20", narrow_cmd(OP_INSERT, 20, 1, 10, 64'h20, 0, 0), ST_OK, 4));
    void'(send("insert 21", narrow_cmd(OP_INSERT, 21, 1, 20, 64'h21, 0, 0), ST_OK, 3));

    // without a lost record, a placement is never refused for one
    q = narrow_cmd(OP_INSERT, 22, 1, 15, 64'h22, 0, 0);
    void'(answer_one("no lost record", q, block_cpl(q[0], ST_LOST_RECORD), 1'b0));
    void'(send("delete 22", one(OP_DELETE, 22), ST_OK));

    // a lost record: the chain may or may not reach it
    m.inject_present[ET_SHADOW] = 1'b1;
    wr(16'h0904, {8'd0, acl_model::shadow_addr(0, 3)});
    wr(16'h0908, 32'h0001_0000);
    wr(16'h0900, 32'h8000_0013);
    q = narrow_cmd(OP_INSERT, 23, 1, 15, 64'h23, 0, 0);
    void'(answer_one("blocked by the lost record", q, block_cpl(q[0], ST_LOST_RECORD)));
    expect_eq("refused insert left no rule", 256'(m.rid_rule.exists(23)), 256'(0));
    void'(answer_one("placed past the lost record", q, block_cpl(q[0], ST_OK, 5, 1)));
    expect_eq("placed insert holds its rule", 256'(m.rid_rule.exists(23)), 256'(1));
    void'(send("read 21 lost", one(OP_READ, 21), ST_LOST_RECORD));
    void'(send("delete 21", one(OP_DELETE, 21), ST_OK));
    q = narrow_cmd(OP_INSERT, 24, 1, 15, 64'h24, 0, 0);
    void'(answer_one("loss cleared by the delete", q, block_cpl(q[0], ST_LOST_RECORD), 1'b0));
    m.inject_present[ET_SHADOW] = 1'b0;

    // PAIR_NOT_EMPTY from reported positions: pair 1 may have received a
    // moved rule, so either answer is taken while the rules fit in pair 0
    q = one(OP_BIND, 0, 3, 1);
    void'(answer_one("bind pair 1, refused", q, block_cpl(q[0], ST_PAIR_NOT_EMPTY)));
    void'(answer_one("bind pair 1, taken", q, block_cpl(q[0], ST_OK)));
    rd(16'h0204, 32'h0000_0103);
    void'(send("bind pair 0 with rules", one(OP_BIND, 0, 3, 0), ST_PAIR_NOT_EMPTY));
    q = one(OP_BIND, 0, 3, 0);
    void'(answer_one("only pair of the rules", q, block_cpl(q[0], ST_OK), 1'b0));
  endtask

  // READ answered OK by the block at pos, for a narrow rule with a zero key
  function automatic void read_at(string what, int rid, int prio, bit [63:0] act, int pos,
                                  bit accept = 1'b1);
    cmd_beats_t q = one(OP_READ, rid);
    cmd_beats_t seen;
    cmd_beat_t  b = block_cpl(q[0], ST_OK);
    b[79:64]   = 16'(pos);
    b[95:80]   = 16'(prio);
    b[99:96]   = 4'd1;
    b[127:112] = '0;
    b[191:128] = act;
    seen.push_back(b);
    seen.push_back('0);
    seen.push_back('0);
    void'(answer(what, q, seen, accept));
  endfunction

  // Positions that the block reports for one rule take over another rule's
  // known position, and a rule seen on a whole record clears its loss.
  task automatic case_lost_moved();
    cmd_beats_t q;

    m.reset();
    g = 0;
    c = 0;
    m.inject_present[ET_SHADOW] = 1'b1;
    void'(send("bind 0 to 1", one(OP_BIND, 0, 1, 0), ST_OK));
    void'(send("insert 40", narrow_cmd(OP_INSERT, 40, 1, 30, 64'h40, 0, 0), ST_OK, 5));
    void'(send("insert 41 moves 40", narrow_cmd(OP_INSERT, 41, 1, 20, 64'h41, 0, 0), ST_OK, 5, 1));
    void'(send("delete 41", one(OP_DELETE, 41), ST_OK));

    // loss of the deleted slot, where 40 was last reported
    wr(16'h0904, {8'd0, acl_model::shadow_addr(0, 5)});
    wr(16'h0908, 32'h0001_0000);
    wr(16'h0900, 32'h8000_0013);
    m.record_unknown(5);
    q = narrow_cmd(OP_INSERT, 42, 1, 10, 64'h42, 0, 0);
    void'(answer_one("slot rewritten past a moved rule", q, block_cpl(q[0], ST_LOST_RECORD), 1'b0));
    void'(send("delete 42", one(OP_DELETE, 42), ST_OK));
    read_at("read 40 after its move", 40, 30, 64'h40, 4);

    // a free record lost, then 40 seen moved onto it
    wr(16'h0904, {8'd0, acl_model::shadow_addr(0, 6)});
    wr(16'h0900, 32'h8000_0013);
    read_at("read 40 moved onto the slot", 40, 30, 64'h40, 6);
    q = narrow_cmd(OP_INSERT, 43, 1, 10, 64'h43, 0, 0);
    void'(answer_one("move cleared the loss", q, block_cpl(q[0], ST_LOST_RECORD), 1'b0));
    void'(send("delete 43", one(OP_DELETE, 43), ST_OK));

    // a loss at the reported position is still the rule's
    wr(16'h0900, 32'h8000_0013);
    read_at("read 40 on its lost record", 40, 30, 64'h40, 6, 1'b0);
    void'(send("read 40 lost", one(OP_READ, 40), ST_LOST_RECORD));
    m.inject_present[ET_SHADOW] = 1'b0;
  endtask

  // A lost record in the odd row of a wide pair counts for placement
  task automatic case_lost_wide();
    cmd_beats_t q;

    m.reset();
    g = 0;
    c = 0;
    wr(16'h04A0, 32'h0000_0001);  // profile 5 IPv6
    void'(send("bind 1 to 5", one(OP_BIND, 0, 5, 1), ST_OK));
    void'(send(
        "wide insert 30", wide_cmd(OP_INSERT, 30, 5, 9, 64'h30, 0, 0), ST_OK, 2 * SLOTS + 10
    ));
    q = wide_cmd(OP_INSERT, 31, 5, 8, 64'h31, 0, 0);
    void'(answer_one("wide, no lost record", q, block_cpl(q[0], ST_LOST_RECORD), 1'b0));
    void'(send("delete 31", one(OP_DELETE, 31), ST_OK));
    m.inject_present[ET_SHADOW] = 1'b1;
    wr(16'h0904, {8'd0, acl_model::shadow_addr(3, 10)});
    wr(16'h0908, 32'h0001_0000);
    wr(16'h0900, 32'h8000_0013);
    void'(send("read 30, odd row lost", one(OP_READ, 30), ST_LOST_RECORD));
    q = wide_cmd(OP_INSERT, 32, 5, 8, 64'h32, 0, 0);
    void'(answer_one("wide insert blocked by the odd row", q, block_cpl(q[0], ST_LOST_RECORD)));
    void'(send("delete 30", one(OP_DELETE, 30), ST_OK));
    q = wide_cmd(OP_INSERT, 33, 5, 8, 64'h33, 0, 0);
    void'(answer_one("odd row loss cleared", q, block_cpl(q[0], ST_LOST_RECORD), 1'b0));
    m.inject_present[ET_SHADOW] = 1'b0;
  endtask

  // counters as a build with COUNTERS would keep them
  task automatic case_counters();
    lk_beat_t          d = v4(32'h0A00_0005, 0, 0, 0, 0);
    lk_user_t          u = '0;
    bit         [63:0] act = 64'h0000_0000_0000_0011;
    string             reason;
    cmd_beats_t        q;

    m.features[FT_COUNTERS] = 1'b1;
    m.inject_present[ET_COUNTER] = 1'b1;
    m.reset();
    g = 0;
    c = 0;
    u[3:0] = 4'd1;
    void'(send("bind", one(OP_BIND, 0, 1, 0), ST_OK));
    void'(send(
        "insert 5", narrow_cmd(OP_INSERT, 5, 1, 10, act, 192'h0A00_0005, 192'hFFFF_FFFF), ST_OK, 3
    ));
    // three hits of 100, 200 and 300 bytes taken at cycles 10 to 30
    for (int i = 1; i <= 3; i++) begin
      u[17:4] = 14'(100 * i);
      m.count_result(u, res(act, 5, 1, "hit", 100 * i), c, c, 10 * i, 10 * i + 5);
    end
    // a miss and a hit without COUNT are not counted
    m.count_result(u, res(0, 0, 1, "miss", 50), c, c, 40, 45);
    m.count_result(u, res(64'h1, 5, 1, "hit", 50), c, c, 40, 45);
    checks++;
    if (!m.snap_check(5, 1'b0, 100, 110, 3, 600, 1'b0, reason)) begin
      errors++;
      $display("FAIL three hits: %s", reason);
    end
    checks++;
    if (m.snap_check(5, 1'b0, 100, 110, 4, 700, 1'b0, reason)) begin
      errors++;
      $display("FAIL a fourth packet taken");
    end
    // the third hit may fall on either side of a snapshot taken at 32
    checks++;
    if (!m.snap_check(
            5, 1'b0, 32, 34, 2, 300, 1'b0, reason
        ) || !m.snap_check(
            5, 1'b0, 32, 34, 3, 600, 1'b0, reason
        )) begin
      errors++;
      $display("FAIL hit around the snapshot: %s", reason);
    end
    // a clearing snapshot takes what it returned
    checks++;
    if (!m.snap_check(
            5, 1'b1, 32, 34, 2, 300, 1'b0, reason
        ) || !m.snap_check(
            5, 1'b0, 100, 110, 1, 300, 1'b0, reason
        )) begin
      errors++;
      $display("FAIL remainder after a clearing snapshot: %s", reason);
    end

    // an INSERT of the rule ID clears; hits of the earlier rule stay cleared
    void'(send("delete 5", one(OP_DELETE, 5), ST_OK));
    void'(send(
        "insert 5 again",
        narrow_cmd(
            OP_INSERT, 5, 1, 10, act | 64'h100, 192'h0A00_0005, 192'hFFFF_FFFF
        ),
        ST_OK,
        3
    ));
    u[17:4] = 14'd64;
    m.count_result(u, res(act, 5, 1, "hit", 64), c - 2, c, 200, 205);
    m.count_result(u, res(act | 64'h100, 5, 1, "hit", 64), c, c, 210, 215);
    checks++;
    if (!m.snap_check(5, 1'b0, 300, 310, 1, 64, 1'b0, reason)) begin
      errors++;
      $display("FAIL count after the INSERT: %s", reason);
    end

    // two bits in the byte counter: error bit, packets kept, bytes open
    wr(16'h0904, 32'h0000_1005);
    wr(16'h0908, 32'h0047_0002);
    wr(16'h0900, 32'h8000_0016);
    rd(16'h0834, 32'd1);
    rd(16'h0888, 32'h0000_1005);
    rd(16'h0884, 32'h0000_000E, 32'hF);
    rd(16'h0020, 32'h0000_0022);
    checks++;
    if (!m.snap_check(
            5, 1'b0, 300, 310, 1, 12345, 1'b1, reason
        ) || m.snap_check(
            5, 1'b0, 300, 310, 2, 64, 1'b1, reason
        ) || m.snap_check(
            5, 1'b0, 300, 310, 1, 64, 1'b0, reason
        )) begin
      errors++;
      $display("FAIL counter error: %s", reason);
    end
    // a clearing snapshot returns the error, then both count from zero
    void'(m.snap_check(5, 1'b1, 320, 330, 1, 99, 1'b1, reason));
    m.count_result(u, res(act | 64'h100, 5, 1, "hit", 64), c, c, 340, 345);
    checks++;
    if (!m.snap_check(5, 1'b0, 400, 410, 1, 64, 1'b0, reason)) begin
      errors++;
      $display("FAIL count after the clearing snapshot: %s", reason);
    end

    // statistics: MOVES of completions add up, restoration is not predicted
    q = narrow_cmd(OP_INSERT, 6, 1, 20, act, 0, 0);
    void'(send("insert 6 with moves", q, ST_OK, 2, 7));
    rd(16'h0948, 32'd7);
    rd(16'h0960, 32'd0, 32'd0);
    m.features[FT_COUNTERS] = FEATURES_VALUE[FT_COUNTERS];
    m.inject_present[ET_COUNTER] = FEATURES_VALUE[FT_COUNTERS];
  endtask

  // care mask the model gives for a settled read
  function automatic bit [31:0] care_of(bit [15:0] addr);
    bit [31:0] data;
    bit [31:0] care;
    bit [ 1:0] resp;
    m.reg_read_expect(addr, 1'b1, data, care, resp);
    return care;
  endfunction

  // Shadow errors are counted and logged once and a lost record sets
  // SHADOW_LOST once (datasheet 11.3, 11.6); they are compared once the test
  // says the words were read. Counter events in a run of five consecutive
  // rule IDs may find their queue full: ERR[6] stays exact, the log is open.
  task automatic case_error_log();
    m.features[FT_COUNTERS] = 1'b1;
    m.inject_present[ET_COUNTER] = 1'b1;
    m.inject_present[ET_SHADOW] = 1'b1;
    m.reset();
    g = 0;
    c = 0;
    void'(send("bind", one(OP_BIND, 0, 1, 0), ST_OK));
    // two bits in the record of row 0 slot 3, then two more in another word
    wr(16'h0904, {8'd0, acl_model::shadow_addr(0, 3)});
    wr(16'h0908, 32'h0005_0001);
    wr(16'h0900, 32'h8000_0013);
    checks++;
    if (care_of(reg_err_ded(3)) != 0 || care_of(16'h0880) != 0) begin
      errors++;
      $display("FAIL shadow counts compared before the record was read");
    end
    wr(16'h0904, {8'd0, acl_model::shadow_addr(0, 3, 2)});
    wr(16'h0900, 32'h8000_0013);
    // one bit in another record
    wr(16'h0904, {8'd0, acl_model::shadow_addr(1, 4)});
    wr(16'h0908, 32'h0000_0009);
    wr(16'h0900, 32'h8000_0003);
    m.shadow_read();
    rd(reg_err_ded(3), 32'd1);
    rd(reg_err_sec(3), 32'd1);
    rd(16'h0880, 32'h0000_0002);
    rd(16'h0884, 32'h0000_000B, 32'hF);
    rd(16'h0888, {8'd0, acl_model::shadow_addr(0, 3)});
    rd(16'h0020, 32'h0000_0007);
    wr(16'h088C, 32'd0);
    wr(16'h088C, 32'd0);
    rd(16'h0880, 32'h0000_0000);

    // counter errors of rule IDs 10 to 14, byte counters
    for (int rid = 10; rid < 15; rid++) begin
      wr(16'h0904, 32'h0000_1000 | 32'(rid));
      wr(16'h0908, 32'h0000_0003);
      wr(16'h0900, 32'h8000_0006);
      if (rid == 13) rd(16'h0880, 32'h0000_0004);
    end
    rd(reg_err_sec(6), 32'd5);
    checks++;
    if (care_of(16'h0880) != 0 || care_of(16'h0020) & 32'h8) begin
      errors++;
      $display("FAIL log count or LOG_OVERFLOW compared after a run of five counter errors");
    end
    m.features[FT_COUNTERS] = FEATURES_VALUE[FT_COUNTERS];
    m.inject_present[ET_COUNTER] = FEATURES_VALUE[FT_COUNTERS];
    m.inject_present[ET_SHADOW] = 1'b0;
  endtask

  task automatic case_staging();
    lk_beat_t d = v4(0, 0, 0, 0, 0);

    m.reset();
    g = 0;
    c = 0;
    // two bits in the staging register: every high half refused until a
    // low half is written whole
    wr(16'h0428, 32'h0000_1111);
    wr(16'h0904, 32'h0000_0600);
    wr(16'h0908, 32'h0026_0004);
    wr(16'h0900, 32'h8000_0017);
    rd(16'h083C, 32'd1);
    rd(16'h0888, 32'h0000_0600);
    wr(16'h042C, 32'h0000_2222, 2'b10);
    wr(16'h0454, 32'h0000_2222, 2'b10);
    wr(16'h0428, 32'h0000_3333, 2'b00, 4'b0011);
    wr(16'h042C, 32'h0000_2222, 2'b10);
    look("refused halves change nothing", d, 1, 4, res(0, 0, 1, "miss", 4));
    wr(16'h0428, 32'h0000_4444);
    wr(16'h042C, 32'h0000_5555);
    look("repaired staging", d, 1, 4, res(64'h5555_0000_4444, 0, 1, "miss", 4));

    // a range checker is repaired only by a write of every byte
    wr(16'h0904, 32'h0000_0100);
    wr(16'h0908, 32'h0001_0000);
    wr(16'h0900, 32'h8000_0017);
    wr(16'h0100, 32'h0000_FFFF, 2'b00, 4'b0011);
    look("partial rewrite keeps the damage", d, 1, 4, res(0, 0, 1, "fail", 4));
    wr(16'h0100, 32'h0000_FFFF);
    look("whole rewrite repairs", d, 1, 4, res(64'h5555_0000_4444, 0, 1, "miss", 4));
  endtask

  // ==========================================================================
  // Main
  // ==========================================================================

  initial begin
    #1ms;
    $display("TEST FAILED: watchdog");
    $fatal(1);
  end

  initial begin
    m = new();
    case_registers();
    case_keys();
    case_ranges();
    case_placement_and_order();
    case_refusals();
    case_wide();
    case_windows();
    case_injection();
    case_free_order();
    case_completion_fields();
    case_damaged_ctrl();
    case_bind_hold();
    case_lost_records();
    case_lost_placement();
    case_lost_moved();
    case_lost_wide();
    case_staging();
    case_counters();
    case_error_log();
    $display("acl_model self-test: %0d checks, %0d errors", checks, errors);
    if (errors == 0 && checks > 0) $display("TEST PASSED");
    else begin
      $display("TEST FAILED");
      $fatal(1);
    end
    $finish;
  end

endmodule
