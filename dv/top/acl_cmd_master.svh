// ============================================================================
// acl_cmd_master.svh: command stream master
// ============================================================================

class acl_cmd_item;
  int         seq;
  cmd_beats_t beats;
  longint     first_beat;
  longint     cpl_first_valid;
  longint     cpl_last_handshake;
  bit         cpl_seen;
  cmd_beats_t cpl_beats;
  bit         sent;
  bit         changes_table;
  int         version;
endclass

class acl_cmd_master;
  virtual acl_cmd_if vif;
  virtual acl_sys_if sys;

  int                gap_pct      = 0;

  acl_cmd_item       pending [$];
  acl_cmd_item       started [$];

  local acl_cmd_item current;
  local int          index;
  local bit          holding;
  int                seq;

  function new(virtual acl_cmd_if vif, virtual acl_sys_if sys);
    this.vif = vif;
    this.sys = sys;
  endfunction

  function acl_cmd_item send(cmd_beats_t beats);
    acl_cmd_item item = new();
    item.seq = seq++;
    item.beats = beats;
    item.cpl_first_valid = -1;
    item.cpl_last_handshake = -1;
    item.first_beat = -1;
    pending.push_back(item);
    return item;
  endfunction

  function bit idle();
    return pending.size() == 0 && current == null;
  endfunction

  task run();
    vif.tvalid <= 1'b0;
    vif.tdata  <= '0;
    vif.tlast  <= 1'b0;
    forever begin
      @(posedge vif.clk);
      step();
    end
  endtask

  local function void step();
    if (!sys.rst_n) begin
      pending.delete();
      current = null;
      holding = 1'b0;
      vif.tvalid <= 1'b0;
      vif.tlast  <= 1'b0;
      return;
    end

    // handshake at this edge
    if (holding && vif.tvalid === 1'b1 && vif.tready === 1'b1) begin
      if (index == 0) begin
        current.first_beat = sys.cycle;
        started.push_back(current);
      end
      index++;
      holding = 1'b0;
      if (index == current.beats.size()) begin
        current.sent = 1'b1;
        current = null;
      end
    end

    if (current == null && pending.size() > 0) begin
      current = pending.pop_front();
      index   = 0;
    end

    // random gaps between beats, inside a packet too
    if (current != null && !holding && $urandom_range(99, 0) >= gap_pct) holding = 1'b1;

    vif.tvalid <= holding;
    if (holding) begin
      vif.tdata <= current.beats[index];
      vif.tlast <= (index == current.beats.size() - 1);
    end else begin
      vif.tlast <= 1'b0;
    end
  endfunction

endclass
