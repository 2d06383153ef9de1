// ============================================================================
// acl_lk_src.svh: lookup stream source
// ============================================================================

typedef enum int {
  LK_BURST,
  LK_RATE,
  LK_RANDOM
} lk_mode_e;

class acl_lk_item;
  int       seq;
  lk_beat_t beat;
  lk_user_t user;
  longint   accept;
  longint   reset_epoch;
  rs_beat_t result;
  longint   result_cycle;
  bit       done;
endclass

class acl_lk_src;
  virtual acl_lk_if  vif;
  virtual acl_sys_if sys;

  lk_mode_e          mode                = LK_BURST;
  real               rate                = LINE_MPPS / CLK_MHZ;
  int                offer_pct           = 100;

  acl_lk_item        pending        [$];
  acl_lk_item        accepted       [$];

  acl_lk_item        current;
  bit                holding;
  real               credit;
  real               threshold;
  int                due;
  int                seq;

  longint            count_accepted;
  longint            first_accept;
  longint            last_accept;
  int                max_backlog;
  longint            reset_epoch;

  function new(virtual acl_lk_if vif, virtual acl_sys_if sys);
    this.vif = vif;
    this.sys = sys;
    threshold = 1.0;
    first_accept = -1;
  endfunction

  function acl_lk_item send(lk_beat_t beat, lk_user_t user);
    acl_lk_item item = new();
    item.seq    = seq++;
    item.beat   = beat;
    item.user   = user;
    item.accept = -1;
    pending.push_back(item);
    return item;
  endfunction

  function int outstanding();
    return pending.size() + (holding ? 1 : 0);
  endfunction

  function void clear_stats();
    count_accepted = 0;
    first_accept = -1;
    last_accept = -1;
    max_backlog = 0;
  endfunction

  task run();
    vif.tvalid <= 1'b0;
    vif.tdata  <= '0;
    vif.tuser  <= '0;
    forever begin
      @(posedge vif.clk);
      step();
    end
  endtask

  local function bit may_offer();
    case (mode)
      LK_BURST: return 1'b1;
      LK_RATE:  return due > 0;
      default:  return $urandom_range(99, 0) < offer_pct;
    endcase
  endfunction

  local function void step();
    if (!sys.rst_n) begin
      pending.delete();
      holding = 1'b0;
      due = 0;
      credit = 0.0;
      reset_epoch++;
      vif.tvalid <= 1'b0;
      return;
    end

    // handshake at this edge
    if (holding && vif.tvalid === 1'b1 && vif.tready === 1'b1) begin
      current.accept = sys.cycle;
      current.reset_epoch = reset_epoch;
      accepted.push_back(current);
      count_accepted++;
      if (first_accept < 0) first_accept = sys.cycle;
      last_accept = sys.cycle;
      holding = 1'b0;
    end

    // arrivals at the line rate with jittered spacing
    if (mode == LK_RATE) begin
      credit += rate;
      if (credit >= threshold) begin
        credit -= 1.0;
        due++;
        threshold = 0.5 + real'($urandom_range(999, 0)) / 1000.0;
      end
      if (due > pending.size()) due = pending.size();
      if (due + (holding ? 1 : 0) > max_backlog) max_backlog = due + (holding ? 1 : 0);
    end

    if (!holding && pending.size() > 0 && may_offer()) begin
      current = pending.pop_front();
      holding = 1'b1;
      if (mode == LK_RATE) due--;
    end

    vif.tvalid <= holding;
    if (holding) begin
      vif.tdata <= current.beat;
      vif.tuser <= current.user;
    end
  endfunction

endclass
