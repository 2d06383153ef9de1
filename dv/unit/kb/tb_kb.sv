// ============================================================================
// tb_kb.sv: key builder and range encoder against the key model
// ============================================================================

module tb_kb;

  import front_model_pkg::*;

  `include "dw_acl_defs.vh"

  localparam int SEED = 32'h6b62_0001;
  localparam int ACCEPT_TO_RE = 4;
  localparam int WATCHDOG_CYCLES = 200000;

  // ==========================================================================
  // Design under test
  // ==========================================================================

  logic clk = 1'b0;
  logic rst_n;
  logic s_lk_tvalid;
  logic [LK_DATA_W-1:0] s_lk_tdata;
  logic [LK_USER_W-1:0] s_lk_tuser;
  logic ss_lk_ready;
  logic [PROFILES*PROF_CTRL_W-1:0] rg_prof_ctrl;
  logic [RANGES*RANGE_W-1:0] rg_range;

  logic kb_accept;
  logic kb_valid;
  logic [KEY_WIDE_W-1:0] kb_key;
  logic kb_wide;
  logic [PROF_W-1:0] kb_prof;
  logic [LEN_W-1:0] kb_len;
  logic [15:0] kb_sport;
  logic [15:0] kb_dport;
  logic kb_l4v;
  logic re_valid;
  logic [KEY_WIDE_W-1:0] re_key;
  logic re_wide;
  logic [PROF_W-1:0] re_prof;
  logic [LEN_W-1:0] re_len;

  always #5 clk = ~clk;

  dw_kb u_kb (
      .clk         (clk),
      .rst_n       (rst_n),
      .s_lk_tvalid (s_lk_tvalid),
      .s_lk_tdata  (s_lk_tdata),
      .s_lk_tuser  (s_lk_tuser),
      .ss_lk_ready (ss_lk_ready),
      .rg_prof_ctrl(rg_prof_ctrl),
      .kb_accept   (kb_accept),
      .kb_valid    (kb_valid),
      .kb_key      (kb_key),
      .kb_wide     (kb_wide),
      .kb_prof     (kb_prof),
      .kb_len      (kb_len),
      .kb_sport    (kb_sport),
      .kb_dport    (kb_dport),
      .kb_l4v      (kb_l4v)
  );

  dw_re u_re (
      .clk     (clk),
      .rst_n   (rst_n),
      .rg_range(rg_range),
      .kb_valid(kb_valid),
      .kb_key  (kb_key),
      .kb_wide (kb_wide),
      .kb_prof (kb_prof),
      .kb_len  (kb_len),
      .kb_sport(kb_sport),
      .kb_dport(kb_dport),
      .kb_l4v  (kb_l4v),
      .re_valid(re_valid),
      .re_key  (re_key),
      .re_wide (re_wide),
      .re_prof (re_prof),
      .re_len  (re_len)
  );

  // ==========================================================================
  // Model state
  // ==========================================================================

  typedef struct {
    longint cycle;
    beat_t beat;
    logic [LK_USER_W-1:0] user;
    key_t key_old;
    logic wide_old;
  } lookup_t;

  prof_ctrl_t prof_ctrl[PROFILES];
  range_reg_t ranges[32];
  lookup_t pending[$];
  longint cycle;
  longint last_cfg_cycle;
  int errors;
  int checked;
  int hits_seen;
  int new_seen;
  int old_seen;

  // directed stimulus queue, one beat and tuser per entry
  beat_t directed_beat[$];
  logic [LK_USER_W-1:0] directed_user[$];

  task automatic fail(string what);
    errors++;
    if (errors <= 20) $display("ERROR cycle %0d: %s", cycle, what);
  endtask

  function automatic void push_config();
    for (int p = 0; p < PROFILES; p++) rg_prof_ctrl[p*PROF_CTRL_W+:PROF_CTRL_W] = prof_ctrl[p];
    for (int i = 0; i < 32; i++) rg_range[i*RANGE_W+:RANGE_W] = ranges[i];
  endfunction

  function automatic beat_t random_beat();
    beat_t beat;
    for (int w = 0; w < 16; w++) beat[w*32+:32] = $urandom;
    return beat;
  endfunction

  // Ports near the bounds of a random checker, to land on both edges.
  function automatic beat_t bias_ports(beat_t beat);
    int i;
    int delta;
    i = $urandom_range(0, 31);
    delta = $urandom_range(0, 2) - 1;
    if ($urandom_range(0, 1) == 1) beat[415:400] = 16'(int'(ranges[i][15:0]) + delta);
    else beat[431:416] = 16'(int'(ranges[i][31:16]) + delta);
    return beat;
  endfunction

  // ==========================================================================
  // Per-cycle check
  // ==========================================================================

  task automatic check_cycle();
    lookup_t item;
    key_t key_new;
    logic wide_new;

    if (kb_accept !== (s_lk_tvalid && ss_lk_ready)) fail("kb_accept is not the handshake");

    if (kb_accept) begin
      item.cycle = cycle;
      item.beat = s_lk_tdata;
      item.user = s_lk_tuser;
      item.key_old = build_key(s_lk_tdata, prof_ctrl[s_lk_tuser[3:0]], ranges);
      item.wide_old = key_wide(prof_ctrl[s_lk_tuser[3:0]]);
      pending.push_back(item);
    end

    if (pending.size() > 0 && pending[0].cycle + longint'(ACCEPT_TO_RE) == cycle) begin
      item = pending.pop_front();
      key_new = build_key(item.beat, prof_ctrl[item.user[3:0]], ranges);
      wide_new = key_wide(prof_ctrl[item.user[3:0]]);
      checked++;
      if (re_valid !== 1'b1) fail("accepted lookup missing on re_valid");
      else if (re_prof !== item.user[3:0] || re_len !== item.user[17:4]) begin
        fail("profile or length mismatch");
      end else if (re_key === item.key_old && re_wide === item.wide_old) begin
        old_seen += (item.key_old !== key_new) ? 1 : 0;
        hits_seen += (re_key[383:352] != 0 || (!re_wide && re_key[191:160] != 0)) ? 1 : 0;
      end else if (re_key === key_new && re_wide === wide_new) begin
        new_seen++;
        hits_seen += (re_key[383:352] != 0 || (!re_wide && re_key[191:160] != 0)) ? 1 : 0;
      end else begin
        fail($sformatf(
             "key mismatch prof %0d ctrl %02x\n  got %096x\n  exp %096x",
             item.user[3:0],
             prof_ctrl[item.user[3:0]],
             re_key,
             key_new
             ));
      end
    end else if (re_valid !== 1'b0) begin
      fail("re_valid without an accepted lookup");
    end
  endtask

  // ==========================================================================
  // Traffic
  // ==========================================================================

  // The lookup source holds a beat until it is taken. Directed beats go
  // first, then random beats at the given rate.
  task automatic run_traffic(int cycles, int rate, int ready_rate, int cfg_every);
    for (int n = 0; n < cycles || directed_beat.size() > 0; n++) begin
      @(negedge clk);
      cycle++;

      if (!(s_lk_tvalid && ss_lk_ready) && s_lk_tvalid) begin
        // held beat
      end else if (directed_beat.size() > 0) begin
        s_lk_tvalid = 1'b1;
        s_lk_tdata  = directed_beat.pop_front();
        s_lk_tuser  = directed_user.pop_front();
      end else if ($urandom_range(0, 99) < rate) begin
        s_lk_tvalid = 1'b1;
        s_lk_tdata  = random_beat();
        if ($urandom_range(0, 3) == 0) s_lk_tdata = bias_ports(s_lk_tdata);
        s_lk_tuser = LK_USER_W'($urandom);
      end else begin
        s_lk_tvalid = 1'b0;
        s_lk_tdata  = random_beat();
      end
      ss_lk_ready = ($urandom_range(0, 99) < ready_rate);

      // keep rewrites 8 cycles apart, so each lookup sees at most one
      if (cfg_every > 0 && cycle > last_cfg_cycle + 8 && $urandom_range(1, cfg_every) == 1) begin
        last_cfg_cycle = cycle;
        if ($urandom_range(0, 1) == 1) begin
          ranges[$urandom_range(0, 31)] = random_range();
        end else begin
          prof_ctrl[$urandom_range(0, PROFILES-1)] = random_ctrl();
        end
        push_config();
      end

      #1;
      check_cycle();
      if (cycle > longint'(WATCHDOG_CYCLES)) begin
        fail("watchdog");
        return;
      end
    end
  endtask

  function automatic prof_ctrl_t random_ctrl();
    prof_ctrl_t ctrl;
    ctrl = 8'($urandom);
    ctrl[1:0] = 2'($urandom_range(0, 2));
    return ctrl;
  endfunction

  function automatic range_reg_t random_range();
    int low;
    int high;
    case ($urandom_range(
        0, 3
    ))
      0: return 32'h0000_ffff;
      1: begin
        low = $urandom_range(0, 65535);
        return {16'(low), 16'(low)};
      end
      default: begin
        low  = $urandom_range(0, 65535);
        high = $urandom_range(low, 65535);
        return {16'(high), 16'(low)};
      end
    endcase
  endfunction

  // ==========================================================================
  // Directed cases
  // ==========================================================================

  // Every key type, option set and header-valid pattern, one profile each.
  task automatic directed_options();
    beat_t beat;
    for (int ktype = 0; ktype < 3; ktype++) begin
      for (int opts = 0; opts < 16; opts++) begin
        for (int hv = 0; hv < 32; hv++) begin
          beat = random_beat();
          beat[455:448] = 8'(hv);
          directed_beat.push_back(beat);
          directed_user.push_back({14'($urandom), 4'(opts)});
        end
      end
      for (int p = 0; p < PROFILES; p++) prof_ctrl[p] = {4'(p), 2'b00, 2'(ktype)};
      push_config();
      run_traffic(0, 0, 100, 0);
      run_traffic(8, 0, 100, 0);
    end
  endtask

  // Bounds equal to the port, one either side, full span and reset value
  task automatic directed_ranges();
    beat_t beat;
    int port;
    for (int i = 0; i < 32; i++) ranges[i] = 32'h0000_ffff;
    for (int p = 0; p < PROFILES; p++) prof_ctrl[p] = {6'b0, 2'(p % 3)};
    push_config();
    for (int k = 0; k < 64; k++) begin
      beat = random_beat();
      beat[448+3] = 1'b1;
      directed_beat.push_back(beat);
      directed_user.push_back(LK_USER_W'($urandom));
    end
    run_traffic(0, 0, 100, 0);
    run_traffic(8, 0, 100, 0);

    for (int i = 0; i < 32; i++) begin
      port = $urandom_range(1, 65534);
      case (i % 4)
        0: ranges[i] = {16'(port), 16'(port)};
        1: ranges[i] = {16'(port - 1), 16'(port)};
        2: ranges[i] = {16'(port), 16'(port + 1)};
        default: ranges[i] = {16'hffff, 16'h0000};
      endcase
      push_config();
      for (int l4 = 0; l4 < 2; l4++) begin
        beat = random_beat();
        beat[448+3] = 1'(l4);
        beat[415:400] = 16'(port);
        beat[431:416] = 16'(port);
        directed_beat.push_back(beat);
        directed_user.push_back(LK_USER_W'($urandom));
      end
      run_traffic(0, 0, 100, 0);
      run_traffic(8, 0, 100, 0);
    end
  endtask

  // ==========================================================================
  // Sequence
  // ==========================================================================

  initial begin
    void'($urandom(SEED));
    errors = 0;
    checked = 0;
    cycle = 0;
    last_cfg_cycle = 0;
    rst_n = 1'b0;
    s_lk_tvalid = 1'b0;
    s_lk_tdata = '0;
    s_lk_tuser = '0;
    ss_lk_ready = 1'b0;
    for (int p = 0; p < PROFILES; p++) prof_ctrl[p] = random_ctrl();
    for (int i = 0; i < 32; i++) ranges[i] = random_range();
    push_config();
    repeat (4) @(negedge clk);
    rst_n = 1'b1;

    directed_options();
    directed_ranges();

    // random traffic, steady configuration, then rewritten under traffic
    for (int p = 0; p < PROFILES; p++) prof_ctrl[p] = random_ctrl();
    for (int i = 0; i < 32; i++) ranges[i] = random_range();
    push_config();
    run_traffic(20000, 70, 100, 0);
    run_traffic(20000, 100, 70, 0);
    run_traffic(20000, 90, 90, 40);

    // reset in mid-traffic drops the lookups in flight
    @(negedge clk);
    rst_n = 1'b0;
    ss_lk_ready = 1'b0;
    pending.delete();
    repeat (3) @(negedge clk);
    if (kb_valid !== 1'b0 || re_valid !== 1'b0) fail("valid set in reset");
    rst_n = 1'b1;
    run_traffic(2000, 100, 100, 0);
    run_traffic(10, 0, 100, 0);

    $display("lookups checked %0d, with range hits %0d, old value %0d, new value %0d", checked,
             hits_seen, old_seen, new_seen);
    if (checked < 40000) fail("too few lookups checked");
    if (hits_seen < 1000) fail("too few range hits");
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED (%0d errors)", errors);
    $finish;
  end

  initial begin
    #(10 * WATCHDOG_CYCLES * 2);
    $display("ERROR watchdog expired");
    $display("TEST FAILED");
    $finish;
  end

endmodule
