// ============================================================================
// tb_sh_port.sv: rule shadow port sharing, scrub, injection and rebuilds
// ============================================================================

module tb_sh_port;

  `include "dw_acl_defs.vh"

  localparam int SEED = 32'h5a0b_0e7d;
  localparam int WATCHDOG_CYCLES = 400000;
  localparam int BANKS = 2;
  // Repair reads go to the shadow bank of their row, row mod RD_BANKS
  localparam int RD_BANKS = (ROWS < 8) ? ROWS : 8;
  localparam int OCC_WORDS = POSITIONS / VAL_DATA_W;
  localparam int PB_CHK_W = dw_chk_w(2 * PRIO_W);
  localparam int PB_W = 2 * PRIO_W + PB_CHK_W;
  localparam int PI_W = PRIO_W + PI_CHK_W;
  localparam int MAP_W = RM_DATA_W + RM_CHK_W;
  // Map scan bound of the datasheet: the reads of two rows of one bank and
  // then the scan's own reads of a bank, each at three cycles in four, plus
  // the placement hold
  localparam int MAP_SCAN_LIMIT = ((2 * SLOTS + SH_PDEPTH) * 4 + 2) / 3 + 4 * ROWS + 70;

  // The engine writes records of pair 1 and up; repair reads pair 0
  localparam int ENGINE_PAIR_FIRST = (PAIRS > 1) ? 1 : 0;

  // ==========================================================================
  // Design under test
  // ==========================================================================

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic sh_init_done;
  logic [1:0] ue_sh_rec_en = '0;
  logic [1:0] ue_sh_rec_key_we = '0;
  logic [1:0] ue_sh_rec_meta_we = '0;
  logic [SH_ADDR_W-1:0] ue_sh_rec_addr = '0;
  logic [2*KEY_BITS-1:0] ue_sh_rec_value = '0;
  logic [2*KEY_BITS-1:0] ue_sh_rec_mask = '0;
  logic [2*SH_META_W-1:0] ue_sh_rec_meta = '0;
  logic sh_rec_rd_valid;
  logic [2*KEY_BITS-1:0] sh_rec_rd_value;
  logic [2*KEY_BITS-1:0] sh_rec_rd_mask;
  logic [2*SH_META_W-1:0] sh_rec_rd_meta;
  logic [1:0] sh_rec_rd_sec;
  logic [1:0] sh_rec_rd_ded;
  logic ue_sh_map_en = 1'b0;
  logic ue_sh_map_we = 1'b0;
  logic [RID_W-1:0] ue_sh_map_rid = '0;
  logic [RM_DATA_W-1:0] ue_sh_map_data = '0;
  logic sh_map_rd_valid;
  logic [RM_DATA_W-1:0] sh_map_rd_data;
  logic sh_map_rd_sec;
  logic sh_map_rd_ded;
  logic ue_sh_pi_wr_en = 1'b0;
  logic [POS_W-1:0] ue_sh_pi_wr_pos = '0;
  logic [PRIO_W-1:0] ue_sh_pi_wr_prio = '0;
  logic ue_sh_pi_ld_en = 1'b0;
  logic [ROW_W-1:0] ue_sh_pi_ld_row = '0;
  logic [SLOTS*PRIO_W-1:0] sh_pi_row_prio;
  logic [SLOTS-1:0] sh_pi_row_sec;
  logic [SLOTS-1:0] sh_pi_row_ded;
  logic ue_sh_pb_wr_en = 1'b0;
  logic [ROW_W-1:0] ue_sh_pb_wr_row = '0;
  logic [PRIO_W-1:0] ue_sh_pb_wr_high = '0;
  logic [PRIO_W-1:0] ue_sh_pb_wr_low = '0;
  logic ue_sh_pb_wr_unk = '0;
  logic [ROWS*PRIO_W-1:0] sh_pb_high;
  logic [ROWS*PRIO_W-1:0] sh_pb_low;
  logic [ROWS-1:0] sh_pb_sec;
  logic [ROWS-1:0] sh_pb_ded;
  logic ue_sh_occ_wr_en = 1'b0;
  logic [POS_W-1:0] ue_sh_occ_wr_pos = '0;
  logic ue_sh_occ_wr_value = 1'b0;
  logic [POSITIONS-1:0] sh_occ_bits;
  logic [OCC_WORDS-1:0] sh_occ_sec;
  logic [OCC_WORDS-1:0] sh_occ_ded;
  logic [SLOTS-1:0] sh_pi_row_err;
  logic [ROWS-1:0] sh_pb_err;
  logic [OCC_WORDS-1:0] sh_occ_err;
  logic ue_sh_hold_req = 1'b0;
  logic sh_hold_done;
  logic [RD_BANKS-1:0] sr_sh_rd_req = '0;
  logic [RD_BANKS*SH_ADDR_W-1:0] sr_sh_rd_addr = '0;
  logic [RD_BANKS-1:0] sh_sr_rd_gnt;
  logic [RD_BANKS-1:0] sh_sr_rd_valid;
  logic [RD_BANKS*KEY_BITS-1:0] sh_sr_rd_value;
  logic [RD_BANKS*KEY_BITS-1:0] sh_sr_rd_mask;
  logic [RD_BANKS*SH_META_W-1:0] sh_sr_rd_meta;
  logic [RD_BANKS-1:0] sh_sr_rd_ded;
  logic [RD_BANKS-1:0] sh_sr_rd_free;
  logic sh_err_valid;
  logic sh_err_ded;
  logic [ERR_TABLE_W-1:0] sh_err_table;
  logic [LOG_SYN_W-1:0] sh_err_syndrome;
  logic [LOG_ADDR_W-1:0] sh_err_addr;
  logic sh_err_ready = 1'b1;
  logic sh_shadow_lost;
  logic sr_sh_scrub_go = 1'b0;
  logic sh_scrub_done;
  logic sr_sh_inj_go = 1'b0;
  logic [ERR_TABLE_W-1:0] sr_sh_inj_table = '0;
  logic [LOG_ADDR_W-1:0] sr_sh_inj_addr = '0;
  logic [15:0] sr_sh_inj_bit0 = '0;
  logic [15:0] sr_sh_inj_bit1 = '0;
  logic sr_sh_inj_two = 1'b0;
  logic sh_inj_done;

  always #5 clk = ~clk;

  dw_sh u_sh (.*);

  // ==========================================================================
  // Models
  // ==========================================================================

  typedef struct {
    logic [KEY_BITS-1:0]  value;
    logic [KEY_BITS-1:0]  mask;
    logic [SH_META_W-1:0] meta;
  } record_t;

  record_t rec[BANKS][SH_BANK_DEPTH];
  logic [RM_DATA_W-1:0] map_m[RULE_IDS];

  int cycle = 0;
  int errors = 0;
  int engine_ops = 0;
  int engine_wait_max = 0;
  int repair_reads = 0;

  always @(posedge clk) cycle <= cycle + 1;

  // End of the last scrub pass
  int scrub_done_cycle = -1;

  always @(posedge clk) if (sh_scrub_done) scrub_done_cycle <= cycle;

  // Rebuild writes of the placement words, seen inside the design
  int pi_fix_cycle[POSITIONS];
  int pb_fix_cycle[ROWS];

  always @(posedge clk) begin
    if (u_sh.u_prio.pi_fx_en) pi_fix_cycle[u_sh.u_prio.pi_fx_pos] <= cycle;
    if (u_sh.u_prio.pb_fx_en) pb_fix_cycle[u_sh.u_prio.pb_fx_row] <= cycle;
  end

  // Rebuild jobs of the index entries and row bounds, counted as they start
  int pi_jobs[POSITIONS];
  int pb_jobs[ROWS];
  logic [2:0] fix_state_q = '0;

  always @(posedge clk) begin
    fix_state_q <= u_sh.u_mnt.u_fix.fs_q;
    if (fix_state_q == 3'd0 && u_sh.u_mnt.u_fix.fs_q == 3'd1) begin
      if (u_sh.u_mnt.u_fix.fs_kind_q == 2'd0) pi_jobs[int'(u_sh.u_mnt.u_fix.fs_idx_q)]++;
      if (u_sh.u_mnt.u_fix.fs_kind_q == 2'd1) pb_jobs[int'(u_sh.u_mnt.u_fix.fs_idx_q)]++;
    end
  end

  // Raw reads of the shadow-side injection, which reads its word again when
  // a write has overtaken its copy
  int inj_reads = 0;

  always @(posedge clk) begin
    if ((u_sh.u_mnt.u_inj.ij_rec_rd && u_sh.u_mnt.u_inj.ij_rec_gnt) ||
        (u_sh.u_mnt.u_inj.ij_map_own && !u_sh.u_mnt.u_inj.ij_map_we &&
         u_sh.u_mnt.u_inj.ij_map_gnt))
      inj_reads <= inj_reads + 1;
  end

  task automatic fail(string what);
    errors++;
    if (errors <= 30) $display("ERROR cycle %0d: %s", cycle, what);
  endtask

  function automatic record_t random_record(bit odd_row);
    record_t r;
    for (int i = 0; i < KEY_BITS; i += 32) begin
      r.value[i+:32] = $urandom();
      r.mask[i+:32]  = $urandom();
    end
    for (int i = 0; i < SH_META_W; i += 32) r.meta[i+:32] = $urandom();
    r.meta[SH_STATE_LSB+:SH_STATE_W] = 2'($urandom_range(0, 2));
    if (odd_row) r.meta[SH_WIDE] = 1'b0;
    return r;
  endfunction

  // ==========================================================================
  // Error events
  // ==========================================================================

  typedef struct {
    logic ded;
    logic [ERR_TABLE_W-1:0] table_id;
    logic [LOG_ADDR_W-1:0] addr;
  } event_t;

  event_t events[$];
  int lost_pulses = 0;

  always @(posedge clk) begin
    // A report counts when the report queue takes it
    if (rst_n && sh_err_valid && sh_err_ready) begin
      event_t e;
      e.ded = sh_err_ded;
      e.table_id = sh_err_table;
      e.addr = sh_err_addr;
      events.push_back(e);
    end
    if (rst_n && sh_shadow_lost) lost_pulses++;
  end

  function automatic bit saw_event(logic ded, logic [ERR_TABLE_W-1:0] t, logic [LOG_ADDR_W-1:0] a);
    foreach (events[i])
    if (events[i].ded == ded && events[i].table_id == t && events[i].addr == a) return 1'b1;
    return 1'b0;
  endfunction

  // ==========================================================================
  // Repair reader: random reads of every bank, checked in order. Bank b
  // holds rows b and b + RD_BANKS, so it reads pair b / 2. Banks past the
  // first two read records that the engine writes meanwhile, and a read that
  // meets a queued engine write of its record may return either record.
  // ==========================================================================

  localparam int WRITE_RACE_CYCLES = 64;

  int repair_pct = 0;
  int rd_fifo[RD_BANKS][$];
  record_t rec_old[BANKS][SH_BANK_DEPTH];
  int rec_written[BANKS][SH_BANK_DEPTH];

  // Records damaged on purpose, which the random reader leaves alone, and
  // directed reads that stand for the passes of row rebuilds
  bit lost_m[BANKS][SH_BANK_DEPTH];
  int stream_q[RD_BANKS][$];
  int unknown_marks = 0;

  // A lost record holds no valid rule when its meta word reads clean with
  // another state, or, with the meta word lost, when the occupancy bits of
  // its position and of the even row of its pair are clear and clean
  bit meta_lost_m[BANKS][SH_BANK_DEPTH];

  function automatic bit free_model(int side, int a);
    int row;
    int slot;
    int even;
    if (!meta_lost_m[side][a]) return rec[side][a].meta[SH_STATE_LSB+:SH_STATE_W] != SH_VALID;
    row  = (a / SLOTS) * 2 + side;
    slot = a % SLOTS;
    even = (row - row % 2) * SLOTS + slot;
    return !sh_occ_bits[row*SLOTS+slot] && !sh_occ_bits[even] &&
        !sh_occ_ded[(row*SLOTS+slot)/VAL_DATA_W] && !sh_occ_ded[even/VAL_DATA_W];
  endfunction

  function automatic record_t unknown_record();
    record_t r;
    r.value = '0;
    r.mask = '0;
    r.meta = '0;
    r.meta[SH_STATE_LSB+:SH_STATE_W] = SH_UNKNOWN;
    return r;
  endfunction

  // Placement-word rebuilds and scrub reads also rewrite such a record, at
  // times the testbench does not follow, so a read that returns the unknown
  // record of a lost record at a free position takes the model along
  int maint_marks = 0;

  function automatic bit marked_unknown(int side, int a, logic [KEY_BITS-1:0] value,
                                        logic [KEY_BITS-1:0] mask, logic [SH_META_W-1:0] meta);
    record_t u;
    u = unknown_record();
    if (!lost_m[side][a] || !free_model(side, a)) return 1'b0;
    if (value !== u.value || mask !== u.mask || meta !== u.meta) return 1'b0;
    rec_old[side][a] = rec[side][a];
    rec_written[side][a] = cycle;
    rec[side][a] = u;
    lost_m[side][a] = 1'b0;
    meta_lost_m[side][a] = 1'b0;
    maint_marks++;
    return 1'b1;
  endfunction

  function automatic bit repair_read_ok(int b, int a);
    int side = b % 2;
    if (marked_unknown(
            side,
            a,
            sh_sr_rd_value[b*KEY_BITS+:KEY_BITS],
            sh_sr_rd_mask[b*KEY_BITS+:KEY_BITS],
            sh_sr_rd_meta[b*SH_META_W+:SH_META_W]
        ))
      return 1'b1;
    if (sh_sr_rd_value[b*KEY_BITS+:KEY_BITS] === rec[side][a].value &&
        sh_sr_rd_meta[b*SH_META_W+:SH_META_W] === rec[side][a].meta)
      return 1'b1;
    return cycle - rec_written[side][a] < WRITE_RACE_CYCLES &&
        sh_sr_rd_value[b*KEY_BITS+:KEY_BITS] === rec_old[side][a].value &&
        sh_sr_rd_meta[b*SH_META_W+:SH_META_W] === rec_old[side][a].meta;
  endfunction

  always @(negedge clk) begin
    for (int b = 0; b < RD_BANKS; b++) begin
      if (stream_q[b].size() > 0) begin
        sr_sh_rd_req[b] <= rst_n && sh_init_done;
        sr_sh_rd_addr[b*SH_ADDR_W+:SH_ADDR_W] <= SH_ADDR_W'(stream_q[b][0]);
      end else begin
        int a;
        a = (b / 2) * SLOTS + $urandom_range(0, SLOTS - 1);
        sr_sh_rd_req[b] <= rst_n && sh_init_done && ($urandom_range(
            0, 99
        ) < repair_pct) && !lost_m[b%2][a];
        sr_sh_rd_addr[b*SH_ADDR_W+:SH_ADDR_W] <= SH_ADDR_W'(a);
      end
    end
  end

  always @(posedge clk) begin
    if (rst_n) begin
      for (int b = 0; b < RD_BANKS; b++) begin
        if (sh_sr_rd_gnt[b]) begin
          if (!sr_sh_rd_req[b]) fail("repair grant without a request");
          rd_fifo[b].push_back(int'(sr_sh_rd_addr[b*SH_ADDR_W+:SH_ADDR_W]));
          if (stream_q[b].size() > 0) void'(stream_q[b].pop_front());
        end
        if (sh_sr_rd_valid[b]) begin
          int a;
          if (rd_fifo[b].size() == 0) fail("repair read data with no read");
          else begin
            a = rd_fifo[b].pop_front();
            if (!sh_sr_rd_ded[b] && !repair_read_ok(b, a))
              fail($sformatf("repair read bank %0d address %0d differs from the model", b, a));
            // A lost record of a position with no valid rule is marked unknown
            if (sh_sr_rd_ded[b]) begin
              if (sh_sr_rd_free[b] !== free_model(b % 2, a))
                fail($sformatf(
                     "lost record bank %0d address %0d: free %0d, model %0d",
                     b,
                     a,
                     sh_sr_rd_free[b],
                     free_model(
                         b % 2, a
                     )
                     ));
              if (sh_sr_rd_free[b]) begin
                rec_old[b%2][a] = rec[b%2][a];
                rec_written[b%2][a] = cycle;
                rec[b%2][a] = unknown_record();
                lost_m[b%2][a] = 1'b0;
                meta_lost_m[b%2][a] = 1'b0;
                unknown_marks++;
              end
            end
            repair_reads++;
          end
        end
      end
    end
  end

  // ==========================================================================
  // Engine operations, issued as the update engine does
  // ==========================================================================

  task automatic eng_write(int addr, bit [1:0] banks, record_t r0, record_t r1);
    @(negedge clk);
    ue_sh_rec_en = banks;
    ue_sh_rec_key_we = banks;
    ue_sh_rec_meta_we = banks;
    ue_sh_rec_addr = SH_ADDR_W'(addr);
    ue_sh_rec_value = {r1.value, r0.value};
    ue_sh_rec_mask = {r1.mask, r0.mask};
    ue_sh_rec_meta = {r1.meta, r0.meta};
    for (int b = 0; b < BANKS; b++) begin
      if (banks[b]) begin
        rec_old[b][addr] = rec[b][addr];
        rec_written[b][addr] = cycle;
        lost_m[b][addr] = 1'b0;
        meta_lost_m[b][addr] = 1'b0;
      end
    end
    if (banks[0]) rec[0][addr] = r0;
    if (banks[1]) rec[1][addr] = r1;
    @(negedge clk);
    ue_sh_rec_en = '0;
    ue_sh_rec_key_we = '0;
    ue_sh_rec_meta_we = '0;
    engine_ops++;
  endtask

  task automatic eng_read(int addr, output logic [1:0] ded);
    int waited;
    @(negedge clk);
    ue_sh_rec_en   = 2'b11;
    ue_sh_rec_addr = SH_ADDR_W'(addr);
    @(negedge clk);
    ue_sh_rec_en = '0;
    waited = 1;
    while (!sh_rec_rd_valid) begin
      @(negedge clk);
      waited++;
      if (waited > 200) begin
        fail("engine read never answered");
        break;
      end
    end
    if (waited > engine_wait_max) engine_wait_max = waited;
    ded = sh_rec_rd_ded;
    for (int b = 0; b < BANKS; b++) begin
      if (!sh_rec_rd_ded[b] && marked_unknown(
              b,
              addr,
              sh_rec_rd_value[b*KEY_BITS+:KEY_BITS],
              sh_rec_rd_mask[b*KEY_BITS+:KEY_BITS],
              sh_rec_rd_meta[b*SH_META_W+:SH_META_W]
          ))
        continue;
      if (!sh_rec_rd_ded[b] && (sh_rec_rd_value[b*KEY_BITS+:KEY_BITS] !== rec[b][addr].value ||
          sh_rec_rd_mask[b*KEY_BITS+:KEY_BITS] !== rec[b][addr].mask ||
          sh_rec_rd_meta[b*SH_META_W+:SH_META_W] !== rec[b][addr].meta))
        fail($sformatf("engine read bank %0d address %0d differs from the model", b, addr));
    end
    engine_ops++;
  endtask

  task automatic map_write(int rid, logic [RM_DATA_W-1:0] data);
    @(negedge clk);
    ue_sh_map_en = 1'b1;
    ue_sh_map_we = 1'b1;
    ue_sh_map_rid = RID_W'(rid);
    ue_sh_map_data = data;
    map_m[rid] = data;
    @(negedge clk);
    ue_sh_map_en = 1'b0;
    ue_sh_map_we = 1'b0;
  endtask

  task automatic map_read(int rid, output logic ded);
    int waited;
    @(negedge clk);
    ue_sh_map_en  = 1'b1;
    ue_sh_map_rid = RID_W'(rid);
    @(negedge clk);
    ue_sh_map_en = 1'b0;
    waited = 0;
    while (!sh_map_rd_valid && waited < 50) begin
      @(negedge clk);
      waited++;
    end
    if (!sh_map_rd_valid) fail("map read never answered");
    ded = sh_map_rd_ded;
    if (!sh_map_rd_ded && sh_map_rd_data !== map_m[rid])
      fail($sformatf("map entry %0d reads %h, model %h", rid, sh_map_rd_data, map_m[rid]));
  endtask

  // Map read answered after the placement hold, with its wait in cycles
  task automatic map_read_held(int rid, int limit, output logic ded, output int waited);
    @(negedge clk);
    ue_sh_map_en  = 1'b1;
    ue_sh_map_rid = RID_W'(rid);
    @(negedge clk);
    ue_sh_map_en = 1'b0;
    waited = 1;
    while (!sh_map_rd_valid && waited < limit) begin
      @(negedge clk);
      waited++;
    end
    if (!sh_map_rd_valid) fail($sformatf("map read not answered within %0d cycles", limit));
    ded = sh_map_rd_ded;
    if (!sh_map_rd_ded && sh_map_rd_data !== map_m[rid])
      fail($sformatf("held map entry %0d reads %h, model %h", rid, sh_map_rd_data, map_m[rid]));
  endtask

  function automatic int count_events(logic ded, logic [ERR_TABLE_W-1:0] t,
                                      logic [LOG_ADDR_W-1:0] a);
    int n;
    n = 0;
    foreach (events[i])
    if (events[i].ded == ded && events[i].table_id == t && events[i].addr == a) n++;
    return n;
  endfunction

  task automatic scrub_start();
    @(negedge clk);
    sr_sh_scrub_go = 1'b1;
    @(negedge clk);
    sr_sh_scrub_go = 1'b0;
  endtask

  task automatic scrub_pass(output int cycles);
    int start;
    start = cycle;
    scrub_start();
    while (!sh_scrub_done && cycle - start < 200000) @(negedge clk);
    cycles = cycle - start;
    if (!sh_scrub_done) fail("scrub pass never ended");
  endtask

  // Engine load of one priority index row
  task automatic load_index_row(int row);
    @(negedge clk);
    ue_sh_pi_ld_en  = 1'b1;
    ue_sh_pi_ld_row = ROW_W'(row);
    @(negedge clk);
    ue_sh_pi_ld_en = 1'b0;
  endtask

  task automatic inject(logic [ERR_TABLE_W-1:0] t, logic [LOG_ADDR_W-1:0] a, int b0, int b1,
                        bit two);
    int waited;
    if (t == ET_SHADOW && two) begin
      lost_m[a[23]][int'(a[3+:SH_ADDR_W])] = 1'b1;
      if (a[2:0] == 3'd7) meta_lost_m[a[23]][int'(a[3+:SH_ADDR_W])] = 1'b1;
    end
    @(negedge clk);
    sr_sh_inj_go = 1'b1;
    sr_sh_inj_table = t;
    sr_sh_inj_addr = a;
    sr_sh_inj_bit0 = 16'(b0);
    sr_sh_inj_bit1 = 16'(b1);
    sr_sh_inj_two = two;
    @(negedge clk);
    sr_sh_inj_go = 1'b0;
    waited = 0;
    while (!sh_inj_done && waited < 500) begin
      @(negedge clk);
      waited++;
    end
    if (!sh_inj_done) fail("injection never done");
  endtask

  function automatic logic [LOG_ADDR_W-1:0] shadow_addr(int bank, int addr, int word);
    logic [LOG_ADDR_W-1:0] a;
    a = '0;
    a[23] = 1'(bank);
    a[3+:SH_ADDR_W] = SH_ADDR_W'(addr);
    a[2:0] = 3'(word);
    return a;
  endfunction

  // Placement words the engine would hold for the model records
  function automatic bit occ_model(int row, int slot);
    logic [SH_META_W-1:0] m;
    m = rec[row%2][(row/2)*SLOTS+slot].meta;
    return (m[SH_STATE_LSB+:SH_STATE_W] == SH_VALID) && !(m[SH_WIDE] && (row % 2 == 1));
  endfunction

  function automatic void bounds_model(int row, output int high, output int low);
    bit first;
    first = 1'b1;
    high  = 0;
    low   = 0;
    for (int s = 0; s < SLOTS; s++) begin
      if (occ_model(row, s)) begin
        if (first) high = int'(rec[row%2][(row/2)*SLOTS+s].meta[SH_PRIO_LSB+:PRIO_W]);
        first = 1'b0;
        low   = int'(rec[row%2][(row/2)*SLOTS+s].meta[SH_PRIO_LSB+:PRIO_W]);
      end
    end
  endfunction

  // Log addresses of a row bound and of the first free bitmap word of a row
  function automatic logic [LOG_ADDR_W-1:0] bounds_addr(int row);
    logic [LOG_ADDR_W-1:0] a;
    a = '0;
    a[16] = 1'b1;
    a[18+:ROW_W] = ROW_W'(row);
    return a;
  endfunction

  function automatic logic [LOG_ADDR_W-1:0] bitmap_addr(int row);
    logic [LOG_ADDR_W-1:0] a;
    a = '0;
    a[17] = 1'b1;
    a[18+:ROW_W] = ROW_W'(row);
    return a;
  endfunction

  task automatic wait_cycles(int n);
    repeat (n) @(negedge clk);
  endtask

  // Rules placed and moved as the engine does, with the map entry written
  // after the records
  function automatic record_t valid_record(int rid, int row);
    record_t r;
    r = random_record(1'b1);
    r.meta[SH_RID_LSB+:RID_W] = RID_W'(rid);
    r.meta[SH_STATE_LSB+:SH_STATE_W] = SH_VALID;
    return r;
  endfunction

  task automatic stale_rule(int rid, int row, int slot);
    record_t q;
    int a;
    a = (row / 2) * SLOTS + slot;
    q = rec[row%2][a];
    q.meta[SH_STATE_LSB+:SH_STATE_W] = SH_STALE;
    eng_write(a, 2'(1 << (row % 2)), q, q);
  endtask

  task automatic place_rule(int rid, int row, int slot);
    record_t r;
    for (int b = 0; b < BANKS; b++)
      for (int a = 0; a < SH_BANK_DEPTH; a++)
        if (rec[b][a].meta[SH_RID_LSB+:RID_W] == RID_W'(rid) &&
        rec[b][a].meta[SH_STATE_LSB+:SH_STATE_W] == SH_VALID)
          stale_rule(rid, (a / SLOTS) * 2 + b, a % SLOTS);
    r = valid_record(rid, row);
    eng_write((row / 2) * SLOTS + slot, 2'(1 << (row % 2)), r, r);
    map_write(rid, {1'b1, POS_W'(row * SLOTS + slot)});
  endtask

  task automatic move_rule(int rid, int from_row, int from_slot, int to_row, int to_slot);
    record_t r;
    r = valid_record(rid, to_row);
    eng_write((to_row / 2) * SLOTS + to_slot, 2'(1 << (to_row % 2)), r, r);
    stale_rule(rid, from_row, from_slot);
    map_write(rid, {1'b1, POS_W'(to_row * SLOTS + to_slot)});
  endtask

  // Occupancy and row bound writes of the engine
  task automatic occ_write(int pos, bit value);
    @(negedge clk);
    ue_sh_occ_wr_en = 1'b1;
    ue_sh_occ_wr_pos = POS_W'(pos);
    ue_sh_occ_wr_value = value;
    @(negedge clk);
    ue_sh_occ_wr_en = 1'b0;
  endtask

  task automatic pb_write(int row, int high, int low, bit unknown);
    @(negedge clk);
    ue_sh_pb_wr_en   = 1'b1;
    ue_sh_pb_wr_row  = ROW_W'(row);
    ue_sh_pb_wr_high = PRIO_W'(high);
    ue_sh_pb_wr_low  = PRIO_W'(low);
    ue_sh_pb_wr_unk  = unknown;
    @(negedge clk);
    ue_sh_pb_wr_en  = 1'b0;
    ue_sh_pb_wr_unk = 1'b0;
  endtask

  // One engine cycle of an insert or delete: record, map entry and
  // occupancy bit together. A wide rule sits at the even row, with a record
  // in both rows and the occupancy bit of the even row only.
  task automatic eng_commit(int rid, int row, int slot, bit place, bit wide);
    record_t r;
    int a;
    bit [1:0] banks;
    a = (row / 2) * SLOTS + slot;
    banks = wide ? 2'b11 : 2'(1 << (row % 2));
    if (place) begin
      r = valid_record(rid, row);
      r.meta[SH_WIDE] = wide;
    end else begin
      r = rec[row%2][a];
      r.meta[SH_STATE_LSB+:SH_STATE_W] = SH_STALE;
    end
    for (int b = 0; b < BANKS; b++) begin
      if (banks[b]) begin
        rec_old[b][a] = rec[b][a];
        rec_written[b][a] = cycle;
        lost_m[b][a] = 1'b0;
        meta_lost_m[b][a] = 1'b0;
        rec[b][a] = r;
      end
    end
    map_m[rid] = place ? {1'b1, POS_W'(row * SLOTS + slot)} : '0;
    @(negedge clk);
    ue_sh_rec_en = banks;
    ue_sh_rec_key_we = banks;
    ue_sh_rec_meta_we = banks;
    ue_sh_rec_addr = SH_ADDR_W'(a);
    ue_sh_rec_value = {r.value, r.value};
    ue_sh_rec_mask = {r.mask, r.mask};
    ue_sh_rec_meta = {r.meta, r.meta};
    ue_sh_map_en = 1'b1;
    ue_sh_map_we = 1'b1;
    ue_sh_map_rid = RID_W'(rid);
    ue_sh_map_data = map_m[rid];
    ue_sh_occ_wr_en = 1'b1;
    ue_sh_occ_wr_pos = POS_W'(row * SLOTS + slot);
    ue_sh_occ_wr_value = place;
    @(negedge clk);
    ue_sh_rec_en = '0;
    ue_sh_rec_key_we = '0;
    ue_sh_rec_meta_we = '0;
    ue_sh_map_en = 1'b0;
    ue_sh_map_we = 1'b0;
    ue_sh_occ_wr_en = 1'b0;
  endtask

  // A free bitmap bit from the rule ID map model: set where an in-use entry
  // names the position
  function automatic bit occ_map_model(int pos);
    for (int rid = 0; rid < RULE_IDS; rid++)
    if (map_m[rid][RM_INUSE] && int'(map_m[rid][RM_POS_LSB+:POS_W]) == pos) return 1'b1;
    return 1'b0;
  endfunction

  // Cycles until a word reads whole, or the limit
  task automatic wait_occ_whole(int word, int limit, output int cycles);
    cycles = 0;
    while (sh_occ_ded[word] && cycles < limit) begin
      @(negedge clk);
      cycles++;
    end
  endtask

  task automatic wait_pb_whole(int row, int limit, output int cycles);
    cycles = 0;
    while (sh_pb_ded[row] && cycles < limit) begin
      @(negedge clk);
      cycles++;
    end
  endtask

  function automatic bit map_listed(int rid);
    for (int e = 0; e < 4; e++)
    if (u_sh.u_mnt.u_fix.mw_v_q[e] && u_sh.u_mnt.u_fix.mw_rid_q[e] == RID_W'(rid)) return 1'b1;
    return 1'b0;
  endfunction

  task automatic wait_until_listed(int rid);
    int waited;
    waited = 0;
    while (!map_listed(
        rid
    ) && waited < 20000) begin
      @(negedge clk);
      waited++;
    end
    if (!map_listed(rid)) fail($sformatf("damaged map entry %0d never listed for a scan", rid));
  endtask

  // ==========================================================================
  // Sequence
  // ==========================================================================

  logic [1:0] ded2;
  logic ded1;
  int scrub_cycles;

  initial begin
    void'($urandom(SEED));
    for (int b = 0; b < BANKS; b++)
    for (int a = 0; a < SH_BANK_DEPTH; a++) begin
      rec_written[b][a] = -WRITE_RACE_CYCLES;
      rec[b][a].value = '0;
      rec[b][a].mask = '0;
      rec[b][a].meta = '0;
    end
    for (int r = 0; r < RULE_IDS; r++) map_m[r] = '0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    while (!sh_init_done) @(negedge clk);

    // Fill every record, then reads and writes under repair traffic
    for (int a = 0; a < SH_BANK_DEPTH; a++)
    eng_write(a, 2'b11, random_record(1'b0), random_record(1'b1));
    repair_pct = 90;
    for (int n = 0; n < 400; n++) begin
      int a;
      a = $urandom_range(ENGINE_PAIR_FIRST * SLOTS, SH_BANK_DEPTH - 1);
      if ($urandom_range(0, 2) == 0) eng_read(a, ded2);
      else begin
        eng_write(a, 2'($urandom_range(1, 3)), random_record(1'b0), random_record(1'b1));
        if ($urandom_range(0, 1) == 0)
          eng_write(SH_BANK_DEPTH - 1 - a % SLOTS, 2'b11, random_record(1'b0), random_record(1'b1));
        eng_read(a, ded2);
      end
    end
    $display("engine operations %0d under repair reads, longest read wait %0d cycles", engine_ops,
             engine_wait_max);
    // Every queued request ahead of the read waits at most for one yield cycle
    if (engine_wait_max > 4 * 5 + 4) fail("engine read waited too long behind repair");
    if (repair_reads < 200) fail("too few repair reads");

    // Single-bit error in a key word: reported, corrected, written back
    inject(ET_SHADOW, shadow_addr(1, SLOTS + 3, 0), 5, 0, 1'b0);
    eng_read(SLOTS + 3, ded2);
    wait_cycles(4);
    if (!saw_event(1'b0, ET_SHADOW, shadow_addr(1, SLOTS + 3, 0)))
      fail("no single-bit event for the shadow key word");
    events.delete();
    eng_read(SLOTS + 3, ded2);
    wait_cycles(4);
    if (events.size() != 0) fail("single-bit shadow error not written back");

    // Double-bit error in a meta word loses the record
    inject(ET_SHADOW, shadow_addr(0, SLOTS + 4, 7), 2, 40, 1'b1);
    eng_read(SLOTS + 4, ded2);
    wait_cycles(4);
    if (ded2 != 2'b01) fail("lost record not reported to the engine");
    if (!saw_event(1'b1, ET_SHADOW, shadow_addr(0, SLOTS + 4, 7)))
      fail("no double-bit event for the shadow meta word");
    if (lost_pulses == 0) fail("no shadow-lost pulse");
    eng_write(SLOTS + 4, 2'b01, random_record(1'b0), random_record(1'b1));
    eng_read(SLOTS + 4, ded2);
    if (ded2 != 2'b00) fail("rewritten record still lost");
    events.delete();

    // Rule ID map: single-bit written back; double-bit rebuilt from records
    map_write(5, {1'b1, POS_W'(SLOTS + 1)});
    inject(ET_RIDMAP, 24'(5), 3, 0, 1'b0);
    map_read(5, ded1);
    wait_cycles(6);
    if (!saw_event(1'b0, ET_RIDMAP, 24'(5))) fail("no single-bit event for the map");

    // Rule IDs that differ from one base ID in a single address bit each
    // hold their own entries
    begin
      localparam int BASE_RID = 90 % RULE_IDS;
      logic [RM_DATA_W-1:0] entry;
      for (int k = -1; k < RID_W; k++) begin
        entry = RM_DATA_W'(k + 2);
        map_write((k < 0) ? BASE_RID : BASE_RID ^ (1 << k), entry);
      end
      for (int k = -1; k < RID_W; k++) begin
        map_read((k < 0) ? BASE_RID : BASE_RID ^ (1 << k), ded1);
        if (ded1) fail("map entry of the address test reads a double-bit error");
      end
      for (int k = -1; k < RID_W; k++) map_write((k < 0) ? BASE_RID : BASE_RID ^ (1 << k), '0);
    end

    // Injections while the scrubber walks the map flip the entries they name,
    // whose reads then return the written values corrected
    begin
      int start;
      scrub_start();
      start = cycle;
      wait_cycles(20);
      for (int n = 0; n < 6; n++) begin
        map_write(40 + 3 * n, {1'b1, POS_W'(3 * n + 1)});
        inject(ET_RIDMAP, 24'(40 + 3 * n), n, 0, 1'b0);
      end
      if (scrub_done_cycle >= start) fail("scrub pass ended before the map injections");
      while (scrub_done_cycle < start && cycle - start < 200000) @(negedge clk);
      for (int n = 0; n < 6; n++) begin
        map_read(40 + 3 * n, ded1);
        if (ded1) fail($sformatf("map entry %0d reads a double-bit error", 40 + 3 * n));
      end
    end
    begin
      record_t r;
      int rid;
      int pos;
      rid = 9;
      pos = 2 * SLOTS + 7;
      if (ROWS > 2) begin
        r = random_record(1'b0);
        r.meta[SH_RID_LSB+:RID_W] = RID_W'(rid);
        r.meta[SH_STATE_LSB+:SH_STATE_W] = SH_VALID;
        for (int b = 0; b < BANKS; b++)
        for (int a = 0; a < SH_BANK_DEPTH; a++)
        if (rec[b][a].meta[SH_RID_LSB+:RID_W] == RID_W'(rid)) begin
          record_t q;
          q = rec[b][a];
          q.meta[SH_STATE_LSB+:SH_STATE_W] = SH_STALE;
          eng_write(a, 2'(1 << b), q, q);
        end
        eng_write(SLOTS + 7, 2'b01, r, r);
        map_write(rid, {1'b1, POS_W'(pos)});
        inject(ET_RIDMAP, 24'(rid), 1, 6, 1'b1);
        // The command's read finds the damage and is answered from the
        // rebuilt entry once the scan of every bank has ended
        begin
          int waited;
          repair_pct = 0;
          map_read_held(rid, 8 * SH_PDEPTH + 400, ded1, waited);
          if (ded1) fail("map read answered with a lost entry while its scan could run");
          $display("map read of a damaged entry answered after %0d cycles, scan alone", waited);
          repair_pct = 90;
        end
        map_read(rid, ded1);
        if (ded1) fail("map entry not rebuilt");
        if (!saw_event(1'b1, ET_RIDMAP, 24'(rid))) fail("no double-bit event for the map");
      end
    end
    events.delete();

    // Priority index, row bounds and free bitmap: double-bit errors are
    // rebuilt from the records, found by a scrub pass
    repair_pct = 30;
    begin
      int row;
      int slot;
      int high;
      int low;
      logic [LOG_ADDR_W-1:0] a;
      row  = ROWS - 1;
      slot = SLOTS / 2;
      inject(ET_PRIO, 24'(row * SLOTS + slot), 0, 3, 1'b1);
      inject(ET_PRIO, bounds_addr(row), 1, 9, 1'b1);
      inject(ET_PRIO, bitmap_addr(row), 2, 11, 1'b1);
      inject(ET_PRIO, 24'(slot), 0, 9, 1'b1);
      inject(ET_SHADOW, shadow_addr(0, SH_BANK_DEPTH - 2, 7), 1, 70, 1'b1);
      inject(ET_SHADOW, shadow_addr(0, SH_BANK_DEPTH - 3, 1), 4, 50, 1'b1);
      lost_pulses = 0;
      scrub_pass(scrub_cycles);
      $display("shadow-side scrub pass %0d cycles", scrub_cycles);
      wait_cycles(4 * SLOTS + 100);
      if (sh_pb_ded[row]) fail("row bounds not rebuilt");
      if (sh_occ_ded[row*VWORDS]) fail("free bitmap word not rebuilt");
      bounds_model(row, high, low);
      for (int s = 0; s < SLOTS; s++) begin
        if (s < VAL_DATA_W && sh_occ_bits[row*SLOTS+s] !== occ_model(row, s))
          fail($sformatf("free bitmap bit %0d of row %0d not rebuilt from the records", s, row));
      end
      if (int'(sh_pb_high[row*PRIO_W+:PRIO_W]) != high || int'(sh_pb_low[row*PRIO_W+:PRIO_W]) != low)
        fail("row bounds differ from the records");
      load_index_row(row);
      @(negedge clk);
      if (sh_pi_row_ded[slot]) fail("index entry not rebuilt");
      if (sh_pi_row_prio[slot*PRIO_W+:PRIO_W] !==
          rec[row%2][(row/2)*SLOTS+slot].meta[SH_PRIO_LSB+:PRIO_W])
        fail("index entry differs from its record");
      a = bounds_addr(row);
      if (!saw_event(1'b1, ET_PRIO, a)) fail("no double-bit event for the row bounds");
      if (!saw_event(1'b1, ET_PRIO, 24'(row * SLOTS + slot)))
        fail("no double-bit event for the index entry");
      if (!saw_event(1'b1, ET_PRIO, 24'(slot)))
        fail("no double-bit event for the index entry found by the scrub");
      if (!saw_event(1'b1, ET_SHADOW, shadow_addr(0, SH_BANK_DEPTH - 2, 7)))
        fail("no double-bit event for the meta word found by the scrub");
      if (!saw_event(1'b1, ET_SHADOW, shadow_addr(0, SH_BANK_DEPTH - 3, 1)))
        fail("no double-bit event for the key word found by the scrub");
      if (lost_pulses < 2) fail("no shadow-lost pulse for the records found by the scrub");
    end

    // A lost record is reported by the first read that finds it, then not
    // again, however often it is read, until a write ends it
    repair_pct = 0;
    wait_cycles(20);
    events.delete();
    lost_pulses = 0;
    begin
      int addr;
      logic [LOG_ADDR_W-1:0] a;
      addr = SH_BANK_DEPTH - 5;
      a = shadow_addr(1, addr, 2);
      inject(ET_SHADOW, a, 3, 17, 1'b1);
      for (int n = 0; n < 3; n++) begin
        eng_read(addr, ded2);
        if (ded2 != 2'b10) fail("lost record not seen by the engine read");
        wait_cycles(150);
      end
      scrub_pass(scrub_cycles);
      eng_read(addr, ded2);
      wait_cycles(10);
      if (count_events(1'b1, ET_SHADOW, a) != 1)
        fail($sformatf(
             "lost record reported %0d times, expected once", count_events(1'b1, ET_SHADOW, a)));
      if (lost_pulses != 1)
        fail($sformatf("%0d shadow-lost pulses for one lost record, expected 1", lost_pulses));
      eng_write(addr, 2'b10, random_record(1'b0), random_record(1'b1));
      eng_read(addr, ded2);
      if (ded2 != 2'b00) fail("rewritten record still lost");
      inject(ET_SHADOW, a, 0, 30, 1'b1);
      eng_read(addr, ded2);
      eng_read(addr, ded2);
      wait_cycles(10);
      if (count_events(1'b1, ET_SHADOW, a) != 2)
        fail("a new double-bit error after the rewrite not reported once");
      eng_write(addr, 2'b10, random_record(1'b0), random_record(1'b1));
    end

    // Placement hold: the engine's map read waits for the rebuild of a
    // damaged index entry, row bound or free bitmap word, then the engine
    // reads the repaired words
    events.delete();
    repair_pct = 50;
    begin
      int row;
      int slot;
      int pos;
      int base_wait;
      int waited;
      int answer_cycle;
      logic [LOG_ADDR_W-1:0] a;
      record_t r;
      row = 1;
      slot = 5;
      pos = row * SLOTS + slot;
      r = random_record(1'b1);
      r.meta[SH_STATE_LSB+:SH_STATE_W] = SH_VALID;
      eng_write((row / 2) * SLOTS + slot, 2'b10, rec[0][(row/2)*SLOTS+slot], r);
      map_write(21, {1'b1, POS_W'(pos)});
      map_read_held(21, 100, ded1, base_wait);
      $display("map read with no damage answered after %0d cycles", base_wait);
      if (base_wait > ROWS + 12) fail("map read with no damage held too long");

      pi_fix_cycle[pos] = 0;
      inject(ET_PRIO, 24'(pos), 1, 4, 1'b1);
      map_read_held(21, 2000, ded1, waited);
      answer_cycle = cycle;
      $display("map read with a damaged index entry answered after %0d cycles", waited);
      if (pi_fix_cycle[pos] == 0 || pi_fix_cycle[pos] >= answer_cycle)
        fail("map read answered before the index entry was rebuilt");
      load_index_row(row);
      if (sh_pi_row_ded[slot]) fail("engine row load still sees the damaged index entry");
      if (sh_pi_row_prio[slot*PRIO_W+:PRIO_W] !== r.meta[SH_PRIO_LSB+:PRIO_W])
        fail("engine row load does not see the repaired index entry");
      if (count_events(1'b1, ET_PRIO, 24'(pos)) != 1) fail("damaged index entry not reported once");

      pb_fix_cycle[row] = 0;
      inject(ET_PRIO, bounds_addr(row), 2, 7, 1'b1);
      inject(ET_PRIO, bitmap_addr(row), 3, 9, 1'b1);
      map_read_held(21, 4000, ded1, waited);
      answer_cycle = cycle;
      $display("map read with a damaged row bound and free bitmap word answered after %0d cycles",
               waited);
      if (sh_pb_ded[row] || sh_occ_ded[row*VWORDS])
        fail("map read answered while a placement word is damaged");
      if (pb_fix_cycle[row] == 0 || pb_fix_cycle[row] >= answer_cycle)
        fail("map read answered before the row bound was rebuilt");

      // A lost meta word at a position whose occupancy bit shows a valid
      // rule keeps the bound damaged, and the hold lets the engine go so it
      // can rewrite the record
      occ_write(row * SLOTS + 9, 1'b1);
      inject(ET_SHADOW, shadow_addr(1, (row / 2) * SLOTS + 9, 7), 1, 2, 1'b1);
      inject(ET_PRIO, bounds_addr(row), 0, 5, 1'b1);
      map_read_held(21, 20 * SLOTS + 400, ded1, waited);
      $display("map read with a bound blocked by a lost record answered after %0d cycles", waited);
      if (!sh_pb_ded[row]) fail("bound rebuilt over the lost meta word of a valid rule");
      if (sh_pb_err[row]) fail("bound over the lost meta word of a valid rule still waited for");
      wait_cycles(4 * SLOTS);
      if (u_sh.u_mnt.u_fix.pb_pend_q[row] || u_sh.u_mnt.u_fix.fs_q != 0)
        fail("bound over the lost meta word of a valid rule still given rebuild jobs");
      r = random_record(1'b1);
      r.meta[SH_STATE_LSB+:SH_STATE_W] = SH_STALE;
      eng_write((row / 2) * SLOTS + 9, 2'b10, rec[0][(row/2)*SLOTS+9], r);
      occ_write(row * SLOTS + 9, 1'b0);
      wait_cycles(20 * SLOTS + 200);
      if (sh_pb_ded[row]) fail("bound not rebuilt after the lost record was rewritten");
      a = bounds_addr(row);
      if (count_events(1'b1, ET_PRIO, a) != 2)
        fail($sformatf(
             "row bound errors reported %0d times, expected 2", count_events(1'b1, ET_PRIO, a)));

      // A bound the engine writes from a row load with a damaged index entry
      // is rebuilt from the records before the next map answer
      begin
        int high;
        int low;
        inject(ET_PRIO, 24'(row * SLOTS + 2), 0, 6, 1'b1);
        load_index_row(row);
        wait_cycles(2);
        ue_sh_pb_wr_en   = 1'b1;
        ue_sh_pb_wr_row  = ROW_W'(row);
        ue_sh_pb_wr_high = sh_pi_row_prio[2*PRIO_W+:PRIO_W];
        ue_sh_pb_wr_low  = sh_pi_row_prio[2*PRIO_W+:PRIO_W];
        @(negedge clk);
        ue_sh_pb_wr_en = 1'b0;
        map_read_held(21, 4000, ded1, waited);
        bounds_model(row, high, low);
        if (int'(sh_pb_high[row*PRIO_W+:PRIO_W]) != high ||
            int'(sh_pb_low[row*PRIO_W+:PRIO_W]) != low)
          fail("bound written from a damaged index row not rebuilt from the records");
      end
    end

    // A row load that finds a double-bit and a single-bit error in one index
    // row reports the double-bit one, and leaves the single-bit one for a
    // later load to report and write back, so both are counted
    events.delete();
    begin
      int ded_pos;
      int sec_pos;
      ded_pos = 3;
      sec_pos = 20;
      inject(ET_PRIO, 24'(ded_pos), 0, 5, 1'b1);
      inject(ET_PRIO, 24'(sec_pos), 2, 0, 1'b0);
      load_index_row(0);
      wait_cycles(20 * SLOTS);
      load_index_row(0);
      wait_cycles(10);
      load_index_row(0);
      @(negedge clk);
      if (sh_pi_row_ded[ded_pos] || sh_pi_row_sec[ded_pos]) fail("damaged index entry not rebuilt");
      if (sh_pi_row_sec[sec_pos]) fail("corrected index entry not written back");
      if (count_events(1'b1, ET_PRIO, 24'(ded_pos)) != 1)
        fail("index double-bit error not reported once");
      if (count_events(1'b0, ET_PRIO, 24'(sec_pos)) != 1)
        fail($sformatf(
             "index single-bit error beside a double-bit one reported %0d times, expected once",
             count_events(
                 1'b0, ET_PRIO, 24'(sec_pos)
             )
             ));
    end

    // Section 11.3: while the report queue is full the shadow side holds its
    // report, its source passes on no other, and a lost record is reported
    // exactly once. A single-bit error that its source could not pass on is
    // not written back, and the next read reports it and writes it back.
    repair_pct = 0;
    wait_cycles(20);
    events.delete();
    lost_pulses = 0;
    begin
      int addr_l;
      int addr_a;
      int addr_b;
      logic [LOG_ADDR_W-1:0] la;
      logic [LOG_ADDR_W-1:0] sa;
      logic [LOG_ADDR_W-1:0] sb;
      addr_l = SH_BANK_DEPTH - 7;
      addr_a = SH_BANK_DEPTH - 9;
      addr_b = SH_BANK_DEPTH - 11;
      la = shadow_addr(0, addr_l, 7);
      sa = shadow_addr(0, addr_a, 0);
      sb = shadow_addr(0, addr_b, 1);
      inject(ET_SHADOW, la, 2, 40, 1'b1);
      inject(ET_SHADOW, sa, 5, 0, 1'b0);
      inject(ET_SHADOW, sb, 6, 0, 1'b0);
      @(negedge clk);
      sh_err_ready = 1'b0;
      for (int n = 0; n < 3; n++) begin
        eng_read(addr_l, ded2);
        if (ded2 != 2'b01) fail("lost record not seen by the engine while the queue is full");
        wait_cycles(20);
      end
      eng_read(addr_a, ded2);
      eng_read(addr_b, ded2);
      wait_cycles(50);
      if (events.size() != 0) fail("report taken while the queue was full");
      if (!sh_err_valid) fail("no report held for the full queue");
      if (lost_pulses != 1)
        fail($sformatf("%0d shadow-lost pulses while held, expected 1", lost_pulses));
      @(negedge clk);
      sh_err_ready = 1'b1;
      wait_cycles(10);
      if (count_events(1'b1, ET_SHADOW, la) != 1)
        fail($sformatf(
             "held lost record reported %0d times, expected once", count_events(1'b1, ET_SHADOW, la)
             ));
      if (count_events(1'b0, ET_SHADOW, sa) != 0 || count_events(1'b0, ET_SHADOW, sb) != 0)
        fail("single-bit error passed on while its source's last report waited");
      events.delete();
      eng_read(addr_l, ded2);
      eng_read(addr_a, ded2);
      eng_read(addr_b, ded2);
      wait_cycles(10);
      if (count_events(1'b1, ET_SHADOW, la) != 0) fail("lost record reported again after the hold");
      if (count_events(1'b0, ET_SHADOW, sa) != 1 || count_events(1'b0, ET_SHADOW, sb) != 1)
        fail("single-bit errors left in place not reported by the next read");
      events.delete();
      eng_read(addr_a, ded2);
      eng_read(addr_b, ded2);
      wait_cycles(10);
      if (events.size() != 0) fail("single-bit errors not written back once reported");
      if (lost_pulses != 1) fail($sformatf("%0d shadow-lost pulses, expected 1", lost_pulses));
      eng_write(addr_l, 2'b01, random_record(1'b0), random_record(1'b1));
    end

    // A rule ID map single-bit error read while another write-back waits is
    // held for its own write-back. The engine reads a damaged entry in the
    // cycle after a scrub read of another damaged entry, before the scrub
    // read's write-back can go out.
    events.delete();
    begin
      int rid_s;
      int rid_e;
      int waited;
      rid_s = 60;
      rid_e = 70;
      map_write(rid_s, {1'b1, POS_W'(3)});
      map_write(rid_e, {1'b1, POS_W'(4)});
      inject(ET_RIDMAP, 24'(rid_s), 2, 0, 1'b0);
      inject(ET_RIDMAP, 24'(rid_e), 5, 0, 1'b0);
      scrub_start();
      // Checked in the middle of each cycle, where the port's choice of the
      // cycle is settled
      waited = 0;
      @(negedge clk);
      while (!(u_sh.u_map.mt_go && !u_sh.u_map.mt_map_we && !u_sh.u_map.mt_map_raw_we &&
               u_sh.u_map.mt_map_rid == RID_W'(rid_s)) && waited < 200000) begin
        @(negedge clk);
        waited++;
      end
      if (waited >= 200000) fail("scrub never read the damaged map entry");
      // The engine read, then an engine write that keeps the port
      @(negedge clk);
      ue_sh_map_en  = 1'b1;
      ue_sh_map_rid = RID_W'(rid_e);
      @(negedge clk);
      ue_sh_map_we = 1'b1;
      ue_sh_map_rid = RID_W'(rid_e + 10);
      ue_sh_map_data = {1'b1, POS_W'(5)};
      map_m[rid_e+10] = {1'b1, POS_W'(5)};
      @(negedge clk);
      ue_sh_map_en = 1'b0;
      ue_sh_map_we = 1'b0;
      // Both write-backs wait together (the case this test is for)
      if (u_sh.u_map.wb_pend_q != 2'b11) fail("the engine's map read found no write-back waiting");
      wait_cycles(60);
      if (count_events(
              1'b0, ET_RIDMAP, 24'(rid_s)
          ) != 1 || count_events(
              1'b0, ET_RIDMAP, 24'(rid_e)
          ) != 1)
        fail("map single-bit errors read back to back not reported once each");
      while (!sh_scrub_done) @(negedge clk);
      wait_cycles(10);
      events.delete();
      map_read(rid_s, ded1);
      map_read(rid_e, ded1);
      wait_cycles(10);
      if (count_events(1'b0, ET_RIDMAP, 24'(rid_e)) != 0)
        fail("map single-bit error read while another write-back waited not written back");
      if (events.size() != 0) fail("map single-bit errors not all written back");
    end

    repair_pct = 0;
    wait_cycles(20);

    // A rebuild read of a lost record at a position with no valid rule marks
    // the record unknown: all fields zero, state unknown and clean check
    // bits. A lost record of a valid rule stays lost. A lost meta word is
    // judged by the occupancy bits, which the engine leaves clear here.
    begin
      record_t r;
      int a_stale;
      int a_valid;
      int a_meta;
      bit meta_free;
      logic [1:0] ded;
      a_stale = (PAIRS - 1) * SLOTS + 5;
      a_valid = (PAIRS - 1) * SLOTS + 6;
      a_meta = (PAIRS - 1) * SLOTS + 7;
      r = random_record(1'b0);
      r.meta[SH_STATE_LSB+:SH_STATE_W] = SH_STALE;
      eng_write(a_stale, 2'b01, r, r);
      r = random_record(1'b0);
      r.meta[SH_STATE_LSB+:SH_STATE_W] = SH_VALID;
      eng_write(a_valid, 2'b01, r, r);
      r = random_record(1'b0);
      r.meta[SH_STATE_LSB+:SH_STATE_W] = SH_VALID;
      eng_write(a_meta, 2'b01, r, r);
      inject(ET_SHADOW, shadow_addr(0, a_stale, 2), 3, 60, 1'b1);
      inject(ET_SHADOW, shadow_addr(0, a_valid, 4), 1, 33, 1'b1);
      inject(ET_SHADOW, shadow_addr(0, a_meta, 7), 0, 20, 1'b1);
      meta_free = free_model(0, a_meta);
      unknown_marks = 0;
      // Bank 2 k holds pair k of the even rows
      stream_q[((PAIRS-1)%(RD_BANKS/2))*2].push_back(a_stale);
      stream_q[((PAIRS-1)%(RD_BANKS/2))*2].push_back(a_valid);
      stream_q[((PAIRS-1)%(RD_BANKS/2))*2].push_back(a_meta);
      wait_cycles(40);
      if (unknown_marks != 1 + meta_free)
        fail($sformatf("%0d lost records marked unknown, want %0d", unknown_marks, 1 + meta_free));
      eng_read(a_stale, ded);
      if (ded[0]) fail("lost record of a stale slot still lost after its rebuild read");
      if (u_sh.sh_rec_rd_meta[SH_STATE_LSB+:SH_STATE_W] !== SH_UNKNOWN ||
          u_sh.sh_rec_rd_value[KEY_BITS-1:0] !== '0 || u_sh.sh_rec_rd_mask[KEY_BITS-1:0] !== '0)
        fail("lost record of a stale slot not written as unknown");
      eng_read(a_meta, ded);
      if (ded[0] == meta_free) fail("record with a lost meta word marked against its occupancy");
      if (ded[0]) eng_write(a_meta, 2'b01, random_record(1'b0), random_record(1'b1));
      eng_read(a_valid, ded);
      if (!ded[0]) fail("lost record of a valid rule no longer lost");
      eng_write(a_valid, 2'b01, random_record(1'b0), random_record(1'b1));
      $display("lost records marked unknown by rebuild reads: %0d", unknown_marks);
    end

    // A corrected record read by a rebuild that still asks for its bank is
    // neither reported nor written back, so the rebuild keeps every cycle
    begin
      int a;
      int b;
      int first;
      int last;
      logic [1:0] ded;
      a = SLOTS + 9;
      b = 2;
      inject(ET_SHADOW, shadow_addr(0, a, 3), 7, 0, 1'b0);
      events.delete();
      for (int s = 0; s < SLOTS; s++) stream_q[b].push_back(SLOTS + s);
      first = -1;
      last  = 0;
      while (stream_q[b].size() > 0) begin
        @(posedge clk);
        if (sh_sr_rd_gnt[b]) begin
          if (first < 0) first = cycle;
          last = cycle;
        end
      end
      if (last - first != SLOTS - 1)
        fail($sformatf("rebuild reads of %0d slots took %0d cycles", SLOTS, last - first + 1));
      wait_cycles(10);
      if (events.size() != 0) fail("single-bit error reported from a rebuild read in a pass");
      eng_read(a, ded);
      wait_cycles(4);
      if (!saw_event(1'b0, ET_SHADOW, shadow_addr(0, a, 3)))
        fail("single-bit error left by the rebuild not found by the engine read");
    end

    // Rule ID map scan behind the reads of two row rebuilds, in two banks and
    // in one bank. Commands on the rule ID wait for the scan.
    begin
      record_t r;
      int rid;
      int pos;
      int waited;
      int scenes;
      bit answered;
      rid = 23;
      pos = (ROWS - 1) * SLOTS + SLOTS - 3;
      scenes = (ROWS > RD_BANKS) ? 4 : 2;
      // A lost record stops a map rebuild, so the records damaged before are
      // rewritten first
      for (int b = 0; b < BANKS; b++)
      for (int a = 0; a < SH_BANK_DEPTH; a++)
      if (lost_m[b][a]) eng_write(a, 2'(1 << b), random_record(1'b0), random_record(1'b1));
      for (int b = 0; b < BANKS; b++)
      for (int a = 0; a < SH_BANK_DEPTH; a++)
      if (rec[b][a].meta[SH_RID_LSB+:RID_W] == RID_W'(rid) &&
          rec[b][a].meta[SH_STATE_LSB+:SH_STATE_W] == SH_VALID) begin
        record_t q;
        q = rec[b][a];
        q.meta[SH_STATE_LSB+:SH_STATE_W] = SH_STALE;
        eng_write(a, 2'(1 << b), q, q);
      end
      r = random_record(1'b1);
      r.meta[SH_RID_LSB+:RID_W] = RID_W'(rid);
      r.meta[SH_STATE_LSB+:SH_STATE_W] = SH_VALID;
      eng_write(((ROWS - 1) / 2) * SLOTS + SLOTS - 3, 2'b10, r, r);
      for (int scene = 0; scene < scenes; scene++) begin
        map_write(rid, {1'b1, POS_W'(pos)});
        inject(ET_RIDMAP, 24'(rid), 2, 9, 1'b1);
        // A row rebuild reads the slots of its row once
        if (scene >= 1) for (int s = 0; s < SLOTS; s++) stream_q[0].push_back(s);
        if (scene == 1) for (int s = 0; s < SLOTS; s++) stream_q[1].push_back(s);
        if (scene >= 2)
          for (int s = 0; s < SLOTS; s++) stream_q[0].push_back((RD_BANKS / 2) * SLOTS + s);
        // In the last scene the engine reads records of the same bank all
        // along, as often as its share of the port allows
        answered = 1'b0;
        fork
          begin
            map_read_held(rid, 8 * SH_PDEPTH + 4 * SLOTS + 400, ded1, waited);
            answered = 1'b1;
          end
          if (scene == 3) begin
            while (!answered) begin
              logic [1:0] ded_e;
              eng_read($urandom_range(0, SLOTS - 1), ded_e);
            end
          end
        join
        if (ded1) fail("map read answered with a lost entry");
        if (waited > MAP_SCAN_LIMIT)
          fail($sformatf("map scan answered after %0d cycles, over %0d", waited, MAP_SCAN_LIMIT));
        case (scene)
          0: $display("map scan: command answered after %0d cycles, no rebuild", waited);
          1:
          $display(
              "map scan: command answered after %0d cycles, behind two rows of two banks", waited
          );
          2:
          $display(
              "map scan: command answered after %0d cycles, behind two rows of one bank", waited
          );
          default:
          $display(
              "map scan: command answered after %0d cycles, behind two rows of one bank, engine reading",
              waited
          );
        endcase
        while (stream_q[0].size() > 0 || stream_q[1].size() > 0) @(negedge clk);
        wait_cycles(8);
      end
    end

    // Rule ID map entries damaged while the queue of placement-word rebuilds
    // is full, and more of them than the scan list holds. Repair reads in
    // every cycle of every bank hold the rebuilds back meanwhile.
    begin
      int rids[5];
      int waited;
      for (int n = 0; n < 5; n++) begin
        rids[n] = 200 + 7 * n;
        place_rule(rids[n], (2 * n + 1) % ROWS, 10 + n);
      end
      wait_cycles(20);
      events.delete();
      repair_pct = 100;
      wait_cycles(4);
      for (int n = 0; n < 5; n++) begin
        if (n < ROWS) inject(ET_PRIO, bounds_addr(n), 1, 8, 1'b1);
        else inject(ET_PRIO, bitmap_addr(n % ROWS), 2, 9, 1'b1);
      end
      wait_cycles(10);
      if (u_sh.u_mnt.u_fix.fq_v_q != '1) fail("placement rebuild queue not full for the map case");
      inject(ET_RIDMAP, 24'(rids[0]), 3, 11, 1'b1);
      fork
        begin
          wait_cycles(60);
          if (u_sh.u_mnt.u_fix.fq_v_q != '1) fail("placement rebuild queue drained too early");
          repair_pct = 0;
        end
        map_read_held(rids[0], 8 * SH_PDEPTH + 20 * SLOTS + 2000, ded1, waited);
      join
      if (ded1) fail("map entry damaged while the rebuild queue was full answered as lost");
      $display("map scan with the rebuild queue full: command answered after %0d cycles", waited);
      wait_cycles(20 * SLOTS + 200);

      // Five damaged entries found by a scrub pass fill the list of four. A
      // command on the fifth waits for a place and then for its own scan.
      repair_pct = 100;
      wait_cycles(4);
      for (int n = 0; n < 5; n++) inject(ET_RIDMAP, 24'(rids[n]), n, n + 6, 1'b1);
      scrub_start();
      waited = 0;
      while (u_sh.u_mnt.sc_map_q <= RID_W'(rids[4]) && waited < 20000) begin
        @(negedge clk);
        waited++;
      end
      wait_cycles(4);
      if (u_sh.u_mnt.u_fix.mw_v_q != '1) fail("map scan list not full after the scrub reads");
      if (map_listed(rids[4])) fail("map scan list holds more entries than its places");
      fork
        begin
          wait_cycles(60);
          repair_pct = 0;
        end
        map_read_held(rids[4], 16 * SH_PDEPTH + 2000, ded1, waited);
      join
      if (ded1) fail("map entry that found the scan list full answered as lost");
      $display("map scan with the list full: command on the fifth entry answered after %0d cycles",
               waited);
      for (int n = 0; n < 4; n++) begin
        map_read_held(rids[n], 8 * SH_PDEPTH + 2000, ded1, waited);
        if (ded1) fail($sformatf("listed map entry %0d not rebuilt", rids[n]));
      end
      while (!sh_scrub_done) @(negedge clk);
      wait_cycles(10);
    end

    // A move of a rule under scan writes the map entry itself, and the scan
    // then leaves the entry alone. The final entry is the move's position in
    // every order of the move against the scan: listed but not started,
    // during the reads, after the reads before the scan's own write, after
    // the scan, and while a command on the rule waits for the scan.
    begin
      int rid;
      int waited;
      int row_a;
      int row_b;
      rid   = 310;
      row_a = ROWS - 1;
      row_b = ROWS - 2;
      for (int order = 0; order < 5; order++) begin
        int from_row;
        int to_row;
        from_row = (order % 2 == 0) ? row_a : row_b;
        to_row   = (order % 2 == 0) ? row_b : row_a;
        place_rule(rid, from_row, 40 + order);
        wait_cycles(4);
        case (order)
          0: begin
            // Listed behind a row bound rebuild that repair reads hold back,
            // and moved before its scan starts
            repair_pct = 100;
            wait_cycles(4);
            inject(ET_PRIO, bounds_addr(0), 1, 8, 1'b1);
            inject(ET_RIDMAP, 24'(rid), 0, 7, 1'b1);
            scrub_start();
            wait_until_listed(rid);
            if (u_sh.u_mnt.u_fix.mw_run_q != '0)
              fail("map scan started before the move of order 0");
            move_rule(rid, from_row, 40 + order, to_row, 50 + order);
            if (map_listed(rid)) fail("map entry written by a move still listed for its scan");
            repair_pct = 0;
          end
          1: begin
            inject(ET_RIDMAP, 24'(rid), 1, 7, 1'b1);
            scrub_start();
            wait_until_listed(rid);
            waited = 0;
            while (!(u_sh.u_mnt.u_fix.fs_q == 1 && u_sh.u_mnt.u_fix.ms_issue_q[0] > 2) &&
                   waited < 20000) begin
              @(negedge clk);
              waited++;
            end
            // Repair reads hold the scan in the middle of its reads
            repair_pct = 100;
            move_rule(rid, from_row, 40 + order, to_row, 50 + order);
            if (u_sh.u_mnt.u_fix.fs_q != 1) fail("map scan reads ended before the move of order 1");
            repair_pct = 0;
          end
          2: begin
            inject(ET_RIDMAP, 24'(rid), 2, 7, 1'b1);
            scrub_start();
            wait_until_listed(rid);
            // The records move first, and the map write meets the scan's own
            eng_write((to_row / 2) * SLOTS + 50 + order, 2'(1 << (to_row % 2)), valid_record(
                      rid, to_row), valid_record(rid, to_row));
            stale_rule(rid, from_row, 40 + order);
            waited = 0;
            while (u_sh.u_mnt.u_fix.fs_q != 3 && waited < 20000) begin
              @(negedge clk);
              waited++;
            end
            ue_sh_map_en = 1'b1;
            ue_sh_map_we = 1'b1;
            ue_sh_map_rid = RID_W'(rid);
            ue_sh_map_data = {1'b1, POS_W'(to_row * SLOTS + 50 + order)};
            map_m[rid] = ue_sh_map_data;
            @(negedge clk);
            ue_sh_map_en = 1'b0;
            ue_sh_map_we = 1'b0;
          end
          3: begin
            inject(ET_RIDMAP, 24'(rid), 3, 7, 1'b1);
            scrub_start();
            wait_until_listed(rid);
            waited = 0;
            while (u_sh.u_mnt.u_fix.mw_v_q != '0 && waited < 20000) begin
              @(negedge clk);
              waited++;
            end
            move_rule(rid, from_row, 40 + order, to_row, 50 + order);
          end
          default: begin
            // A command on the rule waits for the scan, and the move's write
            // answers it
            inject(ET_RIDMAP, 24'(rid), 4, 7, 1'b1);
            repair_pct = 100;
            fork
              begin
                wait_cycles(40);
                if (!u_sh.u_hold.hd_busy) fail("command of order 4 not held");
                move_rule(rid, from_row, 40 + order, to_row, 50 + order);
                repair_pct = 0;
              end
              map_read_held(rid, 8 * SH_PDEPTH + 2000, ded1, waited);
            join
            if (ded1) fail("command held for the scan answered as lost after the move");
          end
        endcase
        while (sh_scrub_done === 1'b0 && u_sh.u_mnt.sc_on_q) @(negedge clk);
        wait_cycles(8 * SH_PDEPTH + 200);
        map_read_held(rid, 100, ded1, waited);
        if (ded1) fail($sformatf("map entry still damaged after the move of order %0d", order));
        if (sh_map_rd_data !== {1'b1, POS_W'(to_row * SLOTS + 50 + order)})
          fail($sformatf(
               "map entry after the move of order %0d reads %h, the move wrote %h",
               order,
               sh_map_rd_data,
               {
                 1'b1, POS_W'(to_row * SLOTS + 50 + order)
               }
               ));
        stale_rule(rid, to_row, 50 + order);
      end
      $display("map scan against a move: five orders checked");
    end

    // A lost key word leaves the meta word of its record readable, so the
    // free bitmap word over it is rebuilt from the records at once, with the
    // bit of the valid rule set. The record of a valid rule stays lost.
    begin
      int row;
      int slot;
      int addr;
      int waited;
      record_t r;
      row = 1;
      slot = 9;
      addr = (row / 2) * SLOTS + slot;
      r = valid_record(77, row);
      eng_write(addr, 2'(1 << (row % 2)), r, r);
      wait_cycles(4);
      events.delete();
      inject(ET_SHADOW, shadow_addr(row % 2, addr, 1), 2, 30, 1'b1);
      inject(ET_PRIO, bitmap_addr(row), 4, 9, 1'b1);
      map_read_held(21, 20 * SLOTS + 400, ded1, waited);
      $display("map read with a free bitmap word over a lost key word answered after %0d cycles",
               waited);
      if (sh_occ_ded[row*VWORDS]) fail("free bitmap word over a lost key word not rebuilt");
      if (sh_occ_bits[row*SLOTS+slot] !== 1'b1)
        fail("free bitmap bit of a valid rule with a lost key word not set");
      eng_read(addr, ded2);
      if (!ded2[row%2]) fail("lost record of a valid rule rewritten by the free bitmap rebuild");
      eng_write(addr, 2'(1 << (row % 2)), r, r);
      wait_cycles(20 * SLOTS + 200);
      if (sh_occ_ded[row*VWORDS])
        fail("free bitmap word not rebuilt after the lost record was rewritten");
      if (sh_occ_bits[row*SLOTS+slot] !== occ_model(row, slot))
        fail("free bitmap bit of the rewritten record differs from the record");
    end

    // Lost records of free positions and the placement words over them.
    // Pair 0 starts empty, with clear occupancy and no map entry naming it.
    repair_pct = 0;
    wait_cycles(50);
    begin
      record_t e;
      int cycles;
      int high;
      int low;
      int slot;
      int base;
      logic [1:0] ded;
      e.value = '0;
      e.mask  = '0;
      e.meta  = '0;
      for (int rid = 0; rid < RULE_IDS; rid++) begin
        if (map_m[rid][RM_INUSE] && int'(map_m[rid][RM_POS_LSB+:POS_W]) < 2 * SLOTS)
          map_m[rid] = '0;
        map_write(rid, map_m[rid]);
      end
      for (int s = 0; s < SLOTS; s++) eng_write(s, 2'b11, e, e);
      for (int s = 0; s < VAL_DATA_W; s++) begin
        occ_write(s, 1'b0);
        occ_write(SLOTS + s, 1'b0);
      end
      pb_write(0, 0, 0, 1'b0);
      pb_write(1, 0, 0, 1'b0);
      wait_cycles(10);
      if (sh_occ_ded[0] || sh_occ_ded[VWORDS] || sh_pb_ded[0] || sh_pb_ded[1])
        fail("placement words of pair 0 damaged before the lost-record cases");
      base = VAL_DATA_W / 2;
      eng_commit(3001, 0, base + 2, 1'b1, 1'b0);
      eng_commit(3002, 0, base + 9, 1'b1, 1'b0);
      wait_cycles(10);
      events.delete();

      // A bound written as unknown reads as damaged and is rebuilt from the
      // records like one, but is never reported
      pb_write(0, 7, 7, 1'b1);
      if (!sh_pb_ded[0]) fail("bound written as unknown not read as damaged");
      if (!sh_pb_err[0]) fail("bound written as unknown not waited for");
      wait_pb_whole(0, 4 * SLOTS + 100, cycles);
      $display("bound written as unknown rebuilt after %0d cycles", cycles);
      bounds_model(0, high, low);
      if (sh_pb_ded[0]) fail("bound written as unknown not rebuilt");
      if (int'(sh_pb_high[0+:PRIO_W]) != high || int'(sh_pb_low[0+:PRIO_W]) != low)
        fail("bound rebuilt after an unknown write differs from the records");

      // An engine write without the flag ends it at once, and the rebuild
      // already running is dropped
      pb_write(0, 7, 7, 1'b1);
      pb_write(0, high, low, 1'b0);
      if (sh_pb_ded[0]) fail("bound written whole after an unknown write still read as damaged");
      wait_cycles(2 * SLOTS + 50);
      if (int'(sh_pb_high[0+:PRIO_W]) != high || int'(sh_pb_low[0+:PRIO_W]) != low)
        fail("bound written by the engine overwritten by a dropped rebuild");

      // A double-bit error of a bound marked unknown is reported once
      pb_write(0, 7, 7, 1'b1);
      inject(ET_PRIO, bounds_addr(0), 2, 8, 1'b1);
      wait_pb_whole(0, 8 * SLOTS + 100, cycles);
      if (sh_pb_ded[0]) fail("damaged bound marked unknown not rebuilt");
      wait_cycles(4);
      if (count_events(
              1'b1, ET_PRIO, bounds_addr(0)
          ) != 1 || count_events(
              1'b0, ET_PRIO, bounds_addr(0)
          ) != 0)
        fail($sformatf(
             "bound error under an unknown mark reported %0d times, expected once",
             count_events(
                 1'b1, ET_PRIO, bounds_addr(0)
             )
             ));

      // A deleted rule's record with a lost key word keeps a clean meta
      // word, so the free bitmap word over it is rebuilt from the records
      // and the record is rewritten as unknown. Order 0 loses the record
      // before the word's error, order 1 after it.
      for (int order = 0; order < 2; order++) begin
        slot = base + 4 + order;
        eng_commit(3003 + order, 0, slot, 1'b1, 1'b0);
        eng_commit(3003 + order, 0, slot, 1'b0, 1'b0);
        if (order == 0) begin
          inject(ET_SHADOW, shadow_addr(0, slot, 2), 3, 40, 1'b1);
          eng_read(slot, ded);
        end
        inject(ET_PRIO, bitmap_addr(0), 1, 8, 1'b1);
        if (order == 1) inject(ET_SHADOW, shadow_addr(0, slot, 2), 3, 40, 1'b1);
        wait_occ_whole(0, 4 * VAL_DATA_W + 100, cycles);
        $display("free bitmap word over a lost key word of a deleted rule, order %0d: %0d cycles",
                 order, cycles);
        if (sh_occ_ded[0])
          fail($sformatf("free bitmap word over a lost key word not rebuilt, order %0d", order));
        for (int s = 0; s < VAL_DATA_W; s++)
        if (sh_occ_bits[s] !== occ_model(0, s))
          fail($sformatf("free bitmap bit %0d differs from the records, order %0d", s, order));
        if (order == 1) scrub_pass(scrub_cycles);
        eng_read(slot, ded);
        if (ded[0] || rec[0][slot].meta[SH_STATE_LSB+:SH_STATE_W] !== SH_UNKNOWN)
          fail($sformatf("lost record of a deleted rule not rewritten as unknown, order %0d", order
               ));
      end

      // A row bound and an index entry over a lost meta word of a free
      // position count the record as empty, so the first job that reads it
      // writes the word, and its rebuild read rewrites the record
      slot = base + 6;
      eng_commit(3005, 0, slot, 1'b1, 1'b0);
      eng_commit(3005, 0, slot, 1'b0, 1'b0);
      inject(ET_SHADOW, shadow_addr(0, slot, 7), 1, 60, 1'b1);
      pb_jobs[0] = 0;
      inject(ET_PRIO, bounds_addr(0), 0, 9, 1'b1);
      wait_pb_whole(0, 4 * SLOTS + 100, cycles);
      $display("row bound over a lost meta word of a free position: %0d cycles, %0d jobs", cycles,
               pb_jobs[0]);
      bounds_model(0, high, low);
      if (sh_pb_ded[0]) fail("row bound over a lost meta word of a free position not rebuilt");
      if (pb_jobs[0] != 1)
        fail($sformatf(
             "row bound over a lost meta word of a free position took %0d jobs, expected 1",
             pb_jobs[0]
             ));
      if (int'(sh_pb_high[0+:PRIO_W]) != high || int'(sh_pb_low[0+:PRIO_W]) != low)
        fail("row bound over a lost meta word of a free position differs from the records");
      eng_read(slot, ded);
      if (ded[0]) fail("lost meta word of a free position not rewritten by the bound rebuild");
      eng_commit(3005, 0, slot, 1'b1, 1'b0);
      eng_commit(3005, 0, slot, 1'b0, 1'b0);
      inject(ET_SHADOW, shadow_addr(0, slot, 7), 1, 60, 1'b1);
      pi_jobs[slot] = 0;
      inject(ET_PRIO, 24'(slot), 0, 9, 1'b1);
      load_index_row(0);
      cycles = 0;
      do begin
        wait_cycles(8);
        cycles += 8;
        load_index_row(0);
        @(negedge clk);
      end while (sh_pi_row_ded[slot] && cycles < 400);
      $display("index entry over a lost meta word of a free position: %0d cycles, %0d jobs",
               cycles, pi_jobs[slot]);
      if (sh_pi_row_ded[slot])
        fail("index entry over a lost meta word of a free position not rebuilt");
      if (pi_jobs[slot] != 1)
        fail($sformatf(
             "index entry over a lost meta word of a free position took %0d jobs, expected 1",
             pi_jobs[slot]
             ));
      eng_read(slot, ded);
      if (ded[0]) fail("lost meta word of a free position not rewritten by the index rebuild");

      // A deleted rule's record with a lost meta word: the damaged word
      // decides whether its position is free, so the word is swept from the
      // rule ID map. The record is rewritten by a later scrub read.
      for (int order = 0; order < 2; order++) begin
        int start;
        slot = base + 7 + order;
        eng_commit(3006, 0, slot, 1'b1, 1'b0);
        eng_commit(3006, 0, slot, 1'b0, 1'b0);
        if (order == 0) inject(ET_SHADOW, shadow_addr(0, slot, 7), 2, 50, 1'b1);
        inject(ET_PRIO, bitmap_addr(0), 3, 10, 1'b1);
        if (order == 1) inject(ET_SHADOW, shadow_addr(0, slot, 7), 2, 50, 1'b1);
        start = cycle;
        wait_occ_whole(0, RULE_IDS + 8 * VAL_DATA_W + 400, cycles);
        $display("free bitmap word over a lost meta word of a deleted rule, order %0d: %0d cycles",
                 order, cycles);
        if (sh_occ_ded[0])
          fail($sformatf("free bitmap word over a lost meta word not rebuilt, order %0d", order));
        for (int s = 0; s < VAL_DATA_W; s++)
        if (sh_occ_bits[s] !== occ_map_model(s))
          fail($sformatf("swept free bitmap bit %0d differs from the map, order %0d", s, order));
        scrub_pass(scrub_cycles);
        eng_read(slot, ded);
        if (ded[0] || rec[0][slot].meta[SH_STATE_LSB+:SH_STATE_W] !== SH_UNKNOWN)
          fail($sformatf(
               "lost meta word of a deleted rule not rewritten after the sweep, order %0d", order));
      end

      // A wide rule with a lost meta word in its odd row and then in its even
      // row. The map names the even row, whose bit alone is set, and the
      // record stays lost because the position holds a valid rule.
      slot = base + 12;
      eng_commit(3007, 0, slot, 1'b1, 1'b1);
      for (int row = 1; row >= 0; row--) begin
        inject(ET_SHADOW, shadow_addr(row, slot, 7), 4, 30, 1'b1);
        inject(ET_PRIO, bitmap_addr(row), 2, 12, 1'b1);
        wait_occ_whole(row * VWORDS, RULE_IDS + 8 * VAL_DATA_W + 400, cycles);
        $display("free bitmap word of row %0d over a lost meta word of a wide rule: %0d cycles",
                 row, cycles);
        if (sh_occ_ded[row*VWORDS]) fail($sformatf("free bitmap word of row %0d not swept", row));
        for (int s = 0; s < VAL_DATA_W; s++)
        if (sh_occ_bits[row*SLOTS+s] !== occ_map_model(row * SLOTS + s))
          fail($sformatf("swept bit %0d of row %0d differs from the map", s, row));
        if (sh_occ_bits[row*SLOTS+slot] !== (row == 0))
          fail($sformatf("wide rule's bit in row %0d swept wrong", row));
        eng_read(slot, ded);
        if (!ded[row])
          fail($sformatf("lost record of a valid wide rule in row %0d rewritten", row));
      end

      // Engine inserts and deletes in the word while it is swept win over the
      // swept bits, for rule IDs that the sweep has read already and for
      // ones it reads later. The even record of the wide rule is still lost.
      eng_commit(40, 0, base + 3, 1'b1, 1'b0);
      inject(ET_PRIO, bitmap_addr(0), 5, 11, 1'b1);
      cycles = 0;
      while (u_sh.u_mnt.u_fix.sw_q != 2'd1 && cycles < 8 * VAL_DATA_W) begin
        @(negedge clk);
        cycles++;
      end
      if (u_sh.u_mnt.u_fix.sw_q != 2'd1) fail("no sweep started for the engine-write case");
      wait_cycles(RULE_IDS / 4);
      eng_commit(3008, 0, base + 14, 1'b1, 1'b0);
      eng_commit(3001, 0, base + 2, 1'b0, 1'b0);
      eng_commit(40, 0, base + 3, 1'b0, 1'b0);
      eng_commit(41, 0, base + 13, 1'b1, 1'b0);
      wait_cycles(RULE_IDS / 4);
      eng_commit(3009, 0, base + 15, 1'b1, 1'b0);
      wait_occ_whole(0, RULE_IDS + 400, cycles);
      if (sh_occ_ded[0])
        fail("free bitmap word written by the engine during its sweep not rebuilt");
      for (int s = 0; s < VAL_DATA_W; s++)
      if (sh_occ_bits[s] !== occ_map_model(s))
        fail($sformatf("bit %0d of a word written during its sweep differs from the map", s));

      // A damaged map entry ends the sweep without a write. The word waits
      // until the entry is written whole, here by the engine.
      map_write(3002, map_m[3002]);
      inject(ET_RIDMAP, 24'(3002), 1, 5, 1'b1);
      inject(ET_PRIO, bitmap_addr(0), 6, 13, 1'b1);
      cycles = 0;
      while (!u_sh.u_mnt.u_fix.occ_wait_q[0] && cycles < RULE_IDS + 8 * VAL_DATA_W + 400) begin
        @(negedge clk);
        cycles++;
      end
      if (!u_sh.u_mnt.u_fix.occ_wait_q[0] && sh_occ_ded[0])
        fail("sweep over a damaged map entry did not wait");
      if (u_sh.u_mnt.u_fix.occ_wait_q[0]) begin
        wait_cycles(2 * RULE_IDS);
        if (u_sh.u_mnt.u_fix.sw_q != 2'd0) fail("sweep over a damaged map entry tried again");
        if (!sh_occ_ded[0]) fail("word swept over a damaged map entry written");
        if (sh_occ_err[0]) fail("word waiting for a damaged map entry still waited for");
      end
      map_write(3002, map_m[3002]);
      wait_occ_whole(0, RULE_IDS + 8 * VAL_DATA_W + 400, cycles);
      if (sh_occ_ded[0]) fail("word not swept again after the map entry was written");
      for (int s = 0; s < VAL_DATA_W; s++)
      if (sh_occ_bits[s] !== occ_map_model(s))
        fail($sformatf("bit %0d swept after the map entry was written differs from the map", s));

      // Leave pair 0 without lost records
      eng_commit(3007, 0, slot, 1'b0, 1'b1);
      wait_cycles(20);
    end

    // A single-bit injection into a record or map entry that meets an engine
    // write of the same word, with the write swept from 3 cycles before the
    // injection to 10 after it. The write stands and the flip lands on the
    // written word or is replaced by it, so a read returns the model's word
    // and never a double-bit error.
    begin
      localparam int RACE_ADDR = ENGINE_PAIR_FIRST * SLOTS + 11;
      localparam int RACE_RID = RULE_IDS - 3;
      int rereads[3];
      repair_pct = 0;
      wait_cycles(20);
      for (int kind = 0; kind < 3; kind++) begin
        rereads[kind] = 0;
        for (int offset = -3; offset <= 10; offset++) begin
          for (int word = 0; word < 2; word++) begin
            int side;
            int reads_before;
            int bit_index;
            record_t r_old;
            record_t r_new;
            logic [LOG_ADDR_W-1:0] inj_addr;
            side = (offset + 3 + word) % 2;
            r_old = random_record(side == 1);
            r_new = random_record(side == 1);
            bit_index = (word == 0) ? 5 : 3;
            inj_addr = shadow_addr(side, RACE_ADDR, (word == 0) ? 0 : 7);
            if (kind < 2) eng_write(RACE_ADDR, 2'(1 << side), r_old, r_old);
            else map_write(RACE_RID, RM_DATA_W'($urandom()));
            wait_cycles(8);
            reads_before = inj_reads;
            fork
              begin
                if (offset < 0) wait_cycles(-offset);
                if (kind == 2) inject(ET_RIDMAP, LOG_ADDR_W'(RACE_RID), bit_index, 0, 1'b0);
                else inject(ET_SHADOW, inj_addr, bit_index, 0, 1'b0);
              end
              begin
                if (offset > 0) wait_cycles(offset);
                if (kind == 0) eng_write(RACE_ADDR, 2'(1 << side), r_new, r_new);
                else if (kind == 1) begin
                  // Meta word only, as a delete writes it
                  @(negedge clk);
                  ue_sh_rec_en = 2'(1 << side);
                  ue_sh_rec_meta_we = 2'(1 << side);
                  ue_sh_rec_addr = SH_ADDR_W'(RACE_ADDR);
                  ue_sh_rec_meta = {r_new.meta, r_new.meta};
                  rec_old[side][RACE_ADDR] = rec[side][RACE_ADDR];
                  rec_written[side][RACE_ADDR] = cycle;
                  rec[side][RACE_ADDR].meta = r_new.meta;
                  @(negedge clk);
                  ue_sh_rec_en = '0;
                  ue_sh_rec_meta_we = '0;
                end else map_write(RACE_RID, RM_DATA_W'($urandom()));
              end
            join
            if (inj_reads - reads_before > 1) rereads[kind]++;
            wait_cycles(8);
            if (kind < 2) begin
              eng_read(RACE_ADDR, ded2);
              if (ded2 != 2'b00)
                fail($sformatf(
                     "record injection %0d cycles before an engine write reads a double-bit error",
                     offset
                     ));
            end else begin
              map_read(RACE_RID, ded1);
              if (ded1)
                fail($sformatf(
                     "map injection %0d cycles before an engine write reads a double-bit error",
                     offset
                     ));
            end
            wait_cycles(8);
          end
        end
        // The sweep must meet the window between the raw read and its write
        if (rereads[kind] == 0)
          fail($sformatf("injection sweep %0d never met an engine write after its read", kind));
      end
      $display("injection against engine writes: raw reads repeated in %0d, %0d and %0d cases",
               rereads[0], rereads[1], rereads[2]);
    end

    $display("events seen %0d, shadow-lost pulses %0d, repair reads %0d", events.size(),
             lost_pulses, repair_reads);
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED (%0d errors)", errors);
    $finish;
  end

  initial begin
    #(10 * WATCHDOG_CYCLES);
    $display("ERROR watchdog expired");
    $display("TEST FAILED");
    $finish;
  end

endmodule
