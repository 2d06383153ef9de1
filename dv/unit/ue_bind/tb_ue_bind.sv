// ============================================================================
// tb_ue_bind.sv: engine binding table against a code model
// ============================================================================

module tb_ue_bind;

  `include "dw_acl_defs.vh"

  localparam int SEED = 32'h5545_0b01;
  localparam int PHASE_CYCLES = 20000;
  localparam int REPAIR_LIMIT = 60;
  localparam int ENGINE_BIT = 16;

  // binding code: 6 data bits, 4 Hamming bits, overall parity last
  localparam int DATA_BITS = 6;
  localparam int HAMMING_BITS = 4;
  localparam int CODE_BITS = DATA_BITS + HAMMING_BITS + 1;

  // ==========================================================================
  // Design under test
  // ==========================================================================

  logic clk = 1'b0;
  logic rst_n;
  logic bd_wr_en;
  logic [PAIR_W-1:0] bd_wr_pair;
  logic [BIND_W-1:0] bd_wr_value;
  logic bd_resend_take;
  logic [PAIR_W-1:0] bd_resend_pair;
  logic rg_bind_inj_ue;
  logic [LOG_ADDR_W-1:0] rg_inj_addr;
  logic [15:0] rg_inj_bit0;
  logic [15:0] rg_inj_bit1;
  logic rg_inj_two;
  logic ss_bind_pick;
  logic [PAIRS*BIND_W-1:0] ss_bind_copy;
  logic [PAIRS-1:0] ss_bind_copy_ok;
  logic [PAIRS-1:0] ss_bind_written;
  logic [PAIRS*BIND_W-1:0] ue_bind_state;
  logic [PAIRS-1:0] ue_bind_lost;
  logic ue_bind_err_valid;
  logic ue_bind_err_ded;
  logic [LOG_SYN_W-1:0] ue_bind_err_syndrome;
  logic [LOG_ADDR_W-1:0] ue_bind_err_addr;

  always #5 clk = ~clk;

  dw_ue_bind u_dut (
      .clk                 (clk),
      .rst_n               (rst_n),
      .bd_wr_en            (bd_wr_en),
      .bd_wr_pair          (bd_wr_pair),
      .bd_wr_value         (bd_wr_value),
      .bd_resend_take      (bd_resend_take),
      .bd_resend_pair      (bd_resend_pair),
      .rg_bind_inj_ue      (rg_bind_inj_ue),
      .rg_inj_addr         (rg_inj_addr),
      .rg_inj_bit0         (rg_inj_bit0),
      .rg_inj_bit1         (rg_inj_bit1),
      .rg_inj_two          (rg_inj_two),
      .ss_bind_pick        (ss_bind_pick),
      .ss_bind_copy        (ss_bind_copy),
      .ss_bind_copy_ok     (ss_bind_copy_ok),
      .ss_bind_written     (ss_bind_written),
      .ue_bind_state       (ue_bind_state),
      .ue_bind_lost        (ue_bind_lost),
      .ue_bind_err_valid   (ue_bind_err_valid),
      .ue_bind_err_ded     (ue_bind_err_ded),
      .ue_bind_err_syndrome(ue_bind_err_syndrome),
      .ue_bind_err_addr    (ue_bind_err_addr)
  );

  // ==========================================================================
  // Code positions
  // ==========================================================================

  // Data bit k sits at the k-th position from 3 up that is not a power of
  // two, Hamming bit i at 2^i and the overall parity at 0
  function automatic int position_of(int code_bit);
    int position = 2;
    int count = -1;
    if (code_bit >= DATA_BITS + HAMMING_BITS) return 0;
    if (code_bit >= DATA_BITS) return 1 << (code_bit - DATA_BITS);
    while (count < code_bit) begin
      position++;
      if ((position & (position - 1)) != 0) count++;
    end
    return position;
  endfunction

  // ==========================================================================
  // Model state
  // ==========================================================================

  typedef struct {
    int pair;
    logic [BIND_W-1:0] value;
    int due;
  } token_t;

  typedef struct {
    bit ded;
    logic [LOG_SYN_W-1:0] syndrome;
  } error_t;

  logic [BIND_W-1:0] m_true[PAIRS];
  int m_flips[PAIRS];
  logic [BIND_W-1:0] m_copy[PAIRS];
  bit m_copy_damaged[PAIRS];
  int m_flight[PAIRS];
  token_t flight_q[$];
  error_t m_pending[PAIRS][$];
  int m_error_since[PAIRS];

  // actions of the current cycle, applied at its clock edge
  bit act_write;
  bit act_resend;
  int act_pair;
  logic [BIND_W-1:0] act_value;
  bit act_inj;
  int act_inj_pair;
  int act_inj_flips;
  error_t act_inj_error;
  bit act_enter;
  token_t act_token;

  int cycle;
  int errors;
  int sec_injected;
  int ded_injected;
  int sec_reported;
  int ded_reported;
  int rebuilds;
  int copy_reads;
  int both_lost;
  bit pick_q;

  int inj_rate;
  int damage_rate;
  int pick_rate;
  int write_rate;

  task automatic fail(string what);
    errors++;
    if (errors <= 20) $display("ERROR cycle %0d: %s", cycle, what);
  endtask

  function automatic bit source_ok(int pair);
    return !m_copy_damaged[pair] && m_flight[pair] == 0;
  endfunction

  function automatic bit clean(int pair);
    return m_flips[pair] == 0 && m_pending[pair].size() == 0;
  endfunction

  // ==========================================================================
  // Checks
  // ==========================================================================

  // Reads give the written value through a single-bit error, and the lookup
  // copy through a double-bit error while that copy can stand in
  task automatic check_outputs();
    logic [BIND_W-1:0] seen;
    for (int p = 0; p < PAIRS; p++) begin
      seen = ue_bind_state[p*BIND_W+:BIND_W];
      if (m_flips[p] <= 1 && seen !== m_true[p]) begin
        fail($sformatf(
             "pair %0d reads %0x, expected %0x (%0d flips)", p, seen, m_true[p], m_flips[p]));
      end
      if (m_flips[p] == 2 && source_ok(p)) begin
        copy_reads++;
        if (seen !== m_copy[p]) fail($sformatf("pair %0d not read from the lookup copy", p));
      end
      if (ue_bind_lost[p] !== (m_flips[p] == 2 && !source_ok(p))) begin
        fail($sformatf("ue_bind_lost[%0d] %b with %0d flips", p, ue_bind_lost[p], m_flips[p]));
      end
      if (m_flips[p] == 2 && m_copy_damaged[p]) both_lost++;
      if (m_flips[p] == 0 || !source_ok(p)) m_error_since[p] = cycle;
      else if (cycle - m_error_since[p] > REPAIR_LIMIT) begin
        fail($sformatf("pair %0d error left %0d cycles", p, cycle - m_error_since[p]));
        m_error_since[p] = cycle;
      end
    end
  endtask

  // A report follows its pick by one cycle, never in a cycle the lookup copy
  // picked, and matches the oldest error the model holds for the pair
  task automatic check_report();
    int pair;
    error_t want;
    if (ue_bind_err_valid === 1'b0) return;
    if (ue_bind_err_valid !== 1'b1) begin
      fail("report valid unknown");
      return;
    end
    if (pick_q) fail("engine copy reported for a cycle the lookup copy picked");
    pair = (int'(ue_bind_err_addr) - int'(REG_BIND_BASE) - (1 << ENGINE_BIT)) / 4;
    if (pair < 0 || pair >= PAIRS ||
        ue_bind_err_addr !== LOG_ADDR_W'(REG_BIND_BASE + 4 * pair + (1 << ENGINE_BIT))) begin
      fail($sformatf("report at address %06h", ue_bind_err_addr));
      return;
    end
    if (m_pending[pair].size() == 0) begin
      fail($sformatf("report for pair %0d with no error", pair));
      return;
    end
    want = m_pending[pair].pop_front();
    if (ue_bind_err_ded !== want.ded || ue_bind_err_syndrome !== want.syndrome) begin
      fail($sformatf(
           "pair %0d report ded %b syndrome %03h, expected ded %b syndrome %03h",
           pair,
           ue_bind_err_ded,
           ue_bind_err_syndrome,
           want.ded,
           want.syndrome
           ));
    end
    if (want.ded) ded_reported++;
    else sec_reported++;
  endtask

  // ==========================================================================
  // Stimulus
  // ==========================================================================

  task automatic drive();
    int pair;
    int bit0;
    int bit1;
    int flipped[$];

    act_write = 1'b0;
    act_resend = 1'b0;
    act_inj = 1'b0;
    act_enter = 1'b0;

    bd_wr_en = 1'b0;
    bd_resend_take = 1'b0;
    rg_bind_inj_ue = 1'b0;
    rg_inj_addr = LOG_ADDR_W'($urandom);
    rg_inj_bit0 = 16'($urandom);
    rg_inj_bit1 = 16'($urandom);
    rg_inj_two = 1'($urandom);
    bd_wr_pair = PAIR_W'($urandom_range(0, PAIRS - 1));
    bd_wr_value = BIND_W'($urandom);
    bd_resend_pair = PAIR_W'($urandom_range(0, PAIRS - 1));
    ss_bind_pick = $urandom_range(0, 99) < pick_rate;

    // Writes and resends go to clean words only, so every injected error is
    // reported exactly once
    pair = $urandom_range(0, PAIRS - 1);
    if (clean(pair) && flight_q.size() < 6 && $urandom_range(0, 999) < write_rate) begin
      act_pair = pair;
      if ($urandom_range(0, 3) == 0) begin
        act_resend = 1'b1;
        act_value = m_true[pair];
        bd_resend_take = 1'b1;
        bd_resend_pair = PAIR_W'(pair);
      end else begin
        act_write = 1'b1;
        act_value = BIND_W'($urandom);
        bd_wr_en = 1'b1;
        bd_wr_pair = PAIR_W'(pair);
        bd_wr_value = act_value;
      end
      flight_q.push_back('{pair, act_value, cycle + $urandom_range(3, 12)});
    end

    // one or two flips, or none for a repeated bit or one past the word
    pair = $urandom_range(0, PAIRS - 1);
    if (!(act_write && act_pair == pair) && clean(pair) && $urandom_range(0, 999) < inj_rate) begin
      bit0 = $urandom_range(0, CODE_BITS + 1);
      bit1 = $urandom_range(0, CODE_BITS + 1);
      rg_bind_inj_ue = 1'b1;
      rg_inj_addr = LOG_ADDR_W'(REG_BIND_BASE + 4 * pair + (1 << ENGINE_BIT));
      rg_inj_bit0 = 16'(bit0);
      rg_inj_bit1 = 16'(bit1);
      rg_inj_two = $urandom_range(0, 1);
      flipped.delete();
      if (bit0 < CODE_BITS && !(rg_inj_two && bit1 == bit0)) flipped.push_back(bit0);
      if (rg_inj_two && bit1 < CODE_BITS && bit1 != bit0) flipped.push_back(bit1);
      act_inj = flipped.size() != 0;
      act_inj_pair = pair;
      act_inj_flips = flipped.size();
      if (flipped.size() == 1) begin
        act_inj_error.ded = 1'b0;
        act_inj_error.syndrome = LOG_SYN_W'((1 << HAMMING_BITS) | position_of(flipped[0]));
      end else if (flipped.size() == 2) begin
        act_inj_error.ded = 1'b1;
        act_inj_error.syndrome = LOG_SYN_W'(position_of(flipped[0]) ^ position_of(flipped[1]));
      end
    end

    // damage of the lookup copy comes and goes
    for (int p = 0; p < PAIRS; p++) begin
      if ($urandom_range(0, 999) < damage_rate) m_copy_damaged[p] = !m_copy_damaged[p];
      ss_bind_copy_ok[p] = !m_copy_damaged[p];
      ss_bind_copy[p*BIND_W+:BIND_W] = m_copy_damaged[p] ? BIND_W'($urandom) : m_copy[p];
    end

    // bind tokens reach the lookup copy in order
    ss_bind_written = '0;
    if (flight_q.size() > 0 && flight_q[0].due <= cycle) begin
      act_enter = 1'b1;
      act_token = flight_q.pop_front();
      ss_bind_written[act_token.pair] = 1'b1;
    end
  endtask

  // The clock edge: repairs decided on this cycle's state, then the actions
  task automatic advance();
    for (int p = 0; p < PAIRS; p++) begin
      if (m_flips[p] == 1 && m_pending[p].size() == 0) m_flips[p] = 0;
      if (m_flips[p] == 2 && m_pending[p].size() == 0 && source_ok(p)) begin
        m_flips[p] = 0;
        rebuilds++;
      end
    end
    if (act_write) m_true[act_pair] = act_value;
    if (act_write || act_resend) m_flight[act_pair]++;
    if (act_enter) begin
      m_flight[act_token.pair]--;
      m_copy[act_token.pair] = act_token.value;
    end
    if (act_inj) begin
      m_flips[act_inj_pair] = act_inj_flips;
      m_pending[act_inj_pair].push_back(act_inj_error);
      if (act_inj_error.ded) ded_injected++;
      else sec_injected++;
    end
  endtask

  task automatic run(int cycles);
    for (int n = 0; n < cycles; n++) begin
      @(negedge clk);
      cycle++;
      pick_q = ss_bind_pick;
      check_report();
      drive();
      #1;
      check_outputs();
      advance();
    end
  endtask

  // ==========================================================================
  // Sequence
  // ==========================================================================

  task automatic reset_all();
    @(negedge clk);
    rst_n = 1'b0;
    for (int p = 0; p < PAIRS; p++) begin
      m_true[p] = '0;
      m_flips[p] = 0;
      m_copy[p] = '0;
      m_copy_damaged[p] = 1'b0;
      m_flight[p] = 0;
      m_pending[p].delete();
      m_error_since[p] = cycle;
    end
    flight_q.delete();
    bd_wr_en = 1'b0;
    bd_resend_take = 1'b0;
    rg_bind_inj_ue = 1'b0;
    ss_bind_pick = 1'b0;
    ss_bind_written = '0;
    ss_bind_copy_ok = '1;
    ss_bind_copy = '0;
    pick_q = 1'b0;
    repeat (3) begin
      @(negedge clk);
      if (ue_bind_err_valid !== 1'b0 || ue_bind_lost !== '0 || ue_bind_state !== '0) begin
        fail("outputs active in reset");
      end
    end
    rst_n = 1'b1;
  endtask

  initial begin
    void'($urandom(SEED));
    errors = 0;
    cycle = 0;
    sec_injected = 0;
    ded_injected = 0;
    sec_reported = 0;
    ded_reported = 0;
    rebuilds = 0;
    copy_reads = 0;
    both_lost = 0;
    reset_all();

    inj_rate = 30;
    damage_rate = 0;
    pick_rate = 20;
    write_rate = 40;
    run(PHASE_CYCLES);

    // reports held off by the lookup copy in most cycles
    pick_rate = 80;
    run(PHASE_CYCLES);

    // the lookup copy damaged for long stretches, so double-bit errors wait
    pick_rate   = 20;
    damage_rate = 10;
    run(PHASE_CYCLES);

    // everything settles once the lookup copy is sound
    damage_rate = 0;
    inj_rate = 0;
    write_rate = 0;
    for (int p = 0; p < PAIRS; p++) m_copy_damaged[p] = 1'b0;
    run(200);
    for (int p = 0; p < PAIRS; p++) begin
      if (m_flips[p] != 0) fail($sformatf("pair %0d still damaged at the end", p));
      if (m_pending[p].size() != 0) fail($sformatf("pair %0d has unreported errors", p));
    end

    // reset in the middle of repairs, then traffic again
    inj_rate   = 300;
    write_rate = 40;
    run(50);
    reset_all();
    inj_rate = 30;
    run(2000);

    $display("injected %0d single and %0d double, reported %0d single and %0d double",
             sec_injected, ded_injected, sec_reported, ded_reported);
    $display("rebuilds %0d, cycles read from the lookup copy %0d, cycles lost in both %0d",
             rebuilds, copy_reads, both_lost);
    if (sec_reported < 100 || ded_reported < 100) fail("too few errors reported");
    if (rebuilds < 100 || copy_reads < 100 || both_lost < 20) fail("repair cases not exercised");
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED (%0d errors)", errors);
    $finish;
  end

endmodule
