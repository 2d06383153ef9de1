// ============================================================================
// tb_ct.sv: counter unit against a per-rule count model
// ============================================================================

module tb_ct;

  `include "dw_acl_defs.vh"

  // ==========================================================================
  // Settings
  // ==========================================================================

  localparam int SEED = 32'h0c07_17e5;
  localparam int RANDOM_CYCLES = 30000;
  localparam int SNAP_TIMEOUT = 2000;
  localparam int HOT = 6;
  localparam int CW_W = 72;
  localparam int HAMMING_W = 7;
  localparam int SWEEP_CYCLES = RULE_IDS + 64;

  typedef struct {
    logic ded;
    logic [LOG_SYN_W-1:0] syndrome;
    logic [LOG_ADDR_W-1:0] addr;
  } event_t;

  // ==========================================================================
  // Design under test
  // ==========================================================================

  logic clk = 1'b0;
  logic rst_n;
  logic at_res_valid;
  logic [RS_DATA_W-1:0] at_res_data;
  logic at_ctr_clr_valid;
  logic [RID_W-1:0] at_ctr_clr_rid;
  logic rg_snap_go;
  logic [RID_W-1:0] rg_snap_rid;
  logic rg_snap_clear;
  logic ct_snap_done;
  logic [63:0] ct_snap_pkt;
  logic [63:0] ct_snap_byte;
  logic ct_snap_err;
  logic rg_inj_go;
  logic [ERR_TABLE_W-1:0] rg_inj_table;
  logic [LOG_ADDR_W-1:0] rg_inj_addr;
  logic [15:0] rg_inj_bit0;
  logic [15:0] rg_inj_bit1;
  logic rg_inj_two;
  logic ct_inj_done;
  logic ct_err_valid;
  logic ct_err_ded;
  logic [LOG_SYN_W-1:0] ct_err_syndrome;
  logic [LOG_ADDR_W-1:0] ct_err_addr;
  logic [1:0] ct_drop_valid;
  logic [1:0] ct_drop_ded;
  logic ct_ctr_err;
  logic ct_init_done;

  dw_ct u_dut (
      .clk             (clk),
      .rst_n           (rst_n),
      .at_res_valid    (at_res_valid),
      .at_res_data     (at_res_data),
      .at_ctr_clr_valid(at_ctr_clr_valid),
      .at_ctr_clr_rid  (at_ctr_clr_rid),
      .rg_snap_go      (rg_snap_go),
      .rg_snap_rid     (rg_snap_rid),
      .rg_snap_clear   (rg_snap_clear),
      .ct_snap_done    (ct_snap_done),
      .ct_snap_pkt     (ct_snap_pkt),
      .ct_snap_byte    (ct_snap_byte),
      .ct_snap_err     (ct_snap_err),
      .rg_inj_go       (rg_inj_go),
      .rg_inj_table    (rg_inj_table),
      .rg_inj_addr     (rg_inj_addr),
      .rg_inj_bit0     (rg_inj_bit0),
      .rg_inj_bit1     (rg_inj_bit1),
      .rg_inj_two      (rg_inj_two),
      .ct_inj_done     (ct_inj_done),
      .ct_err_valid    (ct_err_valid),
      .ct_err_ded      (ct_err_ded),
      .ct_err_syndrome (ct_err_syndrome),
      .ct_err_addr     (ct_err_addr),
      .ct_drop_valid   (ct_drop_valid),
      .ct_drop_ded     (ct_drop_ded),
      .ct_ctr_err      (ct_ctr_err),
      .ct_init_done    (ct_init_done)
  );

  always #1 clk = ~clk;

  // ==========================================================================
  // Model
  // ==========================================================================

  // Counts per rule ID, applied in slot order: the hit of a cycle, then the
  // clear of the same cycle
  logic [63:0] m_pkt[RULE_IDS];
  logic [63:0] m_byte[RULE_IDS];
  bit m_sticky[RULE_IDS];

  // Open snapshot: the model counts of its rule ID at every cycle it may
  // have been taken in
  bit snap_open;
  int snap_rid;
  bit snap_clear;
  int snap_age;
  logic [63:0] snap_hist_pkt[$];
  logic [63:0] snap_hist_byte[$];

  event_t exp_events[$];
  event_t got_events[$];
  int got_drops[2][2];
  int ded_pulses;
  int errors;
  int checks;
  int snapshots;
  int hits_counted;

  function automatic void fail(string text);
    errors++;
    $display("ERROR %0t: %s", $time, text);
  endfunction

  function automatic void model_reset();
    for (int i = 0; i < RULE_IDS; i++) begin
      m_pkt[i] = 0;
      m_byte[i] = 0;
      m_sticky[i] = 0;
    end
  endfunction

  // Code word position of data bit k, counting from 3 and skipping powers of two
  function automatic int data_position(int k);
    int position = 2;
    int seen = -1;
    while (seen < k) begin
      position++;
      if ((position & (position - 1)) != 0) seen++;
    end
    return position;
  endfunction

  // Syndrome of one or two flipped code word bits
  function automatic logic [LOG_SYN_W-1:0] flip_syndrome(int bit0, int bit1, bit two);
    int hamming = 0;
    int parity = 0;
    int bits[$];
    bits.push_back(bit0);
    if (two) bits.push_back(bit1);
    foreach (bits[i]) begin
      if (bits[i] < 64) hamming ^= data_position(bits[i]);
      else if (bits[i] < 64 + HAMMING_W) hamming ^= 1 << (bits[i] - 64);
      parity ^= 1;
    end
    return LOG_SYN_W'((parity << HAMMING_W) | hamming);
  endfunction

  // ==========================================================================
  // Cycle driver
  // ==========================================================================

  // Checks the outputs of the current cycle, then drives the next slot
  task automatic cycle(input bit valid = 0, input bit hit = 0, input bit count = 0,
                       input int rid = 0, input int len = 0, input bit clr = 0,
                       input int clr_rid = 0);
    @(negedge clk);
    observe();

    at_res_valid = valid;
    at_res_data = '0;
    at_res_data[RS_HIT] = hit;
    at_res_data[RS_MISS] = ~hit;
    at_res_data[RS_ACT_LSB+ACT_COUNT] = count;
    at_res_data[RS_ACT_LSB+ACT_PERMIT] = 1'b1;
    at_res_data[RS_RID_LSB+:RID_W] = RID_W'(rid);
    at_res_data[RS_LEN_LSB+:LEN_W] = LEN_W'(len);
    at_ctr_clr_valid = clr;
    at_ctr_clr_rid = RID_W'(clr_rid);

    if (valid && hit && count) begin
      m_pkt[rid] += 1;
      m_byte[rid] += 64'(len);
      hits_counted++;
    end
    if (clr) begin
      m_pkt[clr_rid] = 0;
      m_byte[clr_rid] = 0;
      m_sticky[clr_rid] = 0;
    end
    if (snap_open) begin
      snap_hist_pkt.push_back(m_pkt[snap_rid]);
      snap_hist_byte.push_back(m_byte[snap_rid]);
      snap_age++;
      if (snap_age > SNAP_TIMEOUT) begin
        fail($sformatf("snapshot of rule %0d not done in %0d cycles", snap_rid, SNAP_TIMEOUT));
        snap_open = 0;
      end
    end
    rg_snap_go = 1'b0;
    rg_inj_go  = 1'b0;
  endtask

  task automatic observe();
    if (ct_err_valid) got_events.push_back('{ct_err_ded, ct_err_syndrome, ct_err_addr});
    for (int w = 0; w < 2; w++) if (ct_drop_valid[w]) got_drops[w][ct_drop_ded[w]]++;
    if (ct_ctr_err) ded_pulses++;
    if (ct_snap_done) begin
      int match = -1;
      if (!snap_open) fail("snapshot done with none open");
      for (int i = 0; i < snap_hist_pkt.size(); i++) begin
        if (snap_hist_pkt[i] == ct_snap_pkt && snap_hist_byte[i] == ct_snap_byte) begin
          match = i;
          break;
        end
      end
      checks++;
      if (match < 0) begin
        fail($sformatf(
             "snapshot of rule %0d: %0d packets %0d bytes, model %0d..%0d packets",
             snap_rid,
             ct_snap_pkt,
             ct_snap_byte,
             snap_hist_pkt[0],
             snap_hist_pkt[$]
             ));
      end else if (snap_clear) begin
        m_pkt[snap_rid] -= snap_hist_pkt[match];
        m_byte[snap_rid] -= snap_hist_byte[match];
      end
      if (ct_snap_err !== m_sticky[snap_rid])
        fail($sformatf(
             "snapshot of rule %0d: error bit %0b, model %0b",
             snap_rid,
             ct_snap_err,
             m_sticky[snap_rid]
             ));
      if (snap_clear) m_sticky[snap_rid] = 0;
      snap_open = 0;
      snapshots++;
    end
  endtask

  task automatic idle(int cycles);
    repeat (cycles) cycle();
  endtask

  // Requests a snapshot in the next slot; the first history entry is the
  // count after the hits of the request cycle
  task automatic snap_start(int rid, bit clear);
    if (snap_open) fail("snapshot started while one is open");
    @(negedge clk);
    observe();
    rg_snap_go = 1'b1;
    rg_snap_rid = RID_W'(rid);
    rg_snap_clear = clear;
    at_res_valid = 1'b0;
    at_ctr_clr_valid = 1'b0;
    snap_open = 1;
    snap_rid = rid;
    snap_clear = clear;
    snap_age = 0;
    snap_hist_pkt.delete();
    snap_hist_byte.delete();
    snap_hist_pkt.push_back(m_pkt[rid]);
    snap_hist_byte.push_back(m_byte[rid]);
  endtask

  task automatic snap_wait();
    while (snap_open) cycle();
  endtask

  task automatic snap_check(int rid, bit clear = 0);
    snap_start(rid, clear);
    snap_wait();
  endtask

  task automatic inject(int rid, int word, int bit0, int bit1, bit two);
    int waited = 0;
    @(negedge clk);
    observe();
    at_res_valid = 1'b0;
    at_ctr_clr_valid = 1'b0;
    rg_inj_go = 1'b1;
    rg_inj_table = ET_COUNTER;
    rg_inj_addr = LOG_ADDR_W'((word << 12) | rid);
    rg_inj_bit0 = 16'(bit0);
    rg_inj_bit1 = 16'(bit1);
    rg_inj_two = two;
    cycle();
    while (!ct_inj_done) begin
      cycle();
      if (++waited > 100) begin
        fail("counter injection not done");
        break;
      end
    end
  endtask

  task automatic events_check(string where);
    if (got_events.size() != exp_events.size()) begin
      fail($sformatf(
           "%s: %0d error events, expected %0d", where, got_events.size(), exp_events.size()));
    end else begin
      foreach (exp_events[i]) begin
        if (got_events[i] !== exp_events[i])
          fail($sformatf(
               "%s: event %0d ded %0b syn 0x%03h addr 0x%06h, expected %0b 0x%03h 0x%06h",
               where,
               i,
               got_events[i].ded,
               got_events[i].syndrome,
               got_events[i].addr,
               exp_events[i].ded,
               exp_events[i].syndrome,
               exp_events[i].addr
               ));
      end
    end
    checks++;
    got_events.delete();
    exp_events.delete();
  endtask

  // ==========================================================================
  // Tests
  // ==========================================================================

  task automatic do_reset();
    int waited = 0;
    rst_n = 1'b0;
    at_res_valid = 1'b0;
    at_res_data = '0;
    at_ctr_clr_valid = 1'b0;
    at_ctr_clr_rid = '0;
    rg_snap_go = 1'b0;
    rg_snap_rid = '0;
    rg_snap_clear = 1'b0;
    rg_inj_go = 1'b0;
    rg_inj_table = '0;
    rg_inj_addr = '0;
    rg_inj_bit0 = '0;
    rg_inj_bit1 = '0;
    rg_inj_two = 1'b0;
    snap_open = 0;
    model_reset();
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    while (!ct_init_done) begin
      @(negedge clk);
      if (++waited > RULE_IDS + 16) begin
        fail("initialization did not end");
        break;
      end
    end
    checks++;
    if (waited < RULE_IDS) fail($sformatf("initialization ended after %0d cycles", waited));
  endtask

  // Hits of one rule at a fixed spacing, with a counted hit of another rule
  // or an empty slot in between
  task automatic spaced_hits(int rid, int spacing, int hits, bit filler_hits);
    for (int n = 0; n < hits; n++) begin
      cycle(1, 1, 1, rid, $urandom_range(16383, 40));
      for (int gap = 1; gap < spacing; gap++) begin
        if (filler_hits) cycle(1, 1, 1, rid + 1 + gap, $urandom_range(200, 40));
        else cycle($urandom_range(1, 0), $urandom_range(1, 0), 0, rid, 100);
      end
    end
    idle(4);
    snap_check(rid);
    if (filler_hits) for (int gap = 1; gap < spacing; gap++) snap_check(rid + 1 + gap);
  endtask

  task automatic test_back_to_back();
    for (int n = 0; n < 500; n++) cycle(1, 1, 1, 5, $urandom_range(16383, 0));
    idle(2);
    snap_check(5);
    // a long run that carries into the high half of the byte count
    for (int n = 0; n < 300000; n++) cycle(1, 1, 1, 6, 16383);
    idle(2);
    snap_check(6);
  endtask

  task automatic test_distances();
    for (int spacing = 1; spacing <= 9; spacing++) begin
      spaced_hits(16 + 16 * spacing, spacing, 60, 0);
      spaced_hits(300 + 16 * spacing, spacing, 60, 1);
    end
    // uncounted hits and misses of the same rule leave the count alone
    for (int n = 0; n < 200; n++) cycle(1, $urandom_range(1, 0), $urandom_range(1, 0), 11, 77);
    idle(4);
    snap_check(11);
  endtask

  // An insert clear while the rule is hit on every cycle: the hit of the
  // clear's own cycle counts before it, every later hit after it
  task automatic test_clear_under_hits();
    for (int n = 0; n < 5000; n++) cycle(1, 1, 1, 7, 1500);
    for (int n = 0; n < 40; n++) cycle(1, 1, 1, 7, 64 + n, n == 20, 7);
    idle(3);
    snap_check(7);
    // clears at every distance behind a hit, and two clears close together
    for (int distance = 0; distance <= 8; distance++) begin
      for (int n = 0; n < 30; n++) cycle(1, 1, 1, 8, 99);
      cycle(1, 1, 1, 8, 99);
      for (int d = 1; d < distance; d++) cycle(1, 1, 1, 9, 5);
      cycle(1, 1, 1, 8, 50, 1, 8);
      for (int n = 0; n < 6; n++) cycle(1, 1, 1, 8, 60 + n, n == 3, 8);
      idle(6);
      snap_check(8);
    end
    // a clear with no hit around it
    for (int n = 0; n < 10; n++) cycle(1, 1, 1, 12, 100);
    idle(10);
    cycle(0, 0, 0, 0, 0, 1, 12);
    idle(10);
    snap_check(12);
  endtask

  // Snapshots with and without clear while the rule takes most slots
  task automatic test_snap_under_hits();
    logic [63:0] total_pkt = 0;
    for (int round = 0; round < 40; round++) begin
      bit clear = round % 2;
      for (int n = 0; n < 50; n++) cycle(1, 1, 1, 20, 64);
      snap_start(20, clear);
      while (snap_open) begin
        // a free slot now and then lets the snapshot in
        if ($urandom_range(7, 0) == 0) cycle(0);
        else cycle(1, 1, 1, 20, $urandom_range(1500, 64));
      end
    end
    idle(4);
    snap_check(20);
    snap_check(20, 1);
    snap_check(20);
    checks++;
    if (m_pkt[20] != 0) fail("model count not zero after a clearing snapshot");
    total_pkt = 0;
  endtask

  task automatic test_random();
    int hot[HOT];
    foreach (hot[i]) hot[i] = $urandom_range(RULE_IDS - 1, 0);
    hot[0] = hot[1];
    for (int n = 0; n < RANDOM_CYCLES; n++) begin
      int rid = hot[$urandom_range(HOT-1, 0)];
      bit valid = $urandom_range(9, 0) != 0;
      bit hit = $urandom_range(5, 0) != 0;
      bit count = $urandom_range(7, 0) != 0;
      bit clr = $urandom_range(60, 0) == 0;
      int clr_rid = hot[$urandom_range(HOT-1, 0)];
      if (clr && snap_open && snap_clear && clr_rid == snap_rid) clr = 0;
      if (!snap_open && $urandom_range(40, 0) == 0) begin
        snap_start(hot[$urandom_range(HOT-1, 0)], $urandom_range(1, 0));
      end else begin
        cycle(valid, hit, count, rid, $urandom_range(16383, 0), clr, clr_rid);
      end
    end
    snap_wait();
    idle(4);
    foreach (hot[i]) snap_check(hot[i]);
  endtask

  task automatic test_errors();
    int rid = 40;
    for (int n = 0; n < 30; n++) cycle(1, 1, 1, rid, 1000);
    idle(8);
    got_events.delete();

    // single-bit error in the packet word, found by the sweep and corrected
    inject(rid, 0, 3, 0, 0);
    exp_events.push_back('{1'b0, flip_syndrome(3, 0, 0), LOG_ADDR_W'(rid)});
    idle(SWEEP_CYCLES);
    events_check("packet word SEC");
    snap_check(rid);

    // single-bit error in the byte word's check bits, found by a hit
    inject(rid, 1, 66, 0, 0);
    exp_events.push_back('{1'b0, flip_syndrome(66, 0, 0), LOG_ADDR_W'((1 << 12) | rid)});
    cycle(1, 1, 1, rid, 10);
    idle(SWEEP_CYCLES);
    events_check("byte word SEC");
    snap_check(rid);

    // double-bit error: the word restarts from zero and the rule's error
    // bit is set until a clearing snapshot
    ded_pulses = 0;
    inject(rid, 1, 10, 71, 1);
    exp_events.push_back('{1'b1, flip_syndrome(10, 71, 1), LOG_ADDR_W'((1 << 12) | rid)});
    m_byte[rid]   = 0;
    m_sticky[rid] = 1;
    for (int n = 0; n < 5; n++) cycle(1, 1, 1, rid, 20);
    idle(SWEEP_CYCLES);
    events_check("byte word DED");
    checks++;
    if (ded_pulses != 1) fail($sformatf("%0d counter error pulses, expected 1", ded_pulses));
    snap_check(rid);
    snap_check(rid, 1);
    snap_check(rid);

    // double-bit error in the packet word of an idle rule
    inject(rid + 1, 0, 0, 63, 1);
    exp_events.push_back('{1'b1, flip_syndrome(0, 63, 1), LOG_ADDR_W'(rid + 1)});
    m_sticky[rid+1] = 1;
    idle(SWEEP_CYCLES);
    events_check("packet word DED");
    snap_check(rid + 1);

    // an insert clear drops the error bit
    cycle(0, 0, 0, 0, 0, 1, rid + 1);
    idle(4);
    snap_check(rid + 1);

    // injection requests for other tables are ignored
    @(negedge clk);
    observe();
    rg_inj_go = 1'b1;
    rg_inj_table = ET_ACTION;
    for (int n = 0; n < 20; n++) begin
      cycle();
      if (ct_inj_done) fail("injection into another table answered");
    end
    idle(SWEEP_CYCLES);
    events_check("no further errors");
  endtask

  // Flips one stored bit of a counter word (64 data and 8 check bits, the
  // packet word first) between two cycles
  task automatic upset(int rid, int word, int code_bit);
    @(negedge clk);
    observe();
    u_dut.u_pipe.u_ram.g_model.ram_mem[rid][word*72+code_bit] =
        ~u_dut.u_pipe.u_ram.g_model.ram_mem[rid][word*72+code_bit];
  endtask

  // Section 12.3: errors in both counters of consecutively read rule IDs fill
  // the byte word's queue of four, and each further event is counted at once
  // as an error and a dropped log entry
  task automatic test_full_queue();
    int rid;
    rid = (int'(u_dut.ct_scrub_rid_q) + RULE_IDS / 2) % (RULE_IDS - 8);
    idle(8);
    got_events.delete();
    got_drops = '{default: 0};
    // An injection reads its rule ID and so reports an error already in the
    // other word; upsets of both words are flipped in the counter memory
    for (int i = 0; i < 6; i++) begin
      upset(rid + i, 0, 5);
      upset(rid + i, 1, 7 + i);
    end
    for (int i = 0; i < 6; i++) cycle(1, 1, 1, rid + i, 30);
    for (int i = 0; i < 6; i++)
      exp_events.push_back('{1'b0, flip_syndrome(5, 0, 0), LOG_ADDR_W'(rid + i)});
    for (int i = 0; i < 4; i++)
      exp_events.push_back('{1'b0, flip_syndrome(7 + i, 0, 0), LOG_ADDR_W'((1 << 12) | (rid + i))});
    idle(SWEEP_CYCLES);
    events_check("errors of six consecutive rule IDs");
    checks++;
    if (got_drops[0][0] + got_drops[0][1] != 0)
      fail($sformatf(
           "%0d packet word errors counted without a queue place, expected 0",
           got_drops[0][0] + got_drops[0][1]
           ));
    checks++;
    if (got_drops[1][0] != 2 || got_drops[1][1] != 0)
      fail($sformatf(
           "byte word errors that found the queue full: %0d single and %0d double counted, expected 2 and 0",
           got_drops[1][0],
           got_drops[1][1]
           ));
    for (int i = 0; i < 6; i++) snap_check(rid + i);

    // The same with double-bit errors: each restarts its count, and the
    // two events that find the byte queue full are counted as double-bit
    got_drops = '{default: 0};
    for (int i = 0; i < 6; i++) begin
      upset(rid + i, 0, 5);
      upset(rid + i, 0, 9);
      upset(rid + i, 1, 7);
      upset(rid + i, 1, 20 + i);
    end
    for (int i = 0; i < 6; i++) begin
      cycle(1, 1, 1, rid + i, 30);
      m_pkt[rid+i] = 1;
      m_byte[rid+i] = 30;
      m_sticky[rid+i] = 1;
    end
    for (int i = 0; i < 6; i++)
      exp_events.push_back('{1'b1, flip_syndrome(5, 9, 1), LOG_ADDR_W'(rid + i)});
    for (int i = 0; i < 4; i++)
      exp_events.push_back('{1'b1, flip_syndrome(7, 20 + i, 1), LOG_ADDR_W'((1 << 12) | (rid + i))
                           });
    idle(SWEEP_CYCLES);
    events_check("double-bit errors of six consecutive rule IDs");
    checks++;
    if (got_drops[1][1] != 2 || got_drops[1][0] != 0 || got_drops[0][0] + got_drops[0][1] != 0)
      fail($sformatf(
           "double-bit errors counted without a queue place: %0d, expected 2", got_drops[1][1]));
    for (int i = 0; i < 6; i++) snap_check(rid + i, 1);
  endtask

  // Section 12.3: an injection just ahead of the background read. The
  // reads of its rule ID that carry its count from the pipeline must leave
  // the flipped word in place, so the next read that uses the stored count
  // reports it. Distances 3 to 6 put a background read of the rule ID
  // within 4 cycles behind the injection.
  task automatic inject_ahead(int rid, int distance, int word, int code_bit);
    int target = (rid - distance + RULE_IDS) % RULE_IDS;
    int waited = 0;
    while (int'(u_dut.ct_scrub_rid_q) != target) begin
      cycle();
      if (++waited > 2 * RULE_IDS) begin
        fail("background read pointer not seen");
        break;
      end
    end
    inject(rid, word, code_bit, 0, 0);
    exp_events.push_back('{1'b0, flip_syndrome(code_bit, 0, 0), LOG_ADDR_W'((word << 12) | rid)});
  endtask

  task automatic test_inject_near_reads();
    int base = 900;
    for (int distance = 0; distance < 10; distance++) begin
      for (int n = 0; n < 3; n++) cycle(1, 1, 1, base + distance, 700 + distance);
    end
    idle(8);
    got_events.delete();

    // background reads just behind the injection
    for (int distance = 0; distance < 10; distance++) begin
      inject_ahead(base + distance, distance, distance % 2, 5 + 7 * distance);
      idle(SWEEP_CYCLES);
      events_check($sformatf("injection %0d rule IDs ahead of the background read", distance));
      snap_check(base + distance);
    end

    // a counted hit 7 cycles after the injection, behind background reads
    // of the rule ID that carried the injected count
    inject_ahead(base + 20, 4, 1, 40);
    cycle(1, 1, 1, base + 20, 33);
    idle(SWEEP_CYCLES);
    events_check("hit behind background reads of an injected word");
    snap_check(base + 20);

    // a snapshot without clear issued in the cycle after the injection
    begin
      int rid = (int'(u_dut.ct_scrub_rid_q) + RULE_IDS / 2) % RULE_IDS;
      for (int n = 0; n < 4; n++) cycle(1, 1, 1, rid, 1200);
      idle(8);
      @(negedge clk);
      observe();
      at_res_valid = 1'b0;
      at_ctr_clr_valid = 1'b0;
      rg_inj_go = 1'b1;
      rg_inj_table = ET_COUNTER;
      rg_inj_addr = LOG_ADDR_W'(rid);
      rg_inj_bit0 = 16'd17;
      rg_inj_two = 1'b0;
      cycle();
      snap_start(rid, 0);
      snap_wait();
      exp_events.push_back('{1'b0, flip_syndrome(17, 0, 0), LOG_ADDR_W'(rid)});
      idle(SWEEP_CYCLES);
      events_check("snapshot in the cycle after an injection");
      snap_check(rid);
    end
  endtask

  task automatic test_reset_in_traffic();
    for (int n = 0; n < 100; n++) cycle(1, 1, 1, 3, 200);
    snap_start(3, 0);
    cycle(1, 1, 1, 3, 200);
    do_reset();
    idle(4);
    snap_check(3);
    snap_check(5);
  endtask

  initial begin
    void'($urandom(SEED));
    do_reset();
    test_back_to_back();
    test_distances();
    test_clear_under_hits();
    test_snap_under_hits();
    test_random();
    test_errors();
    test_full_queue();
    test_inject_near_reads();
    test_reset_in_traffic();
    idle(SWEEP_CYCLES);
    events_check("end of test");
    if (errors == 0 && checks > 0)
      $display(
          "TEST PASSED: %0d checks, %0d snapshots, %0d counted hits",
          checks,
          snapshots,
          hits_counted
      );
    else $display("TEST FAILED: %0d errors in %0d checks", errors, checks);
    $finish;
  end

endmodule
