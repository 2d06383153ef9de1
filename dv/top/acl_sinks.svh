// ============================================================================
// acl_sinks.svh: result and completion stream sinks
// ============================================================================

typedef enum int {
  RDY_ALWAYS,
  RDY_RANDOM,
  RDY_LONG,
  RDY_NEVER
} ready_mode_e;

// ============================================================================
// Ready pattern
// ============================================================================

class acl_ready_gen;
  ready_mode_e mode           = RDY_ALWAYS;
  int          ready_pct      = 50;
  int          long_run_min   = 20;
  int          long_run_max   = 300;
  int          long_stall_min = 100;
  int          long_stall_max = 1000;

  local int    left;
  local bit    level;

  function bit next();
    case (mode)
      RDY_ALWAYS: return 1'b1;
      RDY_NEVER:  return 1'b0;
      RDY_RANDOM: return $urandom_range(99, 0) < ready_pct;
      default: begin
        if (left == 0) begin
          level = !level;
          left = level ? $urandom_range(long_run_max, long_run_min) :
              $urandom_range(long_stall_max, long_stall_min);
        end
        left--;
        return level;
      end
    endcase
  endfunction
endclass

// ============================================================================
// Result sink
// ============================================================================

class acl_rs_item;
  rs_beat_t beat;
  longint   first_valid;
  longint   handshake;
endclass

class acl_rs_sink;
  virtual acl_rs_if  vif;
  virtual acl_sys_if sys;
  acl_ready_gen      ready                = new();

  acl_rs_item        received        [$];
  longint            count;
  longint            first_handshake;
  longint            last_handshake;

  local bit          waiting;
  local longint      valid_since;

  function new(virtual acl_rs_if vif, virtual acl_sys_if sys);
    this.vif = vif;
    this.sys = sys;
    first_handshake = -1;
  endfunction

  function void clear_stats();
    count = 0;
    first_handshake = -1;
    last_handshake = -1;
  endfunction

  task run();
    vif.tready <= 1'b0;
    forever begin
      @(posedge vif.clk);
      step();
    end
  endtask

  local function void step();
    acl_rs_item item;
    if (!sys.rst_n) begin
      waiting = 1'b0;
      vif.tready <= ready.next();
      return;
    end

    if (vif.tvalid === 1'b1 && !waiting) begin
      waiting = 1'b1;
      valid_since = sys.cycle;
    end

    if (vif.tvalid === 1'b1 && vif.tready === 1'b1) begin
      item = new();
      item.beat = vif.tdata;
      item.first_valid = valid_since;
      item.handshake = sys.cycle;
      received.push_back(item);
      count++;
      if (first_handshake < 0) first_handshake = sys.cycle;
      last_handshake = sys.cycle;
      waiting = 1'b0;
    end

    vif.tready <= ready.next();
  endfunction

endclass

// ============================================================================
// Completion sink
// ============================================================================

class acl_cpl_item;
  cmd_beats_t beats;
  longint     first_valid;
  longint     last_handshake;
endclass

class acl_cpl_sink;
  virtual acl_cmd_if vif;
  virtual acl_sys_if sys;
  acl_ready_gen      ready        = new();

  acl_cpl_item       received[$];
  longint            count;

  local acl_cpl_item current;
  local bit          waiting;

  function new(virtual acl_cmd_if vif, virtual acl_sys_if sys);
    this.vif = vif;
    this.sys = sys;
  endfunction

  function bit busy();
    return current != null;
  endfunction

  task run();
    vif.tready <= 1'b0;
    forever begin
      @(posedge vif.clk);
      step();
    end
  endtask

  local function void step();
    if (!sys.rst_n) begin
      current = null;
      waiting = 1'b0;
      vif.tready <= ready.next();
      return;
    end

    // first valid cycle of a packet's first beat
    if (vif.tvalid === 1'b1 && current == null) begin
      current = new();
      current.first_valid = sys.cycle;
    end

    if (vif.tvalid === 1'b1 && vif.tready === 1'b1) begin
      current.beats.push_back(vif.tdata);
      if (vif.tlast === 1'b1) begin
        current.last_handshake = sys.cycle;
        received.push_back(current);
        count++;
        current = null;
      end
    end

    vif.tready <= ready.next();
  endfunction

endclass
