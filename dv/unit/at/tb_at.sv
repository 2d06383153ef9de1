// ============================================================================
// tb_at.sv: action table testbench against a slot-order model
// ============================================================================

module tb_at;

  `include "dw_acl_defs.vh"

  // ==========================================================================
  // Settings
  // ==========================================================================

  localparam int LATENCY = 3;
  localparam int RANDOM_SLOTS = 40000;
  localparam int WATCHDOG_CYCLES = 400000;
  localparam int SEED = 32'h0a7a_b1e5;
  localparam int HOT = 4;
  localparam int REASONS = 1 << FLAG_REASON_W;
  localparam int HAMMING_W = AT_CHK_W - 1;

  typedef logic [SIDE_W-1:0] side_t;
  typedef logic [LTOK_W-1:0] ltok_t;
  typedef logic [AT_CW_W-1:0] word_t;
  typedef logic [AT_DATA_W-1:0] data_t;

  typedef struct {
    int due;
    logic [RS_DATA_W-1:0] data;
  } result_t;

  typedef struct {
    int due;
    int pos;
    logic sec;
    logic ded;
    logic [AT_CHK_W-1:0] syndrome;
    int bit_index;
    logic value;
  } event_t;

  // ==========================================================================
  // Design under test
  // ==========================================================================

  logic clk;
  logic rst_n;
  logic [PROFILES*ACT_W-1:0] rg_prof_miss;
  logic [PROFILES*ACT_W-1:0] rg_prof_fail;
  logic [PROFILES-1:0] rg_cfg_bad;
  logic pr_out_hit;
  logic [POS_W-1:0] pr_out_pos;
  logic pr_out_ded;
  side_t pr_out_side;
  logic at_init_done;
  logic at_res_valid;
  logic [RS_DATA_W-1:0] at_res_data;
  logic at_ctr_clr_valid;
  logic [RID_W-1:0] at_ctr_clr_rid;
  logic at_err_valid;
  logic at_err_ded;
  logic [POS_W-1:0] at_err_pos;
  logic [AT_CHK_W-1:0] at_err_syndrome;
  logic [WB_BIT_W-1:0] at_err_bit;
  logic at_err_value;

  dw_at u_dut (
      .clk             (clk),
      .rst_n           (rst_n),
      .rg_prof_miss    (rg_prof_miss),
      .rg_prof_fail    (rg_prof_fail),
      .rg_cfg_bad      (rg_cfg_bad),
      .pr_out_hit      (pr_out_hit),
      .pr_out_pos      (pr_out_pos),
      .pr_out_ded      (pr_out_ded),
      .pr_out_side     (pr_out_side),
      .at_init_done    (at_init_done),
      .at_res_valid    (at_res_valid),
      .at_res_data     (at_res_data),
      .at_ctr_clr_valid(at_ctr_clr_valid),
      .at_ctr_clr_rid  (at_ctr_clr_rid),
      .at_err_valid    (at_err_valid),
      .at_err_ded      (at_err_ded),
      .at_err_pos      (at_err_pos),
      .at_err_syndrome (at_err_syndrome),
      .at_err_bit      (at_err_bit),
      .at_err_value    (at_err_value)
  );

  initial clk = 1'b0;
  always #5 clk = ~clk;

  // ==========================================================================
  // Extended Hamming code of the testbench
  // ==========================================================================

  // Data bit i sits at the i-th code position that is not a power of two
  function automatic int code_position(input int index);
    int position;
    position = 0;
    for (int k = 0; k <= index; k++) begin
      position++;
      while ((position & (position - 1)) == 0) position++;
    end
    return position;
  endfunction

  int data_position[AT_DATA_W];

  function automatic word_t encode(input data_t data);
    logic [HAMMING_W-1:0] hamming;
    hamming = '0;
    for (int i = 0; i < AT_DATA_W; i++) if (data[i]) hamming ^= HAMMING_W'(data_position[i]);
    return {(^data) ^ (^hamming), hamming, data};
  endfunction

  // Classify a stored word and return its corrected data
  function automatic void decode(input word_t word, output data_t data, output logic sec,
                                 output logic ded);
    logic [HAMMING_W-1:0] syndrome;
    logic parity;
    word_t clean;
    data = word[AT_DATA_W-1:0];
    clean = encode(data);
    syndrome = clean[AT_DATA_W+:HAMMING_W] ^ word[AT_DATA_W+:HAMMING_W];
    parity = ^word;
    sec = 1'b0;
    ded = 1'b0;
    if (parity) begin
      sec = 1'b1;
      for (int i = 0; i < AT_DATA_W; i++) begin
        if (data_position[i] == int'(syndrome)) data[i] = ~data[i];
      end
    end else if (syndrome != '0) begin
      ded = 1'b1;
    end
  endfunction

  // Syndrome, flipped bit and its correct value of a word with one error
  function automatic void locate(input word_t word, output logic [AT_CHK_W-1:0] syndrome,
                                 output int bit_index, output logic value);
    data_t data;
    logic  sec;
    logic  ded;
    word_t clean;
    clean = encode(word[AT_DATA_W-1:0]);
    syndrome = {^word, clean[AT_DATA_W+:HAMMING_W] ^ word[AT_DATA_W+:HAMMING_W]};
    decode(word, data, sec, ded);
    clean = encode(data);
    bit_index = 0;
    value = 1'b0;
    if (sec) begin
      for (int b = 0; b < AT_CW_W; b++) begin
        if (clean[b] != word[b]) begin
          bit_index = b;
          value = clean[b];
        end
      end
    end
  endfunction

  // ==========================================================================
  // Table model
  // ==========================================================================

  word_t model_word[POSITIONS];
  logic [REASONS-1:0] model_flag[ROWS];
  logic [ACT_W-1:0] miss_act[PROFILES];
  logic [ACT_W-1:0] fail_act[PROFILES];

  function automatic int word_errors(input int pos);
    data_t data;
    logic  sec;
    logic  ded;
    decode(model_word[pos], data, sec, ded);
    return ded ? 2 : (sec ? 1 : 0);
  endfunction

  // ==========================================================================
  // Scoreboard
  // ==========================================================================

  int cycle;
  int errors;
  int result_checks;
  int event_checks;
  result_t result_q[$];
  event_t event_q[$];

  int n_hit;
  int n_miss;
  int n_fail_ded;
  int n_fail_flag;
  int n_fail_cfg;
  int n_fail_word;
  int n_sec_hit;
  int n_same_slot;
  int n_next_slot;
  int n_after_inj;
  int n_after_secwb;
  int n_scrub;
  int n_sec_event;
  int n_ded_event;

  int last_write_pos[3];
  logic last_write_inj[3];
  logic last_write_secwb[3];

  always @(posedge clk) cycle <= cycle + 1;

  always @(negedge clk) begin
    if (!rst_n) begin
      if (at_res_valid !== 1'b0) begin
        errors++;
        $display("ERROR cycle %0d: result valid in reset", cycle);
      end
    end else begin
      if (result_q.size() != 0 && result_q[0].due < cycle) begin
        errors++;
        $display("ERROR cycle %0d: result due at %0d missing", cycle, result_q[0].due);
        void'(result_q.pop_front());
      end
      if (result_q.size() != 0 && result_q[0].due == cycle) begin
        result_t r;
        r = result_q.pop_front();
        result_checks++;
        if (at_res_valid !== 1'b1 || at_res_data !== r.data) begin
          errors++;
          if (errors < 20)
            $display(
                "ERROR cycle %0d: valid %b result %h, expected %h",
                cycle,
                at_res_valid,
                at_res_data,
                r.data
            );
        end
      end else if (at_res_valid !== 1'b0) begin
        errors++;
        $display("ERROR cycle %0d: unexpected result", cycle);
      end

      // Error events of hit and scrub reads, beside the result
      if (event_q.size() != 0 && event_q[0].due == cycle) begin
        event_t e;
        e = event_q.pop_front();
        event_checks++;
        if (at_err_valid !== 1'b1 || at_err_ded !== e.ded || int'(at_err_pos) != e.pos ||
            at_err_syndrome !== e.syndrome ||
            (e.sec && (int'(at_err_bit) != e.bit_index || at_err_value !== e.value))) begin
          errors++;
          if (errors < 20)
            $display(
                "ERROR cycle %0d: event pos %0d ded %b syn %h bit %0d value %b, expected %0d %b %h %0d %b",
                cycle,
                at_err_pos,
                at_err_ded,
                at_err_syndrome,
                at_err_bit,
                at_err_value,
                e.pos,
                e.ded,
                e.syndrome,
                e.bit_index,
                e.value
            );
        end
      end else if (at_err_valid !== 1'b0) begin
        errors++;
        $display("ERROR cycle %0d: unexpected error event", cycle);
      end
    end
  end

  // ==========================================================================
  // Slot driver
  // ==========================================================================

  function automatic logic [RS_DATA_W-1:0] expected_result(
      input logic hit, input int pos, input logic ded, input int prof, input int len,
      input logic [ROWS-1:0] mask);
    logic [RS_DATA_W-1:0] res;
    logic flagged;
    logic failsafe;
    data_t data;
    logic sec;
    logic word_ded;

    flagged = 1'b0;
    for (int r = 0; r < ROWS; r++) if (mask[r] && model_flag[r] != '0) flagged = 1'b1;
    decode(model_word[pos], data, sec, word_ded);
    failsafe = ded || flagged || rg_cfg_bad[prof] || (hit && word_ded);

    if (failsafe) begin
      if (ded) n_fail_ded++;
      else if (flagged) n_fail_flag++;
      else if (rg_cfg_bad[prof]) n_fail_cfg++;
      else n_fail_word++;
    end else if (hit) begin
      n_hit++;
      if (sec) n_sec_hit++;
    end else begin
      n_miss++;
    end

    res = '0;
    res[RS_ACT_LSB+:ACT_W] = failsafe ? fail_act[prof] : (hit ? data[ACT_W-1:0] : miss_act[prof]);
    if (hit && !failsafe) res[RS_RID_LSB+:RID_W] = data[ACT_W+:RID_W];
    res[RS_PROF_LSB+:PROF_W] = PROF_W'(prof);
    res[RS_HIT] = hit && !failsafe;
    res[RS_MISS] = !hit && !failsafe;
    res[RS_FAILSAFE] = failsafe;
    res[RS_ERROR] = failsafe;
    res[RS_LEN_LSB+:LEN_W] = LEN_W'(len);
    return res;
  endfunction

  // Present one slot. The lookup is answered from the model before the
  // slot's own token is applied to it.
  task automatic slot(input logic lk, input logic hit, input int pos, input logic ded,
                      input int prof, input int len, input logic [ROWS-1:0] mask,
                      input ltok_t ltok);
    side_t side;
    result_t r;
    event_t e;
    int wr_pos;
    logic wr_inj;
    logic wr_secwb;
    data_t data;
    int unsigned word;

    for (int k = 0; k < SIDE_W; k++) begin
      if (k % 32 == 0) word = $urandom();
      side[k] = word[k%32];
    end
    side[SD_LK] = lk;
    side[SD_PROF+:PROF_W] = PROF_W'(prof);
    side[SD_LEN+:LEN_W] = LEN_W'(len);
    side[SD_ROWMASK+:ROWS] = mask;
    side[SD_LTOK+:LTOK_W] = ltok;

    if (lk) begin
      if (hit) begin
        if (last_write_pos[0] == pos) n_next_slot++;
        if (last_write_pos[0] == pos && last_write_inj[0]) n_after_inj++;
        if (last_write_pos[0] == pos && last_write_secwb[0]) n_after_secwb++;
      end
      r.data = expected_result(hit, pos, ded, prof, len, mask);
      r.due  = cycle + LATENCY;
      result_q.push_back(r);
    end
    if ((lk && hit) || ltok[3:0] == TK_ASCRUB ||
        (ltok[3:0] == TK_INJ && ltok[TI_TABLE+:ERR_TABLE_W] == ET_ACTION)) begin
      e.pos = lk ? pos : int'(ltok[TAS_POS+:POS_W]);
      decode(model_word[e.pos], data, e.sec, e.ded);
      locate(model_word[e.pos], e.syndrome, e.bit_index, e.value);
      e.due = cycle + LATENCY;
      if (!lk && ltok[3:0] == TK_ASCRUB) n_scrub++;
      if ((lk || ltok[3:0] == TK_ASCRUB) && (e.sec || e.ded)) begin
        if (e.sec) n_sec_event++;
        else n_ded_event++;
        event_q.push_back(e);
      end
    end

    // Apply the slot's own token
    wr_pos   = -1;
    wr_inj   = 1'b0;
    wr_secwb = 1'b0;
    case (ltok[3:0])
      TK_ACT: begin
        wr_pos = int'(ltok[TA_POS+:POS_W]);
        model_word[wr_pos] = encode({ltok[TA_RID+:RID_W], ltok[TA_ACT+:ACT_W]});
        if (lk && hit && pos == wr_pos) n_same_slot++;
      end
      TK_FLAG: begin
        model_flag[ltok[TF_ROW+:ROW_W]][ltok[TF_REASON+:FLAG_REASON_W]] = ltok[TF_SET];
      end
      TK_SECWB: begin
        if (ltok[TW_TABLE+:ERR_TABLE_W] == ET_ACTION) begin
          wr_pos   = int'(ltok[TW_POS+:POS_W]);
          wr_secwb = 1'b1;
          if (int'(ltok[TW_BIT+:WB_BIT_W]) < AT_CW_W)
            model_word[wr_pos][int'(ltok[TW_BIT+:WB_BIT_W])] = ltok[TW_VALUE];
        end
      end
      TK_INJ: begin
        if (ltok[TI_TABLE+:ERR_TABLE_W] == ET_ACTION) begin
          wr_pos = int'(ltok[TI_POS+:POS_W]);
          wr_inj = 1'b1;
          model_word[wr_pos][int'(ltok[TI_BIT0+:WB_BIT_W])] ^= 1'b1;
          if (ltok[TI_TWO]) model_word[wr_pos][int'(ltok[TI_BIT1+:WB_BIT_W])] ^= 1'b1;
        end
      end
      default: ;
    endcase
    last_write_pos[2] = last_write_pos[1];
    last_write_pos[1] = last_write_pos[0];
    last_write_pos[0] = wr_pos;
    last_write_inj[0] = wr_inj;
    last_write_secwb[0] = wr_secwb;

    pr_out_hit = hit;
    pr_out_pos = POS_W'(pos);
    pr_out_ded = ded;
    pr_out_side = side;
    @(posedge clk);
    #1;
  endtask

  // ==========================================================================
  // Token builders
  // ==========================================================================

  function automatic ltok_t noise();
    ltok_t t;
    int unsigned word;
    for (int k = 0; k < LTOK_W; k++) begin
      if (k % 32 == 0) word = $urandom();
      t[k] = word[k%32];
    end
    return t;
  endfunction

  function automatic ltok_t tok_none();
    ltok_t t;
    t = noise();
    t[3:0] = TK_NONE;
    return t;
  endfunction

  function automatic ltok_t tok_act(input int pos, input logic [ACT_W-1:0] act, input int rid);
    ltok_t t;
    t = noise();
    t[3:0] = TK_ACT;
    t[TA_POS+:POS_W] = POS_W'(pos);
    t[TA_ACT+:ACT_W] = act;
    t[TA_RID+:RID_W] = RID_W'(rid);
    return t;
  endfunction

  function automatic ltok_t tok_flag(input int row, input logic set, input int reason);
    ltok_t t;
    t = noise();
    t[3:0] = TK_FLAG;
    t[TF_ROW+:ROW_W] = ROW_W'(row);
    t[TF_SET] = set;
    t[TF_REASON+:FLAG_REASON_W] = FLAG_REASON_W'(reason);
    return t;
  endfunction

  function automatic ltok_t tok_secwb(input logic [2:0] table_id, input int pos,
                                      input int bit_index, input logic value);
    ltok_t t;
    t = noise();
    t[3:0] = TK_SECWB;
    t[TW_TABLE+:ERR_TABLE_W] = table_id;
    t[TW_POS+:POS_W] = POS_W'(pos);
    t[TW_BIT+:WB_BIT_W] = WB_BIT_W'(bit_index);
    t[TW_VALUE] = value;
    return t;
  endfunction

  function automatic ltok_t tok_inj(input logic [2:0] table_id, input int pos, input int bit0,
                                    input int bit1, input logic two);
    ltok_t t;
    t = noise();
    t[3:0] = TK_INJ;
    t[TI_TABLE+:ERR_TABLE_W] = table_id;
    t[TI_POS+:POS_W] = POS_W'(pos);
    t[TI_BIT0+:WB_BIT_W] = WB_BIT_W'(bit0);
    t[TI_BIT1+:WB_BIT_W] = WB_BIT_W'(bit1);
    t[TI_TWO] = two;
    return t;
  endfunction

  function automatic ltok_t tok_scrub(input int pos);
    ltok_t t;
    t = noise();
    t[3:0] = TK_ASCRUB;
    t[TAS_POS+:POS_W] = POS_W'(pos);
    return t;
  endfunction

  function automatic ltok_t tok_other();
    ltok_t t;
    t = noise();
    t[3:0] = ($urandom_range(0, 1) == 0) ? TK_VALID : TK_SECWB;
    if (t[3:0] == TK_SECWB) t[TW_TABLE+:ERR_TABLE_W] = ET_ARRAY;
    return t;
  endfunction

  // ==========================================================================
  // Random traffic
  // ==========================================================================

  int hot_pos[HOT];

  function automatic int pick_pos();
    return ($urandom_range(0, 1) == 0) ? hot_pos[$urandom_range(0, HOT-1)] :
        int'($urandom_range(0, POSITIONS - 1));
  endfunction

  // A write-back restores the correct value of one bit, found from the model
  function automatic ltok_t repair_token(input int pos);
    data_t data;
    logic sec;
    logic ded;
    word_t good;
    int bit_index;
    decode(model_word[pos], data, sec, ded);
    good = encode(data);
    bit_index = $urandom_range(0, AT_CW_W - 1);
    if (sec && !ded) begin
      for (int b = 0; b < AT_CW_W; b++) if (good[b] != model_word[pos][b]) bit_index = b;
    end
    if (ded) return tok_none();
    return tok_secwb(ET_ACTION, pos, bit_index, good[bit_index]);
  endfunction

  // An injection goes only into a clean word, so no word holds more than two
  // flipped bits.
  function automatic ltok_t inject_token(input int pos);
    int bit0;
    int bit1;
    if (word_errors(pos) != 0) return tok_none();
    bit0 = $urandom_range(0, AT_CW_W - 1);
    do bit1 = $urandom_range(0, AT_CW_W - 1); while (bit1 == bit0);
    return tok_inj(ET_ACTION, pos, bit0, bit1, $urandom_range(0, 2) == 0);
  endfunction

  task automatic random_slot();
    logic lk;
    logic hit;
    int pos;
    int choice;
    ltok_t ltok;
    logic [ROWS-1:0] mask;

    lk = $urandom_range(0, 9) < 6;
    hit = $urandom_range(0, 9) < 7;
    pos = pick_pos();
    mask = ROWS'($urandom()) & ROWS'($urandom());
    choice = $urandom_range(0, 99);
    if (choice < 30) ltok = tok_none();
    else if (choice < 55)
      ltok = tok_act(pick_pos(), {$urandom(), $urandom()}, int'($urandom_range(0, RULE_IDS - 1)));
    else if (choice < 60)
      ltok = tok_flag(
          ($urandom_range(
              0, 1
          ) == 0) ? 0 : ROWS - 1,
          $urandom_range(
              0, 3
          ) == 0,
          ($urandom_range(
              0, 1
          ) == 0) ? $urandom_range(
              0, 1) : REASONS - 1
      );
    else if (choice < 75) ltok = repair_token(pick_pos());
    else if (choice < 82) ltok = tok_other();
    else if (choice < 92) ltok = lk ? tok_none() : inject_token(pick_pos());
    else ltok = lk ? tok_none() : tok_scrub(pick_pos());
    slot(lk, hit, pos, $urandom_range(0, 49) == 0, $urandom_range(0, PROFILES - 1), $urandom_range(
         0, (1 << LEN_W) - 1), mask, ltok);
  endtask

  // Empty slots with no tokens, so the registers can change with no lookup
  // in flight
  task automatic drain();
    repeat (LATENCY + 2) slot(1'b0, 1'b0, 0, 1'b0, 0, 0, '0, tok_none());
  endtask

  task automatic new_config();
    for (int p = 0; p < PROFILES; p++) begin
      miss_act[p] = {$urandom(), $urandom()};
      fail_act[p] = {$urandom(), $urandom()};
      rg_prof_miss[p*ACT_W+:ACT_W] = miss_act[p];
      rg_prof_fail[p*ACT_W+:ACT_W] = fail_act[p];
    end
    rg_cfg_bad = ($urandom_range(0, 2) == 0) ? PROFILES'(1 << $urandom_range(0, PROFILES - 1)) : '0;
  endtask

  task automatic reset_and_init();
    int waited;
    // Random contents before reset, so the init writes are what the checks see
    for (int k = 0; k < POSITIONS; k++)
      u_dut.u_ram.g_model.ram_mem[k] = AT_CW_W'({$urandom(), $urandom(), $urandom()});
    for (int k = 0; k < POSITIONS; k++) model_word[k] = '0;
    for (int r = 0; r < ROWS; r++) model_flag[r] = '0;
    for (int k = 0; k < 3; k++) last_write_pos[k] = -1;
    rst_n = 1'b0;
    pr_out_side = '0;
    pr_out_hit = 1'b0;
    pr_out_ded = 1'b0;
    repeat (3) @(posedge clk);
    #1;
    rst_n  = 1'b1;
    waited = 0;
    while (!at_init_done) begin
      @(posedge clk);
      #1;
      waited++;
      if (waited > INIT_CYCLES_MAX) break;
    end
    $display("init took %0d cycles", waited);
    if (waited > INIT_CYCLES_MAX) begin
      errors++;
      $display("ERROR: init did not finish within %0d cycles", INIT_CYCLES_MAX);
    end
  endtask

  // ==========================================================================
  // Test sequence
  // ==========================================================================

  initial begin : watchdog
    repeat (WATCHDOG_CYCLES) @(posedge clk);
    $display("ERROR: watchdog expired after %0d cycles", WATCHDOG_CYCLES);
    $display("TEST FAILED");
    $finish;
  end

  initial begin : main
    int pos;
    process::self().srandom(SEED);
    for (int i = 0; i < AT_DATA_W; i++) data_position[i] = code_position(i);
    cycle = 0;
    errors = 0;
    rg_prof_miss = '0;
    rg_prof_fail = '0;
    rg_cfg_bad = '0;
    new_config();
    rg_cfg_bad = '0;
    for (int h = 0; h < HOT; h++) hot_pos[h] = $urandom_range(0, POSITIONS - 1);
    reset_and_init();

    // Every word reads back as a clean zero word after init
    for (int k = 0; k < POSITIONS; k++) slot(1'b1, 1'b1, k, 1'b0, k % PROFILES, k, '0, tok_none());

    // Write then read in the same, the next and the slot after
    pos = hot_pos[0];
    slot(1'b1, 1'b1, pos, 1'b0, 1, 64, '0, tok_act(pos, 64'h1111_2222_3333_4444, 7));
    slot(1'b1, 1'b1, pos, 1'b0, 1, 64, '0, tok_act(pos, 64'h5555_6666_7777_8888, 9));
    slot(1'b1, 1'b1, pos, 1'b0, 1, 64, '0, tok_none());
    slot(1'b1, 1'b1, pos, 1'b0, 1, 64, '0, tok_none());

    // Two-bit injection, seen by the next slot, then rewritten
    slot(1'b0, 1'b0, 0, 1'b0, 0, 0, '0, tok_inj(ET_ACTION, pos, 3, AT_CW_W - 1, 1'b1));
    slot(1'b1, 1'b1, pos, 1'b0, 2, 64, '0, tok_act(pos, 64'h0123_4567_89ab_cdef, 11));
    slot(1'b1, 1'b1, pos, 1'b0, 2, 64, '0, tok_none());

    // One-bit injection, corrected, then written back
    slot(1'b0, 1'b0, 0, 1'b0, 0, 0, '0, tok_inj(ET_ACTION, pos, 5, 0, 1'b0));
    slot(1'b1, 1'b1, pos, 1'b0, 3, 64, '0, repair_token(pos));
    slot(1'b1, 1'b1, pos, 1'b0, 3, 64, '0, tok_none());
    slot(1'b0, 1'b0, 0, 1'b0, 0, 0, '0, tok_scrub(pos));

    // Injection into another table changes nothing here
    slot(1'b0, 1'b0, 0, 1'b0, 0, 0, '0, tok_inj(ET_ARRAY, pos, 1, 2, 1'b1));
    slot(1'b1, 1'b1, pos, 1'b0, 3, 64, '0, tok_none());

    // Repair flags: any reason holds the row
    slot(1'b1, 1'b0, 0, 1'b0, 4, 1, ROWS'(1), tok_flag(0, 1'b1, 1));
    slot(1'b1, 1'b0, 0, 1'b0, 4, 1, ROWS'(1), tok_flag(0, 1'b1, REASONS - 1));
    slot(1'b1, 1'b0, 0, 1'b0, 4, 1, ROWS'(1), tok_flag(0, 1'b0, 1));
    slot(1'b1, 1'b0, 0, 1'b0, 4, 1, ROWS'(1), tok_flag(0, 1'b0, REASONS - 1));
    slot(1'b1, 1'b0, 0, 1'b0, 4, 1, ROWS'(1), tok_none());
    slot(1'b1, 1'b0, 0, 1'b0, 4, 1, ROWS'(2), tok_none());

    // Random traffic with configuration changes between bursts
    for (int i = 0; i < RANDOM_SLOTS; i++) begin
      if (i % 2000 == 1999) begin
        drain();
        new_config();
      end
      random_slot();
    end

    // Reset in mid-traffic, then traffic again from the cleared table
    repeat (2) random_slot();
    result_q.delete();
    event_q.delete();
    reset_and_init();
    for (int i = 0; i < 4000; i++) random_slot();
    drain();

    // Summary
    $display("results %0d, error events %0d (single %0d, double %0d)", result_checks, event_checks,
             n_sec_event, n_ded_event);
    $display("hit %0d (corrected %0d), miss %0d", n_hit, n_sec_hit, n_miss);
    $display("fail-safe: array DED %0d, flag %0d, config %0d, action word %0d", n_fail_ded,
             n_fail_flag, n_fail_cfg, n_fail_word);
    $display(
        "same-slot write %0d, previous-slot write %0d (injection %0d, write-back %0d), scrubs %0d",
        n_same_slot, n_next_slot, n_after_inj, n_after_secwb, n_scrub);
    if (n_hit == 0 || n_miss == 0 || n_fail_ded == 0 || n_fail_flag == 0 || n_fail_cfg == 0 ||
        n_fail_word == 0 || n_sec_hit == 0 || n_same_slot == 0 || n_next_slot == 0 ||
        n_after_inj == 0 || n_after_secwb == 0 || n_scrub == 0 || n_sec_event == 0 ||
        n_ded_event == 0) begin
      errors++;
      $display("ERROR: a case was never reached");
    end
    if (result_q.size() != 0 || event_q.size() != 0) begin
      errors++;
      $display("ERROR: expected outputs never checked");
    end
    if (errors == 0 && result_checks > POSITIONS) $display("TEST PASSED");
    else $display("TEST FAILED");
    $finish;
  end

endmodule
