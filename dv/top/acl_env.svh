// ============================================================================
// acl_env.svh: environment with the models, checks and common calls
// ============================================================================

class acl_env;
  virtual acl_sys_if  sys;
  virtual acl_lk_if   lk_vif;
  virtual acl_rs_if   rs_vif;
  virtual acl_cmd_if  cmd_vif;
  virtual acl_axil_if axil_vif;

  acl_model           model;
  acl_lk_src          lk;
  acl_rs_sink         rs;
  acl_cmd_master      cmd;
  acl_cpl_sink        cpl;
  acl_axil_master     axil;
  acl_scoreboard      sb;

  int                 errors;
  int                 checks;

  // cycle count at the edge where the logic left reset, and init time
  longint             logic_out_of_reset;
  longint             init_cycles;

  function new(virtual acl_sys_if sys, virtual acl_lk_if lk_vif, virtual acl_rs_if rs_vif,
               virtual acl_cmd_if cmd_vif, virtual acl_cmd_if cpl_vif,
               virtual acl_axil_if axil_vif);
    this.sys      = sys;
    this.lk_vif   = lk_vif;
    this.rs_vif   = rs_vif;
    this.cmd_vif  = cmd_vif;
    this.axil_vif = axil_vif;
    model         = new();
    lk            = new(lk_vif, sys);
    rs            = new(rs_vif, sys);
    cmd           = new(cmd_vif, sys);
    cpl           = new(cpl_vif, sys);
    axil          = new(axil_vif, sys);
    sb            = new(sys, model, lk, rs, cmd, cpl, axil);
  endfunction

  task start();
    axil.init();
    fork
      lk.run();
      rs.run();
      cmd.run();
      cpl.run();
      sb.run();
    join_none
  endtask

  // ==========================================================================
  // Checks
  // ==========================================================================

  function void fail(string msg);
    errors++;
    if (errors <= 40) $display("ERROR: [%0d] %s", sys.cycle, msg);
  endfunction

  function void expect_eq(string what, longint seen, longint expected);
    checks++;
    if (seen != expected) fail($sformatf("%s: 0x%0h, expected 0x%0h", what, seen, expected));
  endfunction

  function void expect_true(string what, bit value);
    checks++;
    if (!value) fail(what);
  endfunction

  // ends the test at once when the block stops answering
  function void abort(string msg);
    fail(msg);
    $display("errors: test %0d, scoreboard %0d, register port %0d, assertions %0d", errors,
             sb.errors, axil.errors, acl_chk_pkg::failures);
    $display("TEST FAILED");
    $fatal(1, "%s", msg);
  endfunction

  function int total_errors();
    return errors + sb.errors + axil.errors + acl_chk_pkg::failures;
  endfunction

  // ==========================================================================
  // Time, reset and initialization
  // ==========================================================================

  task idle(int cycles);
    repeat (cycles) @(posedge sys.clk);
  endtask

  // Asserts and releases rst_n on the falling edge, away from the edge that
  // samples the stimulus, so the reset is asynchronous to it.
  task apply_reset(int cycles = 10);
    @(negedge sys.clk);
    sys.rst_n = 1'b0;
    repeat (cycles) @(posedge sys.clk);
    @(negedge sys.clk);
    sys.rst_n = 1'b1;
    @(posedge sys.clk);
    logic_out_of_reset = sys.cycle + longint'(RESET_SYNC_CYCLES) - 1;
  endtask

  // waits for the lookup input to open and returns cycles from reset exit
  task wait_init(int limit = INIT_LIMIT + 1000);
    longint start = sys.cycle;
    while (lk_vif.tready !== 1'b1) begin
      @(posedge sys.clk);
      if (sys.cycle - start > longint'(limit)) begin
        abort($sformatf("s_lk_tready still low %0d cycles after reset", limit));
        return;
      end
    end
    init_cycles = sys.cycle - logic_out_of_reset;
  endtask

  // ==========================================================================
  // Rates and backpressure
  // ==========================================================================

  function void set_lk_rate(int percent);
    if (percent >= 100) lk.mode = LK_BURST;
    else begin
      lk.mode = LK_RANDOM;
      lk.offer_pct = percent;
    end
  endfunction

  function void set_line_rate(real mpps = LINE_MPPS);
    lk.mode = LK_RATE;
    lk.rate = mpps / CLK_MHZ;
  endfunction

  function void set_rs_ready(int percent);
    if (percent >= 100) rs.ready.mode = RDY_ALWAYS;
    else begin
      rs.ready.mode = RDY_RANDOM;
      rs.ready.ready_pct = percent;
    end
  endfunction

  function void set_cpl_ready(int percent);
    if (percent >= 100) cpl.ready.mode = RDY_ALWAYS;
    else begin
      cpl.ready.mode = RDY_RANDOM;
      cpl.ready.ready_pct = percent;
    end
  endfunction

  // ==========================================================================
  // Commands
  // ==========================================================================

  function acl_cmd_item cmd_start(cmd_beats_t beats);
    return cmd.send(beats);
  endfunction

  task cmd_sent(acl_cmd_item item, int limit = 20000);
    longint start = sys.cycle;
    while (!item.sent) begin
      @(posedge sys.clk);
      if (!sys.rst_n) return;
      if (sys.cycle - start > longint'(limit)) begin
        abort($sformatf("command %0d not accepted in %0d cycles", item.seq, limit));
        return;
      end
    end
  endtask

  task cmd_done(acl_cmd_item item, int limit = 20000);
    longint start = sys.cycle;
    while (!item.cpl_seen) begin
      @(posedge sys.clk);
      if (!sys.rst_n) return;
      if (sys.cycle - start > longint'(limit)) begin
        abort($sformatf("command %0d got no completion in %0d cycles", item.seq, limit));
        return;
      end
    end
  endtask

  // ==========================================================================
  // Registers
  // ==========================================================================

  task reg_write(bit [15:0] addr, bit [31:0] data, bit [3:0] strb, output bit [1:0] resp);
    acl_axil_write w;
    axil.write(addr, data, strb, w);
    resp = w.resp;
  endtask

  // reads and checks against the model
  task reg_read(bit [15:0] addr, output bit [31:0] data, output bit [1:0] resp);
    bit ok;
    string reason;
    axil.read(addr, data, resp, ok);
    if (!ok) return;
    checks++;
    if (!model.reg_read_check(addr, data, resp, sb.commands_settled(), reason))
      fail($sformatf("read 0x%04h: %s", addr, reason));
  endtask

  // ==========================================================================
  // Drain
  // ==========================================================================

  task drain(int limit = 200000);
    longint start = sys.cycle;
    while (!(sb.commands_settled() && sb.lookups_settled())) begin
      @(posedge sys.clk);
      if (sys.cycle - start > longint'(limit)) begin
        abort($sformatf(
              "drain: %0d lookups queued, %0d awaiting results, %0d completions outstanding",
              lk.outstanding(),
              sb.waiting.size(),
              sb.commands_outstanding()
              ));
        return;
      end
    end
    // nothing more may arrive
    repeat (LATENCY_LIMIT + 16) @(posedge sys.clk);
  endtask

endclass
