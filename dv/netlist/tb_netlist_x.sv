// ============================================================================
// tb_netlist_x.sv: reset of the netlist started from X
// ============================================================================

`timescale 1ns / 1ps

module tb_netlist_x;

  // ==========================================================================
  // Limits
  // ==========================================================================

  localparam integer RESET_CYCLES = 16;
  localparam integer INIT_CYCLES_MAX = 16384;
  localparam integer SETTLE_CYCLES = 200;
  localparam integer AXIL_WAIT_MAX = 64;

  localparam [31:0] ID_VALUE = 32'h4457_4143;
  localparam [31:0] VERSION_VALUE = 32'h0001_0000;
  localparam integer STATUS_INIT_DONE = 0;

  // ==========================================================================
  // Clock and ports
  // ==========================================================================

  reg          clk = 1'b0;
  reg          rst_n;

  reg          s_lk_tvalid = 1'b0;
  wire         s_lk_tready;
  reg  [511:0] s_lk_tdata = 512'd0;
  reg  [ 17:0] s_lk_tuser = 18'd0;
  wire         m_rs_tvalid;
  reg          m_rs_tready = 1'b1;
  wire [127:0] m_rs_tdata;
  reg          s_cmd_tvalid = 1'b0;
  wire         s_cmd_tready;
  reg  [255:0] s_cmd_tdata = 256'd0;
  reg          s_cmd_tlast = 1'b0;
  wire         m_cpl_tvalid;
  reg          m_cpl_tready = 1'b1;
  wire [255:0] m_cpl_tdata;
  wire         m_cpl_tlast;
  reg          s_axil_awvalid = 1'b0;
  wire         s_axil_awready;
  reg  [ 15:0] s_axil_awaddr = 16'd0;
  reg  [  2:0] s_axil_awprot = 3'd0;
  reg          s_axil_wvalid = 1'b0;
  wire         s_axil_wready;
  reg  [ 31:0] s_axil_wdata = 32'd0;
  reg  [  3:0] s_axil_wstrb = 4'd0;
  wire         s_axil_bvalid;
  reg          s_axil_bready = 1'b1;
  wire [  1:0] s_axil_bresp;
  reg          s_axil_arvalid = 1'b0;
  wire         s_axil_arready;
  reg  [ 15:0] s_axil_araddr = 16'd0;
  reg  [  2:0] s_axil_arprot = 3'd0;
  wire         s_axil_rvalid;
  reg          s_axil_rready = 1'b1;
  wire [ 31:0] s_axil_rdata;
  wire [  1:0] s_axil_rresp;
  wire         irq;

  always #1 clk = ~clk;

  // ==========================================================================
  // Netlist
  // ==========================================================================

  dw_acl_top u_dut (
      .clk           (clk),
      .rst_n         (rst_n),
      .s_lk_tvalid   (s_lk_tvalid),
      .s_lk_tready   (s_lk_tready),
      .s_lk_tdata    (s_lk_tdata),
      .s_lk_tuser    (s_lk_tuser),
      .m_rs_tvalid   (m_rs_tvalid),
      .m_rs_tready   (m_rs_tready),
      .m_rs_tdata    (m_rs_tdata),
      .s_cmd_tvalid  (s_cmd_tvalid),
      .s_cmd_tready  (s_cmd_tready),
      .s_cmd_tdata   (s_cmd_tdata),
      .s_cmd_tlast   (s_cmd_tlast),
      .m_cpl_tvalid  (m_cpl_tvalid),
      .m_cpl_tready  (m_cpl_tready),
      .m_cpl_tdata   (m_cpl_tdata),
      .m_cpl_tlast   (m_cpl_tlast),
      .s_axil_awvalid(s_axil_awvalid),
      .s_axil_awready(s_axil_awready),
      .s_axil_awaddr (s_axil_awaddr),
      .s_axil_awprot (s_axil_awprot),
      .s_axil_wvalid (s_axil_wvalid),
      .s_axil_wready (s_axil_wready),
      .s_axil_wdata  (s_axil_wdata),
      .s_axil_wstrb  (s_axil_wstrb),
      .s_axil_bvalid (s_axil_bvalid),
      .s_axil_bready (s_axil_bready),
      .s_axil_bresp  (s_axil_bresp),
      .s_axil_arvalid(s_axil_arvalid),
      .s_axil_arready(s_axil_arready),
      .s_axil_araddr (s_axil_araddr),
      .s_axil_arprot (s_axil_arprot),
      .s_axil_rvalid (s_axil_rvalid),
      .s_axil_rready (s_axil_rready),
      .s_axil_rdata  (s_axil_rdata),
      .s_axil_rresp  (s_axil_rresp),
      .irq           (irq)
  );

  // ==========================================================================
  // Output checks
  // ==========================================================================

  integer failures = 0;
  integer checks = 0;
  integer cycle = 0;
  reg     in_reset = 1'b1;
  reg     watching = 1'b0;

  task automatic fail(input [8*96-1:0] message);
    begin
      failures = failures + 1;
      if (failures <= 40) $display("FAIL cycle %0d: %0s", cycle, message);
    end
  endtask

  // One control output: never X or Z, and low while the logic is in reset
  task automatic check_control(input [8*24-1:0] name, input value);
    begin
      checks = checks + 1;
      if (value === 1'bx || value === 1'bz) fail({name, " is X"});
      else if (in_reset && value !== 1'b0) fail({name, " is high in reset"});
    end
  endtask

  task automatic check_outputs;
    begin
      check_control("s_lk_tready", s_lk_tready);
      check_control("m_rs_tvalid", m_rs_tvalid);
      check_control("s_cmd_tready", s_cmd_tready);
      check_control("m_cpl_tvalid", m_cpl_tvalid);
      check_control("s_axil_awready", s_axil_awready);
      check_control("s_axil_wready", s_axil_wready);
      check_control("s_axil_bvalid", s_axil_bvalid);
      check_control("s_axil_arready", s_axil_arready);
      check_control("s_axil_rvalid", s_axil_rvalid);
      check_control("irq", irq);
      if (m_cpl_tvalid === 1'b1) check_control("m_cpl_tlast", m_cpl_tlast);
    end
  endtask

  // sampled on the falling edge, half a cycle after the outputs change
  always @(negedge clk) begin
    cycle = cycle + 1;
    if (watching) check_outputs;
  end

  // ==========================================================================
  // Register access
  // ==========================================================================

  // Handshakes are judged on the ready seen just before the rising edge
  task automatic axil_read(input [15:0] addr, input [8*24-1:0] name, output [31:0] data);
    integer waited;
    begin
      @(negedge clk);
      s_axil_araddr = addr;
      s_axil_arvalid = 1'b1;
      waited = 0;
      #0.1;
      while (s_axil_arready !== 1'b1 && waited < AXIL_WAIT_MAX) begin
        @(negedge clk);
        #0.1 waited = waited + 1;
      end
      @(negedge clk);
      s_axil_arvalid = 1'b0;
      if (waited >= AXIL_WAIT_MAX) fail({name, " read address not accepted"});
      waited = 0;
      #0.1;
      while (s_axil_rvalid !== 1'b1 && waited < AXIL_WAIT_MAX) begin
        @(negedge clk);
        #0.1 waited = waited + 1;
      end
      data   = s_axil_rdata;
      checks = checks + 1;
      if (waited >= AXIL_WAIT_MAX) fail({name, " read not answered"});
      else if (^{s_axil_rdata, s_axil_rresp} === 1'bx)
        fail({name, " read data or response has X bits"});
      else if (s_axil_rresp !== 2'b00) fail({name, " read answered SLVERR"});
      @(posedge clk);
    end
  endtask

  task automatic axil_write(input [15:0] addr, input [31:0] data, input [8*24-1:0] name);
    integer waited;
    reg     aw_taken;
    reg     w_taken;
    begin
      @(negedge clk);
      s_axil_awaddr = addr;
      s_axil_awvalid = 1'b1;
      s_axil_wdata = data;
      s_axil_wstrb = 4'hF;
      s_axil_wvalid = 1'b1;
      waited = 0;
      while ((s_axil_awvalid || s_axil_wvalid) && waited < AXIL_WAIT_MAX) begin
        #0.1;
        aw_taken = s_axil_awready === 1'b1;
        w_taken  = s_axil_wready === 1'b1;
        @(negedge clk);
        if (aw_taken) s_axil_awvalid = 1'b0;
        if (w_taken) s_axil_wvalid = 1'b0;
        waited = waited + 1;
      end
      if (s_axil_awvalid || s_axil_wvalid) fail({name, " write not accepted"});
      s_axil_awvalid = 1'b0;
      s_axil_wvalid = 1'b0;
      waited = 0;
      #0.1;
      while (s_axil_bvalid !== 1'b1 && waited < AXIL_WAIT_MAX) begin
        @(negedge clk);
        #0.1 waited = waited + 1;
      end
      checks = checks + 1;
      if (waited >= AXIL_WAIT_MAX) fail({name, " write not answered"});
      else if (^s_axil_bresp === 1'bx) fail({name, " write response has X bits"});
      else if (s_axil_bresp !== 2'b00) fail({name, " write answered SLVERR"});
      @(posedge clk);
    end
  endtask

  // ==========================================================================
  // Register map
  // ==========================================================================

  // Every readable register of the map, by byte offset and name
  reg     [    15:0] reg_addr      [0:255];
  reg     [8*24-1:0] reg_name      [0:255];
  integer            reg_count = 0;

  task automatic add_reg(input [15:0] addr, input [8*24-1:0] name);
    begin
      reg_addr[reg_count] = addr;
      reg_name[reg_count] = name;
      reg_count = reg_count + 1;
    end
  endtask

  task automatic build_map;
    integer index;
    reg [8*24-1:0] name;
    begin
      add_reg(16'h0000, "ID");
      add_reg(16'h0004, "VERSION");
      add_reg(16'h0008, "CONFIG");
      add_reg(16'h000C, "FEATURES");
      add_reg(16'h0010, "CTRL");
      add_reg(16'h0014, "STATUS");
      add_reg(16'h0020, "IRQ_RAW");
      add_reg(16'h0024, "IRQ_ENABLE");
      add_reg(16'h0028, "IRQ_PENDING");
      for (index = 0; index < 32; index = index + 1) begin
        $sformat(name, "RANGE[%0d]", index);
        add_reg(16'h0100 + 4 * index, name);
      end
      for (index = 0; index < 8; index = index + 1) begin
        $sformat(name, "BIND[%0d]", index);
        add_reg(16'h0200 + 4 * index, name);
      end
      for (index = 0; index < 16; index = index + 1) begin
        $sformat(name, "PROF[%0d].CTRL", index);
        add_reg(16'h0400 + 16'h20 * index, name);
        $sformat(name, "PROF[%0d].MISS_LO", index);
        add_reg(16'h0408 + 16'h20 * index, name);
        $sformat(name, "PROF[%0d].MISS_HI", index);
        add_reg(16'h040C + 16'h20 * index, name);
        $sformat(name, "PROF[%0d].FAIL_LO", index);
        add_reg(16'h0410 + 16'h20 * index, name);
        $sformat(name, "PROF[%0d].FAIL_HI", index);
        add_reg(16'h0414 + 16'h20 * index, name);
      end
      for (index = 0; index < 8; index = index + 1) begin
        $sformat(name, "ERR[%0d].SEC", index);
        add_reg(16'h0800 + 8 * index, name);
        $sformat(name, "ERR[%0d].DED", index);
        add_reg(16'h0804 + 8 * index, name);
      end
      add_reg(16'h0880, "LOG_STATUS");
      add_reg(16'h0884, "LOG_HEAD0");
      add_reg(16'h0888, "LOG_HEAD1");
      add_reg(16'h088C, "LOG_POP");
      add_reg(16'h0900, "INJ_CTRL");
      add_reg(16'h0904, "INJ_ADDR");
      add_reg(16'h0908, "INJ_BITS");
      add_reg(16'h0920, "SCRUB_IVL");
      add_reg(16'h0924, "SCRUB_PASSES");
      add_reg(16'h0940, "STAT_CMDS");
      add_reg(16'h0944, "STAT_REFUSED");
      add_reg(16'h0948, "STAT_MOVES");
      add_reg(16'h094C, "STAT_UPD_MAX");
      add_reg(16'h0950, "STAT_REBUILDS");
      add_reg(16'h0954, "STAT_RBD_MAX");
      add_reg(16'h0958, "STAT_BUBBLES");
      add_reg(16'h095C, "STAT_LOOKUPS");
      add_reg(16'h0960, "STAT_RESTORE");
      add_reg(16'h0A00, "SNAP_CTRL");
      add_reg(16'h0A04, "SNAP_STATUS");
      add_reg(16'h0A08, "SNAP_PKT_LO");
      add_reg(16'h0A0C, "SNAP_PKT_HI");
      add_reg(16'h0A10, "SNAP_BYTE_LO");
      add_reg(16'h0A14, "SNAP_BYTE_HI");
    end
  endtask

  // ==========================================================================
  // Sequence
  // ==========================================================================

  integer index;
  integer init_cycles;
  integer leave_cycle;
  reg [31:0] data;
  reg [31:0] status_first;

  initial begin
    // Self-test of the checks: with +no_reset the reset never comes, so
    // the outputs stay X and the run must fail.
    rst_n = $test$plusargs("no_reset") ? 1'b1 : 1'b0;
    build_map;

    if (rst_n) begin
      in_reset = 1'b0;
      watching = 1'b1;
      repeat (RESET_CYCLES + 50) @(negedge clk);
      $display("no reset: checks %0d, failures %0d", checks, failures);
      if (failures == 0) $display("TEST PASSED");
      else $display("TEST FAILED");
      $finish;
    end

    // reset with the clock running
    repeat (2) @(negedge clk);
    watching = 1'b1;
    repeat (RESET_CYCLES) @(negedge clk);
    rst_n = 1'b1;

    // the logic leaves reset on the second rising edge
    @(posedge clk);
    @(posedge clk);
    #0.1 in_reset = 1'b0;
    leave_cycle = cycle;

    // a read in the first cycle out of reset, during initialization
    axil_read(16'h0014, "STATUS in initialization", status_first);

    // end of initialization, counted from the edge that left reset
    init_cycles = cycle - leave_cycle;
    while (!(s_lk_tready === 1'b1 && s_cmd_tready === 1'b1) && init_cycles < INIT_CYCLES_MAX) begin
      @(posedge clk);
      #0.1 init_cycles = cycle - leave_cycle;
    end
    checks = checks + 1;
    if (init_cycles >= INIT_CYCLES_MAX) fail("initialization did not end in 16384 cycles");
    else $display("initialization ended %0d cycles after reset", init_cycles);
    repeat (SETTLE_CYCLES) @(posedge clk);

    // every register
    for (index = 0; index < reg_count; index = index + 1) begin
      axil_read(reg_addr[index], reg_name[index], data);
      checks = checks + 1;
      case (reg_addr[index])
        16'h0000: if (data !== ID_VALUE) fail("ID does not read 0x44574143");
        16'h0004: if (data !== VERSION_VALUE) fail("VERSION does not read 0x00010000");
        16'h0014: if (data[STATUS_INIT_DONE] !== 1'b1) fail("STATUS.INIT_DONE is not 1");
        default:  ;
      endcase
    end

    // one write and its read back
    axil_write(16'h0024, 32'h0000_003F, "IRQ_ENABLE");
    axil_read(16'h0024, "IRQ_ENABLE after write", data);
    checks = checks + 1;
    if (data !== 32'h0000_003F) fail("IRQ_ENABLE does not read back 0x3F");
    repeat (SETTLE_CYCLES) @(posedge clk);

    $display("registers read %0d, checks %0d, failures %0d", reg_count + 2, checks, failures);
    if (failures == 0) $display("TEST PASSED");
    else $display("TEST FAILED");
    $finish;
  end

endmodule
