// ============================================================================
// tb_sr.sv: error table, scrubber and injection testbench
// ============================================================================

module tb_sr;

  `include "dw_acl_defs.vh"

  // ==========================================================================
  // Settings
  // ==========================================================================

  localparam int SEED = 32'h5352_0a11;
  localparam int WATCHDOG_CYCLES = 2000000;

  // figures of the specification
  localparam int HOLD = LATENCY_MAX;
  localparam int ENTRIES = 8;
  localparam int ROW_LSB = 18;
  localparam int STAGE_LSB = 4;

  // testbench models of the neighbours
  localparam int RB_DELAY = 40;
  localparam int SH_SWEEP = 150;
  localparam int SH_INJ_DELAY = 3;

  typedef logic [TOK_W-1:0] tok_t;

  typedef struct {
    int cycle;
    logic ded;
    logic [ERR_TABLE_W-1:0] table_id;
    logic [LOG_SYN_W-1:0] syndrome;
    logic [LOG_ADDR_W-1:0] addr;
  } report_t;

  typedef struct {
    int   cycle;
    tok_t data;
  } token_t;

  typedef struct {
    int cycle;
    logic [ERR_TABLE_W-1:0] table_id;
    logic [ROW_W-1:0] row;
    logic [STAGE_W-1:0] stage;
    logic [WORD_W-1:0] word;
    logic [POS_W-1:0] pos;
    logic [15:0] age;
  } handoff_t;

  // ==========================================================================
  // Design under test
  // ==========================================================================

  logic clk = 1'b0;
  logic rst_n;
  logic acl_init_done;
  logic rg_scrub_en;
  logic [31:0] rg_scrub_ivl;
  logic rg_inj_go;
  logic [ERR_TABLE_W-1:0] rg_inj_table;
  logic [LOG_ADDR_W-1:0] rg_inj_addr;
  logic [15:0] rg_inj_bit0;
  logic [15:0] rg_inj_bit1;
  logic rg_inj_two;
  logic sr_inj_done;
  logic sr_err_valid;
  logic sr_err_ded;
  logic [ERR_TABLE_W-1:0] sr_err_table;
  logic [LOG_SYN_W-1:0] sr_err_syndrome;
  logic [LOG_ADDR_W-1:0] sr_err_addr;
  logic sr_drop_valid;
  logic sr_scrub_pass;
  logic sr_tok_pri_valid;
  logic sr_tok_pri_ready;
  tok_t sr_tok_pri_data;
  logic sr_tok_bub_valid;
  logic sr_tok_bub_ready;
  tok_t sr_tok_bub_data;
  logic bv_err_valid;
  logic bv_err_ded;
  logic [ERR_TABLE_W-1:0] bv_err_table;
  logic [ROW_W-1:0] bv_err_row;
  logic [STAGE_W-1:0] bv_err_stage;
  logic [WORD_W-1:0] bv_err_word;
  logic [WB_BIT_W-1:0] bv_err_bit;
  logic bv_err_value;
  logic [ARR_CHK_W-1:0] bv_err_syndrome;
  logic at_err_valid;
  logic at_err_ded;
  logic [POS_W-1:0] at_err_pos;
  logic [AT_CHK_W-1:0] at_err_syndrome;
  logic [WB_BIT_W-1:0] at_err_bit;
  logic at_err_value;
  logic sh_err_valid;
  logic sh_err_ded;
  logic [ERR_TABLE_W-1:0] sh_err_table;
  logic [LOG_SYN_W-1:0] sh_err_syndrome;
  logic [LOG_ADDR_W-1:0] sh_err_addr;
  logic sh_err_ready;
  tok_t ss_slot_tok;
  logic sr_sh_scrub_go;
  logic sh_scrub_done;
  logic sr_sh_inj_go;
  logic [ERR_TABLE_W-1:0] sr_sh_inj_table;
  logic [LOG_ADDR_W-1:0] sr_sh_inj_addr;
  logic [15:0] sr_sh_inj_bit0;
  logic [15:0] sr_sh_inj_bit1;
  logic sr_sh_inj_two;
  logic sh_inj_done;
  logic pd_ded_valid;
  logic pd_ded_ready;
  logic [ERR_TABLE_W-1:0] pd_ded_table;
  logic [ROW_W-1:0] pd_ded_row;
  logic [STAGE_W-1:0] pd_ded_stage;
  logic [WORD_W-1:0] pd_ded_word;
  logic [POS_W-1:0] pd_ded_pos;
  logic [15:0] pd_ded_age;
  logic rb_done_valid;
  logic [ERR_TABLE_W-1:0] rb_done_table;
  logic [ROW_W-1:0] rb_done_row;
  logic [STAGE_W-1:0] rb_done_stage;
  logic [WORD_W-1:0] rb_done_word;
  logic [POS_W-1:0] rb_done_pos;
  logic rb_tok_valid;
  logic rb_tok_ready;
  tok_t rb_tok_data;

  dw_sr_core u_dut (
      .clk(clk),
      .rst_n(rst_n),
      .acl_init_done(acl_init_done),
      .rg_scrub_en(rg_scrub_en),
      .rg_scrub_ivl(rg_scrub_ivl),
      .rg_inj_go(rg_inj_go),
      .rg_inj_table(rg_inj_table),
      .rg_inj_addr(rg_inj_addr),
      .rg_inj_bit0(rg_inj_bit0),
      .rg_inj_bit1(rg_inj_bit1),
      .rg_inj_two(rg_inj_two),
      .sr_inj_done(sr_inj_done),
      .sr_err_valid(sr_err_valid),
      .sr_err_ded(sr_err_ded),
      .sr_err_table(sr_err_table),
      .sr_err_syndrome(sr_err_syndrome),
      .sr_err_addr(sr_err_addr),
      .sr_drop_valid(sr_drop_valid),
      .sr_scrub_pass(sr_scrub_pass),
      .sr_tok_pri_valid(sr_tok_pri_valid),
      .sr_tok_pri_ready(sr_tok_pri_ready),
      .sr_tok_pri_data(sr_tok_pri_data),
      .sr_tok_bub_valid(sr_tok_bub_valid),
      .sr_tok_bub_ready(sr_tok_bub_ready),
      .sr_tok_bub_data(sr_tok_bub_data),
      .bv_err_valid(bv_err_valid),
      .bv_err_ded(bv_err_ded),
      .bv_err_table(bv_err_table),
      .bv_err_row(bv_err_row),
      .bv_err_stage(bv_err_stage),
      .bv_err_word(bv_err_word),
      .bv_err_bit(bv_err_bit),
      .bv_err_value(bv_err_value),
      .bv_err_syndrome(bv_err_syndrome),
      .at_err_valid(at_err_valid),
      .at_err_ded(at_err_ded),
      .at_err_pos(at_err_pos),
      .at_err_syndrome(at_err_syndrome),
      .at_err_bit(at_err_bit),
      .at_err_value(at_err_value),
      .sh_err_valid(sh_err_valid),
      .sh_err_ded(sh_err_ded),
      .sh_err_table(sh_err_table),
      .sh_err_syndrome(sh_err_syndrome),
      .sh_err_addr(sh_err_addr),
      .sh_err_ready(sh_err_ready),
      .ss_slot_tok(ss_slot_tok),
      .sr_sh_scrub_go(sr_sh_scrub_go),
      .sh_scrub_done(sh_scrub_done),
      .sr_sh_inj_go(sr_sh_inj_go),
      .sr_sh_inj_table(sr_sh_inj_table),
      .sr_sh_inj_addr(sr_sh_inj_addr),
      .sr_sh_inj_bit0(sr_sh_inj_bit0),
      .sr_sh_inj_bit1(sr_sh_inj_bit1),
      .sr_sh_inj_two(sr_sh_inj_two),
      .sh_inj_done(sh_inj_done),
      .pd_ded_valid(pd_ded_valid),
      .pd_ded_ready(pd_ded_ready),
      .pd_ded_table(pd_ded_table),
      .pd_ded_row(pd_ded_row),
      .pd_ded_stage(pd_ded_stage),
      .pd_ded_word(pd_ded_word),
      .pd_ded_pos(pd_ded_pos),
      .pd_ded_age(pd_ded_age),
      .rb_done_valid(rb_done_valid),
      .rb_done_table(rb_done_table),
      .rb_done_row(rb_done_row),
      .rb_done_stage(rb_done_stage),
      .rb_done_word(rb_done_word),
      .rb_done_pos(rb_done_pos),
      .rb_tok_valid(rb_tok_valid),
      .rb_tok_ready(rb_tok_ready),
      .rb_tok_data(rb_tok_data)
  );

  always #5 clk = ~clk;

  // ==========================================================================
  // Expected formats
  // ==========================================================================

  function automatic logic [LOG_ADDR_W-1:0] array_addr(int row, int stage, int word);
    return LOG_ADDR_W'((row << ROW_LSB) | (stage << STAGE_LSB) | word);
  endfunction

  function automatic logic [LOG_ADDR_W-1:0] valid_addr(int row, int vword);
    return LOG_ADDR_W'((row << ROW_LSB) | vword);
  endfunction

  function automatic tok_t wb_token(logic [ERR_TABLE_W-1:0] table_id, int row, int stage, int word,
                                    int pos, int bit_index, logic value);
    tok_t t;
    t = '0;
    t[TOK_KIND_W-1:0] = TK_SECWB;
    t[TW_TABLE+:ERR_TABLE_W] = table_id;
    if (table_id == ET_ACTION) begin
      t[TW_POS+:POS_W] = POS_W'(pos);
    end else begin
      t[TW_ROW+:ROW_W]   = ROW_W'(row);
      t[TW_WORD+:WORD_W] = WORD_W'(word);
      if (table_id == ET_ARRAY) t[TW_STAGE+:STAGE_W] = STAGE_W'(stage);
    end
    t[TW_BIT+:WB_BIT_W] = WB_BIT_W'(bit_index);
    t[TW_VALUE] = value;
    return t;
  endfunction

  function automatic tok_t inj_token(logic [ERR_TABLE_W-1:0] table_id, int row, int stage, int word,
                                     int pos, int bit0, int bit1, logic two);
    tok_t t;
    t = '0;
    t[TOK_KIND_W-1:0] = TK_INJ;
    t[TI_TABLE+:ERR_TABLE_W] = table_id;
    if (table_id == ET_ACTION) begin
      t[TI_POS+:POS_W] = POS_W'(pos);
    end else begin
      t[TI_ROW+:ROW_W]   = ROW_W'(row);
      t[TI_WORD+:WORD_W] = WORD_W'(word);
      if (table_id == ET_ARRAY) t[TI_STAGE+:STAGE_W] = STAGE_W'(stage);
    end
    t[TI_BIT0+:WB_BIT_W] = WB_BIT_W'(bit0);
    t[TI_BIT1+:WB_BIT_W] = WB_BIT_W'(bit1);
    t[TI_TWO] = two;
    return t;
  endfunction

  // ==========================================================================
  // Monitors
  // ==========================================================================

  int cycle;
  int errors;
  int checks;
  report_t reports[$];
  report_t drops[$];
  int sh_taken_count;
  logic sh_taken;
  token_t pri_tokens[$];
  token_t bub_tokens[$];
  handoff_t handoffs[$];
  int scrub_go_cycles[$];
  int pass_cycles[$];
  int inj_done_cycles[$];
  int sh_inj_cycles[$];
  int inj_shown_cycle = -1;
  int last_gap_accept;
  int pri_after_gap;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    sh_taken <= rst_n && sh_err_valid && sh_err_ready;
    if (rst_n) begin
      if (sh_err_valid && sh_err_ready) sh_taken_count <= sh_taken_count + 1;
      if (sr_drop_valid) begin
        report_t r;
        r.cycle = cycle;
        r.ded = sr_err_ded;
        r.table_id = sr_err_table;
        r.syndrome = sr_err_syndrome;
        r.addr = sr_err_addr;
        drops.push_back(r);
      end
      if (sr_err_valid) begin
        report_t r;
        r.cycle = cycle;
        r.ded = sr_err_ded;
        r.table_id = sr_err_table;
        r.syndrome = sr_err_syndrome;
        r.addr = sr_err_addr;
        reports.push_back(r);
      end
      if (sr_tok_pri_valid && sr_tok_pri_ready) begin
        token_t t;
        t.cycle = cycle;
        t.data  = sr_tok_pri_data;
        pri_tokens.push_back(t);
      end
      if (sr_tok_bub_valid && sr_tok_bub_ready) begin
        token_t t;
        t.cycle = cycle;
        t.data  = sr_tok_bub_data;
        bub_tokens.push_back(t);
        if (sr_tok_bub_data[TOK_KIND_W-1:0] == TK_INJ &&
            sr_tok_bub_data[TI_TABLE+:ERR_TABLE_W] == ET_ARRAY)
          last_gap_accept = cycle;
      end
      if (sr_tok_pri_valid && sr_tok_pri_ready && cycle == last_gap_accept + 1) pri_after_gap++;
      if (sr_tok_bub_valid && sr_tok_bub_data[TOK_KIND_W-1:0] == TK_INJ && inj_shown_cycle < 0)
        inj_shown_cycle = cycle;
      if (pd_ded_valid && pd_ded_ready) begin
        handoff_t h;
        h.cycle = cycle;
        h.table_id = pd_ded_table;
        h.row = pd_ded_row;
        h.stage = pd_ded_stage;
        h.word = pd_ded_word;
        h.pos = pd_ded_pos;
        h.age = pd_ded_age;
        handoffs.push_back(h);
      end
      if (sr_sh_scrub_go) scrub_go_cycles.push_back(cycle);
      if (sr_scrub_pass) pass_cycles.push_back(cycle);
      if (sr_inj_done) inj_done_cycles.push_back(cycle);
      if (sr_sh_inj_go) sh_inj_cycles.push_back(cycle);
    end
  end

  // ==========================================================================
  // Neighbour models
  // ==========================================================================

  // Rebuild engine: answers every hand-off RB_DELAY cycles later
  handoff_t rb_pending[$];
  int pri_mode;
  int bub_mode;
  int pd_mode;

  always @(posedge clk) begin
    if (rst_n && pd_ded_valid && pd_ded_ready) begin
      handoff_t h;
      h.cycle = cycle + RB_DELAY;
      h.table_id = pd_ded_table;
      h.row = pd_ded_row;
      h.stage = pd_ded_stage;
      h.word = pd_ded_word;
      h.pos = pd_ded_pos;
      rb_pending.push_back(h);
    end
  end

  always @(posedge clk) begin
    #1;
    rb_done_valid = 1'b0;
    if (rb_pending.size() != 0 && rb_pending[0].cycle <= cycle) begin
      handoff_t h;
      h = rb_pending.pop_front();
      rb_done_valid = 1'b1;
      rb_done_table = h.table_id;
      rb_done_row = h.row;
      rb_done_stage = h.stage;
      rb_done_word = h.word;
      rb_done_pos = h.pos;
    end
    // Like the scheduler, no token is taken in the slot after an array
    // injection
    sr_tok_pri_ready = (last_gap_accept != cycle - 1) &&
        ((pri_mode == 1) || (pri_mode == 2 && $urandom_range(0, 1) == 0));
    sr_tok_bub_ready = (last_gap_accept != cycle - 1) &&
        ((bub_mode == 1) || (bub_mode == 2 && $urandom_range(0, 1) == 0) ||
        (bub_mode == 3 && cycle % 8 == 0));
    pd_ded_ready = (pd_mode == 1) || (pd_mode == 2 && $urandom_range(0, 1) == 0);
  end

  // Shadow side: a sweep ends SH_SWEEP cycles after it starts, an injection
  // SH_INJ_DELAY cycles after it is asked for
  int sh_sweep_end;
  int sh_inj_end;

  always @(posedge clk) begin
    #1;
    sh_scrub_done = 1'b0;
    sh_inj_done   = 1'b0;
    if (!rst_n) begin
      sh_sweep_end = -1;
      sh_inj_end   = -1;
    end else begin
      if (sr_sh_scrub_go) sh_sweep_end = cycle + SH_SWEEP;
      if (sr_sh_inj_go) sh_inj_end = cycle + SH_INJ_DELAY;
      if (cycle == sh_sweep_end) sh_scrub_done = 1'b1;
      if (cycle == sh_inj_end) sh_inj_done = 1'b1;
    end
  end

  // ==========================================================================
  // Stimulus helpers
  // ==========================================================================

  task automatic tick(int n = 1);
    repeat (n) @(posedge clk);
    #2;
  endtask

  task automatic clear_inputs();
    bv_err_valid = 1'b0;
    at_err_valid = 1'b0;
    sh_err_valid = 1'b0;
    rg_inj_go = 1'b0;
    ss_slot_tok = '0;
    rb_tok_valid = 1'b0;
  endtask

  task automatic set_bv(logic [ERR_TABLE_W-1:0] table_id, int row, int stage, int word,
                        int bit_index, logic value, int syndrome, logic ded);
    bv_err_valid = 1'b1;
    bv_err_ded = ded;
    bv_err_table = table_id;
    bv_err_row = ROW_W'(row);
    bv_err_stage = STAGE_W'(stage);
    bv_err_word = WORD_W'(word);
    bv_err_bit = WB_BIT_W'(bit_index);
    bv_err_value = value;
    bv_err_syndrome = ARR_CHK_W'(syndrome);
  endtask

  task automatic set_at(int pos, int bit_index, logic value, int syndrome, logic ded);
    at_err_valid = 1'b1;
    at_err_ded = ded;
    at_err_pos = POS_W'(pos);
    at_err_bit = WB_BIT_W'(bit_index);
    at_err_value = value;
    at_err_syndrome = AT_CHK_W'(syndrome);
  endtask

  task automatic set_sh(logic [ERR_TABLE_W-1:0] table_id, int addr, int syndrome, logic ded);
    sh_err_valid = 1'b1;
    sh_err_ded = ded;
    sh_err_table = table_id;
    sh_err_addr = LOG_ADDR_W'(addr);
    sh_err_syndrome = LOG_SYN_W'(syndrome);
  endtask

  task automatic pulse_bv(logic [ERR_TABLE_W-1:0] table_id, int row, int stage, int word,
                          int bit_index, logic value, int syndrome, logic ded);
    set_bv(table_id, row, stage, word, bit_index, value, syndrome, ded);
    tick();
    bv_err_valid = 1'b0;
  endtask

  task automatic fail(string text);
    errors++;
    if (errors < 30) $display("ERROR cycle %0d: %s", cycle, text);
  endtask

  task automatic expect_report(int index, logic ded, logic [ERR_TABLE_W-1:0] table_id,
                               logic [LOG_ADDR_W-1:0] addr, int syndrome, string label);
    checks++;
    if (index >= reports.size()) begin
      fail($sformatf("%s: report %0d missing", label, index));
      return;
    end
    if (reports[index].ded !== ded || reports[index].table_id !== table_id ||
        reports[index].addr !== addr || reports[index].syndrome !== LOG_SYN_W'(syndrome))
      fail($sformatf(
           "%s: report ded %b table %0d addr %h syn %h, expected %b %0d %h %h",
           label,
           reports[index].ded,
           reports[index].table_id,
           reports[index].addr,
           reports[index].syndrome,
           ded,
           table_id,
           addr,
           syndrome
           ));
  endtask

  task automatic expect_count(string label, int seen, int wanted);
    checks++;
    if (seen != wanted) fail($sformatf("%s: %0d seen, %0d expected", label, seen, wanted));
  endtask

  // A set of expected tokens, in any order
  task automatic expect_tokens(string label, ref token_t seen[$], input tok_t wanted[$]);
    checks++;
    if (seen.size() != wanted.size()) begin
      fail($sformatf("%s: %0d tokens, %0d expected", label, seen.size(), wanted.size()));
      return;
    end
    foreach (wanted[i]) begin
      int found;
      found = -1;
      foreach (seen[j]) if (seen[j].data === wanted[i]) found = j;
      if (found < 0) fail($sformatf("%s: token %h not sent", label, wanted[i]));
    end
  endtask

  task automatic flush_monitors();
    reports.delete();
    drops.delete();
    pri_tokens.delete();
    bub_tokens.delete();
    handoffs.delete();
    scrub_go_cycles.delete();
    pass_cycles.delete();
    inj_done_cycles.delete();
    sh_inj_cycles.delete();
  endtask

  // Let every entry write back and retire
  task automatic settle();
    pri_mode = 1;
    pd_mode  = 1;
    tick(HOLD + RB_DELAY + 40);
    flush_monitors();
  endtask

  task automatic reset_dut();
    rst_n = 1'b0;
    acl_init_done = 1'b0;
    clear_inputs();
    tick(3);
    rst_n = 1'b1;
    tick(5);
    acl_init_done = 1'b1;
    flush_monitors();
  endtask

  // ==========================================================================
  // Tests
  // ==========================================================================

  // One upset read by every lookup: one report and one write-back
  task automatic test_merge();
    tok_t wanted  [$];
    int   arrival;
    $display("merge of repeats");
    pri_mode = 0;
    for (int i = 0; i < 60; i++) begin
      set_bv(ET_ARRAY, 1, 5, 3, 17, 1'b1, 'h123 & ((1 << ARR_CHK_W) - 1), 1'b0);
      tick();
    end
    bv_err_valid = 1'b0;
    expect_count("reports of 60 repeats", reports.size(), 1);
    expect_report(0, 1'b0, ET_ARRAY, array_addr(1, 5, 3), 'h123 & ((1 << ARR_CHK_W) - 1), "repeat");
    expect_count("write-backs before the port is ready", pri_tokens.size(), 0);
    pri_mode = 1;
    tick(5);
    wanted.push_back(wb_token(ET_ARRAY, 1, 5, 3, 0, 17, 1'b1));
    expect_tokens("write-back", pri_tokens, wanted);

    // Reads in flight after the write-back still merge
    for (int i = 0; i < HOLD / 2; i++) begin
      set_bv(ET_ARRAY, 1, 5, 3, 17, 1'b1, 'h123 & ((1 << ARR_CHK_W) - 1), 1'b0);
      tick();
    end
    bv_err_valid = 1'b0;
    expect_count("reports after the write-back", reports.size(), 1);
    expect_count("write-backs after repeats", pri_tokens.size(), 1);

    // A new upset of the word after the window is a new error
    tick(HOLD + 10);
    arrival = cycle;
    pulse_bv(ET_ARRAY, 1, 5, 3, 17, 1'b1, 5, 1'b0);
    tick(5);
    expect_count("reports of a later error", reports.size(), 2);
    checks++;
    if (reports.size() == 2 && reports[1].cycle - arrival > 4)
      fail($sformatf("report %0d cycles after the event", reports[1].cycle - arrival));
    expect_count("write-backs of a later error", pri_tokens.size(), 2);
    settle();
  endtask

  // Distinct words of every table, formats of reports and tokens
  task automatic test_formats();
    tok_t wanted[$];
    int   vword;
    $display("report and write-back formats");
    pri_mode = 2;
    vword = (VWORDS > 1) ? VWORDS - 1 : 0;
    pulse_bv(ET_ARRAY, ROWS - 1, STAGES - 1, WORDS - 1, ARR_CW_W - 1, 1'b0, 'h201, 1'b0);
    pulse_bv(ET_VALID, 2 % ROWS, 0, vword, VAL_DATA_W + 2, 1'b1, 'h44, 1'b0);
    set_at(POSITIONS - 3, AT_DATA_W + 1, 1'b1, 'h82, 1'b0);
    tick();
    at_err_valid = 1'b0;
    set_sh(ET_SHADOW, 'h80_0123, 'h7f, 1'b0);
    tick();
    sh_err_valid = 1'b0;
    set_sh(ET_PRIO, (1 << 16) | (1 << ROW_LSB), 'h21, 1'b0);
    tick();
    sh_err_valid = 1'b0;
    tick(20);
    expect_count("reports", reports.size(), 5);
    expect_report(0, 1'b0, ET_ARRAY, array_addr(ROWS - 1, STAGES - 1, WORDS - 1),
                  'h201 & ((1 << ARR_CHK_W) - 1), "array");
    expect_report(1, 1'b0, ET_VALID, valid_addr(2 % ROWS, vword), 'h44 & ((1 << ARR_CHK_W) - 1),
                  "valid");
    expect_report(2, 1'b0, ET_ACTION, LOG_ADDR_W'(POSITIONS - 3), 'h82, "action");
    expect_report(3, 1'b0, ET_SHADOW, 'h80_0123, 'h7f, "shadow");
    expect_report(4, 1'b0, ET_PRIO, (1 << 16) | (1 << ROW_LSB), 'h21, "row bounds");
    wanted.push_back(wb_token(ET_ARRAY, ROWS - 1, STAGES - 1, WORDS - 1, 0, ARR_CW_W - 1, 1'b0));
    wanted.push_back(wb_token(ET_VALID, 2 % ROWS, 0, vword, 0, VAL_DATA_W + 2, 1'b1));
    wanted.push_back(wb_token(ET_ACTION, 0, 0, 0, POSITIONS - 3, AT_DATA_W + 1, 1'b1));
    expect_tokens("write-backs, none for the shadow side", pri_tokens, wanted);
    settle();
  endtask

  // Three sources in one cycle: the array's report first, the shadow side's
  // from its queue next, and the action table's found again by a later read
  task automatic test_sources();
    $display("one report per cycle");
    pri_mode = 1;
    set_bv(ET_ARRAY, 0, 1, 2, 3, 1'b1, 9, 1'b0);
    set_at(7, 4, 1'b0, 'h85, 1'b0);
    set_sh(ET_RIDMAP, 12, 'h33, 1'b0);
    tick();
    clear_inputs();
    tick(4);
    expect_count("reports of three sources in one cycle", reports.size(), 2);
    expect_report(0, 1'b0, ET_ARRAY, array_addr(0, 1, 2), 9, "first source");
    expect_report(1, 1'b0, ET_RIDMAP, 12, 'h33, "shadow side from its queue");
    set_at(7, 4, 1'b0, 'h85, 1'b0);
    tick();
    clear_inputs();
    set_sh(ET_RIDMAP, 12, 'h33, 1'b0);
    tick();
    clear_inputs();
    tick(4);
    expect_count("reports once found again", reports.size(), 3);
    expect_report(2, 1'b0, ET_ACTION, 7, 'h85, "action again");
    settle();
  endtask

  // A full table drops the event and starts an array scrub walk
  task automatic test_overflow();
    int   words_seen;
    logic in_order;
    $display("overflow");
    pri_mode = 0;
    bub_mode = 1;
    for (int i = 0; i < ENTRIES + 2; i++)
      pulse_bv(ET_ARRAY, i % ROWS, i / ROWS, 1, 2, 1'b1, 3, 1'b0);
    tick(WORDS + 10);
    expect_count("reports with a full table", reports.size(), ENTRIES);
    expect_count("words counted as dropped with a full table", drops.size(), 2);
    words_seen = 0;
    in_order   = 1'b1;
    foreach (bub_tokens[i]) begin
      if (bub_tokens[i].data[TOK_KIND_W-1:0] != TK_SCRUB) in_order = 1'b0;
      else begin
        if (int'(bub_tokens[i].data[TS_WORD+:WORD_W]) != words_seen % WORDS) in_order = 1'b0;
        words_seen++;
      end
    end
    checks++;
    if (!in_order) fail("overflow walk is not array scrub reads of words 0 up");
    checks++;
    if (words_seen < WORDS || words_seen > 2 * WORDS)
      fail($sformatf(
           "overflow walk read %0d words, expected %0d or %0d", words_seen, WORDS, 2 * WORDS));
    expect_count("passes ended by an overflow walk", pass_cycles.size(), 0);

    // A shadow-side report waits for a free entry instead of being dropped
    set_sh(ET_SHADOW, 'h80_0042, 'h19, 1'b1);
    tick();
    clear_inputs();
    tick(10);
    expect_count("shadow report while the table is full", reports.size(), ENTRIES);
    pri_mode = 1;
    tick(ENTRIES + 4);
    expect_count("write-backs after overflow", pri_tokens.size(), ENTRIES);
    tick(HOLD + 8);
    expect_count("shadow report once an entry is free", reports.size(), ENTRIES + 1);
    expect_report(ENTRIES, 1'b1, ET_SHADOW, 'h80_0042, 'h19, "waiting shadow report");
    bub_mode = 0;
    settle();
  endtask

  // Fill every entry with array single-bit errors that are not written back
  task automatic fill_table();
    pri_mode = 0;
    for (int i = 0; i < ENTRIES; i++) pulse_bv(ET_ARRAY, i % ROWS, i / ROWS, 2, 1, 1'b0, 5, 1'b0);
    tick(4);
    expect_count("entries filled", reports.size(), ENTRIES);
  endtask

  task automatic expect_drop(int index, logic ded, logic [ERR_TABLE_W-1:0] table_id,
                             logic [LOG_ADDR_W-1:0] addr, int syndrome, string label);
    checks++;
    if (index >= drops.size()) begin
      fail($sformatf("%s: dropped count %0d missing", label, index));
      return;
    end
    if (drops[index].ded !== ded || drops[index].table_id !== table_id ||
        drops[index].addr !== addr)
      fail($sformatf(
           "%s: counted ded %b table %0d addr %h, expected %b %0d %h",
           label,
           drops[index].ded,
           drops[index].table_id,
           drops[index].addr,
           ded,
           table_id,
           addr
           ));
  endtask

  // Section 11.3: a new array or action word that finds all 8 entries in use
  // is counted at once, with no entry and no log entry. A read of the word
  // refused last is not counted again while the table stays full, a word
  // refused before another one is counted once more, and a read that finds
  // an entry free logs and counts the word once more.
  task automatic test_full_count();
    logic [LOG_ADDR_W-1:0] word_a;
    $display("full table counts");
    flush_monitors();
    bub_mode = 1;
    fill_table();
    word_a = array_addr(0, 0, 3);

    pulse_bv(ET_ARRAY, 0, 0, 3, 4, 1'b1, 'h15, 1'b0);
    tick(2);
    expect_count("refused word counted at once", drops.size(), 1);
    expect_drop(0, 1'b0, ET_ARRAY, word_a, 'h15, "refused array word");
    for (int i = 0; i < 3; i++) pulse_bv(ET_ARRAY, 0, 0, 3, 4, 1'b1, 'h15, 1'b0);
    tick(2);
    expect_count("word refused last read again", drops.size(), 1);

    set_at(9, 6, 1'b0, 'h41, 1'b1);
    tick();
    clear_inputs();
    tick(2);
    expect_count("second refused word counted", drops.size(), 2);
    expect_drop(1, 1'b1, ET_ACTION, LOG_ADDR_W'(9), 'h41, "refused action word");
    set_at(9, 6, 1'b0, 'h41, 1'b1);
    tick();
    clear_inputs();
    tick(2);
    expect_count("action word refused last read again", drops.size(), 2);

    pulse_bv(ET_ARRAY, 0, 0, 3, 4, 1'b1, 'h15, 1'b0);
    tick(2);
    expect_count("earlier refused word counted once more", drops.size(), 3);
    expect_drop(2, 1'b0, ET_ARRAY, word_a, 'h15, "earlier refused word");
    pulse_bv(ET_ARRAY, 0, 0, 3, 4, 1'b1, 'h15, 1'b0);
    tick(2);
    expect_count("it is then the word refused last", drops.size(), 3);
    expect_count("no log entry while the table is full", reports.size(), ENTRIES);
    expect_count("no write-back of a refused word", pri_tokens.size(), 0);

    // Entries free 128 cycles after their write-backs
    pri_mode = 1;
    tick(ENTRIES + HOLD + 10);
    expect_count("write-backs of the entries", pri_tokens.size(), ENTRIES);
    pulse_bv(ET_ARRAY, 0, 0, 3, 4, 1'b1, 'h15, 1'b0);
    tick(4);
    expect_count("refused word logged once an entry is free", reports.size(), ENTRIES + 1);
    expect_report(ENTRIES, 1'b0, ET_ARRAY, word_a, 'h15, "refused word logged");
    expect_count("logged word not counted as dropped", drops.size(), 3);
    tick(4);
    expect_count("refused word written back", pri_tokens.size(), ENTRIES + 1);
    bub_mode = 0;
    settle();
  endtask

  // Present one shadow report and hold it until the queue takes it. Returns
  // the cycles it was held past its first offer.
  task automatic send_sh(logic [ERR_TABLE_W-1:0] table_id, int addr, int syndrome, logic ded,
                         int limit, output int held);
    int taken_before;
    taken_before = sh_taken_count;
    held = 0;
    set_sh(table_id, addr, syndrome, ded);
    tick();
    while (sh_taken_count == taken_before && held < limit) begin
      held++;
      tick();
    end
    if (sh_taken_count != taken_before) sh_err_valid = 1'b0;
  endtask

  // Section 11.3: while the shadow queue is full the shadow side holds its
  // next report, and no shadow report is lost
  task automatic test_sh_queue();
    int held;
    int reports_before;
    $display("shadow queue back-pressure");
    flush_monitors();
    bub_mode = 1;
    fill_table();

    // New shadow words wait at the head of the queue for an entry, so four
    // fill the queue at once
    for (int k = 0; k < 4; k++) begin
      send_sh(ET_SHADOW, 'h80_0100 + 8 * k, 'h10 + k, k == 2, 4, held);
      expect_count($sformatf("shadow report %0d taken at once", k), held, 0);
    end
    send_sh(ET_SHADOW, 'h80_0100 + 8 * 4, 'h14, 1'b1, 30, held);
    checks++;
    if (held != 30 || !sh_err_valid || sh_err_ready)
      fail($sformatf("fifth shadow report not held (held %0d, ready %b)", held, sh_err_ready));
    expect_count("shadow reports logged with the table full", reports.size(), ENTRIES);
    expect_count("shadow reports counted as dropped", drops.size(), 0);

    // Entries free after their write-backs, and the held report is taken
    pri_mode = 1;
    held = 0;
    while (!sh_taken && held < ENTRIES + HOLD + 40) begin
      held++;
      tick();
    end
    sh_err_valid = 1'b0;
    checks++;
    if (!sh_taken) fail("held shadow report never taken");
    send_sh(ET_RIDMAP, 77, 'h15, 1'b0, 4, held);
    expect_count("shadow report after the queue drained", held, 0);
    tick(20);
    reports_before = ENTRIES;
    expect_count("every shadow report logged", reports.size(), ENTRIES + 6);
    for (int k = 0; k < 5; k++)
      expect_report(reports_before + k, k == 2 || k == 4, ET_SHADOW, 'h80_0100 + 8 * k, 'h10 + k,
                    $sformatf("shadow report %0d", k));
    expect_report(reports_before + 5, 1'b0, ET_RIDMAP, 77, 'h15, "shadow report after drain");
    expect_count("shadow reports never counted as dropped", drops.size(), 0);
    bub_mode = 0;
    settle();
  endtask

  // Double-bit errors go to the rebuild engine and retire on its answer
  task automatic test_ded();
    int arrival;
    $display("double-bit errors");
    pri_mode = 1;
    pd_mode  = 0;
    arrival  = cycle;
    pulse_bv(ET_ARRAY, 1, 2, 3, 0, 1'b0, 'h0c, 1'b1);
    for (int i = 0; i < 30; i++) pulse_bv(ET_ARRAY, 1, 2, 3, 0, 1'b0, 'h0c, 1'b1);
    pd_mode = 1;
    tick(4);
    expect_count("reports of a repeated double-bit error", reports.size(), 1);
    expect_report(0, 1'b1, ET_ARRAY, array_addr(1, 2, 3), 'h0c, "array DED");
    expect_count("hand-offs", handoffs.size(), 1);
    if (handoffs.size() == 1) begin
      checks++;
      if (handoffs[0].table_id != ET_ARRAY || handoffs[0].row != 1 || handoffs[0].stage != 2 ||
          handoffs[0].word != 3)
        fail("array hand-off fields");
      checks++;
      if (handoffs[0].age < 28 || handoffs[0].age > handoffs[0].cycle - arrival)
        fail($sformatf(
             "hand-off age %0d after %0d cycles", handoffs[0].age, handoffs[0].cycle - arrival));
    end
    expect_count("write-backs of a double-bit error", pri_tokens.size(), 0);

    // Repeats until the rebuild and through the window after it merge
    for (int i = 0; i < RB_DELAY + HOLD / 2; i++) pulse_bv(ET_ARRAY, 1, 2, 3, 0, 1'b0, 'h0c, 1'b1);
    expect_count("reports during the rebuild", reports.size(), 1);
    tick(HOLD);
    pulse_bv(ET_ARRAY, 1, 2, 3, 0, 1'b0, 'h0c, 1'b1);
    tick(4);
    expect_count("reports after the rebuild", reports.size(), 2);
    expect_count("hand-offs after the rebuild", handoffs.size(), 2);

    // Valid and action words are handed off, shadow-side errors are not
    pulse_bv(ET_VALID, ROWS - 1, 0, 0, 0, 1'b0, 'h30, 1'b1);
    set_at(SLOTS + 5, 0, 1'b0, 'h06, 1'b1);
    tick();
    clear_inputs();
    set_sh(ET_SHADOW, 'h55, 'h18, 1'b1);
    tick();
    clear_inputs();
    tick(6);
    expect_count("reports of valid, action and shadow DEDs", reports.size(), 5);
    expect_count("hand-offs of valid and action DEDs", handoffs.size(), 4);
    if (handoffs.size() == 4) begin
      checks++;
      if (handoffs[2].table_id != ET_VALID || handoffs[2].row != ROWS - 1 || handoffs[2].word != 0)
        fail("valid hand-off fields");
      checks++;
      if (handoffs[3].table_id != ET_ACTION || handoffs[3].pos != SLOTS + 5 || handoffs[3].row != 1)
        fail("action hand-off fields");
    end
    settle();
  endtask

  // A second flipped bit in a word waiting for its write-back. A write-back
  // not yet shown is dropped; one already shown goes first, then the
  // rebuild hand-off.
  task automatic test_upgrade();
    $display("single then double error in one word");
    pri_mode = 0;
    pd_mode  = 1;
    pulse_bv(ET_ARRAY, 0, 3, 1, 40, 1'b1, 'h1a, 1'b0);
    pulse_bv(ET_ARRAY, 0, 2, 1, 41, 1'b0, 'h1b, 1'b0);
    tick(3);
    pulse_bv(ET_ARRAY, 0, 2, 1, 0, 1'b0, 'h06, 1'b1);
    pulse_bv(ET_ARRAY, 0, 2, 1, 41, 1'b0, 'h1b, 1'b0);
    pulse_bv(ET_ARRAY, 0, 3, 1, 0, 1'b0, 'h07, 1'b1);
    pulse_bv(ET_ARRAY, 0, 3, 1, 40, 1'b1, 'h1a, 1'b0);
    tick(4);
    expect_count("hand-offs while a shown write-back waits", handoffs.size(), 1);
    pri_mode = 1;
    tick(6);
    expect_count("reports of single then double", reports.size(), 4);
    expect_report(2, 1'b1, ET_ARRAY, array_addr(0, 2, 1), 'h06, "upgrade, write-back not shown");
    expect_report(3, 1'b1, ET_ARRAY, array_addr(0, 3, 1), 'h07, "upgrade, write-back shown");
    expect_count("hand-offs of the upgraded entries", handoffs.size(), 2);
    expect_count("write-backs of the upgraded entries", pri_tokens.size(), 1);
    if (pri_tokens.size() == 1 && handoffs.size() == 2) begin
      checks++;
      if (pri_tokens[0].data !== wb_token(ET_ARRAY, 0, 3, 1, 0, 40, 1'b1))
        fail($sformatf("write-back of the upgraded entries %h", pri_tokens[0].data));
      checks++;
      if (handoffs[0].stage != 2 || handoffs[1].stage != 3)
        fail("hand-offs of the upgraded entries out of order");
      checks++;
      if (handoffs[1].cycle <= pri_tokens[0].cycle)
        fail("hand-off before the shown write-back was taken");
    end
    settle();
  endtask

  // Section 11.3: a shadow-side entry frees 128 cycles after its last
  // report. A single-bit report of a row bound or free bitmap word is
  // followed by a double-bit report of the same word, and repeats of the
  // double-bit error merge until the window after the second report ends.
  task automatic test_sh_upgrade();
    int held;
    int delays[3] = '{1, 20, 40};
    int addrs [3] = '{'h01_0000, 'h02_0000, 'h01_0000};
    $display("shadow single then double error in one word");
    pri_mode = 1;
    pd_mode  = 1;
    bub_mode = 0;
    foreach (delays[k]) begin
      int second;
      string label;
      label = $sformatf("shadow upgrade after %0d cycles", delays[k]);
      flush_monitors();
      send_sh(ET_PRIO, addrs[k], 'h03, 1'b0, 4, held);
      expect_count({label, ", single-bit report held"}, held, 0);
      tick(delays[k]);
      send_sh(ET_PRIO, addrs[k], 'h41, 1'b1, 4, held);
      expect_count({label, ", double-bit report held"}, held, 0);
      tick(4);
      expect_count({label, ", reports"}, reports.size(), 2);
      if (reports.size() != 2) begin
        settle();
        continue;
      end
      expect_report(0, 1'b0, ET_PRIO, addrs[k], 'h03, {label, ", single"});
      expect_report(1, 1'b1, ET_PRIO, addrs[k], 'h41, {label, ", double"});
      second = reports[1].cycle;

      // A repeat late in the window of the second report merges, and one
      // after that window is logged again
      tick(second + HOLD - 20 - cycle);
      send_sh(ET_PRIO, addrs[k], 'h41, 1'b1, 4, held);
      tick(4);
      expect_count({label, ", repeat inside the window"}, reports.size(), 2);

      tick(second + HOLD + 10 - cycle);
      send_sh(ET_PRIO, addrs[k], 'h41, 1'b1, 4, held);
      tick(4);
      expect_count({label, ", repeat after the window"}, reports.size(), 3);
      if (reports.size() == 3)
        expect_report(2, 1'b1, ET_PRIO, addrs[k], 'h41, {label, ", repeat after the window"});
      settle();
    end
  endtask

  // A write to the word before the write-back is shown drops the write-back.
  // A write-back already shown stays on the port and is sent.
  task automatic test_snoop();
    tok_t wanted[$];
    tok_t col_even;
    tok_t col_odd;
    tok_t act;
    $display("write-back dropped after a write");
    pri_mode = 0;
    pulse_bv(ET_ARRAY, 2 % ROWS, 7 % STAGES, 5 % WORDS, 11, 1'b0, 'h2b, 1'b0);
    pulse_bv(ET_ARRAY, 3 % ROWS, 7 % STAGES, 5 % WORDS, 12, 1'b1, 'h2c, 1'b0);
    set_at(9, 3, 1'b1, 'h83, 1'b0);
    tick();
    clear_inputs();
    tick(3);
    checks++;
    if (!sr_tok_pri_valid || sr_tok_pri_data !== wb_token(
            ET_ARRAY, 2 % ROWS, 7 % STAGES, 5 % WORDS, 0, 11, 1'b0
        ))
      fail("first write-back not shown");

    // column writes of the pair of rows 2 and 3, odd row then even row,
    // same word, and an action write of the position
    col_odd = '0;
    col_odd[TOK_KIND_W-1:0] = TK_COL;
    col_odd[TC_PAIR+:PAIR_W] = PAIR_W'((2 % ROWS) / 2);
    col_odd[TC_ROWEN+:2] = 2'b10;
    col_odd[TC_WORD+:WORD_W] = WORD_W'(5 % WORDS);
    col_even = col_odd;
    col_even[TC_ROWEN+:2] = 2'b01;
    act = '0;
    act[TOK_KIND_W-1:0] = TK_ACT;
    act[TA_POS+:POS_W] = POS_W'(9);
    ss_slot_tok = col_odd;
    tick();
    ss_slot_tok = act;
    tick();
    ss_slot_tok = col_even;
    tick();
    ss_slot_tok = '0;
    pri_mode = 1;
    tick(6);
    wanted.push_back(wb_token(ET_ARRAY, 2 % ROWS, 7 % STAGES, 5 % WORDS, 0, 11, 1'b0));
    expect_tokens("write-backs left after writes", pri_tokens, wanted);
    settle();
  endtask

  // Rebuild tokens go ahead of write-backs and a waiting token stays put
  task automatic send_rb(tok_t rb_token);
    while (!rb_tok_ready) tick();
    tick();
    rb_tok_valid = 1'b0;
  endtask

  function automatic tok_t col_token(int row, int word);
    tok_t t;
    t = '0;
    t[TOK_KIND_W-1:0] = TK_COL;
    t[TC_PAIR+:PAIR_W] = PAIR_W'(row / 2);
    t[TC_ROWEN+(row%2)] = 1'b1;
    t[TC_WORD+:WORD_W] = WORD_W'(word);
    return t;
  endfunction

  // Section 11.3: a write that enters the slot stream after the error is
  // reported and before its write-back is offered drops the write-back, and
  // one that enters while the write-back is offered does not
  task automatic test_snoop_timing();
    tok_t wb;
    tok_t wb_other;
    tok_t rb_token;
    tok_t wanted[$];
    int dropped;
    int kept;
    $display("writes around the offer of a write-back");
    dropped = 0;
    kept = 0;
    for (int delay = 0; delay < 4; delay++) begin
      bit shown;
      int waited;
      int sent;
      wb = wb_token(ET_ARRAY, 1, 4 % STAGES, delay % WORDS, 0, 20 + delay, 1'b1);
      pri_mode = 0;
      shown = 1'b0;
      pulse_bv(ET_ARRAY, 1, 4 % STAGES, delay % WORDS, 20 + delay, 1'b1, 'h31, 1'b0);
      waited = 0;
      while (!sr_err_valid && waited < 10) begin
        shown |= sr_tok_pri_valid && sr_tok_pri_data === wb;
        tick();
        waited++;
      end
      checks++;
      if (!sr_err_valid) fail("no report of the error");
      for (int i = 0; i < delay; i++) begin
        shown |= sr_tok_pri_valid && sr_tok_pri_data === wb;
        tick();
      end
      shown |= sr_tok_pri_valid && sr_tok_pri_data === wb;
      ss_slot_tok = col_token(1, delay % WORDS);
      tick();
      ss_slot_tok = '0;
      pri_mode = 1;
      tick(8);
      sent = 0;
      foreach (pri_tokens[i]) if (pri_tokens[i].data === wb) sent++;
      expect_count($sformatf(
                   "write-back after a write %0d cycles after the report, shown %0b", delay, shown),
                   sent, shown ? 1 : 0);
      if (shown) kept++;
      else dropped++;
      settle();
    end
    checks++;
    if (dropped == 0 || kept == 0)
      fail($sformatf("writes fell %0d times before and %0d times after the offer", dropped, kept));

    // A write-back that waits behind a rebuild token is not offered yet, so
    // a write to its word drops it. A write to the word of a second entry
    // that waits behind it drops only that one.
    rb_token = '0;
    rb_token[TOK_KIND_W-1:0] = TK_FLAG;
    rb_token[TF_ROW+:ROW_W] = ROW_W'(ROWS - 1);
    rb_token[TF_SET] = 1'b1;
    for (int target = 0; target < 2; target++) begin
      wb = wb_token(ET_ARRAY, 2 % ROWS, 1, 6 % WORDS, 0, 30, 1'b0);
      wb_other = wb_token(ET_ARRAY, 3 % ROWS, 1, 7 % WORDS, 0, 31, 1'b1);
      pri_mode = 0;
      tick();
      rb_tok_data  = rb_token;
      rb_tok_valid = 1'b1;
      tick(2);
      pulse_bv(ET_ARRAY, 2 % ROWS, 1, 6 % WORDS, 30, 1'b0, 'h41, 1'b0);
      pulse_bv(ET_ARRAY, 3 % ROWS, 1, 7 % WORDS, 31, 1'b1, 'h42, 1'b0);
      tick(4);
      checks++;
      if (!sr_tok_pri_valid || sr_tok_pri_data !== rb_token)
        fail("rebuild token not offered ahead of the write-backs");
      ss_slot_tok = (target == 0) ? col_token(2 % ROWS, 6 % WORDS) : col_token(3 % ROWS, 7 % WORDS);
      tick();
      ss_slot_tok = '0;
      tick(2);
      pri_mode = 1;
      send_rb(rb_token);
      tick(8);
      wanted.delete();
      wanted.push_back(rb_token);
      wanted.push_back((target == 0) ? wb_other : wb);
      expect_tokens($sformatf("tokens after a write to the word of waiting write-back %0d", target),
                    pri_tokens, wanted);
      settle();
    end
  endtask

  task automatic test_mux();
    tok_t rb_token;
    $display("priority port order");
    rb_token = '0;
    rb_token[TOK_KIND_W-1:0] = TK_FLAG;
    rb_token[TF_ROW+:ROW_W] = ROW_W'(ROWS - 1);
    rb_token[TF_SET] = 1'b1;

    // A rebuild token waiting goes ahead of a new write-back
    pri_mode = 0;
    tick();
    rb_tok_data  = rb_token;
    rb_tok_valid = 1'b1;
    pulse_bv(ET_ARRAY, 0, 0, 0, 1, 1'b1, 3, 1'b0);
    tick(3);
    checks++;
    if (!sr_tok_pri_valid || sr_tok_pri_data !== rb_token) fail("rebuild token not offered first");
    pri_mode = 1;
    send_rb(rb_token);
    tick(4);
    expect_count("priority tokens", pri_tokens.size(), 2);
    if (pri_tokens.size() == 2) begin
      checks++;
      if (pri_tokens[0].data !== rb_token || pri_tokens[1].data[TOK_KIND_W-1:0] != TK_SECWB)
        fail("rebuild token did not go first");
    end
    settle();

    // A shown write-back stays on the port when a rebuild token arrives
    pri_mode = 0;
    pulse_bv(ET_ARRAY, 0, 0, 0, 1, 1'b1, 3, 1'b0);
    tick(3);
    rb_tok_data  = rb_token;
    rb_tok_valid = 1'b1;
    tick(2);
    checks++;
    if (!sr_tok_pri_valid || sr_tok_pri_data[TOK_KIND_W-1:0] != TK_SECWB)
      fail("shown write-back replaced by a rebuild token");
    pri_mode = 1;
    send_rb(rb_token);
    tick(4);
    expect_count("priority tokens after a shown write-back", pri_tokens.size(), 2);
    if (pri_tokens.size() == 2) begin
      checks++;
      if (pri_tokens[0].data[TOK_KIND_W-1:0] != TK_SECWB || pri_tokens[1].data !== rb_token)
        fail("shown write-back did not go first");
    end
    settle();
  endtask

  // Walk order, interval and pass time
  task automatic check_pass(int first, int last, string label);
    int expect_index;
    int walk_length;
    expect_index = 0;
    walk_length  = WORDS + POSITIONS;
    checks++;
    foreach (bub_tokens[i]) begin
      if (bub_tokens[i].cycle < first || bub_tokens[i].cycle > last) continue;
      if (expect_index < WORDS) begin
        if (bub_tokens[i].data !== tok_t'({WORD_W'(expect_index), TK_SCRUB})) begin
          fail($sformatf("%s: read %0d is %h", label, expect_index, bub_tokens[i].data));
          return;
        end
      end else if (bub_tokens[i].data !== tok_t'({POS_W'(expect_index - WORDS), TK_ASCRUB})) begin
        fail($sformatf("%s: read %0d is %h", label, expect_index, bub_tokens[i].data));
        return;
      end
      expect_index++;
    end
    if (expect_index != walk_length)
      fail($sformatf("%s: %0d reads in the pass, expected %0d", label, expect_index, walk_length));
  endtask

  task automatic test_scrub();
    int interval;
    int pass_time;
    int start;
    $display("scrub walk and interval");
    settle();
    pri_mode = 1;
    bub_mode = 2;
    interval = 2 * (WORDS + POSITIONS) * 2 + SH_SWEEP + 200;
    rg_scrub_ivl = interval;
    reset_dut();
    rg_scrub_en = 1'b1;
    start = cycle;
    tick(3 * interval + interval / 2);
    expect_count("passes started in three intervals", scrub_go_cycles.size(), 3);
    expect_count("passes ended in three intervals", pass_cycles.size(), 3);
    if (scrub_go_cycles.size() == 3 && pass_cycles.size() == 3) begin
      checks++;
      if (scrub_go_cycles[0] - start < interval || scrub_go_cycles[0] - start > interval + 12)
        fail(
            $sformatf(
            "first pass %0d cycles after enable, interval %0d", scrub_go_cycles[0] - start, interval
            ));
      for (int k = 1; k < 3; k++) begin
        checks++;
        if (scrub_go_cycles[k] - scrub_go_cycles[k-1] != interval)
          fail($sformatf(
               "passes %0d cycles apart, interval %0d",
               scrub_go_cycles[k] - scrub_go_cycles[k-1],
               interval
               ));
      end
      for (int k = 0; k < 3; k++)
      check_pass(scrub_go_cycles[k], pass_cycles[k], $sformatf("pass %0d", k));
      $display("scrub pass with half the slots empty: %0d cycles",
               pass_cycles[0] - scrub_go_cycles[0]);
    end

    // Pass time when only one slot in eight is empty, passes back to back
    rg_scrub_en = 1'b0;
    rg_scrub_ivl = 1;
    bub_mode = 3;
    reset_dut();
    rg_scrub_en = 1'b1;
    tick(9 * (WORDS + POSITIONS) + SH_SWEEP);
    rg_scrub_en = 1'b0;
    tick(9 * (WORDS + POSITIONS) + SH_SWEEP);
    checks++;
    if (scrub_go_cycles.size() < 1 || pass_cycles.size() < 1) begin
      fail("no pass with one slot in eight");
    end else begin
      pass_time = pass_cycles[0] - scrub_go_cycles[0];
      check_pass(scrub_go_cycles[0], pass_cycles[0], "slow pass");
      $display(
          "scrub pass with one slot in eight empty: %0d cycles (%0d array and %0d action reads)",
          pass_time, WORDS, POSITIONS);
      checks++;
      if (pass_time > 8 * (WORDS + POSITIONS) + 16)
        fail($sformatf("pass took %0d cycles", pass_time));
      // Back-to-back passes with an interval of one
      checks++;
      if (scrub_go_cycles.size() > 1 && scrub_go_cycles[1] - pass_cycles[0] > 4)
        fail("passes with interval 1 not back to back");
    end

    // Disabled: no pass
    tick(9 * (WORDS + POSITIONS) + SH_SWEEP);
    flush_monitors();
    tick(2 * interval);
    expect_count("passes while disabled", scrub_go_cycles.size(), 0);
    expect_count("scrub reads while disabled", bub_tokens.size(), 0);
    bub_mode = 0;
  endtask

  // An array walk that comes due while an action scrub read waits on the
  // port starts only after that read is taken
  task automatic test_scrub_hold();
    tok_t waiting;
    int   first;
    $display("scrub read held through an array walk start");
    pri_mode = 1;
    bub_mode = 1;
    rg_scrub_ivl = 1;
    reset_dut();
    flush_monitors();
    rg_scrub_en = 1'b1;
    while (bub_tokens.size() < WORDS + 3) tick();
    bub_mode = 0;
    rg_scrub_en = 1'b0;
    tick(2);
    waiting = sr_tok_bub_data;
    checks++;
    if (!sr_tok_bub_valid || waiting[TOK_KIND_W-1:0] != TK_ASCRUB)
      fail("no action scrub read waiting");
    pri_mode = 0;
    for (int i = 0; i < ENTRIES + 2; i++)
      pulse_bv(ET_ARRAY, i % ROWS, i / ROWS, 1, 2, 1'b1, 3, 1'b0);
    tick(8);
    checks++;
    if (!sr_tok_bub_valid || sr_tok_bub_data !== waiting)
      fail($sformatf("waiting action scrub read replaced by %h", sr_tok_bub_data));
    first = bub_tokens.size();
    bub_mode = 1;
    tick(4);
    checks++;
    if (bub_tokens.size() < first + 2) begin
      fail("no scrub reads after the port is ready");
    end else if (bub_tokens[first].data !== waiting ||
                 bub_tokens[first+1].data !== tok_t'({WORD_W'(0), TK_SCRUB})) begin
      fail($sformatf(
           "reads after the wait: %h, %h", bub_tokens[first].data, bub_tokens[first+1].data));
    end
    tick(WORDS + POSITIONS + 8);
    bub_mode = 0;
    settle();
  endtask

  task automatic inject(logic [ERR_TABLE_W-1:0] table_id, int addr, int bit0, int bit1, logic two);
    rg_inj_go = 1'b1;
    rg_inj_table = table_id;
    rg_inj_addr = addr;
    rg_inj_bit0 = 16'(bit0);
    rg_inj_bit1 = 16'(bit1);
    rg_inj_two = two;
    tick();
    rg_inj_go = 1'b0;
  endtask

  task automatic test_inject();
    int go_cycle;
    int wait_cycles;
    int pos;
    $display("injection");
    flush_monitors();
    bub_mode = 1;
    pri_mode = 1;

    // Array: shown to the scheduler in the cycle after GO and held there,
    // unchanged, while the scheduler finds no pair of empty slots. A
    // write-back is kept waiting on the priority port to see that the slot
    // after the injection carries no token of this unit.
    pri_mode = 0;
    pulse_bv(ET_ARRAY, 0, 0, 0, 1, 1'b1, 3, 1'b0);
    tick(4);
    bub_mode = 0;
    inj_shown_cycle = -1;
    go_cycle = cycle;
    inject(ET_ARRAY, array_addr(ROWS - 1, STAGES - 1, WORDS - 2), 5, 700, 1'b1);
    tick(20);
    expect_count("array injection tokens before the scheduler is ready", bub_tokens.size(), 0);
    checks++;
    if (inj_shown_cycle < 0) fail("array injection not shown to the scheduler");
    else if (inj_shown_cycle - go_cycle > 1)
      fail($sformatf("array injection shown %0d cycles after GO", inj_shown_cycle - go_cycle));
    checks++;
    if (!sr_tok_bub_valid || sr_tok_bub_data[TOK_KIND_W-1:0] != TK_INJ)
      fail("array injection withdrawn before it was taken");
    bub_mode = 1;
    tick(6);
    expect_count("array injection tokens", bub_tokens.size(), 1);
    if (bub_tokens.size() == 1) begin
      checks++;
      if (bub_tokens[0].data !== inj_token(
              ET_ARRAY, ROWS - 1, STAGES - 1, WORDS - 2, 0, 5, (1 << WB_BIT_W) - 1, 1'b1
          ))
        fail($sformatf("array injection token %h", bub_tokens[0].data));
      expect_count("injection done", inj_done_cycles.size(), 1);
      if (inj_done_cycles.size() == 1) begin
        checks++;
        if (inj_done_cycles[0] != bub_tokens[0].cycle + 1) fail("done not after the token");
      end
    end
    tick(4);
    expect_count("priority tokens in the slot after the injection", pri_after_gap, 0);
    pri_mode = 1;
    tick(HOLD + 8);

    // Array with a ready scheduler: taken in the cycle after GO, with no
    // wait of this unit's own
    flush_monitors();
    go_cycle = cycle;
    inject(ET_ARRAY, array_addr(0, 1, 1), 2, 3, 1'b0);
    tick(4);
    expect_count("array injection with the scheduler ready", bub_tokens.size(), 1);
    if (bub_tokens.size() == 1) begin
      wait_cycles = bub_tokens[0].cycle - go_cycle;
      checks++;
      if (wait_cycles > 1) fail($sformatf("taken %0d cycles after GO", wait_cycles));
    end

    // Valid and action words take any empty slot
    flush_monitors();
    pos = POSITIONS - 1;
    inject(ET_VALID, valid_addr(1, (VWORDS > 1) ? 1 : 0), VAL_DATA_W + VAL_CHK_W - 1, 0, 1'b0);
    tick(4);
    inject(ET_ACTION, pos, AT_CW_W - 1, 3, 1'b1);
    tick(4);
    expect_count("valid and action injections", bub_tokens.size(), 2);
    if (bub_tokens.size() == 2) begin
      checks++;
      if (bub_tokens[0].data !== inj_token(
              ET_VALID, 1, 0, (VWORDS > 1) ? 1 : 0, 0, VAL_DATA_W + VAL_CHK_W - 1, 0, 1'b0
          ))
        fail($sformatf("valid injection token %h", bub_tokens[0].data));
      checks++;
      if (bub_tokens[1].data !== inj_token(ET_ACTION, 0, 0, 0, pos, AT_CW_W - 1, 3, 1'b1))
        fail($sformatf("action injection token %h", bub_tokens[1].data));
    end
    expect_count("valid and action done", inj_done_cycles.size(), 2);

    // An address outside the table does nothing and is done at once
    flush_monitors();
    inject(ET_ARRAY, array_addr(0, STAGES, 0) | (STAGES < (1 << STAGE_W) ? 0 : 1 << 12), 1, 2,
           1'b0);
    inject(ET_ACTION, POSITIONS | (1 << 23), 1, 2, 1'b0);
    tick(8);
    expect_count("injections outside the table", bub_tokens.size(), 0);
    expect_count("done of injections outside the table", inj_done_cycles.size(), 2);

    // Shadow-side tables are passed on
    flush_monitors();
    inject(ET_PRIO, 'h12, 4, 9, 1'b1);
    tick(SH_INJ_DELAY + 4);
    expect_count("shadow injection requests", sh_inj_cycles.size(), 1);
    checks++;
    if (sr_sh_inj_table != ET_PRIO || sr_sh_inj_addr != 'h12 || sr_sh_inj_bit0 != 4 ||
        sr_sh_inj_bit1 != 9 || !sr_sh_inj_two)
      fail("shadow injection fields");
    expect_count("shadow injection done", inj_done_cycles.size(), 1);

    // Counter and configuration injections belong elsewhere
    flush_monitors();
    inject(ET_COUNTER, 3, 1, 2, 1'b0);
    inject(ET_CONFIG, 'h400, 1, 2, 1'b0);
    tick(8);
    expect_count("tokens of other tables", bub_tokens.size(), 0);
    expect_count("done of other tables", inj_done_cycles.size(), 0);
    bub_mode = 0;
  endtask

  // Random events on a few hot words. A word is reported again only after
  // its write-back and the merge window, and every single-bit report of a
  // table read by lookups gets exactly one write-back.
  function automatic logic [ERR_TABLE_W+LOG_ADDR_W-1:0] token_key(tok_t t);
    logic [ERR_TABLE_W-1:0] table_id;
    table_id = t[TW_TABLE+:ERR_TABLE_W];
    if (table_id == ET_ACTION) return {table_id, LOG_ADDR_W'(t[TW_POS+:POS_W])};
    if (table_id == ET_VALID)
      return {table_id, valid_addr(int'(t[TW_ROW+:ROW_W]), int'(t[TW_WORD+:WORD_W]))};
    return {
      table_id,
      array_addr(int'(t[TW_ROW+:ROW_W]), int'(t[TW_STAGE+:STAGE_W]), int'(t[TW_WORD+:WORD_W]))
    };
  endfunction

  task automatic test_random();
    int sec_reports;
    logic open_word[logic [ERR_TABLE_W+LOG_ADDR_W-1:0]];
    int last_wb[logic [ERR_TABLE_W+LOG_ADDR_W-1:0]];
    $display("random events");
    flush_monitors();
    pri_mode = 2;
    pd_mode  = 2;
    for (int i = 0; i < 4000; i++) begin
      int   kind;
      logic sh_keep;
      kind = $urandom_range(0, 9);
      // A shadow report that the queue did not take stays as it is
      sh_keep = sh_err_valid && !sh_taken;
      clear_inputs();
      sh_err_valid = sh_keep;
      if (sh_keep && kind >= 6 && kind < 7) kind = 9;
      if (kind < 4)
        set_bv(ET_ARRAY, $urandom_range(0, 1), $urandom_range(0, 1), 0, 5, 1'b1, 3, 1'b0);
      else if (kind < 6) set_at($urandom_range(0, 2), 7, 1'b0, 'h87, 1'b0);
      else if (kind < 7) set_sh(ET_RIDMAP, $urandom_range(0, 1), 'h11, 1'b0);
      tick();
    end
    while (sh_err_valid && !sh_taken) begin
      bv_err_valid = 1'b0;
      at_err_valid = 1'b0;
      tick();
    end
    clear_inputs();
    pri_mode = 1;
    pd_mode  = 1;
    tick(HOLD + 20);

    // Replay reports and write-backs in time order
    sec_reports = 0;
    begin
      int r;
      int w;
      r = 0;
      w = 0;
      while (r < reports.size() || w < pri_tokens.size()) begin
        logic [ERR_TABLE_W+LOG_ADDR_W-1:0] key;
        if (r < reports.size() && (w >= pri_tokens.size() ||
                                   reports[r].cycle <= pri_tokens[w].cycle)) begin
          key = {reports[r].table_id, reports[r].addr};
          if (reports[r].table_id != ET_RIDMAP) begin
            sec_reports++;
            checks++;
            if (open_word.exists(key) && open_word[key])
              fail($sformatf("word %h reported twice before its write-back", key));
            else if (last_wb.exists(key) && reports[r].cycle - last_wb[key] < HOLD)
              fail($sformatf(
                   "word %h reported %0d cycles after its write-back",
                   key,
                   reports[r].cycle - last_wb[key]
                   ));
            open_word[key] = 1'b1;
          end
          r++;
        end else begin
          key = token_key(pri_tokens[w].data);
          checks++;
          if (!open_word.exists(key) || !open_word[key])
            fail($sformatf("write-back of word %h with no open report", key));
          open_word[key] = 1'b0;
          last_wb[key]   = pri_tokens[w].cycle;
          w++;
        end
      end
    end
    expect_count("write-backs of random single-bit reports", pri_tokens.size(), sec_reports);
    $display("random: %0d reports, %0d write-backs", reports.size(), pri_tokens.size());
    settle();
  endtask

  // ==========================================================================
  // Sequence
  // ==========================================================================

  initial begin : watchdog
    repeat (WATCHDOG_CYCLES) @(posedge clk);
    $display("ERROR: watchdog expired");
    $display("TEST FAILED");
    $finish;
  end

  initial begin : main
    process::self().srandom(SEED);
    cycle = 0;
    sh_taken_count = 0;
    errors = 0;
    checks = 0;
    last_gap_accept = -10;
    pri_after_gap = 0;
    pri_mode = 1;
    bub_mode = 0;
    pd_mode = 1;
    rg_scrub_en = 1'b0;
    rg_scrub_ivl = 32'd1000;
    rg_inj_table = '0;
    rg_inj_addr = '0;
    rg_inj_bit0 = '0;
    rg_inj_bit1 = '0;
    rg_inj_two = 1'b0;
    rb_tok_data = '0;
    rb_done_valid = 1'b0;
    sh_scrub_done = 1'b0;
    sh_inj_done = 1'b0;
    reset_dut();

    test_merge();
    test_formats();
    test_sources();
    test_overflow();
    test_full_count();
    test_sh_queue();
    test_ded();
    test_upgrade();
    test_sh_upgrade();
    test_snoop();
    test_snoop_timing();
    test_mux();
    test_inject();
    test_random();

    // Reset with entries open, then a clean start
    pri_mode = 0;
    pd_mode  = 0;
    for (int i = 0; i < 4; i++) pulse_bv(ET_ARRAY, i % ROWS, 1, 1, 2, 1'b1, 3, i == 3);
    reset_dut();
    pri_mode = 1;
    pd_mode  = 1;
    tick(20);
    expect_count("tokens after reset", pri_tokens.size() + handoffs.size(), 0);
    test_merge();

    test_scrub();
    test_scrub_hold();

    $display("checks %0d, errors %0d", checks, errors);
    if (errors == 0 && checks > 50) $display("TEST PASSED");
    else $display("TEST FAILED");
    $finish;
  end

endmodule
