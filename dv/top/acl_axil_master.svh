// ============================================================================
// acl_axil_master.svh: AXI4-Lite register master
// ============================================================================

class acl_axil_write;
  bit     [15:0] addr;
  bit     [31:0] data;
  bit     [ 3:0] strb;
  bit     [ 1:0] resp;
  longint        aw_handshake;
  longint        w_handshake;
  longint        b_first;
  longint        effect_by     = -1;
  bit            done;
  bit            aborted;
endclass

class acl_axil_master;
  virtual acl_axil_if vif;
  virtual acl_sys_if  sys;

  int                 max_delay              = 2;
  int                 timeout                = 2000;

  // every write whose address and data were accepted, in order
  acl_axil_write      writes            [$];

  int                 errors;
  longint             last_ar_handshake;
  longint             last_r_handshake;

  function new(virtual acl_axil_if vif, virtual acl_sys_if sys);
    this.vif = vif;
    this.sys = sys;
  endfunction

  task init();
    vif.awvalid <= 1'b0;
    vif.awaddr  <= '0;
    vif.awprot  <= '0;
    vif.wvalid  <= 1'b0;
    vif.wdata   <= '0;
    vif.wstrb   <= '0;
    vif.bready  <= 1'b0;
    vif.arvalid <= 1'b0;
    vif.araddr  <= '0;
    vif.arprot  <= '0;
    vif.rready  <= 1'b0;
  endtask

  local function int pick_delay();
    return (max_delay > 0) ? $urandom_range(max_delay, 0) : 0;
  endfunction

  // ==========================================================================
  // Write
  // ==========================================================================

  task write(bit [15:0] addr, bit [31:0] data, bit [3:0] strb = 4'hF, output acl_axil_write w);
    int aw_delay = pick_delay();
    int w_delay = pick_delay();
    int b_delay = pick_delay();
    int t = 0;
    bit aw_done = 0;
    bit w_done = 0;
    bit b_seen = 0;

    w = new();
    w.addr = addr;
    w.data = data;
    w.strb = strb;
    w.b_first = -1;

    // address and data, each after its own delay
    while (!(aw_done && w_done)) begin
      if (!aw_done && t >= aw_delay) begin
        vif.awvalid <= 1'b1;
        vif.awaddr  <= addr;
      end
      if (!w_done && t >= w_delay) begin
        vif.wvalid <= 1'b1;
        vif.wdata  <= data;
        vif.wstrb  <= strb;
      end
      @(posedge vif.clk);
      t++;
      if (!sys.rst_n) begin
        abort_write(w);
        return;
      end
      if (vif.awvalid === 1'b1 && vif.awready === 1'b1) begin
        aw_done = 1;
        w.aw_handshake = sys.cycle;
        vif.awvalid <= 1'b0;
      end
      if (vif.wvalid === 1'b1 && vif.wready === 1'b1) begin
        w_done = 1;
        w.w_handshake = sys.cycle;
        vif.wvalid <= 1'b0;
      end
      if (t > timeout) begin
        $display("ERROR: axil: write 0x%04h address/data not accepted in %0d cycles", addr,
                 timeout);
        errors++;
        abort_write(w);
        return;
      end
    end
    writes.push_back(w);

    // response, ready after its own delay
    t = 0;
    forever begin
      if (t >= b_delay) vif.bready <= 1'b1;
      @(posedge vif.clk);
      t++;
      if (!sys.rst_n) begin
        abort_write(w);
        return;
      end
      if (vif.bvalid === 1'b1 && !b_seen) begin
        b_seen = 1;
        w.b_first = sys.cycle;
      end
      if (vif.bvalid === 1'b1 && vif.bready === 1'b1) begin
        w.resp = vif.bresp;
        w.done = 1;
        vif.bready <= 1'b0;
        break;
      end
      if (t > timeout) begin
        $display("ERROR: axil: write 0x%04h got no response in %0d cycles", addr, timeout);
        errors++;
        abort_write(w);
        return;
      end
    end
  endtask

  local function void abort_write(acl_axil_write w);
    w.aborted = 1;
    vif.awvalid <= 1'b0;
    vif.wvalid  <= 1'b0;
    vif.bready  <= 1'b0;
  endfunction

  // ==========================================================================
  // Read
  // ==========================================================================

  task read(bit [15:0] addr, output bit [31:0] data, output bit [1:0] resp, output bit ok);
    int ar_delay = pick_delay();
    int r_delay = pick_delay();
    int t = 0;

    ok   = 0;
    data = '0;
    resp = '0;
    forever begin
      if (t >= ar_delay) begin
        vif.arvalid <= 1'b1;
        vif.araddr  <= addr;
      end
      @(posedge vif.clk);
      t++;
      if (!sys.rst_n) begin
        vif.arvalid <= 1'b0;
        return;
      end
      if (vif.arvalid === 1'b1 && vif.arready === 1'b1) begin
        vif.arvalid <= 1'b0;
        last_ar_handshake = sys.cycle;
        break;
      end
      if (t > timeout) begin
        $display("ERROR: axil: read 0x%04h address not accepted in %0d cycles", addr, timeout);
        errors++;
        vif.arvalid <= 1'b0;
        return;
      end
    end

    t = 0;
    forever begin
      if (t >= r_delay) vif.rready <= 1'b1;
      @(posedge vif.clk);
      t++;
      if (!sys.rst_n) begin
        vif.rready <= 1'b0;
        return;
      end
      if (vif.rvalid === 1'b1 && vif.rready === 1'b1) begin
        data = vif.rdata;
        resp = vif.rresp;
        ok = 1;
        last_r_handshake = sys.cycle;
        vif.rready <= 1'b0;
        return;
      end
      if (t > timeout) begin
        $display("ERROR: axil: read 0x%04h got no data in %0d cycles", addr, timeout);
        errors++;
        vif.rready <= 1'b0;
        return;
      end
    end
  endtask

endclass
