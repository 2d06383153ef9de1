// ============================================================================
// tb_acl_top.sv: top-level testbench of dw_acl_top
// ============================================================================

`timescale 1ns / 1ps

module tb_acl_top;

  import acl_tb_pkg::*;
  import acl_model_pkg::*;
  import acl_env_pkg::*;

  // ==========================================================================
  // Clock, reset and cycle count
  // ==========================================================================

  localparam real CLK_HALF_NS = 1000.0 / CLK_MHZ / 2.0;

  logic clk = 1'b0;
  always #(CLK_HALF_NS) clk = ~clk;

  acl_sys_if sys (.clk(clk));
  acl_lk_if lk_if (.clk(clk));
  acl_rs_if rs_if (.clk(clk));
  acl_cmd_if cmd_if (.clk(clk));
  acl_cmd_if cpl_if (.clk(clk));
  acl_axil_if axil_if (.clk(clk));
  logic irq;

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
      .irq           (irq)
  );

  // ==========================================================================
  // Environment
  // ==========================================================================

  acl_model       model;
  acl_lk_src      lk;
  acl_rs_sink     rs;
  acl_cmd_master  cmd;
  acl_cpl_sink    cpl;
  acl_axil_master axil;
  acl_scoreboard  sb;

  string          test_name;
  int             env_seed = 1;
  longint         max_cycles = 2_000_000;
  int             errors;
  int             checks;
  bit             test_done;

  // cycle count at the edge where the logic left reset, and init figures
  longint         logic_out_of_reset;
  longint         init_cycles;

  initial begin
    sys.rst_n = 1'b0;
    if (!$value$plusargs("test=%s", test_name)) test_name = "reset_only";
    void'($value$plusargs("seed=%d", env_seed));
    void'($value$plusargs("max_cycles=%d", max_cycles));
    process::self().srandom(env_seed);
    void'($urandom(env_seed));

    model = new();
    lk    = new(lk_if, sys);
    rs    = new(rs_if, sys);
    cmd   = new(cmd_if, sys);
    cpl   = new(cpl_if, sys);
    axil  = new(axil_if, sys);
    sb    = new(sys, model, lk, rs, cmd, cpl, axil);
    axil.init();

    fork
      lk.run();
      rs.run();
      cmd.run();
      cpl.run();
      sb.run();
    join_none

    $display("test %s seed %0d rows %0d slots %0d stride %0d key %0d", test_name, env_seed, ROWS,
             SLOTS, STRIDE, KEY_BITS);
    run_test(test_name);
    finish_test();
  end

  // watchdog
  always @(posedge clk) begin
    if (sys.cycle >= max_cycles && !test_done) begin
      $display("ERROR: watchdog expired at cycle %0d", sys.cycle);
      errors++;
      finish_test();
    end
  end

  // ==========================================================================
  // Pass and fail
  // ==========================================================================

  function automatic void env_fail(string msg);
    errors++;
    $display("ERROR: [%0d] %s", sys.cycle, msg);
  endfunction

  function automatic void expect_eq(string what, longint seen, longint expected);
    checks++;
    if (seen != expected) env_fail($sformatf("%s: 0x%0h, expected 0x%0h", what, seen, expected));
  endfunction

  function automatic void expect_true(string what, bit value);
    checks++;
    if (!value) env_fail(what);
  endfunction

  task automatic finish_test();
    int total;
    if (test_done) return;
    test_done = 1;
    total = errors + sb.errors + axil.errors + acl_chk_pkg::failures;
    $display("results checked %0d, completions checked %0d, other checks %0d", sb.results_checked,
             sb.completions_checked, checks);
    if (total == 0 && sb.results_checked + sb.completions_checked + checks > 0) begin
      $display("TEST PASSED");
      $finish;
    end
    $display("errors: test %0d, scoreboard %0d, register port %0d, assertions %0d", errors,
             sb.errors, axil.errors, acl_chk_pkg::failures);
    $display("TEST FAILED");
    $fatal(1, "test %s failed", test_name);
  endtask

  final begin
    if (!test_done) $display("TEST FAILED");
  end

  // ==========================================================================
  // Reset and initialization
  // ==========================================================================

  // Asserts rst_n away from the clock edge, so the reset is asynchronous to
  // the stimulus, and releases it the same way.
  task automatic apply_reset(int cycles = 10);
    #(CLK_HALF_NS * 0.7);
    sys.rst_n = 1'b0;
    repeat (cycles) @(posedge clk);
    #(CLK_HALF_NS * 0.6);
    sys.rst_n = 1'b1;
    @(posedge clk);
    logic_out_of_reset = sys.cycle + RESET_SYNC_CYCLES - 1;
  endtask

  // waits for the lookup input to open and returns cycles from reset exit
  task automatic wait_init(int limit = INIT_LIMIT + 1000);
    longint start = sys.cycle;
    while (lk_if.tready !== 1'b1) begin
      @(posedge clk);
      if (sys.cycle - start > limit) begin
        env_fail($sformatf("s_lk_tready still low %0d cycles after reset", limit));
        return;
      end
    end
    init_cycles = sys.cycle - logic_out_of_reset;
  endtask

  // ==========================================================================
  // Environment calls
  // ==========================================================================

  task automatic env_idle(int cycles);
    repeat (cycles) @(posedge clk);
  endtask

  function automatic void env_set_lk_rate(int percent);
    if (percent >= 100) lk.mode = LK_BURST;
    else begin
      lk.mode = LK_RANDOM;
      lk.offer_pct = percent;
    end
  endfunction

  function automatic void env_set_line_rate();
    lk.mode = LK_RATE;
    lk.rate = LINE_MPPS / CLK_MHZ;
  endfunction

  function automatic void env_set_rs_ready(int percent);
    if (percent >= 100) rs.ready.mode = RDY_ALWAYS;
    else begin
      rs.ready.mode = RDY_RANDOM;
      rs.ready.ready_pct = percent;
    end
  endfunction

  function automatic void env_set_cpl_ready(int percent);
    if (percent >= 100) cpl.ready.mode = RDY_ALWAYS;
    else begin
      cpl.ready.mode = RDY_RANDOM;
      cpl.ready.ready_pct = percent;
    end
  endfunction

  function automatic void env_lk_send(lk_beat_t d, lk_user_t u);
    void'(lk.send(d, u));
  endfunction

  task automatic env_cmd_send(cmd_beats_t beats);
    acl_cmd_item item;
    env_cmd_start(beats, item);
    env_cmd_sent(item);
  endtask

  function automatic void env_cmd_start(cmd_beats_t beats, output acl_cmd_item item);
    item = cmd.send(beats);
  endfunction

  task automatic env_cmd_sent(acl_cmd_item item, int limit = 20000);
    longint start = sys.cycle;
    while (!item.sent) begin
      @(posedge clk);
      if (sys.cycle - start > limit) begin
        env_fail($sformatf("command %0d not accepted in %0d cycles", item.seq, limit));
        return;
      end
    end
  endtask

  // waits for the completion of one command
  task automatic env_cmd_done(acl_cmd_item item, int limit = 20000);
    longint start = sys.cycle;
    while (!item.cpl_seen) begin
      @(posedge clk);
      if (!sys.rst_n) return;
      if (sys.cycle - start > limit) begin
        env_fail($sformatf("command %0d got no completion in %0d cycles", item.seq, limit));
        return;
      end
    end
  endtask

  task automatic env_reg_write(bit [15:0] addr, bit [31:0] data, bit [3:0] strb,
                               output bit [1:0] resp);
    acl_axil_write w;
    axil.write(addr, data, strb, w);
    resp = w.resp;
  endtask

  task automatic env_reg_read(bit [15:0] addr, output bit [31:0] data, output bit [1:0] resp);
    bit ok;
    string reason;
    axil.read(addr, data, resp, ok);
    if (!ok) return;
    checks++;
    if (!model.reg_read_check(addr, data, resp, sb.commands_settled(), reason))
      env_fail($sformatf("read 0x%04h: %s", addr, reason));
  endtask

  task automatic env_drain(int limit = 200000);
    longint start = sys.cycle;
    while (!(sb.commands_settled() && sb.lookups_settled())) begin
      @(posedge clk);
      if (sys.cycle - start > limit) begin
        env_fail($sformatf(
                 "drain: %0d lookups queued, %0d awaiting results, %0d completions outstanding",
                 lk.outstanding(),
                 sb.waiting.size(),
                 sb.commands_outstanding()
                 ));
        return;
      end
    end
    // results must not keep coming
    repeat (LATENCY_LIMIT + 16) @(posedge clk);
  endtask

  // ==========================================================================
  // Tests
  // ==========================================================================

  `include "tests_directed.sv"
  `include "tests_random.sv"

  task automatic run_test(string name);
    bit known;
    directed_test(name, known);
    if (!known) random_test(name, known);
    if (!known) env_fail($sformatf("unknown test %s", name));
  endtask

endmodule
