// ============================================================================
// tb_acl_top.sv: top-level testbench of dw_acl_top
// ============================================================================

module tb_acl_top;

  import acl_tb_pkg::*;
  import acl_model_pkg::*;
  import acl_env_pkg::*;

  // ==========================================================================
  // Clock and cycle count
  // ==========================================================================

  // Checks count cycles, never time, so the time unit is left at its default.
  // The first edge comes after rst_n has fallen once, so the asynchronous
  // reset acts from power-up in a two-state simulator as well.
  logic clk = 1'b0;
  initial begin
    #3;
    forever #1 clk = ~clk;
  end

  acl_sys_if sys (.clk(clk));
  acl_lk_if lk_if (.clk(clk));
  acl_rs_if rs_if (.clk(clk));
  acl_cmd_if cmd_if (.clk(clk));
  acl_cmd_if cpl_if (.clk(clk));
  acl_axil_if axil_if (.clk(clk));

  initial sys.cycle = 0;
  always @(posedge clk) sys.cycle <= sys.cycle + 1;

  // ==========================================================================
  // Design under test
  // ==========================================================================

  dw_acl_top u_dut (
      .clk           (clk),
      .rst_n         (sys.rst_n),
      .s_lk_tvalid   (lk_if.tvalid),
      .s_lk_tready   (lk_if.tready),
      .s_lk_tdata    (lk_if.tdata),
      .s_lk_tuser    (lk_if.tuser),
      .m_rs_tvalid   (rs_if.tvalid),
      .m_rs_tready   (rs_if.tready),
      .m_rs_tdata    (rs_if.tdata),
      .s_cmd_tvalid  (cmd_if.tvalid),
      .s_cmd_tready  (cmd_if.tready),
      .s_cmd_tdata   (cmd_if.tdata),
      .s_cmd_tlast   (cmd_if.tlast),
      .m_cpl_tvalid  (cpl_if.tvalid),
      .m_cpl_tready  (cpl_if.tready),
      .m_cpl_tdata   (cpl_if.tdata),
      .m_cpl_tlast   (cpl_if.tlast),
      .s_axil_awvalid(axil_if.awvalid),
      .s_axil_awready(axil_if.awready),
      .s_axil_awaddr (axil_if.awaddr),
      .s_axil_awprot (axil_if.awprot),
      .s_axil_wvalid (axil_if.wvalid),
      .s_axil_wready (axil_if.wready),
      .s_axil_wdata  (axil_if.wdata),
      .s_axil_wstrb  (axil_if.wstrb),
      .s_axil_bvalid (axil_if.bvalid),
      .s_axil_bready (axil_if.bready),
      .s_axil_bresp  (axil_if.bresp),
      .s_axil_arvalid(axil_if.arvalid),
      .s_axil_arready(axil_if.arready),
      .s_axil_araddr (axil_if.araddr),
      .s_axil_arprot (axil_if.arprot),
      .s_axil_rvalid (axil_if.rvalid),
      .s_axil_rready (axil_if.rready),
      .s_axil_rdata  (axil_if.rdata),
      .s_axil_rresp  (axil_if.rresp),
      .irq           (sys.irq)
  );

  // ==========================================================================
  // Environment
  // ==========================================================================

  acl_env         env;
  acl_directed    directed;

  // names used by the random tests
  acl_model       model;
  acl_lk_src      lk;
  acl_rs_sink     rs;
  acl_cmd_master  cmd;
  acl_cpl_sink    cpl;
  acl_axil_master axil;
  acl_scoreboard  sb;

  string          test_name;
  int             env_seed = 1;
  longint         max_cycles = 4_000_000;
  bit             test_done;
  int             checks;

  initial begin
    sys.rst_n = 1'b1;
    #1 sys.rst_n = 1'b0;
    if (!$value$plusargs("test=%s", test_name)) test_name = "reset_only";
    void'($value$plusargs("seed=%d", env_seed));
    void'($value$plusargs("max_cycles=%d", max_cycles));
    process::self().srandom(env_seed);

    env      = new(sys, lk_if, rs_if, cmd_if, cpl_if, axil_if);
    directed = new(env);
    model    = env.model;
    lk       = env.lk;
    rs       = env.rs;
    cmd      = env.cmd;
    cpl      = env.cpl;
    axil     = env.axil;
    sb       = env.sb;
    env.start();

    $display("test %s seed %0d rows %0d slots %0d stride %0d key %0d", test_name, env_seed, ROWS,
             SLOTS, STRIDE, KEY_BITS);
    run_test(test_name);
    finish_test();
  end

  // watchdog
  always @(posedge clk) begin
    if (sys.cycle >= max_cycles && !test_done) begin
      env.fail($sformatf("watchdog expired at cycle %0d", sys.cycle));
      finish_test();
    end
  end

  // ==========================================================================
  // Verdict
  // ==========================================================================

  task automatic finish_test();
    if (test_done) return;
    test_done = 1;
    $display("results checked %0d, completions checked %0d, other checks %0d", sb.results_checked,
             sb.completions_checked, env.checks);
    env.checks += checks;
    checks = 0;
    if (env.total_errors() == 0 && sb.results_checked + sb.completions_checked > 0) begin
      $display("TEST PASSED");
      $finish;
      return;
    end
    $display("errors: test %0d, scoreboard %0d, register port %0d, assertions %0d", env.errors,
             sb.errors, axil.errors, acl_chk_pkg::failures);
    $display("TEST FAILED");
    $fatal(1, "test %s failed", test_name);
  endtask

  final begin
    if (!test_done) $display("TEST FAILED");
  end

  // ==========================================================================
  // Test suite
  // ==========================================================================

  // The tests are methods of a class declared here, so they still see the
  // module's clock, interfaces and handles. Verilator inlines a module task
  // at every call, which turned the test dispatch into one coroutine of about
  // 100,000 lines and made the build slow. Class methods are never inlined,
  // so each test helper is compiled once.
  class acl_top_tests;

    // ========================================================================
    // Calls for the random tests
    // ========================================================================

    function automatic void env_fail(string msg);
      env.fail(msg);
    endfunction

    task automatic env_idle(int cycles);
      env.idle(cycles);
    endtask

    function automatic void env_set_lk_rate(int percent);
      env.set_lk_rate(percent);
    endfunction

    function automatic void env_set_line_rate();
      env.set_line_rate();
    endfunction

    function automatic void env_set_rs_ready(int percent);
      env.set_rs_ready(percent);
    endfunction

    function automatic void env_set_cpl_ready(int percent);
      env.set_cpl_ready(percent);
    endfunction

    function automatic void env_lk_send(lk_beat_t d, lk_user_t u);
      void'(env.lk.send(d, u));
    endfunction

    function automatic void env_cmd_start(cmd_beats_t beats, output acl_cmd_item item);
      item = env.cmd_start(beats);
    endfunction

    task automatic env_cmd_send(cmd_beats_t beats);
      acl_cmd_item item = env.cmd_start(beats);
      env.cmd_sent(item);
    endtask

    task automatic env_cmd_done(acl_cmd_item item, int limit = 20000);
      env.cmd_done(item, limit);
    endtask

    task automatic env_reg_write(bit [15:0] addr, bit [31:0] data, bit [3:0] strb,
                                 output bit [1:0] resp);
      env.reg_write(addr, data, strb, resp);
    endtask

    task automatic env_reg_read(bit [15:0] addr, output bit [31:0] data, output bit [1:0] resp);
      env.reg_read(addr, data, resp);
    endtask

    task automatic env_drain(int limit = 400000);
      env.drain(limit);
    endtask

    function automatic void expect_range(string what, longint seen, longint lo, longint hi);
      checks++;
      if (seen < lo || seen > hi)
        env_fail($sformatf("%s: %0d, expected %0d to %0d", what, seen, lo, hi));
    endfunction

    function automatic void expect_eq(string what, longint seen, longint expected);
      env.expect_eq(what, seen, expected);
    endfunction

    function automatic void measure(string name, real value, string unit, real limit, bit pass);
      directed.measure(name, value, unit, limit, pass);
    endfunction

    function automatic void measure_count(string name, longint value, string unit, longint limit,
                                          bit pass);
      directed.measure_count(name, value, unit, limit, pass);
    endfunction

    task automatic start_block();
      directed.start_block();
    endtask

    task automatic reg_wr(bit [15:0] addr, bit [31:0] data, bit [1:0] expect_resp = RESP_OKAY,
                          bit [3:0] strb = 4'hF);
      directed.reg_wr(addr, data, expect_resp, strb);
    endtask

    task automatic reg_rd(bit [15:0] addr, output bit [31:0] data);
      directed.reg_rd(addr, data);
    endtask

    task automatic set_action(int prof, bit [15:0] lo_offset, bit [63:0] act);
      directed.set_action(prof, lo_offset, act);
    endtask

    // ========================================================================
    // Tests
    // ========================================================================

    `include "tests_random.sv"
    `include "tests_review.sv"
    `include "tests_errors.sv"
    `include "tests_errfill.sv"
    `include "tests_update.sv"
    `include "tests_counters.sv"
    `include "tests_netlist.sv"
    `include "tests_hunt.sv"
    `include "tests_recovery.sv"
    `include "tests_bind.sv"
    `include "tests_bindlost.sv"
    `include "tests_lostplace.sv"
    `include "tests_lostmix.sv"
    `include "tests_lostfree.sv"

    task automatic run_test(string name);
      bit known;
      directed.run(name, known);
      if (!known) random_test(name, known);
      if (!known) review_test(name, known);
      if (!known) error_test(name, known);
      if (!known) update_test(name, known);
      if (!known) counter_test(name, known);
      if (!known) netlist_test(name, known);
      if (!known) hunt_test(name, known);
      if (!known) recovery_test(name, known);
      if (!known) bind_test(name, known);
      if (!known) bind_lost_test(name, known);
      if (!known) lost_place_test(name, known);
      if (!known) lost_mix_test(name, known);
      if (!known) lost_free_test(name, known);
      if (!known) env.fail($sformatf("unknown test %s", name));
    endtask

  endclass

  task automatic run_test(string name);
    acl_top_tests tests = new();
    tests.run_test(name);
  endtask

endmodule
