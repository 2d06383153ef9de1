// ============================================================================
// tb_sr_rbd.sv: rebuild engine against a shadow and token model
// ============================================================================

module tb_sr_rbd;

  `include "dw_acl_defs.vh"

  localparam int SEED = 32'h5eb0_0d1e;
  localparam int WATCHDOG_CYCLES = 400000;
  // Row r is read from shadow bank r mod BANKS
  localparam int BANKS = (ROWS < 8) ? ROWS : 8;
  localparam int REBUILD_LIMIT = 850;
  localparam int READ_LATENCY = 2;
  localparam int REP_REACH = TOK_ENTRY_CYCLES + 2;
  localparam int REASONS = 1 << FLAG_REASON_W;
  localparam int VBIT_W = $clog2(VAL_DATA_W);
  // Row flag reasons of an error that waits for a place and of a row left
  // with a lost record
  localparam int REASON_WAIT = 4;
  localparam int REASON_LOST = 5;
  // Cycles from the first offer of an error that finds no place to its
  // waiting reason, with tokens taken in 85% of cycles
  localparam int WAIT_FLAG_GRACE = 24;

  // ==========================================================================
  // Design under test
  // ==========================================================================

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  logic pd_ded_valid = 1'b0;
  logic pd_ded_ready;
  logic [ERR_TABLE_W-1:0] pd_ded_table = '0;
  logic [ROW_W-1:0] pd_ded_row = '0;
  logic [STAGE_W-1:0] pd_ded_stage = '0;
  logic [WORD_W-1:0] pd_ded_word = '0;
  logic [POS_W-1:0] pd_ded_pos = '0;
  logic [15:0] pd_ded_age = '0;
  logic rb_done_valid;
  logic [ERR_TABLE_W-1:0] rb_done_table;
  logic [ROW_W-1:0] rb_done_row;
  logic [STAGE_W-1:0] rb_done_stage;
  logic [WORD_W-1:0] rb_done_word;
  logic [POS_W-1:0] rb_done_pos;
  logic rb_tok_valid;
  logic rb_tok_ready = 1'b0;
  logic [TOK_W-1:0] rb_tok_data;
  logic [ARR_CW_W-1:0] rb_rep_data;
  logic [ROWS-1:0] sr_lock_req;
  logic [ROWS-1:0] ue_lock_ack = '0;
  logic ue_lost_fixed_valid = 1'b0;
  logic [ROW_W-1:0] ue_lost_fixed_row = '0;
  logic [PAIRS-1:0] ss_bind_copy_ok = '1;
  logic [PAIRS-1:0] ue_bind_lost = '0;
  logic [BANKS-1:0] rb_sh_rd_req;
  logic [BANKS*SH_ADDR_W-1:0] rb_sh_rd_addr;
  logic [BANKS-1:0] sh_rb_rd_gnt;
  logic [BANKS-1:0] sh_rb_rd_valid;
  logic [BANKS*KEY_BITS-1:0] sh_rb_rd_value;
  logic [BANKS*KEY_BITS-1:0] sh_rb_rd_mask;
  logic [BANKS*SH_META_W-1:0] sh_rb_rd_meta;
  logic [BANKS-1:0] sh_rb_rd_ded;
  logic [BANKS-1:0] sh_rb_rd_free;
  logic sh_shadow_lost = 1'b0;
  logic rb_open;
  logic rb_stat_done;
  logic [15:0] rb_stat_cycles;
  logic rb_shadow_lost;

  always #5 clk = ~clk;

  dw_sr_rbd u_rbd (
      .clk                (clk),
      .rst_n              (rst_n),
      .pd_ded_valid       (pd_ded_valid),
      .pd_ded_ready       (pd_ded_ready),
      .pd_ded_table       (pd_ded_table),
      .pd_ded_row         (pd_ded_row),
      .pd_ded_stage       (pd_ded_stage),
      .pd_ded_word        (pd_ded_word),
      .pd_ded_pos         (pd_ded_pos),
      .pd_ded_age         (pd_ded_age),
      .rb_done_valid      (rb_done_valid),
      .rb_done_table      (rb_done_table),
      .rb_done_row        (rb_done_row),
      .rb_done_stage      (rb_done_stage),
      .rb_done_word       (rb_done_word),
      .rb_done_pos        (rb_done_pos),
      .rb_tok_valid       (rb_tok_valid),
      .rb_tok_ready       (rb_tok_ready),
      .rb_tok_data        (rb_tok_data),
      .rb_rep_data        (rb_rep_data),
      .sr_lock_req        (sr_lock_req),
      .ue_lock_ack        (ue_lock_ack),
      .ue_lost_fixed_valid(ue_lost_fixed_valid),
      .ue_lost_fixed_row  (ue_lost_fixed_row),
      .ss_bind_copy_ok    (ss_bind_copy_ok),
      .ue_bind_lost       (ue_bind_lost),
      .rb_sh_rd_req       (rb_sh_rd_req),
      .rb_sh_rd_addr      (rb_sh_rd_addr),
      .sh_rb_rd_gnt       (sh_rb_rd_gnt),
      .sh_rb_rd_valid     (sh_rb_rd_valid),
      .sh_rb_rd_value     (sh_rb_rd_value),
      .sh_rb_rd_mask      (sh_rb_rd_mask),
      .sh_rb_rd_meta      (sh_rb_rd_meta),
      .sh_rb_rd_ded       (sh_rb_rd_ded),
      .sh_rb_rd_free      (sh_rb_rd_free),
      .sh_shadow_lost     (sh_shadow_lost),
      .rb_open            (rb_open),
      .rb_stat_done       (rb_stat_done),
      .rb_stat_cycles     (rb_stat_cycles),
      .rb_shadow_lost     (rb_shadow_lost)
  );

  // ==========================================================================
  // Reference SECDED encoder, written from the datasheet code definition
  // ==========================================================================

  function automatic logic [15:0] ref_check(input logic [SLOTS-1:0] data, input int data_w);
    int r;
    int position;
    int k;
    logic [15:0] hamming;
    logic overall;
    r = 1;
    while ((1 << r) < (data_w + r + 1)) r++;
    hamming = '0;
    k = 0;
    position = 3;
    while (k < data_w) begin
      if ((position & (position - 1)) != 0) begin
        for (int i = 0; i < r; i++) if (((position >> i) & 1) != 0) hamming[i] ^= data[k];
        k++;
      end
      position++;
    end
    overall = 1'b0;
    for (int i = 0; i < data_w; i++) overall ^= data[i];
    for (int i = 0; i < r; i++) overall ^= hamming[i];
    hamming[r] = overall;
    return hamming;
  endfunction

  // ==========================================================================
  // Shadow model
  // ==========================================================================

  typedef struct {
    logic [KEY_BITS-1:0] value;
    logic [KEY_BITS-1:0] mask;
    logic [1:0] state;
    logic [ACT_W-1:0] action;
    logic [RID_W-1:0] rid;
    logic [PRIO_W-1:0] prio;
    logic [PROF_W-1:0] prof;
    bit wide;
    bit lost;
    bit meta_kept;
  } record_t;

  record_t rec[ROWS][SLOTS];

  int cycle = 0;
  int errors = 0;

  task automatic fail(string what);
    errors++;
    if (errors <= 30) $display("ERROR cycle %0d: %s", cycle, what);
  endtask

  function automatic record_t random_record();
    record_t r;
    int pick;
    for (int i = 0; i < KEY_BITS; i += 32) begin
      r.value[i+:32] = $urandom();
      r.mask[i+:32]  = $urandom() & $urandom();
    end
    pick = $urandom_range(0, 9);
    r.state = (pick < 6) ? SH_VALID : ((pick < 8) ? SH_STALE : SH_EMPTY);
    r.action = {$urandom(), $urandom()};
    r.rid = RID_W'($urandom());
    r.prio = PRIO_W'($urandom());
    r.prof = PROF_W'($urandom());
    r.wide = 1'($urandom());
    r.lost = 1'b0;
    r.meta_kept = 1'b0;
    if (r.state == SH_EMPTY) begin
      r.value = '0;
      r.mask = '0;
      r.action = '0;
      r.rid = '0;
      r.prio = '0;
    end
    return r;
  endfunction

  function automatic record_t unknown_record();
    record_t r;
    r = '{default: '0};
    r.state = SH_UNKNOWN;
    return r;
  endfunction

  int unknown_marks = 0;

  function automatic logic [SH_META_W-1:0] meta_of(record_t r);
    logic [SH_META_W-1:0] m;
    m = '0;
    m[SH_STATE_LSB+:SH_STATE_W] = r.state;
    m[SH_WIDE] = r.wide;
    m[SH_PROF_LSB+:PROF_W] = r.prof;
    m[SH_PRIO_LSB+:PRIO_W] = r.prio;
    m[SH_RID_LSB+:RID_W] = r.rid;
    m[SH_ACT_LSB+:ACT_W] = r.action;
    return m;
  endfunction

  // Array bit of one slot: a live rule whose stride matches the word
  function automatic logic array_bit(record_t r, int stage, int word);
    logic [STRIDE-1:0] v;
    logic [STRIDE-1:0] m;
    v = r.value[stage*STRIDE+:STRIDE];
    m = r.mask[stage*STRIDE+:STRIDE];
    return (r.state == SH_VALID || r.state == SH_STALE) && (((STRIDE'(word) ^ v) & m) == '0);
  endfunction

  // Port grants: the engine is assumed to ask in every fourth cycle, or in
  // none while port_free is set. The engine's first reads in a bank during
  // a scene each find a single-bit error, whose write-back takes the next
  // cycle of the bank (WRITEBACKS per bank and scene).
  localparam int WRITEBACKS = 16;
  logic [BANKS-1:0] rd_pipe_valid[READ_LATENCY];
  record_t rd_pipe_rec[READ_LATENCY][BANKS];
  bit port_free = 1'b0;
  int wb_left[BANKS];
  int wb_taken = 0;
  logic [BANKS-1:0] wb_steal;

  always_comb begin
    for (int b = 0; b < BANKS; b++) begin
      wb_steal[b] = !port_free && ((cycle % 4) == 0) && (wb_left[b] > 0);
      sh_rb_rd_gnt[b] = rb_sh_rd_req[b] && (port_free || ((cycle % 4) != 3)) && !wb_steal[b];
    end
  end

  always @(posedge clk) begin
    for (int b = 0; b < BANKS; b++) begin
      if (rst_n && wb_steal[b] && rb_sh_rd_req[b]) begin
        wb_left[b] <= wb_left[b] - 1;
        wb_taken   <= wb_taken + 1;
      end
    end
  end

  task automatic arm_writebacks();
    for (int b = 0; b < BANKS; b++) wb_left[b] = WRITEBACKS;
  endtask

  always @(posedge clk) begin
    for (int b = 0; b < BANKS; b++) begin
      if (sh_rb_rd_gnt[b]) begin
        int addr;
        int row;
        int slot;
        addr = int'(rb_sh_rd_addr[b*SH_ADDR_W+:SH_ADDR_W]);
        row  = (addr / SLOTS) * 2 + b % 2;
        slot = addr % SLOTS;
        if (rst_n && row % BANKS != b)
          fail($sformatf("record of row %0d slot %0d read from bank %0d", row, slot, b));
        if (rst_n && !(ue_lock_ack[row] && sr_lock_req[row]))
          fail($sformatf("shadow read of row %0d slot %0d without the lock", row, slot));
        rd_pipe_rec[0][b] <= rec[row][slot];
        // The shadow side marks a lost record of a slot with no valid rule
        // unknown after the read
        if (rst_n && rec[row][slot].lost && rec[row][slot].state != SH_VALID) begin
          rec[row][slot] = unknown_record();
          unknown_marks++;
        end
      end
    end
    rd_pipe_valid[0] <= sh_rb_rd_gnt;
    for (int i = 1; i < READ_LATENCY; i++) begin
      rd_pipe_valid[i] <= rd_pipe_valid[i-1];
      rd_pipe_rec[i]   <= rd_pipe_rec[i-1];
    end
  end

  always_comb begin
    sh_rb_rd_valid = rd_pipe_valid[READ_LATENCY-1];
    for (int b = 0; b < BANKS; b++) begin
      record_t r;
      r = rd_pipe_rec[READ_LATENCY-1][b];
      sh_rb_rd_value[b*KEY_BITS+:KEY_BITS] = r.lost ? {KEY_BITS{1'bx}} : r.value;
      sh_rb_rd_mask[b*KEY_BITS+:KEY_BITS] = r.lost ? {KEY_BITS{1'bx}} : r.mask;
      // A double-bit error outside the meta bits leaves them readable
      sh_rb_rd_meta[b*SH_META_W+:SH_META_W] =
          (r.lost && !r.meta_kept) ? {SH_META_W{1'bx}} : meta_of(r);
      sh_rb_rd_ded[b] = r.lost;
      sh_rb_rd_free[b] = (r.state != SH_VALID);
    end
  end

  // ==========================================================================
  // Engine model: lock handshake and record rewrites while a row is free
  // ==========================================================================

  int ack_delay[ROWS];
  int ack_max_delay = 30;
  int rewrite_pct = 0;
  int rewrites = 0;

  always @(posedge clk) begin
    if (rst_n) begin
      for (int r = 0; r < ROWS; r++) begin
        if (sr_lock_req[r] && !ue_lock_ack[r]) begin
          if (ack_delay[r] <= 0) ue_lock_ack[r] <= 1'b1;
          else ack_delay[r] <= ack_delay[r] - 1;
        end else if (!sr_lock_req[r] && ue_lock_ack[r]) begin
          ue_lock_ack[r] <= 1'b0;
          ack_delay[r]   <= $urandom_range(0, ack_max_delay);
        end
        // The engine may still finish a slot write until it acknowledges
        if (!ue_lock_ack[r] && ($urandom_range(0, 999) < rewrite_pct)) begin
          int s;
          s = $urandom_range(0, SLOTS - 1);
          if (!rec[r][s].lost) begin
            rec[r][s] = random_record();
            rewrites++;
          end
        end
      end
    end
  end

  // ==========================================================================
  // Token sink and checks
  // ==========================================================================

  int ready_pct = 100;
  bit flags[ROWS][REASONS];
  int repair_tokens = 0;
  int vrepair_tokens = 0;
  int action_tokens = 0;
  int bind_tokens[$];
  int lost_bits_masked = 0;
  logic [ARR_CW_W-1:0] rep_seen;
  int rep_watch = 0;

  always @(posedge clk) begin
    rb_tok_ready <= ($urandom_range(0, 99) < ready_pct);
  end

  function automatic bit any_flag(int row);
    for (int i = 0; i < REASONS; i++) if (flags[row][i]) return 1'b1;
    return 1'b0;
  endfunction

  // A reason of an open rebuild, one per place
  function automatic bit rebuild_flag(int row);
    for (int i = 0; i < REASON_WAIT; i++) if (flags[row][i]) return 1'b1;
    return 1'b0;
  endfunction

  task automatic check_token(logic [TOK_W-1:0] tok);
    int row;
    case (tok[TOK_KIND_W-1:0])
      TK_FLAG: begin
        int reason;
        row = int'(tok[TF_ROW+:ROW_W]);
        reason = int'(tok[TF_REASON+:FLAG_REASON_W]);
        if (tok[TF_SET] && flags[row][reason])
          fail($sformatf("reason %0d of row %0d set twice", reason, row));
        if (!tok[TF_SET] && !flags[row][reason])
          fail($sformatf("reason %0d of row %0d cleared while clear", reason, row));
        if (!tok[TF_SET] && reason != REASON_WAIT && !(sr_lock_req[row] && ue_lock_ack[row]))
          fail($sformatf("flag clear of row %0d reason %0d outside the lock", row, reason));
        if (!tok[TF_SET] && reason == REASON_WAIT && !rebuild_flag(row))
          fail($sformatf("waiting reason of row %0d cleared before a rebuild reason was set", row));
        flags[row][reason] = tok[TF_SET];
      end
      TK_REPAIR: begin
        int stage;
        int word;
        logic [SLOTS-1:0] want;
        logic [SLOTS-1:0] care;
        row   = int'(tok[TR_ROW+:ROW_W]);
        stage = int'(tok[TR_STAGE+:STAGE_W]);
        word  = int'(tok[TR_WORD+:WORD_W]);
        if (!(sr_lock_req[row] && ue_lock_ack[row]))
          fail($sformatf("repair of row %0d outside the lock", row));
        if (!any_flag(row)) fail($sformatf("repair of row %0d with its flag clear", row));
        for (int s = 0; s < SLOTS; s++) begin
          want[s] = array_bit(rec[row][s], stage, word);
          care[s] = !rec[row][s].lost;
          if (rec[row][s].lost) lost_bits_masked++;
        end
        if (((rb_rep_data[SLOTS-1:0] ^ want) & care) != '0)
          fail($sformatf(
               "repair word row %0d stage %0d word %0d: got %h want %h",
               row,
               stage,
               word,
               rb_rep_data[SLOTS-1:0],
               want
               ));
        if (rb_rep_data[SLOTS+:ARR_CHK_W] != ARR_CHK_W'(ref_check(rb_rep_data[SLOTS-1:0], SLOTS)))
          fail("repair word check bits do not match its data");
        rep_seen  = rb_rep_data;
        rep_watch = REP_REACH + stage;
        repair_tokens++;
      end
      TK_VREPAIR: begin
        int vword;
        logic [VAL_DATA_W-1:0] want;
        logic [VAL_DATA_W-1:0] care;
        logic [VAL_DATA_W-1:0] data;
        row   = int'(tok[TVR_ROW+:ROW_W]);
        vword = int'(tok[TVR_VWORD+:VWORD_W]);
        data  = tok[TVR_DATA+:VAL_DATA_W];
        if (!(sr_lock_req[row] && ue_lock_ack[row]))
          fail($sformatf("valid repair of row %0d outside the lock", row));
        if (!any_flag(row)) fail($sformatf("valid repair of row %0d with its flag clear", row));
        for (int i = 0; i < VAL_DATA_W; i++) begin
          record_t r;
          r = rec[row][vword*VAL_DATA_W+i];
          want[i] = (r.state == SH_VALID);
          care[i] = !r.lost;
        end
        if (((data ^ want) & care) != '0)
          fail($sformatf("valid word row %0d word %0d: got %h want %h", row, vword, data, want));
        if (tok[TVR_CHK+:VAL_CHK_W] != VAL_CHK_W'(ref_check(SLOTS'(data), VAL_DATA_W)))
          fail("valid word check bits do not match its data");
        vrepair_tokens++;
      end
      TK_ACT: begin
        int pos;
        record_t r;
        pos = int'(tok[TA_POS+:POS_W]);
        row = pos / SLOTS;
        r   = rec[row][pos%SLOTS];
        if (!(sr_lock_req[row] && ue_lock_ack[row]))
          fail($sformatf("action write of position %0d outside the lock", pos));
        if (r.lost) fail($sformatf("action write of position %0d from a lost record", pos));
        if (tok[TA_ACT+:ACT_W] != r.action || tok[TA_RID+:RID_W] != r.rid)
          fail($sformatf("action word of position %0d differs from its record", pos));
        action_tokens++;
      end
      TK_BIND: begin
        int pair;
        int found;
        bit conflict;
        logic [PROF_W-1:0] prof;
        bit wide;
        pair = int'(tok[TB_PAIR+:PAIR_W]);
        found = 0;
        conflict = 1'b0;
        for (int r = 2 * pair; r <= 2 * pair + 1; r++) begin
          if (!(sr_lock_req[r] && ue_lock_ack[r]))
            fail($sformatf("binding of pair %0d sent outside the lock of row %0d", pair, r));
          for (int sl = 0; sl < SLOTS; sl++) begin
            if (rec[r][sl].state == SH_VALID && !rec[r][sl].lost) begin
              if (found == 0) begin
                prof = rec[r][sl].prof;
                wide = rec[r][sl].wide;
              end else if (rec[r][sl].prof != prof || rec[r][sl].wide != wide) begin
                conflict = 1'b1;
              end
              found++;
            end
          end
        end
        if (!(ue_bind_lost[pair] && !ss_bind_copy_ok[pair]))
          fail($sformatf("binding of pair %0d sent while a copy is good", pair));
        if (found == 0 || conflict)
          fail(
              $sformatf(
              "binding of pair %0d sent with %0d valid records, conflict %0d", pair, found, conflict
              ));
        else if (!tok[TB_BOUND] || tok[TB_PROF+:PROF_W] != prof || tok[TB_WIDE] != wide)
          fail($sformatf(
               "binding of pair %0d: bound %0d profile %0d wide %0d, want profile %0d wide %0d",
               pair,
               tok[TB_BOUND],
               tok[TB_PROF+:PROF_W],
               tok[TB_WIDE],
               prof,
               wide
               ));
        bind_tokens.push_back(pair);
      end
      default: fail($sformatf("unexpected token kind %0d", tok[TOK_KIND_W-1:0]));
    endcase
  endtask

  always @(posedge clk) begin
    if (rst_n) begin
      if (rep_watch > 0) begin
        if (rb_rep_data !== rep_seen) fail("repair word changed before its token left the array");
        rep_watch <= rep_watch - 1;
      end
      if (rb_tok_valid && rb_tok_ready) check_token(rb_tok_data);
    end
  end

  // ==========================================================================
  // Pending-error source and completions
  // ==========================================================================

  typedef struct {
    logic [ERR_TABLE_W-1:0] table_id;
    int row;
    int stage;
    int word;
    int pos;
    int found;
    int limit;
    bit lost_wait;
  } ded_t;

  int offered_at = -1;
  int waits_flagged = 0;

  ded_t to_send[$];
  ded_t open_list[$];
  int done_count = 0;
  int worst_cycles = 0;
  int scene_worst = 0;
  int worst_stat = 0;
  int worst_queued = 0;
  int measured = 0;
  bit measure_limit = 1'b1;

  always @(posedge clk) begin
    if (rst_n) begin
      if (pd_ded_valid && pd_ded_ready) begin
        open_list.push_back(to_send.pop_front());
        offered_at <= -1;
      end else if (pd_ded_valid && offered_at < 0) begin
        offered_at <= cycle;
      end
    end else begin
      offered_at <= -1;
    end
  end

  // An array or valid word that finds no place flags its row while it waits
  always @(posedge clk) begin
    if (rst_n && pd_ded_valid && !pd_ded_ready && offered_at >= 0 &&
        (pd_ded_table == ET_ARRAY || pd_ded_table == ET_VALID)) begin
      if (cycle - offered_at > WAIT_FLAG_GRACE && !any_flag(int'(pd_ded_row)))
        fail($sformatf("row %0d unflagged while its error waits for a place", pd_ded_row));
      if (cycle - offered_at == WAIT_FLAG_GRACE + 1 && flags[int'(pd_ded_row)][REASON_WAIT])
        waits_flagged++;
    end
  end

  always @(negedge clk) begin
    pd_ded_valid <= 1'b0;
    if (rst_n && to_send.size() > 0) begin
      ded_t d;
      d = to_send[0];
      pd_ded_valid <= 1'b1;
      pd_ded_table <= d.table_id;
      pd_ded_row   <= ROW_W'(d.row);
      pd_ded_stage <= STAGE_W'(d.stage);
      pd_ded_word  <= WORD_W'(d.word);
      pd_ded_pos   <= POS_W'(d.pos);
      pd_ded_age   <= 16'(cycle - d.found);
    end
  end

  always @(posedge clk) begin
    if (rst_n && rb_done_valid) begin
      int hit;
      hit = -1;
      foreach (open_list[i]) begin
        if (hit < 0 && open_list[i].table_id == rb_done_table) begin
          case (rb_done_table)
            ET_ARRAY:
            if (open_list[i].row == rb_done_row && open_list[i].stage == rb_done_stage &&
                open_list[i].word == rb_done_word)
              hit = i;
            ET_VALID:
            if (open_list[i].row == rb_done_row && open_list[i].word == rb_done_word) hit = i;
            ET_ACTION: if (open_list[i].pos == rb_done_pos) hit = i;
            default:
            if (open_list[i].row == rb_done_row && open_list[i].pos == rb_done_pos) hit = i;
          endcase
        end
      end
      if (hit < 0) begin
        fail($sformatf(
             "completion of table %0d row %0d stage %0d word %0d pos %0d not open",
             rb_done_table,
             rb_done_row,
             rb_done_stage,
             rb_done_word,
             rb_done_pos
             ));
      end else begin
        int took;
        took = cycle - open_list[hit].found;
        if (rb_done_table <= ET_ACTION) begin
          if (!rb_stat_done) fail("rebuild completion without its statistics pulse");
          else if (int'(rb_stat_cycles) > took || int'(rb_stat_cycles) + 3 < took)
            fail($sformatf("rebuild time reported %0d, measured %0d", rb_stat_cycles, took));
          if (!open_list[hit].lost_wait && !measure_limit && took > worst_queued)
            worst_queued = took;
          if (!open_list[hit].lost_wait && measure_limit) begin
            measured++;
            if (took > worst_cycles) worst_cycles = took;
            if (took > scene_worst) scene_worst = took;
            if (took > 8 * SLOTS)
              $display(
                  "slow rebuild: table %0d row %0d took %0d cycles (found %0d)",
                  rb_done_table,
                  rb_done_row,
                  took,
                  open_list[hit].found
              );
            if (int'(rb_stat_cycles) > worst_stat) worst_stat = int'(rb_stat_cycles);
            if (took > open_list[hit].limit)
              fail($sformatf(
                   "rebuild of table %0d row %0d took %0d cycles, limit %0d",
                   rb_done_table,
                   rb_done_row,
                   took,
                   open_list[hit].limit
                   ));
          end
        end
        open_list.delete(hit);
        done_count++;
      end
    end
  end

  // ==========================================================================
  // Stimulus
  // ==========================================================================

  always @(posedge clk) cycle <= cycle + 1;

  function automatic ded_t array_ded(int row, int stage, int word);
    ded_t d;
    d.table_id = ET_ARRAY;
    d.row = row;
    d.stage = stage;
    d.word = word;
    d.pos = 0;
    d.found = cycle;
    d.limit = REBUILD_LIMIT;
    d.lost_wait = 1'b0;
    return d;
  endfunction

  function automatic ded_t valid_ded(int row, int vword);
    ded_t d;
    d = array_ded(row, 0, vword);
    d.table_id = ET_VALID;
    return d;
  endfunction

  function automatic ded_t action_ded(int pos);
    ded_t d;
    d = array_ded(pos / SLOTS, 0, 0);
    d.table_id = ET_ACTION;
    d.pos = pos;
    return d;
  endfunction

  function automatic ded_t random_ded();
    int pick;
    pick = $urandom_range(0, 9);
    if (pick < 6)
      return array_ded(
          $urandom_range(0, ROWS - 1), $urandom_range(0, STAGES - 1), $urandom_range(0, WORDS - 1)
      );
    if (pick < 8) return valid_ded($urandom_range(0, ROWS - 1), $urandom_range(0, VWORDS - 1));
    return action_ded($urandom_range(0, POSITIONS - 1));
  endfunction

  task automatic load_records();
    for (int r = 0; r < ROWS; r++) for (int s = 0; s < SLOTS; s++) rec[r][s] = random_record();
  endtask

  task automatic wait_idle(int limit, string what);
    int waited;
    waited = 0;
    while ((to_send.size() > 0 || open_list.size() > 0 || rb_open) && waited < limit) begin
      @(posedge clk);
      waited++;
    end
    if (waited >= limit) fail($sformatf("%s: rebuilds still open after %0d cycles", what, limit));
  endtask

  task automatic check_quiet(string what);
    repeat (4) @(posedge clk);
    for (int r = 0; r < ROWS; r++) begin
      if (any_flag(r)) fail($sformatf("%s: row %0d still flagged", what, r));
      if (sr_lock_req[r]) fail($sformatf("%s: lock of row %0d still requested", what, r));
    end
    if (rb_open) fail($sformatf("%s: rebuild still open", what));
  endtask

  task automatic fix_record(int row, int slot);
    // The engine rewrites the lost record outside the lock, then reports it
    while (ue_lock_ack[row]) @(posedge clk);
    rec[row][slot] = random_record();
    @(negedge clk);
    ue_lost_fixed_valid = 1'b1;
    ue_lost_fixed_row   = ROW_W'(row);
    @(negedge clk);
    ue_lost_fixed_valid = 1'b0;
  endtask

  task automatic reset_all();
    rst_n = 1'b0;
    for (int r = 0; r < ROWS; r++) for (int i = 0; i < REASONS; i++) flags[r][i] = 1'b0;
    to_send.delete();
    open_list.delete();
    repeat (3) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;
    repeat (2) @(posedge clk);
  endtask

  int lost_row;
  int lost_slot;
  int parked_flags;

  task automatic scene_start();
    scene_worst = 0;
    arm_writebacks();
  endtask

  initial begin
    void'($urandom(SEED));
    for (int i = 0; i < READ_LATENCY; i++) rd_pipe_valid[i] = '0;
    for (int r = 0; r < ROWS; r++) ack_delay[r] = 3;
    load_records();
    reset_all();

    // One array word
    scene_start();
    to_send.push_back(array_ded(0, STAGES - 1, 3 % WORDS));
    wait_idle(5000, "single");
    check_quiet("single");

    // Four rows and two stages of one row, found together
    begin
      int rows_used;
      rows_used = (ROWS >= 4) ? 4 : 2;
      for (int r = 0; r < rows_used; r++) to_send.push_back(array_ded(r, r + 1, r % WORDS));
      to_send.push_back(array_ded(0, STAGES / 2, 1));
      if (ROWS < 4) to_send.push_back(array_ded(1, STAGES / 2, 2));
    end
    wait_idle(20000, "concurrent");
    check_quiet("concurrent");
    $display("four rows and two words of one row: worst %0d cycles", scene_worst);

    // Three and four rows of one row parity, which sit in different banks,
    // with the engine taking its turn and with the port free
    begin
      int parity_rows[$];
      for (int r = 0; r < ROWS && parity_rows.size() < 4; r += 2) parity_rows.push_back(r);
      for (int free = 0; free < 2; free++) begin
        port_free = (free == 1);
        for (int n = 3; n <= parity_rows.size(); n++) begin
          scene_start();
          for (int i = 0; i < n; i++) begin
            int stage;
            stage = STAGES - 1 - i - free;
            to_send.push_back(array_ded(parity_rows[i], stage, (i + 5 + free) % WORDS));
          end
          wait_idle(20000, "one parity");
          check_quiet("one parity");
          if (free) $display("%0d rows of one parity, port free: worst %0d cycles", n, scene_worst);
          else $display("%0d rows of one parity: worst %0d cycles", n, scene_worst);
        end
      end
      port_free = 1'b0;
    end

    // Both rows of two banks, and both rows of one bank beside a valid word
    // and an action word of two more rows
    if (ROWS > BANKS) begin
      scene_start();
      to_send.push_back(array_ded(0, STAGES - 1, 4 % WORDS));
      to_send.push_back(array_ded(BANKS, 0, 6 % WORDS));
      to_send.push_back(array_ded(1, 2, 1 % WORDS));
      to_send.push_back(array_ded(BANKS + 1, STAGES / 2, 3 % WORDS));
      wait_idle(20000, "two banks");
      check_quiet("two banks");
      $display("both rows of two banks: worst %0d cycles", scene_worst);

      scene_start();
      to_send.push_back(array_ded(2, STAGES - 1, 4 % WORDS));
      to_send.push_back(array_ded(BANKS + 2, 0, 6 % WORDS));
      to_send.push_back(valid_ded(4, VWORDS - 1));
      to_send.push_back(action_ded((BANKS + 4) * SLOTS + SLOTS / 2 + 1));
      wait_idle(20000, "mixed bank");
      check_quiet("mixed bank");
      $display(
          "array words of both rows of a bank, a valid word and an action word: worst %0d cycles",
          scene_worst);

      // Rows r and r + 8 of one bank with one and two rows of other banks
      scene_start();
      to_send.push_back(array_ded(3, 5, 2 % WORDS));
      to_send.push_back(array_ded(BANKS + 3, STAGES - 2, 8 % WORDS));
      to_send.push_back(array_ded(4, 9, 1 % WORDS));
      wait_idle(20000, "three rows, two of one bank");
      check_quiet("three rows, two of one bank");
      $display("three rows, two of one bank: worst %0d cycles", scene_worst);

      scene_start();
      to_send.push_back(array_ded(5, 11, 3 % WORDS));
      to_send.push_back(array_ded(BANKS + 5, 1, 12 % WORDS));
      to_send.push_back(array_ded(6, STAGES - 3, 0));
      to_send.push_back(array_ded(BANKS + 7, 17, 5 % WORDS));
      wait_idle(20000, "four rows, two of one bank");
      check_quiet("four rows, two of one bank");
      $display("four rows, two of one bank: worst %0d cycles", scene_worst);

      // A word of row r that joins when its pass has read 255 slots, while
      // row r + 8 of the same bank waits
      scene_start();
      to_send.push_back(array_ded(7, 4, 6 % WORDS));
      to_send.push_back(array_ded(BANKS + 7, 20, 2 % WORDS));
      while (!(u_rbd.u_rd.own_v[7] && u_rbd.u_rd.own_cur[7*SLOT_W+:SLOT_W] == SLOT_W'(SLOTS - 1)))
      @(posedge clk);
      to_send.push_back(array_ded(7, STAGES - 1, 9 % WORDS));
      wait_idle(20000, "late join");
      check_quiet("late join");
      $display("late word of row r beside row r + 8: worst %0d cycles", scene_worst);

      // A fifth row behind four open rows, in a bank of its own and in a
      // bank that one of the four rows reads. The fifth waits for a place
      // and is held to twice the limit, the others to the limit.
      for (int fifth = 0; fifth < 2; fifth++) begin
        ded_t d;
        int   fifth_worst;
        scene_start();
        to_send.push_back(array_ded(0, 3, 1 % WORDS));
        to_send.push_back(array_ded(BANKS, STAGES - 1, 2 % WORDS));
        to_send.push_back(array_ded(1, 7, 3 % WORDS));
        if (fifth == 0) begin
          to_send.push_back(array_ded(BANKS + 1, 9, 4 % WORDS));
          d = array_ded(2, STAGES - 2, 5 % WORDS);
        end else begin
          to_send.push_back(array_ded(2, 9, 4 % WORDS));
          d = array_ded(BANKS + 1, STAGES - 2, 5 % WORDS);
        end
        d.limit = 2 * REBUILD_LIMIT;
        to_send.push_back(d);
        fifth_worst = 0;
        while (to_send.size() > 0 || open_list.size() > 0 || rb_open) begin
          @(posedge clk);
          foreach (open_list[i])
          if (open_list[i].limit > REBUILD_LIMIT && cycle - open_list[i].found > fifth_worst)
            fifth_worst = cycle - open_list[i].found;
        end
        check_quiet("fifth row");
        if (fifth == 0)
          $display(
              "fifth row in a bank of its own behind four rows: worst %0d cycles, fifth %0d",
              scene_worst,
              fifth_worst + 1
          );
        else
          $display(
              "fifth row in a bank under rebuild behind four rows: worst %0d cycles, fifth %0d",
              scene_worst,
              fifth_worst + 1
          );
      end
    end

    // More words of one row than one rebuild holds, and an action word that
    // opens its own rebuild of the row: every rebuild of the row shares the
    // reads of the row
    scene_start();
    for (int i = 0; i < 6; i++)
    to_send.push_back(array_ded(1 % ROWS, (3 * i + 1) % STAGES, i % WORDS));
    to_send.push_back(action_ded((1 % ROWS) * SLOTS + 2));
    wait_idle(20000, "one row");
    check_quiet("one row");
    $display("six array words and an action word of one row: worst %0d cycles", scene_worst);

    // Valid and action words beside array words
    to_send.push_back(valid_ded(ROWS - 1, VWORDS - 1));
    to_send.push_back(action_ded(SLOTS + 5));
    to_send.push_back(array_ded(ROWS - 1, 7 % STAGES, 5 % WORDS));
    to_send.push_back(action_ded(3));
    begin
      ded_t d;
      d = array_ded(1, 0, 0);
      d.table_id = ET_PRIO;
      d.pos = 9;
      to_send.push_back(d);
    end
    wait_idle(20000, "valid and action");
    check_quiet("valid and action");

    // A second error found in a row whose pass has started
    to_send.push_back(array_ded(2 % ROWS, 1, 1));
    repeat (SLOTS / 2) @(posedge clk);
    to_send.push_back(array_ded(2 % ROWS, STAGES - 2, 9 % WORDS));
    to_send.push_back(valid_ded(2 % ROWS, 0));
    wait_idle(20000, "join");
    check_quiet("join");

    // Double-bit error in the shadow during a rebuild. The words are written
    // with the lost slot as 0 and reported, the row keeps a lost-record
    // reason and the rebuild place is freed. After the rewrite a check pass
    // finds no lost record and clears the reason.
    lost_row = 1;
    lost_slot = SLOTS / 3;
    rec[lost_row][lost_slot].state = SH_VALID;
    rec[lost_row][lost_slot].lost = 1'b1;
    begin
      ded_t d;
      d = array_ded(lost_row, 4 % STAGES, 2 % WORDS);
      d.lost_wait = 1'b1;
      to_send.push_back(d);
      d = action_ded(lost_row * SLOTS + lost_slot);
      d.lost_wait = 1'b1;
      to_send.push_back(d);
    end
    to_send.push_back(action_ded(lost_row * SLOTS + lost_slot + 1));
    to_send.push_back(array_ded(0, 2 % STAGES, 2 % WORDS));
    wait_idle(20000, "lost record");
    if (!flags[lost_row][REASON_LOST]) fail("row with a lost record has no lost-record reason");
    if (rebuild_flag(lost_row)) fail("rebuild reason of a row with a lost record still set");
    if (sr_lock_req[lost_row]) fail("row with a lost record still held");
    parked_flags = 0;
    for (int i = 0; i < REASONS; i++) parked_flags += flags[lost_row][i];
    $display("lost record: %0d open, %0d reasons set", open_list.size(), parked_flags);
    fix_record(lost_row, lost_slot);
    wait_idle(20000, "lost record rewrite");
    check_quiet("lost record");

    // Four rows each left with a lost record, then a fifth row, which finds
    // a free place and is rebuilt within the limit. A second lost record in
    // one row keeps its reason after the first is rewritten.
    if (ROWS > 4) begin
      int lost_rows[4];
      scene_start();
      for (int i = 0; i < 4; i++) begin
        ded_t d;
        lost_rows[i] = 2 * i;
        rec[lost_rows[i]][SLOTS-1-i].state = SH_VALID;
        rec[lost_rows[i]][SLOTS-1-i].lost = 1'b1;
        d = array_ded(lost_rows[i], (5 * i + 3) % STAGES, (i + 1) % WORDS);
        d.lost_wait = 1'b1;
        to_send.push_back(d);
      end
      rec[lost_rows[0]][3].state = SH_VALID;
      rec[lost_rows[0]][3].lost  = 1'b1;
      wait_idle(20000, "four lost");
      for (int i = 0; i < 4; i++)
      if (!flags[lost_rows[i]][REASON_LOST])
        fail($sformatf("row %0d has no lost-record reason", lost_rows[i]));
      to_send.push_back(array_ded(ROWS - 1, 1, 7 % WORDS));
      wait_idle(20000, "fifth row");
      $display("fifth row behind four lost records: %0d cycles", scene_worst);
      if (scene_worst == 0) fail("fifth row not measured");
      for (int i = 0; i < 4; i++) fix_record(lost_rows[i], SLOTS - 1 - i);
      wait_idle(20000, "four lost rewrites");
      if (!flags[lost_rows[0]][REASON_LOST])
        fail("lost-record reason cleared while a second lost record remains");
      for (int i = 1; i < 4; i++)
      if (any_flag(lost_rows[i])) fail($sformatf("row %0d still flagged", lost_rows[i]));
      fix_record(lost_rows[0], 3);
      wait_idle(20000, "second lost rewrite");
      check_quiet("four lost");
    end

    // A lost record of a deleted rule holds nothing: the rebuild writes its
    // bits as zero, clears its reason and leaves the record unknown, with
    // the meta word readable and with it lost too
    begin
      int stale_row;
      stale_row = ROWS - 1;
      scene_start();
      unknown_marks = 0;
      rec[stale_row][7].state = SH_STALE;
      rec[stale_row][7].lost = 1'b1;
      rec[stale_row][7].meta_kept = 1'b1;
      rec[stale_row][SLOTS-2].state = SH_EMPTY;
      rec[stale_row][SLOTS-2].lost = 1'b1;
      to_send.push_back(array_ded(stale_row, 6 % STAGES, 3 % WORDS));
      to_send.push_back(valid_ded(stale_row, 0));
      wait_idle(20000, "deleted rule lost");
      check_quiet("deleted rule lost");
      if (unknown_marks != 2)
        fail($sformatf("%0d lost records marked unknown, want 2", unknown_marks));
      if (rec[stale_row][7].state != SH_UNKNOWN) fail("lost record of a deleted rule not unknown");
      $display("lost records of deleted rules: %0d cycles, row released", scene_worst);
      to_send.push_back(array_ded(stale_row, 2, 7 % WORDS));
      wait_idle(20000, "unknown record");
      check_quiet("unknown record");
    end

    // Five rows at once: the fifth waits for a place and flags its row at
    // once with the waiting reason
    begin
      int five_rows;
      five_rows = (ROWS >= 5) ? 5 : ROWS;
      waits_flagged = 0;
      scene_start();
      for (int i = 0; i < five_rows; i++)
      to_send.push_back(array_ded((3 * i) % ROWS, (7 * i + 2) % STAGES, (i + 3) % WORDS));
      if (ROWS < 5) to_send.push_back(valid_ded(0, 0));
      wait_idle(20000, "five rows");
      check_quiet("five rows");
      $display("five rows at once: worst %0d cycles, %0d errors flagged while waiting",
               scene_worst, waits_flagged);
      if (ROWS > 4 && waits_flagged == 0) fail("no error waited for a place");
    end

    // Both copies of a pair binding damaged. The pair's valid records give
    // the binding, and stale, empty and lost records are passed over. A
    // rebuild of the other row of one of the pair's banks runs at the same
    // time, or of another row where each bank holds one row.
    begin
      int pair;
      int started;
      pair = PAIRS - 1;
      for (int r = 2 * pair; r <= 2 * pair + 1; r++) begin
        for (int sl = 0; sl < SLOTS; sl++) begin
          rec[r][sl] = random_record();
          if (rec[r][sl].state == SH_VALID) begin
            rec[r][sl].prof = PROF_W'(5);
            rec[r][sl].wide = 1'b1;
          end else begin
            rec[r][sl].prof = PROF_W'(9);
            rec[r][sl].wide = 1'b0;
          end
        end
      end
      rec[2*pair][SLOTS-1].state = SH_VALID;
      rec[2*pair][SLOTS-1].prof = PROF_W'(9);
      rec[2*pair][SLOTS-1].wide = 1'b0;
      rec[2*pair][SLOTS-1].lost = 1'b1;
      rec[2*pair][SLOTS-1].meta_kept = 1'b1;
      rec[2*pair+1][1].state = SH_VALID;
      rec[2*pair+1][1].prof = PROF_W'(5);
      rec[2*pair+1][1].wide = 1'b1;
      bind_tokens.delete();
      started = cycle;
      @(negedge clk);
      ss_bind_copy_ok[pair] = 1'b0;
      ue_bind_lost[pair] = 1'b1;
      if (ROWS > BANKS) to_send.push_back(array_ded((2 * pair + BANKS) % ROWS, 3 % STAGES, 1));
      else if (ROWS > 2) to_send.push_back(array_ded((2 * pair + 2) % ROWS, 3 % STAGES, 1));
      while (bind_tokens.size() == 0 && cycle - started < 8 * SLOTS + 2000) @(posedge clk);
      if (bind_tokens.size() != 1 || bind_tokens[0] != pair)
        fail($sformatf("pair %0d binding: %0d tokens", pair, bind_tokens.size()));
      $display("pair binding rebuilt from the shadow after %0d cycles", cycle - started);
      // The lookup copy takes the token and the engine copy follows it
      repeat (10) @(posedge clk);
      @(negedge clk);
      ss_bind_copy_ok[pair] = 1'b1;
      ue_bind_lost[pair] = 1'b0;
      wait_idle(20000, "binding");
      check_quiet("binding");

      // Only one copy damaged: the other copy restores it, so the shadow
      // is not read and no token is sent
      for (int copy = 0; copy < 2; copy++) begin
        bind_tokens.delete();
        @(negedge clk);
        ss_bind_copy_ok[pair] = (copy == 0);
        ue_bind_lost[pair] = (copy == 0);
        repeat (8 * SLOTS + 200) begin
          @(posedge clk);
          if (sr_lock_req[2*pair] || sr_lock_req[2*pair+1])
            fail($sformatf("rows of pair %0d locked with one copy of its binding good", pair));
          if (rb_open) fail($sformatf("binding scan of pair %0d with one copy good", pair));
        end
        if (bind_tokens.size() != 0)
          fail($sformatf("binding of pair %0d sent with one copy good", pair));
        @(negedge clk);
        ss_bind_copy_ok[pair] = 1'b1;
        ue_bind_lost[pair] = 1'b0;
        check_quiet("one copy damaged");
      end

      // No valid record, then two that disagree in profile, then two that
      // disagree in width: nothing can be rebuilt, no token is sent and the
      // rows are released
      for (int sl = 0; sl < SLOTS; sl++) begin
        rec[0][sl] = random_record();
        rec[1][sl] = random_record();
        if (rec[0][sl].state == SH_VALID) rec[0][sl].state = SH_STALE;
        if (rec[1][sl].state == SH_VALID) rec[1][sl].state = SH_EMPTY;
      end
      for (int attempt = 0; attempt < 3; attempt++) begin
        if (attempt == 1) begin
          rec[0][2].state = SH_VALID;
          rec[0][2].prof = PROF_W'(3);
          rec[1][SLOTS-2].state = SH_VALID;
          rec[1][SLOTS-2].prof = PROF_W'(4);
          rec[1][SLOTS-2].wide = rec[0][2].wide;
        end
        if (attempt == 2) begin
          rec[1][SLOTS-2].prof = rec[0][2].prof;
          rec[1][SLOTS-2].wide = ~rec[0][2].wide;
        end
        bind_tokens.delete();
        @(negedge clk);
        ss_bind_copy_ok[0] = 1'b0;
        ue_bind_lost[0] = 1'b1;
        repeat (8 * SLOTS + 200) @(posedge clk);
        if (bind_tokens.size() != 0) fail("binding sent for a pair with no single binding");
        if (rb_open) fail("binding scan still open with nothing to rebuild");
        if (sr_lock_req[0] || sr_lock_req[1%ROWS])
          fail("rows of an unrebuilt binding still locked");
        @(negedge clk);
        ss_bind_copy_ok[0] = 1'b1;
        ue_bind_lost[0] = 1'b0;
        check_quiet("no binding");
      end
      load_records();
    end

    // Random errors, record rewrites, lost records and backpressure. The
    // first rounds keep to two rows per bank at a time, within the limit; the
    // later ones queue more rows, which are rebuilt in order and only counted.
    ready_pct = 85;
    rewrite_pct = 20;
    ack_max_delay = 40;
    for (int round = 0; round < 60; round++) begin
      int burst;
      int fix_row;
      int fix_slot;
      bit with_lost;
      with_lost = ($urandom_range(0, 3) == 0);
      if (with_lost) begin
        fix_row  = $urandom_range(0, ROWS - 1);
        fix_slot = $urandom_range(0, SLOTS - 1);
        while (ue_lock_ack[fix_row]) @(posedge clk);
        rec[fix_row][fix_slot].lost = 1'b1;
      end
      measure_limit = (round < 30);
      burst = measure_limit ? $urandom_range(1, 3) : $urandom_range(1, 6);
      for (int i = 0; i < burst; i++) begin
        ded_t d;
        d = random_ded();
        if (measure_limit) begin
          // Rows 0 to 3 only, so that the four rebuilds hold them all
          d.row = d.row % ((ROWS >= 4) ? 4 : ROWS);
          if (d.table_id == ET_ACTION) d.pos = d.row * SLOTS + d.pos % SLOTS;
        end
        if (with_lost) begin
          if (d.row == fix_row && (d.table_id == ET_ARRAY ||
              (d.table_id == ET_VALID && d.word == fix_slot >> VBIT_W) ||
              (d.table_id == ET_ACTION && d.pos == fix_row * SLOTS + fix_slot)))
            d.lost_wait = 1'b1;
        end
        to_send.push_back(d);
        repeat ($urandom_range(0, 40)) @(posedge clk);
      end
      if (with_lost) begin
        repeat ($urandom_range(SLOTS, 8 * SLOTS)) @(posedge clk);
        fix_record(fix_row, fix_slot);
      end
      if (measure_limit || $urandom_range(0, 4) == 0) wait_idle(40000, "random");
    end
    wait_idle(40000, "random end");
    measure_limit = 1'b1;
    check_quiet("random end");

    // Reset in the middle of rebuilds, then one more rebuild
    to_send.push_back(array_ded(0, 1, 1));
    to_send.push_back(array_ded(ROWS - 1, 2, 2));
    repeat (SLOTS) @(posedge clk);
    reset_all();
    check_quiet("after reset");
    to_send.push_back(array_ded(ROWS - 1, 3, 3));
    wait_idle(20000, "after reset");
    check_quiet("after reset rebuild");

    $display("rebuilds completed %0d, measured %0d, worst %0d cycles (reported %0d), limit %0d",
             done_count, measured, worst_cycles, worst_stat, REBUILD_LIMIT);
    $display("more rows open than rebuilds held: worst %0d cycles, rebuilt in order", worst_queued);
    $display("tokens: repair %0d, valid repair %0d, action %0d; lost bits masked %0d; rewrites %0d",
             repair_tokens, vrepair_tokens, action_tokens, lost_bits_masked, rewrites);
    $display("record write-back cycles taken from rebuilds: %0d", wb_taken);
    if (wb_taken < WRITEBACKS) fail("no record write-back took a rebuild cycle");
    if (repair_tokens < 20) fail("too few repair tokens");
    if (vrepair_tokens < 3) fail("too few valid repairs");
    if (action_tokens < 3) fail("too few action writes");
    if (lost_bits_masked < 1) fail("no rebuild met a lost record");
    if (rewrites < 50) fail("too few record rewrites by the engine model");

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
