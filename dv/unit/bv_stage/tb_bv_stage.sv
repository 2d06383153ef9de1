// ============================================================================
// tb_bv_stage.sv: stage against a bit-level code word model
// ============================================================================

module tb_bv_stage;

  import bv_tb_pkg::*;

  `include "dw_acl_defs.vh"
  `include "dw_bv_ops.vh"

  localparam int STAGE_INDEX = 5;
  localparam int RANDOM_SLOTS = 40000;
  localparam int WATCHDOG_CYCLES = 200000;
  localparam int FRESH_SLOTS = (SLOTS < 24) ? SLOTS : 24;

  // ==========================================================================
  // Clock, reset, DUT
  // ==========================================================================

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #5 clk = ~clk;

  logic lk_s0;
  logic [WORD_W-1:0] key_s0;
  logic [BV_OP_W-1:0] op_s0;
  logic [STAGE_W-1:0] tgt_s0;
  logic [WORD_W-1:0] word_s0;
  logic [WB_BIT_W-1:0] bit0_s0;
  logic [WB_BIT_W-1:0] bit1_s0;
  logic flag_s0;
  logic [ARR_CHK_W-1:0] column_s0;
  logic [TC_STR_W-1:0] stride_s0;
  logic [ARR_CW_W-1:0] rep_data;
  logic [SLOTS-1:0] vec_s1;
  logic ded_s1;

  logic lk_s1;
  logic [BV_OP_W-1:0] op_s1;
  logic [STAGE_W-1:0] tgt_s1;
  logic [WORD_W-1:0] word_s1;
  logic [WB_BIT_W-1:0] bit0_s1;
  logic [WB_BIT_W-1:0] bit1_s1;
  logic flag_s1;
  logic [ARR_CHK_W-1:0] column_s1;
  logic [SLOTS-1:0] vec_s2;
  logic ded_s2;
  logic ev_valid_s2;
  logic ev_ded_s2;
  logic [WORD_W-1:0] ev_word_s2;
  logic [ARR_CHK_W-1:0] ev_syn_s2;
  logic ev_value_s2;

  dw_bv_stage dut (
      .clk           (clk),
      .rst_n         (rst_n),
      .bv_stage_index(STAGE_W'(STAGE_INDEX)),
      .bv_lk_s0      (lk_s0),
      .bv_key_s0     (key_s0),
      .bv_op_s0      (op_s0),
      .bv_tgt_s0     (tgt_s0),
      .bv_word_s0    (word_s0),
      .bv_bit0_s0    (bit0_s0),
      .bv_bit1_s0    (bit1_s0),
      .bv_flag_s0    (flag_s0),
      .bv_column_s0  (column_s0),
      .bv_stride_s0  (stride_s0),
      .bv_rep_data   (rep_data),
      .bv_vec_s1     (vec_s1),
      .bv_ded_s1     (ded_s1),
      .bv_lk_s1      (lk_s1),
      .bv_op_s1      (op_s1),
      .bv_tgt_s1     (tgt_s1),
      .bv_word_s1    (word_s1),
      .bv_bit0_s1    (bit0_s1),
      .bv_bit1_s1    (bit1_s1),
      .bv_flag_s1    (flag_s1),
      .bv_column_s1  (column_s1),
      .bv_vec_s2     (vec_s2),
      .bv_ded_s2     (ded_s2),
      .bv_ev_valid_s2(ev_valid_s2),
      .bv_ev_ded_s2  (ev_ded_s2),
      .bv_ev_word_s2 (ev_word_s2),
      .bv_ev_syn_s2  (ev_syn_s2),
      .bv_ev_value_s2(ev_value_s2)
  );

  // ==========================================================================
  // Model
  // ==========================================================================

  typedef struct {
    bit lk;
    int key;
    logic [2:0] op;
    int tgt;
    int word;
    int bit0;
    int bit1;
    bit flag;
    int new_value;
    int new_mask;
    int old_value;
    int old_mask;
    word_t rep;
    logic [15:0] rep_check;
    logic [SLOTS-1:0] vec_in;
    bit ded_in;
  } slot_t;

  typedef struct {
    slot_t slot;
    logic [SLOTS-1:0] vec;
    bit ded;
    bit ev_valid;
    bit ev_ded;
    int ev_word;
    logic [15:0] ev_syn;
    bit ev_value;
  } expect_t;

  // stored code words, and the contents an engine believes are there
  word_t model_data[WORDS];
  logic [15:0] model_check[WORDS];
  word_t golden[WORDS];

  // The stride an engine believes each slot holds, zero bits when not live
  int record_value[SLOTS];
  int record_mask[SLOTS];
  bit record_live[SLOTS];
  int rewrite_slot = -1;

  expect_t inflight[$];
  slot_t last_slot;

  int errors = 0;
  int checked_slots = 0;
  int checked_lookups = 0;
  int sec_events = 0;
  int ded_events = 0;
  int corrected_lookups = 0;
  int same_cycle_writes = 0;
  int healed_moves = 0;
  int clean_reads = 0;
  int fresh_writes = 0;
  int pending_meets = 0;
  int cycles = 0;

  function automatic int error_count(int w);
    word_t good = golden[w];
    logic [15:0] good_check = encode(good, SLOTS);
    int count = 0;
    for (int i = 0; i < SLOTS; i++) if (model_data[w][i] != good[i]) count++;
    for (int k = 0; k < ARR_CHK_W; k++) if (model_check[w][k] != good_check[k]) count++;
    return count;
  endfunction

  function automatic bit stride_match(int value, int mask, int w);
    return ((w ^ value) & mask & (WORDS - 1)) == 0;
  endfunction

  // Bits of a slot's column that its record gives
  function automatic bit record_bit(int slot, int w);
    return record_live[slot] && stride_match(record_value[slot], record_mask[slot], w);
  endfunction

  function automatic expect_t model_slot(slot_t s);
    expect_t e;
    int read_word = s.lk ? s.key : s.word;
    decode_t d = decode(model_data[read_word], model_check[read_word], SLOTS);
    bit target = (s.tgt == STAGE_INDEX);
    bit report = s.lk || s.op == BV_OP_SCRUB || s.op == BV_OP_COLRV;

    e.slot = s;
    e.vec = s.vec_in & d.fixed[SLOTS-1:0];
    e.ded = s.ded_in | (s.lk & d.ded);
    e.ev_valid = report && (d.sec || d.ded);
    e.ev_ded = d.ded;
    e.ev_word = read_word;
    e.ev_syn = d.syndrome;
    e.ev_value = d.value;

    // A single error never changes what a lookup sees
    if (s.lk && error_count(read_word) <= 1) begin
      if (d.fixed[SLOTS-1:0] !== golden[read_word][SLOTS-1:0] || d.ded) begin
        $display("ERROR model: one error in word %0d not corrected", read_word);
        errors++;
      end
      if (d.sec) corrected_lookups++;
    end

    // Apply the slot's token after its own read
    case (s.op)
      BV_OP_COL: begin
        for (int w = 0; w < WORDS; w++) begin
          bit new_bit = stride_match(s.new_value, s.new_mask, w);
          bit old_bit = s.flag && stride_match(s.old_value, s.old_mask, w);
          model_data[w][s.bit0] = new_bit;
          if (new_bit != old_bit) model_check[w] ^= column(s.bit0, SLOTS);
          golden[w][s.bit0] = new_bit;
        end
        record_value[s.bit0] = s.new_value;
        record_mask[s.bit0]  = s.new_mask;
        record_live[s.bit0]  = 1;
      end
      BV_OP_COLRV: begin
        decode_t old = decode(model_data[s.word], model_check[s.word], SLOTS);
        bit new_bit = s.new_value[0];
        model_data[s.word][s.bit0] = new_bit;
        if (new_bit != old.fixed[s.bit0]) model_check[s.word] ^= column(s.bit0, SLOTS);
        golden[s.word][s.bit0] = new_bit;
      end
      BV_OP_REPAIR:
      if (target) begin
        model_data[s.word] = s.rep;
        model_check[s.word] = s.rep_check;
        golden[s.word] = s.rep;
      end
      BV_OP_SECWB:
      if (target) begin
        if (s.bit0 < SLOTS) model_data[s.word][s.bit0] = s.flag;
        else model_check[s.word][s.bit0-SLOTS] = s.flag;
      end
      BV_OP_INJ:
      if (target) begin
        if (s.bit0 < SLOTS) model_data[s.word][s.bit0] ^= 1'b1;
        else model_check[s.word][s.bit0-SLOTS] ^= 1'b1;
        if (s.flag) begin
          if (s.bit1 < SLOTS) model_data[s.word][s.bit1] ^= 1'b1;
          else model_check[s.word][s.bit1-SLOTS] ^= 1'b1;
        end
      end
      BV_OP_INIT: begin
        model_data[s.word] = '0;
        model_check[s.word] = '0;
        golden[s.word] = '0;
        for (int k = 0; k < SLOTS; k++) record_live[k] = 0;
      end
      default: ;
    endcase
    return e;
  endfunction

  // ==========================================================================
  // Driver and checker, one slot per cycle
  // ==========================================================================

  task automatic check_slot(expect_t e);
    checked_slots++;
    if (e.slot.lk) checked_lookups++;
    if ((e.slot.lk && vec_s2 !== e.vec) || ded_s2 !== e.ded) begin
      $display("ERROR vector: lk %0d key %0d op %0d ded %0b/%0b vec mismatch %0d", e.slot.lk,
               e.slot.key, e.slot.op, ded_s2, e.ded, vec_s2 !== e.vec);
      errors++;
    end
    if (ev_valid_s2 !== e.ev_valid) begin
      $display("ERROR event valid %0b expected %0b (op %0d)", ev_valid_s2, e.ev_valid, e.slot.op);
      errors++;
    end else if (e.ev_valid) begin
      if (ev_ded_s2 !== e.ev_ded || ev_word_s2 !== WORD_W'(e.ev_word) ||
          ev_syn_s2 !== e.ev_syn[ARR_CHK_W-1:0] || ev_value_s2 !== e.ev_value) begin
        $display("ERROR event fields: ded %0b/%0b word %0d/%0d syn %h/%h value %0b/%0b", ev_ded_s2,
                 e.ev_ded, ev_word_s2, e.ev_word, ev_syn_s2, e.ev_syn, ev_value_s2, e.ev_value);
        errors++;
      end
      if (e.ev_ded) ded_events++;
      else sec_events++;
    end
  endtask

  task automatic drive_slot(slot_t s);
    expect_t e;
    @(negedge clk);
    cycles++;
    if (inflight.size() == 2) check_slot(inflight.pop_front());
    if (inflight.size() == 1) begin
      vec_s1 = inflight[0].slot.vec_in;
      ded_s1 = inflight[0].slot.ded_in;
    end
    if (s.lk && s.op == BV_OP_COL) same_cycle_writes++;
    e = model_slot(s);
    inflight.push_back(e);
    lk_s0 = s.lk;
    key_s0 = WORD_W'(s.key);
    op_s0 = s.op;
    tgt_s0 = STAGE_W'(s.tgt);
    word_s0 = WORD_W'(s.word);
    bit0_s0 = WB_BIT_W'(s.bit0);
    bit1_s0 = WB_BIT_W'(s.bit1);
    flag_s0 = s.flag;
    stride_s0 = '0;
    stride_s0[TC_STR_NV+:STRIDE] = STRIDE'(s.new_value);
    stride_s0[TC_STR_NM+:STRIDE] = STRIDE'(s.new_mask);
    stride_s0[TC_STR_OV+:STRIDE] = STRIDE'(s.old_value);
    stride_s0[TC_STR_OM+:STRIDE] = STRIDE'(s.old_mask);
    column_s0 = (s.op == BV_OP_COL || s.op == BV_OP_COLRV) ? column(s.bit0, SLOTS) :
        ARR_CHK_W'($urandom());
    if (s.op == BV_OP_REPAIR) rep_data = {s.rep_check[ARR_CHK_W-1:0], s.rep[SLOTS-1:0]};
    last_slot = s;
  endtask

  function automatic slot_t empty_slot();
    slot_t s;
    s.lk = 0;
    s.key = $urandom_range(WORDS - 1);
    s.op = BV_OP_NONE;
    s.tgt = STAGE_INDEX;
    s.word = $urandom_range(WORDS - 1);
    s.bit0 = $urandom_range(SLOTS - 1);
    s.bit1 = $urandom_range(SLOTS - 1);
    s.flag = $urandom_range(1);
    s.new_value = $urandom_range(WORDS - 1);
    s.new_mask = $urandom_range(WORDS - 1);
    s.old_value = $urandom_range(WORDS - 1);
    s.old_mask = $urandom_range(WORDS - 1);
    s.rep = '0;
    s.rep_check = '0;
    s.vec_in = random_word(SLOTS);
    s.ded_in = ($urandom_range(15) == 0);
    return s;
  endfunction

  function automatic slot_t lookup_slot(int key);
    slot_t s = empty_slot();
    s.lk = 1;
    s.key = key;
    s.vec_in = '1;
    s.ded_in = 0;
    return s;
  endfunction

  // Column write of a new stride, with the old stride and old-live bit an
  // engine takes from its record. A slot whose record is not live gets a
  // random old stride, which the old-live bit must override.
  function automatic slot_t col_slot(slot_t s, int slot, int value, int mask);
    s.op = BV_OP_COL;
    s.bit0 = slot;
    s.new_value = value;
    s.new_mask = mask;
    s.flag = record_live[slot];
    if (record_live[slot]) begin
      s.old_value = record_value[slot];
      s.old_mask  = record_mask[slot];
    end
    return s;
  endfunction

  function automatic slot_t col_random(slot_t s, int slot);
    return col_slot(s, slot, $urandom_range(WORDS - 1), $urandom_range(WORDS - 1));
  endfunction

  // A column of a slot whose record matches every word
  function automatic int known_slot();
    int slot;
    do slot = $urandom_range(SLOTS - 1); while (slot == rewrite_slot);
    return slot;
  endfunction

  function automatic slot_t inj_slot(int w, int bit0, int bit1, bit two);
    slot_t s = empty_slot();
    s.op   = BV_OP_INJ;
    s.word = w;
    s.bit0 = bit0;
    s.bit1 = bit1;
    s.flag = two;
    return s;
  endfunction

  function automatic slot_t repair_slot(slot_t s, int w, word_t data);
    s.op = BV_OP_REPAIR;
    s.word = w;
    s.rep = data;
    s.rep_check = encode(data, SLOTS);
    return s;
  endfunction

  task automatic inject(int w, int bit0, int bit1, bit two);
    drive_slot(inj_slot(w, bit0, bit1, two));
  endtask

  task automatic drain();
    repeat (4) drive_slot(empty_slot());
  endtask

  // ==========================================================================
  // Directed cases
  // ==========================================================================

  task automatic init_words();
    for (int w = 0; w < WORDS; w++) begin
      slot_t s = empty_slot();
      s.op   = BV_OP_INIT;
      s.word = w;
      drive_slot(s);
    end
    drain();
  endtask

  // Scrub reads of every word, none of which may report an error
  task automatic read_all_clean(string name);
    int count_before = sec_events + ded_events;
    for (int w = 0; w < WORDS; w++) begin
      slot_t s = empty_slot();
      s.op   = BV_OP_SCRUB;
      s.word = w;
      drive_slot(s);
    end
    drain();
    for (int w = 0; w < WORDS; w++) begin
      if (error_count(w) != 0) begin
        $display("ERROR %s: model word %0d holds %0d errors", name, w, error_count(w));
        errors++;
      end
    end
    if (sec_events + ded_events != count_before) begin
      $display("ERROR %s: %0d error events on a clean read", name,
               sec_events + ded_events - count_before);
      errors++;
    end
    clean_reads++;
  endtask

  // Fresh slots after reset: the token's old stride is random and its
  // old-live bit low
  task automatic fresh_slot_case();
    int start = $urandom_range(SLOTS - 1);
    for (int n = 0; n < FRESH_SLOTS; n++) begin
      drive_slot(col_random(lookup_slot($urandom_range(WORDS - 1)), (start + n) % SLOTS));
      fresh_writes++;
    end
    drain();
    read_all_clean("fresh slots");
  endtask

  task automatic fill_random();
    for (int n = 0; n < SLOTS * 4; n++) begin
      slot_t s = lookup_slot($urandom_range(WORDS - 1));
      s.lk = $urandom_range(1);
      drive_slot(col_random(s, known_slot()));
    end
    drain();
    read_all_clean("fill");
  endtask

  // A rebuild that clears one slot's lost record leaves its bits zero, and
  // the next column write of that slot has its old-live bit low
  task automatic after_repair_case();
    int slot = known_slot();
    for (int w = 0; w < WORDS; w++) begin
      word_t data = golden[w];
      data[slot] = 1'b0;
      drive_slot(repair_slot(empty_slot(), w, data));
      drive_slot(lookup_slot(w));
    end
    record_live[slot] = 0;
    drain();
    read_all_clean("repair");
    drive_slot(col_random(lookup_slot($urandom_range(WORDS - 1)), slot));
    fresh_writes++;
    drain();
    read_all_clean("write after repair");
  endtask

  // A live record whose rule was deleted still holds its stride, which the
  // next rule's column write replaces
  task automatic stale_rule_case();
    int slot = known_slot();
    if (!record_live[slot]) drive_slot(col_random(empty_slot(), slot));
    drive_slot(col_random(empty_slot(), slot));
    drive_slot(col_random(lookup_slot($urandom_range(WORDS - 1)), slot));
    drain();
    read_all_clean("stale rule");
  endtask

  // A lookup and a column write of its own word in one slot: the lookup
  // sees the old bit, the next slot the new one
  task automatic read_first_case();
    for (int n = 0; n < 64; n++) begin
      int w = $urandom_range(WORDS - 1);
      int slot = known_slot();
      bit old_bit = golden[w][slot];
      int value = old_bit ? (w ^ 1) : w;
      expect_t first;
      expect_t second;
      drive_slot(col_slot(lookup_slot(w), slot, value, WORDS - 1));
      first = inflight[inflight.size()-1];
      drive_slot(lookup_slot(w));
      second = inflight[inflight.size()-1];
      if (first.vec[slot] !== old_bit || second.vec[slot] !== ~old_bit) begin
        $display("ERROR model: read-first case not formed");
        errors++;
      end
    end
    drain();
  endtask

  task automatic single_error_case(int code_bit);
    int w = $urandom_range(WORDS - 1);
    int count_before = sec_events;
    inject(w, code_bit, 0, 0);
    repeat (8) drive_slot(lookup_slot(w));
    drain();
    if (sec_events - count_before != 8) begin
      $display("ERROR single error at bit %0d: %0d events", code_bit, sec_events - count_before);
      errors++;
    end

    // write back the corrected value
    begin
      decode_t d = decode(model_data[w], model_check[w], SLOTS);
      slot_t   s = empty_slot();
      s.op   = BV_OP_SECWB;
      s.word = w;
      s.bit0 = d.error_bit;
      s.flag = d.value;
      drive_slot(s);
    end
    count_before = sec_events;
    repeat (4) drive_slot(lookup_slot(w));
    drain();
    if (sec_events - count_before != 0 || error_count(w) != 0) begin
      $display("ERROR write-back of bit %0d left the word damaged", code_bit);
      errors++;
    end
  endtask

  task automatic double_error_case(int bit0, int bit1);
    int w = $urandom_range(WORDS - 1);
    int count_before = ded_events;
    expect_t first;
    inject(w, bit0, bit1, 1);
    drive_slot(lookup_slot(w));
    first = inflight[inflight.size()-1];
    if (!first.ded) begin
      $display("ERROR model: double error %0d %0d not flagged", bit0, bit1);
      errors++;
    end
    drain();
    if (ded_events - count_before != 1) begin
      $display("ERROR double error %0d %0d: %0d events", bit0, bit1, ded_events - count_before);
      errors++;
    end
    drive_slot(repair_slot(lookup_slot(w), w, golden[w]));
    drive_slot(lookup_slot(w));
    drain();
    if (error_count(w) != 0) begin
      $display("ERROR repair left word %0d damaged", w);
      errors++;
    end
  endtask

  // Injections of one bit right before and right after a column write of
  // the same slot. The second undoes the first unless the column write
  // replaced the flipped bit. Every lookup is corrected, and a write-back
  // leaves the words clean.
  task automatic inj_around_column_case();
    int w = $urandom_range(WORDS - 1);
    int slot = known_slot();
    int damaged = ($urandom_range(1) != 0) ? slot : $urandom_range(ARR_CW_W - 1);
    int count_before = ded_events;
    inject(w, damaged, 0, 0);
    drive_slot(col_random(lookup_slot(w), slot));
    inject(w, damaged, 0, 0);
    repeat (3) drive_slot(lookup_slot(w));
    drain();
    if (error_count(w) > 1) begin
      $display("ERROR model: injection case left %0d errors", error_count(w));
      errors++;
    end
    begin
      decode_t d = decode(model_data[w], model_check[w], SLOTS);
      if (d.sec) begin
        slot_t s = empty_slot();
        s.op   = BV_OP_SECWB;
        s.word = w;
        s.bit0 = d.error_bit;
        s.flag = d.value;
        drive_slot(s);
      end
    end
    drive_slot(col_random(lookup_slot(w), slot));
    drain();
    if (ded_events != count_before) begin
      $display("ERROR injection around a column write gave a double error");
      errors++;
    end
    read_all_clean("injection around a column write");
  endtask

  // A column write over one of two flipped data bits. The lookup in the
  // write's own slot still reads two errors, and later lookups read one,
  // corrected.
  task automatic move_over_double_case(int distance);
    int w = $urandom_range(WORDS - 1);
    int a = known_slot();
    int b = (a + 1 + $urandom_range(SLOTS - 2)) % SLOTS;
    expect_t first_read;
    expect_t own_slot;
    expect_t later_read;
    inject(w, a, b, 1);
    repeat (distance) drive_slot(lookup_slot(w));
    drive_slot(lookup_slot(w));
    first_read = inflight[inflight.size()-1];
    drive_slot(col_random(lookup_slot(w), a));
    own_slot = inflight[inflight.size()-1];
    drive_slot(lookup_slot(w));
    later_read = inflight[inflight.size()-1];
    if (!first_read.ded || !own_slot.ded || later_read.ded || error_count(w) != 1) begin
      $display("ERROR move over bits %0d %0d of word %0d: ded %0b %0b %0b, %0d errors left", a, b,
               w, first_read.ded, own_slot.ded, later_read.ded, error_count(w));
      errors++;
    end
    repeat (2) drive_slot(lookup_slot(w));
    drain();
    healed_moves++;
    drive_slot(repair_slot(empty_slot(), w, golden[w]));
    drain();
  endtask

  // Read-verified write of one word, new bit random
  function automatic slot_t colrv_slot(int w, int slot, bit value);
    slot_t s = empty_slot();
    s.op = BV_OP_COLRV;
    s.word = w;
    s.bit0 = slot;
    s.new_value = value;
    return s;
  endfunction

  // A column write, then read-verified writes of a new stride into every
  // word of the same slot, one word carrying a single error
  task automatic colrv_case();
    int w = $urandom_range(WORDS - 1);
    int slot = known_slot();
    int damaged = ($urandom_range(1) != 0) ? slot : $urandom_range(ARR_CW_W - 1);
    int value = $urandom_range(WORDS - 1);
    int mask = $urandom_range(WORDS - 1);
    drive_slot(col_random(empty_slot(), slot));
    inject(w, damaged, 0, 0);
    rewrite_slot = slot;
    for (int word = 0; word < WORDS; word++) begin
      drive_slot(colrv_slot(word, slot, stride_match(value, mask, word)));
    end
    record_value[slot] = value;
    record_mask[slot] = mask;
    record_live[slot] = 1;
    rewrite_slot = -1;
    drive_slot(lookup_slot(w));
    drive_slot(lookup_slot(w));
    drain();
    if (damaged == slot && error_count(w) != 0) begin
      $display("ERROR read-verified write did not clear the damaged bit");
      errors++;
    end
    drive_slot(repair_slot(empty_slot(), w, golden[w]));
    drain();
    read_all_clean("read-verified write");
  endtask

  // A column write that flips every word of its slot, checked in the stored
  // words and check bits one cycle later
  task automatic whole_column_case();
    int slot = known_slot();
    logic [WORDS-1:0] flipped = '0;
    slot_t s;
    if (record_live[slot]) begin
      for (int w = 0; w < WORDS; w++) begin
        word_t data = golden[w];
        data[slot] = 1'b0;
        drive_slot(repair_slot(empty_slot(), w, data));
        drive_slot(empty_slot());
      end
      record_live[slot] = 0;
    end
    drain();
    s = col_slot(lookup_slot($urandom_range(WORDS - 1)), slot, $urandom_range(WORDS - 1), 0);
    for (int w = 0; w < WORDS; w++) flipped[w] = golden[w][slot] ^ 1'b1;
    drive_slot(s);
    drive_slot(empty_slot());
    compare_contents();
    if (flipped != '1) begin
      $display("ERROR model: whole-column case flipped only %b", flipped);
      errors++;
    end
    drain();
    read_all_clean("whole column");
  endtask

  // Word-port writes beside a lookup of the same word: the lookup reads the
  // word before the write and the next slot reads it after
  task automatic word_beside_lookup_case();
    int w = $urandom_range(WORDS - 1);
    int slot = known_slot();
    expect_t first;
    expect_t second;

    // repair to different contents, then back to what the records give
    begin
      word_t data = golden[w];
      data[slot] = ~data[slot];
      drive_slot(repair_slot(lookup_slot(w), w, data));
      first = inflight[inflight.size()-1];
      drive_slot(lookup_slot(w));
      second = inflight[inflight.size()-1];
      if (first.vec[slot] === second.vec[slot]) begin
        $display("ERROR model: repair beside a lookup changed nothing");
        errors++;
      end
      data[slot] = ~data[slot];
      drive_slot(repair_slot(lookup_slot(w), w, data));
      drive_slot(lookup_slot(w));
    end

    // write-back beside a lookup of the damaged word
    begin
      decode_t d;
      slot_t   s;
      inject(w, $urandom_range(ARR_CW_W - 1), 0, 0);
      d = decode(model_data[w], model_check[w], SLOTS);
      s = lookup_slot(w);
      s.op = BV_OP_SECWB;
      s.word = w;
      s.bit0 = d.error_bit;
      s.flag = d.value;
      drive_slot(s);
      first = inflight[inflight.size()-1];
      drive_slot(lookup_slot(w));
      second = inflight[inflight.size()-1];
      if (!first.ev_valid || first.ev_ded || second.ev_valid) begin
        $display("ERROR model: write-back beside a lookup not formed");
        errors++;
      end
    end
    drain();
    read_all_clean("word write beside a lookup");
  endtask

  // Read-verified writes of one slot, each followed at once by a column
  // write of another slot with a lookup of the same word, or by a word-port
  // write of that word. The late check-bit change of the read-verified write
  // meets the next write in the check register.
  task automatic pending_meets_write_case();
    int slot = known_slot();
    int value = $urandom_range(WORDS - 1);
    int mask = $urandom_range(WORDS - 1);
    rewrite_slot = slot;
    for (int w = 0; w < WORDS; w++) begin
      bit new_bit = stride_match(value, mask, w);
      bit pending = (new_bit != golden[w][slot]);
      int follower = $urandom_range(3);
      drive_slot(colrv_slot(w, slot, new_bit));
      case (follower)
        0: begin
          slot_t s = col_random(lookup_slot(w), known_slot());
          bit old_bit = s.flag && stride_match(s.old_value, s.old_mask, w);
          if (pending && (stride_match(s.new_value, s.new_mask, w) != old_bit)) pending_meets++;
          drive_slot(s);
        end
        1: begin
          slot_t s = empty_slot();
          s.op   = BV_OP_SECWB;
          s.word = w;
          s.bit0 = SLOTS + $urandom_range(ARR_CHK_W - 1);
          s.flag = encode(golden[w], SLOTS) [s.bit0-SLOTS];
          drive_slot(s);
        end
        2: begin
          decode_t d;
          slot_t   s;
          inject(w, $urandom_range(ARR_CW_W - 1), 0, 0);
          d = decode(model_data[w], model_check[w], SLOTS);
          s = empty_slot();
          s.op = BV_OP_SECWB;
          s.word = w;
          s.bit0 = d.error_bit;
          s.flag = d.value;
          drive_slot(s);
        end
        default: drive_slot(repair_slot(lookup_slot(w), w, golden[w]));
      endcase
      drive_slot(lookup_slot(w));
    end
    record_value[slot] = value;
    record_mask[slot] = mask;
    record_live[slot] = 1;
    rewrite_slot = -1;
    drain();
    compare_contents();
    read_all_clean("read-verified writes met by other writes");
  endtask

  // ==========================================================================
  // Random traffic
  // ==========================================================================

  // The row holds a repair word until its token has left the array, so
  // repairs are never adjacent. A repair writes the word the records give,
  // as a rebuild does. Read-verified writes rewrite one slot word by word.
  task automatic random_traffic(int count);
    bit after_repair = 0;
    int colrv_word = 0;
    int colrv_value = 0;
    int colrv_mask = 0;
    for (int n = 0; n < count; n++) begin
      slot_t s = empty_slot();
      int pick = $urandom_range(99);
      int hot_word = $urandom_range(3);
      s.lk  = ($urandom_range(9) < 6);
      s.key = ($urandom_range(1) != 0) ? hot_word : $urandom_range(WORDS - 1);
      s.tgt = ($urandom_range(7) == 0) ? $urandom_range(STAGES - 1) : STAGE_INDEX;
      if (pick < 30) begin
        s = col_random(s, known_slot());
      end else if (pick < 36 && !after_repair) begin
        s = repair_slot(s, $urandom_range(WORDS - 1), '0);
        s.rep = golden[s.word];
        s.rep_check = encode(s.rep, SLOTS);
      end else if (pick < 46) begin
        decode_t d;
        s.op = BV_OP_SECWB;
        s.word = ($urandom_range(1) != 0) ? hot_word : $urandom_range(WORDS - 1);
        d = decode(model_data[s.word], model_check[s.word], SLOTS);
        if (d.sec) begin
          s.bit0 = d.error_bit;
          s.flag = d.value;
        end else begin
          s.bit0 = $urandom_range(ARR_CW_W - 1);
          s.flag = (s.bit0 < SLOTS) ? golden[s.word][s.bit0] :
              encode(golden[s.word], SLOTS) [s.bit0-SLOTS];
        end
      end else if (pick < 54 && !s.lk) begin
        s.op   = BV_OP_SCRUB;
        s.word = hot_word;
      end else if (pick < 60 && !s.lk) begin
        if (rewrite_slot < 0) begin
          rewrite_slot = $urandom_range(SLOTS - 1);
          colrv_word   = 0;
          colrv_value  = $urandom_range(WORDS - 1);
          colrv_mask   = $urandom_range(WORDS - 1);
        end
        s = colrv_slot(colrv_word, rewrite_slot, stride_match(colrv_value, colrv_mask, colrv_word));
        colrv_word++;
      end else if (pick < 64 && !s.lk) begin
        s = inj_slot(hot_word, $urandom_range(ARR_CW_W - 1), $urandom_range(ARR_CW_W - 1),
                     $urandom_range(1));
        s.tgt = ($urandom_range(7) == 0) ? $urandom_range(STAGES - 1) : STAGE_INDEX;
      end
      drive_slot(s);
      if (rewrite_slot >= 0 && colrv_word == WORDS) begin
        record_value[rewrite_slot] = colrv_value;
        record_mask[rewrite_slot] = colrv_mask;
        record_live[rewrite_slot] = 1;
        rewrite_slot = -1;
      end
      after_repair = (s.op == BV_OP_REPAIR);
    end
    drain();
  endtask

  // ==========================================================================
  // Contents read back through the hierarchy
  // ==========================================================================

  logic [SLOTS-1:0] dut_data[WORDS];
  logic [ARR_CHK_W-1:0] dut_check[WORDS];

  for (genvar w = 0; w < WORDS; w++) begin : g_peek
    assign dut_data[w]  = dut.u_ram.g_word[w].ram_word_q;
    assign dut_check[w] = dut.g_check[w].bv_check_q;
  end

  task automatic compare_contents();
    for (int w = 0; w < WORDS; w++) begin
      if (dut_data[w] !== model_data[w][SLOTS-1:0] ||
          dut_check[w] !== model_check[w][ARR_CHK_W-1:0]) begin
        $display("ERROR contents of word %0d differ from the model: %h %h / %h %h", w, dut_data[w],
                 dut_check[w], model_data[w][SLOTS-1:0], model_check[w][ARR_CHK_W-1:0]);
        errors++;
      end
    end
  endtask

  // ==========================================================================
  // Sequence
  // ==========================================================================

  initial begin
    void'($urandom(32'h5eed_0b57));
    lk_s0 = 0;
    key_s0 = '0;
    op_s0 = BV_OP_NONE;
    tgt_s0 = '0;
    word_s0 = '0;
    bit0_s0 = '0;
    bit1_s0 = '0;
    flag_s0 = 0;
    column_s0 = '0;
    stride_s0 = '0;
    rep_data = '0;
    vec_s1 = '0;
    ded_s1 = 0;
    foreach (record_live[k]) begin
      record_value[k] = 0;
      record_mask[k]  = 0;
      record_live[k]  = 0;
    end
    repeat (3) @(posedge clk);
    rst_n = 1'b1;

    init_words();
    read_all_clean("initialization");
    fresh_slot_case();
    fill_random();
    compare_contents();
    after_repair_case();
    for (int n = 0; n < 8; n++) stale_rule_case();
    read_first_case();
    for (int n = 0; n < 24; n++) single_error_case($urandom_range(ARR_CW_W - 1));
    for (int k = 0; k < ARR_CHK_W; k++) single_error_case(SLOTS + k);
    for (int n = 0; n < 24; n++) begin
      int a = $urandom_range(ARR_CW_W - 1);
      int b = (a + 1 + $urandom_range(ARR_CW_W - 2)) % ARR_CW_W;
      double_error_case(a, b);
    end
    for (int n = 0; n < 16; n++) inj_around_column_case();
    for (int n = 0; n < 16; n++) colrv_case();
    for (int n = 0; n < 16; n++) move_over_double_case(n % 4);
    for (int n = 0; n < 8; n++) whole_column_case();
    for (int n = 0; n < 16; n++) word_beside_lookup_case();
    for (int n = 0; n < 256 / WORDS; n++) pending_meets_write_case();
    compare_contents();
    random_traffic(RANDOM_SLOTS);
    compare_contents();

    $display("slots %0d lookups %0d sec events %0d ded events %0d corrected lookups %0d",
             checked_slots, checked_lookups, sec_events, ded_events, corrected_lookups);
    $display("same-slot column writes %0d moves over a double error %0d", same_cycle_writes,
             healed_moves);
    $display("clean read passes %0d column writes into empty slots %0d", clean_reads, fresh_writes);
    $display("read-verified check-bit changes met by a column write %0d", pending_meets);
    if (errors == 0 && checked_lookups > 1000 && sec_events > 100 && ded_events > 20 &&
        corrected_lookups > 100 && same_cycle_writes > 50 && healed_moves == 16 &&
        clean_reads > 40 && fresh_writes > FRESH_SLOTS && pending_meets > 4)
      $display("TEST PASSED");
    else begin
      $display("TEST FAILED (%0d errors)", errors);
      $fatal(1);
    end
    $finish;
  end

  initial begin
    #(WATCHDOG_CYCLES * 10);
    $display("TEST FAILED (watchdog)");
    $fatal(1);
  end

endmodule
