// ============================================================================
// bv_array_env.sv: array against a ternary rule and code word model
// ============================================================================

module bv_array_env #(
    parameter int RANDOM_SLOTS = 20000,
    parameter int SEED = 1
);

  import bv_tb_pkg::*;

  `include "dw_acl_defs.vh"

  // Figures the array is specified to
  localparam int LATENCY = STAGES + 2;
  localparam int VALID_EVENT_DELAY = 4;
  localparam int STAGE_EVENT_DELAY = 5;
  localparam int WATCHDOG_CYCLES = 2000000;

  localparam int VAL_BIT_W = $clog2(VAL_DATA_W);

  // ==========================================================================
  // Clock, reset, DUT
  // ==========================================================================

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #5 clk = ~clk;

  logic [ROWS*KEY_BITS-1:0] ss_slot_row_key;
  logic [TOK_W-1:0] ss_slot_tok;
  logic [SIDE_W-1:0] ss_slot_side;
  logic [ARR_CW_W-1:0] sr_rep_data;
  logic bv_init_done;
  logic [ROWS*SLOTS-1:0] bv_out_vec;
  logic [ROWS-1:0] bv_out_ded;
  logic [SIDE_W-1:0] bv_out_side;
  logic bv_err_valid;
  logic bv_err_ded;
  logic [ERR_TABLE_W-1:0] bv_err_table;
  logic [ROW_W-1:0] bv_err_row;
  logic [STAGE_W-1:0] bv_err_stage;
  logic [WORD_W-1:0] bv_err_word;
  logic [WB_BIT_W-1:0] bv_err_bit;
  logic bv_err_value;
  logic [ARR_CHK_W-1:0] bv_err_syndrome;

  dw_bv dut (
      .clk            (clk),
      .rst_n          (rst_n),
      .ss_slot_row_key(ss_slot_row_key),
      .ss_slot_tok    (ss_slot_tok),
      .ss_slot_side   (ss_slot_side),
      .sr_rep_data    (sr_rep_data),
      .bv_init_done   (bv_init_done),
      .bv_out_vec     (bv_out_vec),
      .bv_out_ded     (bv_out_ded),
      .bv_out_side    (bv_out_side),
      .bv_err_valid   (bv_err_valid),
      .bv_err_ded     (bv_err_ded),
      .bv_err_table   (bv_err_table),
      .bv_err_row     (bv_err_row),
      .bv_err_stage   (bv_err_stage),
      .bv_err_word    (bv_err_word),
      .bv_err_bit     (bv_err_bit),
      .bv_err_value   (bv_err_value),
      .bv_err_syndrome(bv_err_syndrome)
  );

  // ==========================================================================
  // Token encoding
  // ==========================================================================

  typedef logic [TOK_W-1:0] tok_t;

  typedef logic [KEY_BITS-1:0] key_t;

  // Column write: new and old stride of every stage of both rows of the
  // pair, and the old-live bit of each row. Other fields are random.
  function automatic tok_t tok_col(int pair, logic [1:0] rowen, int slot, logic [1:0] old_live,
                                   key_t new_value[2], key_t new_mask[2], key_t old_value[2],
                                   key_t old_mask[2]);
    tok_t t;
    for (int i = 0; i < TOK_W; i += 32) t[i+:32] = $urandom();
    t[TOK_KIND_W-1:0] = TK_COL;
    t[TC_PAIR+:PAIR_W] = PAIR_W'(pair);
    t[TC_ROWEN+:2] = rowen;
    t[TC_SLOT+:SLOT_W] = SLOT_W'(slot);
    t[TC_OLIVE+:2] = old_live;
    for (int half = 0; half < 2; half++) begin
      for (int j = 0; j < STAGES; j++) begin
        int field = TC_STR + (half * STAGES + j) * TC_STR_W;
        t[field+TC_STR_NV+:STRIDE] = new_value[half][j*STRIDE+:STRIDE];
        t[field+TC_STR_NM+:STRIDE] = new_mask[half][j*STRIDE+:STRIDE];
        t[field+TC_STR_OV+:STRIDE] = old_value[half][j*STRIDE+:STRIDE];
        t[field+TC_STR_OM+:STRIDE] = old_mask[half][j*STRIDE+:STRIDE];
      end
    end
    return t;
  endfunction

  function automatic tok_t tok_colrv(int pair, logic [1:0] rowen, int slot, int w,
                                     logic [STAGES-1:0] new0, logic [STAGES-1:0] new1);
    tok_t t = '0;
    t[TOK_KIND_W-1:0] = TK_COLRV;
    t[TC_PAIR+:PAIR_W] = PAIR_W'(pair);
    t[TC_ROWEN+:2] = rowen;
    t[TC_SLOT+:SLOT_W] = SLOT_W'(slot);
    t[TC_WORD+:WORD_W] = WORD_W'(w);
    t[TC_NEW0+:STAGES] = new0;
    t[TC_NEW1+:STAGES] = new1;
    return t;
  endfunction

  function automatic tok_t tok_valid(bit set_en, int set_row, int set_slot, bit set_wide,
                                     bit clr_en, int clr_row, int clr_slot, bit clr_wide);
    tok_t t = '0;
    t[TOK_KIND_W-1:0] = TK_VALID;
    t[TV_SET_EN] = set_en;
    t[TV_SET_ROW+:ROW_W] = ROW_W'(set_row);
    t[TV_SET_SLOT+:SLOT_W] = SLOT_W'(set_slot);
    t[TV_SET_WIDE] = set_wide;
    t[TV_CLR_EN] = clr_en;
    t[TV_CLR_ROW+:ROW_W] = ROW_W'(clr_row);
    t[TV_CLR_SLOT+:SLOT_W] = SLOT_W'(clr_slot);
    t[TV_CLR_WIDE] = clr_wide;
    t[TV_CTR_CLR] = set_en;
    t[TV_RID+:RID_W] = RID_W'($urandom());
    return t;
  endfunction

  function automatic tok_t tok_repair(int row, int stage, int w);
    tok_t t = '0;
    t[TOK_KIND_W-1:0] = TK_REPAIR;
    t[TR_ROW+:ROW_W] = ROW_W'(row);
    t[TR_STAGE+:STAGE_W] = STAGE_W'(stage);
    t[TR_WORD+:WORD_W] = WORD_W'(w);
    return t;
  endfunction

  function automatic tok_t tok_vrepair(int row, int vword, word_t data, logic [15:0] check);
    tok_t t = '0;
    t[TOK_KIND_W-1:0] = TK_VREPAIR;
    t[TVR_ROW+:ROW_W] = ROW_W'(row);
    t[TVR_VWORD+:VWORD_W] = VWORD_W'(vword);
    t[TVR_DATA+:VAL_DATA_W] = data[VAL_DATA_W-1:0];
    t[TVR_CHK+:VAL_CHK_W] = check[VAL_CHK_W-1:0];
    return t;
  endfunction

  function automatic tok_t tok_secwb(logic [2:0] table_id, int row, int stage, int w, int code_bit,
                                     bit value);
    tok_t t = '0;
    t[TOK_KIND_W-1:0] = TK_SECWB;
    t[TW_TABLE+:ERR_TABLE_W] = table_id;
    t[TW_ROW+:ROW_W] = ROW_W'(row);
    t[TW_STAGE+:STAGE_W] = STAGE_W'(stage);
    t[TW_WORD+:WORD_W] = WORD_W'(w);
    t[TW_BIT+:WB_BIT_W] = WB_BIT_W'(code_bit);
    t[TW_VALUE] = value;
    return t;
  endfunction

  function automatic tok_t tok_scrub(int w);
    tok_t t = '0;
    t[TOK_KIND_W-1:0]  = TK_SCRUB;
    t[TS_WORD+:WORD_W] = WORD_W'(w);
    return t;
  endfunction

  function automatic tok_t tok_inj(logic [2:0] table_id, int row, int stage, int w, int bit0,
                                   int bit1, bit two);
    tok_t t = '0;
    t[TOK_KIND_W-1:0] = TK_INJ;
    t[TI_TABLE+:ERR_TABLE_W] = table_id;
    t[TI_ROW+:ROW_W] = ROW_W'(row);
    t[TI_STAGE+:STAGE_W] = STAGE_W'(stage);
    t[TI_WORD+:WORD_W] = WORD_W'(w);
    t[TI_BIT0+:WB_BIT_W] = WB_BIT_W'(bit0);
    t[TI_BIT1+:WB_BIT_W] = WB_BIT_W'(bit1);
    t[TI_TWO] = two;
    return t;
  endfunction

  // A token kind that ignores the array; its fields are random
  function automatic tok_t tok_other();
    tok_t t;
    for (int i = 0; i < TOK_W; i += 32) t[i+:32] = $urandom();
    case ($urandom_range(
        3
    ))
      0: t[TOK_KIND_W-1:0] = TK_ACT;
      1: t[TOK_KIND_W-1:0] = TK_BIND;
      2: t[TOK_KIND_W-1:0] = TK_FLAG;
      default: t[TOK_KIND_W-1:0] = TK_ASCRUB;
    endcase
    return t;
  endfunction

  // ==========================================================================
  // Model state
  // ==========================================================================

  // Stored code words
  word_t arr_data[ROWS][STAGES][WORDS];
  logic [15:0] arr_check[ROWS][STAGES][WORDS];
  word_t val_data[ROWS][VWORDS];
  logic [15:0] val_check[ROWS][VWORDS];

  // Decodes of the stored words, refreshed on write
  decode_t arr_decode[ROWS][STAGES][WORDS];
  bit arr_decode_ok[ROWS][STAGES][WORDS];

  // What an engine's shadow holds: every stored bit and the rules
  word_t shadow_bits[ROWS][STAGES][WORDS];
  logic [KEY_BITS-1:0] rule_value[ROWS][SLOTS];
  logic [KEY_BITS-1:0] rule_mask[ROWS][SLOTS];
  bit rule_valid[ROWS][SLOTS];
  bit rule_written[ROWS][SLOTS];

  // The stride of each slot as the array holds it, all-zero bits when the
  // record is not live
  key_t record_value[ROWS][SLOTS];
  key_t record_mask[ROWS][SLOTS];
  bit record_live[ROWS][SLOTS];

  logic [15:0] arr_column[SLOTS];

  function automatic decode_t arr_read(int r, int j, int w);
    if (!arr_decode_ok[r][j][w]) begin
      arr_decode[r][j][w] = decode(arr_data[r][j][w], arr_check[r][j][w], SLOTS);
      arr_decode_ok[r][j][w] = 1;
    end
    return arr_decode[r][j][w];
  endfunction

  function automatic void model_clear();
    for (int r = 0; r < ROWS; r++) begin
      for (int j = 0; j < STAGES; j++) begin
        for (int w = 0; w < WORDS; w++) begin
          arr_data[r][j][w] = '0;
          arr_check[r][j][w] = '0;
          arr_decode_ok[r][j][w] = 0;
          shadow_bits[r][j][w] = '0;
        end
      end
      for (int v = 0; v < VWORDS; v++) begin
        val_data[r][v]  = '0;
        val_check[r][v] = '0;
      end
      for (int s = 0; s < SLOTS; s++) begin
        rule_value[r][s] = '0;
        rule_mask[r][s] = '0;
        rule_valid[r][s] = 0;
        rule_written[r][s] = 1;
        record_value[r][s] = '0;
        record_mask[r][s] = '0;
        record_live[r][s] = 0;
      end
    end
  endfunction

  function automatic bit nibble_match(key_t value, key_t mask, int j, int w);
    return ((STRIDE'(w) ^ value[j*STRIDE+:STRIDE]) & mask[j*STRIDE+:STRIDE]) == '0;
  endfunction

  // Stride j of a rule matches key nibble w
  function automatic bit stride_match(int r, int s, int j, int w);
    return nibble_match(rule_value[r][s], rule_mask[r][s], j, w);
  endfunction

  function automatic void set_arr_bit(int r, int j, int w, int code_bit, bit value);
    if (code_bit < SLOTS) arr_data[r][j][w][code_bit] = value;
    else arr_check[r][j][w][code_bit-SLOTS] = value;
    arr_decode_ok[r][j][w] = 0;
  endfunction

  function automatic bit get_arr_bit(int r, int j, int w, int code_bit);
    return (code_bit < SLOTS) ? arr_data[r][j][w][code_bit] : arr_check[r][j][w][code_bit-SLOTS];
  endfunction

  function automatic void set_val_bit(int r, int v, int code_bit, bit value);
    if (code_bit < VAL_DATA_W) val_data[r][v][code_bit] = value;
    else val_check[r][v][code_bit-VAL_DATA_W] = value;
  endfunction

  function automatic bit get_val_bit(int r, int v, int code_bit);
    return (code_bit < VAL_DATA_W) ? val_data[r][v][code_bit] :
        val_check[r][v][code_bit-VAL_DATA_W];
  endfunction

  // Valid set or clear: the bit is forced and the check bits move by the
  // code of the change in the corrected word
  function automatic void valid_write(int r, int s, bit value);
    int v = s / VAL_DATA_W;
    int b = s % VAL_DATA_W;
    decode_t d = decode(val_data[r][v], val_check[r][v], VAL_DATA_W);
    word_t change = '0;
    change[b] = d.fixed[b] ^ value;
    val_data[r][v][b] = value;
    val_check[r][v] ^= encode(change, VAL_DATA_W);
  endfunction

  // ==========================================================================
  // Token application in slot order
  // ==========================================================================

  function automatic void apply_token(tok_t t);
    logic [TOK_KIND_W-1:0] kind = t[TOK_KIND_W-1:0];
    case (kind)
      TK_COL: begin
        int pair = int'(t[TC_PAIR+:PAIR_W]);
        int slot = int'(t[TC_SLOT+:SLOT_W]);
        for (int half = 0; half < 2; half++) begin
          int r = 2 * pair + half;
          if (!t[TC_ROWEN+half]) continue;
          for (int j = 0; j < STAGES; j++) begin
            int field = TC_STR + (half * STAGES + j) * TC_STR_W;
            logic [STRIDE-1:0] new_value = t[field+TC_STR_NV+:STRIDE];
            logic [STRIDE-1:0] new_mask = t[field+TC_STR_NM+:STRIDE];
            logic [STRIDE-1:0] old_value = t[field+TC_STR_OV+:STRIDE];
            logic [STRIDE-1:0] old_mask = t[field+TC_STR_OM+:STRIDE];
            for (int w = 0; w < WORDS; w++) begin
              bit new_bit = ((STRIDE'(w) ^ new_value) & new_mask) == '0;
              bit old_bit = t[TC_OLIVE+half] && ((STRIDE'(w) ^ old_value) & old_mask) == '0;
              arr_data[r][j][w][slot] = new_bit;
              if (new_bit != old_bit) arr_check[r][j][w] ^= arr_column[slot];
              arr_decode_ok[r][j][w] = 0;
              shadow_bits[r][j][w][slot] = new_bit;
            end
          end
        end
      end
      TK_COLRV: begin
        int pair = int'(t[TC_PAIR+:PAIR_W]);
        int slot = int'(t[TC_SLOT+:SLOT_W]);
        int w = int'(t[TC_WORD+:WORD_W]);
        for (int half = 0; half < 2; half++) begin
          int r = 2 * pair + half;
          if (!t[TC_ROWEN+half]) continue;
          for (int j = 0; j < STAGES; j++) begin
            bit new_bit = (half != 0) ? t[TC_NEW1+j] : t[TC_NEW0+j];
            decode_t old = arr_read(r, j, w);
            bit flip = new_bit ^ old.fixed[slot];
            arr_data[r][j][w][slot] = new_bit;
            if (flip) arr_check[r][j][w] ^= arr_column[slot];
            arr_decode_ok[r][j][w] = 0;
            shadow_bits[r][j][w][slot] = new_bit;
          end
        end
      end
      TK_VALID: begin
        for (int r = 0; r < ROWS; r++) begin
          bit set_here = t[TV_SET_EN] && (r == int'(t[TV_SET_ROW+:ROW_W]) ||
                                          (t[TV_SET_WIDE] && r / 2 == int'(t[TV_SET_ROW+:ROW_W]) / 2));
          bit clr_here = t[TV_CLR_EN] && (r == int'(t[TV_CLR_ROW+:ROW_W]) ||
                                          (t[TV_CLR_WIDE] && r / 2 == int'(t[TV_CLR_ROW+:ROW_W]) / 2));
          int set_slot = int'(t[TV_SET_SLOT+:SLOT_W]);
          int clr_slot = int'(t[TV_CLR_SLOT+:SLOT_W]);
          if (clr_here && !(set_here && set_slot == clr_slot)) begin
            valid_write(r, clr_slot, 0);
            rule_valid[r][clr_slot] = 0;
          end
          if (set_here) begin
            valid_write(r, set_slot, 1);
            rule_valid[r][set_slot] = 1;
          end
        end
      end
      TK_REPAIR: begin
        int r = int'(t[TR_ROW+:ROW_W]);
        int j = int'(t[TR_STAGE+:STAGE_W]);
        int w = int'(t[TR_WORD+:WORD_W]);
        if (r < ROWS && j < STAGES) begin
          arr_data[r][j][w] = '0;
          arr_data[r][j][w][SLOTS-1:0] = sr_rep_data[SLOTS-1:0];
          arr_check[r][j][w] = 16'(sr_rep_data[ARR_CW_W-1:SLOTS]);
          arr_decode_ok[r][j][w] = 0;
        end
      end
      TK_VREPAIR: begin
        int r = int'(t[TVR_ROW+:ROW_W]);
        int v = int'(t[TVR_VWORD+:VWORD_W]);
        val_data[r][v] = '0;
        val_data[r][v][VAL_DATA_W-1:0] = t[TVR_DATA+:VAL_DATA_W];
        val_check[r][v] = 16'(t[TVR_CHK+:VAL_CHK_W]);
      end
      TK_SECWB: begin
        int r = int'(t[TW_ROW+:ROW_W]);
        int j = int'(t[TW_STAGE+:STAGE_W]);
        int w = int'(t[TW_WORD+:WORD_W]);
        int b = int'(t[TW_BIT+:WB_BIT_W]);
        if (t[TW_TABLE+:ERR_TABLE_W] == ET_ARRAY && j < STAGES && b < ARR_CW_W)
          set_arr_bit(r, j, w, b, t[TW_VALUE]);
        if (t[TW_TABLE+:ERR_TABLE_W] == ET_VALID && w < VWORDS && b < VAL_DATA_W + VAL_CHK_W)
          set_val_bit(r, w, b, t[TW_VALUE]);
      end
      TK_INJ: begin
        int r = int'(t[TI_ROW+:ROW_W]);
        int j = int'(t[TI_STAGE+:STAGE_W]);
        int w = int'(t[TI_WORD+:WORD_W]);
        int bits[2];
        bits[0] = int'(t[TI_BIT0+:WB_BIT_W]);
        bits[1] = int'(t[TI_BIT1+:WB_BIT_W]);
        for (int n = 0; n < (t[TI_TWO] ? 2 : 1); n++) begin
          if (t[TI_TABLE+:ERR_TABLE_W] == ET_ARRAY && j < STAGES && bits[n] < ARR_CW_W)
            set_arr_bit(r, j, w, bits[n], ~get_arr_bit(r, j, w, bits[n]));
          if (t[TI_TABLE+:ERR_TABLE_W] == ET_VALID && w < VWORDS &&
              bits[n] < VAL_DATA_W + VAL_CHK_W)
            set_val_bit(r, w, bits[n], ~get_val_bit(r, w, bits[n]));
        end
      end
      default: ;
    endcase
  endfunction

  // ==========================================================================
  // Expected results and events
  // ==========================================================================

  typedef struct {
    bit lk;
    logic [ROWS*SLOTS-1:0] vec;
    logic [ROWS-1:0] ded;
    logic [SIDE_W-1:0] side;
  } result_t;

  typedef struct {
    int row;
    int rank;  // 0 valid matrix, j + 1 stage j
    bit ded;
    bit valid_table;
    int stage;
    int word;
    logic [15:0] syndrome;
    int code_bit;
    bit value;
  } event_t;

  result_t results[int];
  event_t events[int][$];

  int slot_cycle = 0;
  int errors = 0;
  int lookups_checked = 0;
  int hits_checked = 0;
  int ternary_checks = 0;
  int events_checked = 0;
  int sec_seen = 0;
  int ded_seen = 0;
  int valid_sec_seen = 0;
  int valid_ded_seen = 0;
  int ded_lookups = 0;
  int order_cases = 0;
  int fresh_columns = 0;
  int cleared_cases = 0;

  function automatic void add_event(int at, event_t e);
    events[at].push_back(e);
  endfunction

  function automatic void arr_event(int at, int r, int j, int w);
    decode_t d = arr_read(r, j, w);
    event_t  e;
    if (!(d.sec || d.ded)) return;
    e.row = r;
    e.rank = j + 1;
    e.ded = d.ded;
    e.valid_table = 0;
    e.stage = j;
    e.word = w;
    e.syndrome = d.syndrome;
    e.code_bit = d.ded ? 0 : d.error_bit;
    e.value = d.ded ? 0 : d.value;
    add_event(at, e);
  endfunction

  function automatic bit val_event(int at, int r, int v);
    decode_t d = decode(val_data[r][v], val_check[r][v], VAL_DATA_W);
    event_t  e;
    if (!(d.sec || d.ded)) return 0;
    e.row = r;
    e.rank = 0;
    e.ded = d.ded;
    e.valid_table = 1;
    e.stage = 0;
    e.word = v;
    e.syndrome = d.syndrome;
    e.code_bit = d.ded ? 0 : d.error_bit;
    e.value = d.ded ? 0 : d.value;
    add_event(at, e);
    return 1;
  endfunction

  // Read phase of one slot, before its own token
  function automatic result_t model_reads(int cycle, bit lk, logic [ROWS*KEY_BITS-1:0] keys,
                                          tok_t t);
    result_t res;
    logic [TOK_KIND_W-1:0] kind = t[TOK_KIND_W-1:0];
    res.lk  = lk;
    res.vec = '0;
    res.ded = '0;
    for (int r = 0; r < ROWS; r++) begin
      logic [SLOTS-1:0] vec;
      bit ded = 0;
      if (lk) begin
        for (int v = 0; v < VWORDS; v++) begin
          decode_t d = decode(val_data[r][v], val_check[r][v], VAL_DATA_W);
          vec[v*VAL_DATA_W+:VAL_DATA_W] = d.fixed[VAL_DATA_W-1:0];
          ded |= d.ded;
        end
        for (int v = 0; v < VWORDS; v++) if (val_event(cycle + VALID_EVENT_DELAY, r, v)) break;
        for (int j = 0; j < STAGES; j++) begin
          int w = int'(keys[r*KEY_BITS+j*STRIDE+:STRIDE]);
          decode_t d = arr_read(r, j, w);
          vec &= d.fixed[SLOTS-1:0];
          ded |= d.ded;
          arr_event(cycle + STAGE_EVENT_DELAY + j, r, j, w);
        end
        res.vec[r*SLOTS+:SLOTS] = vec;
        res.ded[r] = ded;
      end
      if (kind == TK_SCRUB) begin
        int w = int'(t[TS_WORD+:WORD_W]);
        void'(val_event(cycle + VALID_EVENT_DELAY, r, w % VWORDS));
        for (int j = 0; j < STAGES; j++) arr_event(cycle + STAGE_EVENT_DELAY + j, r, j, w);
      end
      if (kind == TK_COLRV && r / 2 == int'(t[TC_PAIR+:PAIR_W]) && t[TC_ROWEN+r%2]) begin
        int w = int'(t[TC_WORD+:WORD_W]);
        for (int j = 0; j < STAGES; j++) arr_event(cycle + STAGE_EVENT_DELAY + j, r, j, w);
      end
    end
    return res;
  endfunction

  // A single error never changes a vector; a double error is flagged
  function automatic void ternary_check(logic [ROWS*KEY_BITS-1:0] keys, result_t res);
    for (int r = 0; r < ROWS; r++) begin
      if (res.ded[r]) continue;
      for (int s = 0; s < SLOTS; s++) begin
        bit expect_hit;
        if (!rule_written[r][s] && rule_valid[r][s]) continue;
        expect_hit = rule_valid[r][s] &&
            (((keys[r*KEY_BITS+:KEY_BITS] ^ rule_value[r][s]) & rule_mask[r][s]) == '0);
        ternary_checks++;
        if (res.vec[r*SLOTS+s] !== expect_hit) begin
          $display("ERROR model: row %0d slot %0d bit-level %0b, rule says %0b", r, s,
                   res.vec[r*SLOTS+s], expect_hit);
          errors++;
        end
      end
    end
  endfunction

  // Round-robin order of the event arbiters: the search starts after the
  // index taken last
  int rank_after[ROWS];
  int row_after = -1;

  function automatic bit rr_before(int a, int b, int after, int count);
    int da = (a - after - 1 + 2 * count) % count;
    int db = (b - after - 1 + 2 * count) % count;
    return da < db;
  endfunction

  // ==========================================================================
  // Output checks
  // ==========================================================================

  function automatic void check_outputs(int cycle);
    if (results.exists(cycle - LATENCY)) begin
      result_t res = results[cycle-LATENCY];
      results.delete(cycle - LATENCY);
      if (bv_out_side !== res.side) begin
        $display("ERROR cycle %0d: sideband differs", cycle);
        errors++;
      end
      if (res.lk) begin
        lookups_checked++;
        if (bv_out_vec !== res.vec || bv_out_ded !== res.ded) begin
          $display("ERROR cycle %0d: vector or flag differs, ded %b expected %b", cycle,
                   bv_out_ded, res.ded);
          for (int r = 0; r < ROWS; r++)
          $display(
              "  row %0d: %h expected %h", r, bv_out_vec[r*SLOTS+:SLOTS], res.vec[r*SLOTS+:SLOTS]
          );
          errors++;
        end
        if (res.vec != '0) hits_checked++;
        if (res.ded != '0) ded_lookups++;
      end
    end

    if (events.exists(cycle)) begin
      event_t best;
      event_t picks[int];
      for (int r = 0; r < ROWS; r++) begin
        int chosen = -1;
        foreach (events[cycle][n]) begin
          event_t e = events[cycle][n];
          if (e.row != r) continue;
          if (chosen < 0 || rr_before(
                  e.rank, events[cycle][chosen].rank, rank_after[r], STAGES + 1
              ))
            chosen = n;
        end
        if (chosen >= 0) begin
          picks[r] = events[cycle][chosen];
          rank_after[r] = picks[r].rank;
        end
      end
      best.row = -1;
      foreach (picks[r]) begin
        if (best.row < 0 || rr_before(r, best.row, row_after, ROWS)) best = picks[r];
      end
      row_after = best.row;
      events.delete(cycle);
      events_checked++;
      if (!bv_err_valid || bv_err_ded !== best.ded || int'(bv_err_row) != best.row ||
          bv_err_table !== (best.valid_table ? ET_VALID : ET_ARRAY) ||
          int'(bv_err_stage) != best.stage || int'(bv_err_word) != best.word ||
          bv_err_syndrome !== best.syndrome[ARR_CHK_W-1:0] || int'(bv_err_bit) != best.code_bit ||
          bv_err_value !== best.value) begin
        $display(
            "ERROR cycle %0d: event %0b ded %0b row %0d table %0d stage %0d word %0d syn %h bit %0d value %0b",
            cycle, bv_err_valid, bv_err_ded, bv_err_row, bv_err_table, bv_err_stage, bv_err_word,
            bv_err_syndrome, bv_err_bit, bv_err_value);
        $display("  expected ded %0b row %0d valid %0b stage %0d word %0d syn %h bit %0d value %0b",
                 best.ded, best.row, best.valid_table, best.stage, best.word, best.syndrome,
                 best.code_bit, best.value);
        errors++;
      end
      if (best.valid_table) begin
        if (best.ded) valid_ded_seen++;
        else valid_sec_seen++;
      end else begin
        if (best.ded) ded_seen++;
        else sec_seen++;
      end
    end else if (bv_err_valid) begin
      $display("ERROR cycle %0d: unexpected event row %0d stage %0d word %0d", cycle, bv_err_row,
               bv_err_stage, bv_err_word);
      errors++;
    end
  endfunction

  // ==========================================================================
  // Slot driver
  // ==========================================================================

  typedef struct {
    tok_t tok;
    bit bubble;
    bit quiet_after;
    bit repair;
    logic [ARR_CW_W-1:0] rep_data;
  } queued_t;

  queued_t tok_queue[$];
  int rep_hold = 0;
  bit quiet_next = 0;
  int lookup_percent = 70;
  logic [ROWS*KEY_BITS-1:0] forced_keys;
  bit forced_lookup = 0;

  // Key matching a valid rule of the row, or random
  function automatic logic [KEY_BITS-1:0] row_key(int r);
    word_t noise = random_word(KEY_BITS);
    logic [KEY_BITS-1:0] key = noise[KEY_BITS-1:0];
    if ($urandom_range(3) != 0) begin
      int s = $urandom_range(SLOTS - 1);
      if (rule_valid[r][s]) key = (key & ~rule_mask[r][s]) | (rule_value[r][s] & rule_mask[r][s]);
    end
    return key;
  endfunction

  // One process drives every slot, so the model code has one call site;
  // scenario code asks for a slot and waits for it.
  bit driving = 0;
  bit slot_allow = 1;
  int slots_done = 0;

  always @(negedge clk) begin
    if (driving) begin
      drive_slot(slot_allow);
      slots_done++;
    end
  end

  task automatic slot_step(bit allow_lookup = 1);
    int target = slots_done + 1;
    slot_allow = allow_lookup;
    wait (slots_done == target);
  endtask

  function automatic void drive_slot(bit allow_lookup);
    bit lk;
    tok_t t = '0;
    logic [ROWS*KEY_BITS-1:0] keys;
    logic [SIDE_W-1:0] side;
    result_t res;

    slot_cycle++;
    check_outputs(slot_cycle);

    for (int r = 0; r < ROWS; r++) keys[r*KEY_BITS+:KEY_BITS] = row_key(r);
    if (forced_lookup) keys = forced_keys;
    lk = allow_lookup && (forced_lookup || $urandom_range(99) < lookup_percent);
    forced_lookup = 0;
    if (rep_hold > 0) rep_hold--;

    if (quiet_next) begin
      lk = 0;
      quiet_next = 0;
    end else if (tok_queue.size() > 0 && !(tok_queue[0].repair && rep_hold > 0)) begin
      queued_t q = tok_queue.pop_front();
      t = q.tok;
      if (q.bubble) lk = 0;
      quiet_next = q.quiet_after;
      if (q.repair) begin
        // held until the token's stage plus three cycles, as the checker asks
        sr_rep_data = q.rep_data;
        rep_hold = int'(t[TR_STAGE+:STAGE_W]) + 4;
      end
    end else if ($urandom_range(15) == 0) begin
      t = tok_other();
    end

    for (int i = 0; i < SIDE_W; i += 32) side[i+:32] = $urandom();
    side[SD_LK] = lk;

    res = model_reads(slot_cycle, lk, keys, t);
    res.side = side;
    results[slot_cycle] = res;
    if (lk) ternary_check(keys, res);
    apply_token(t);

    ss_slot_row_key = keys;
    ss_slot_tok = t;
    ss_slot_side = side;
  endfunction

  task automatic run_slots(int count);
    repeat (count) slot_step();
  endtask

  task automatic drain();
    while (tok_queue.size() > 0 || quiet_next) slot_step();
    repeat (LATENCY + STAGES + 8) slot_step(0);
  endtask

  function automatic void push_tok(tok_t t, bit bubble = 0, bit quiet_after = 0);
    queued_t q;
    q.tok = t;
    q.bubble = bubble;
    q.quiet_after = quiet_after;
    q.repair = 0;
    q.rep_data = '0;
    tok_queue.push_back(q);
  endfunction

  function automatic void push_repair(int r, int j, int w, word_t data);
    queued_t q;
    logic [15:0] check = encode(data, SLOTS);
    q.tok = tok_repair(r, j, w);
    q.bubble = 0;
    q.quiet_after = 0;
    q.repair = 1;
    q.rep_data = {check[ARR_CHK_W-1:0], data[SLOTS-1:0]};
    tok_queue.push_back(q);
  endfunction

  // ==========================================================================
  // Engine: rule writes as column tokens, then the valid set
  // ==========================================================================

  // One column token for slot s of the enabled rows of a pair, with the old
  // strides from the records. A row that is not enabled gets random strides.
  function automatic void push_column(int pair, logic [1:0] rowen, int s, key_t value[2],
                                      key_t mask[2]);
    key_t old_value[2];
    key_t old_mask[2];
    logic [1:0] old_live;
    for (int half = 0; half < 2; half++) begin
      int row = 2 * pair + half;
      word_t noise = random_word(KEY_BITS);
      if (rowen[half]) begin
        old_value[half] = record_value[row][s];
        old_mask[half] = record_mask[row][s];
        old_live[half] = record_live[row][s];
        record_value[row][s] = value[half];
        record_mask[row][s] = mask[half];
        record_live[row][s] = 1;
      end else begin
        old_value[half] = noise[KEY_BITS-1:0];
        old_mask[half]  = ~noise[KEY_BITS-1:0];
        old_live[half]  = $urandom_range(1);
      end
    end
    if ((rowen & ~old_live) != 2'b00) fresh_columns++;
    push_tok(tok_col(pair, rowen, s, old_live, value, mask, old_value, old_mask));
  endfunction

  // Column token of one rule at row r (and r + 1 when wide)
  function automatic void push_columns(int r, int s, bit wide);
    int pair = r / 2;
    logic [1:0] rowen = wide ? 2'b11 : (r % 2 != 0 ? 2'b10 : 2'b01);
    key_t value[2];
    key_t mask[2];
    for (int half = 0; half < 2; half++) begin
      word_t noise = random_word(KEY_BITS);
      value[half] = rowen[half] ? rule_value[2*pair+half][s] : noise[KEY_BITS-1:0];
      mask[half]  = rowen[half] ? rule_mask[2*pair+half][s] : ~noise[KEY_BITS-1:0];
    end
    push_column(pair, rowen, s, value, mask);
  endfunction

  function automatic void random_rule(int r, int s);
    word_t value_bits = random_word(KEY_BITS);
    word_t mask_bits = random_word(KEY_BITS) | random_word(KEY_BITS);
    logic [KEY_BITS-1:0] value = value_bits[KEY_BITS-1:0];
    logic [KEY_BITS-1:0] mask = mask_bits[KEY_BITS-1:0];
    for (int j = 0; j < STAGES; j++) if ($urandom_range(2) == 0) mask[j*STRIDE+:STRIDE] = '0;
    rule_value[r][s] = value;
    rule_mask[r][s]  = mask;
  endfunction

  // The rule fields change when the tokens are queued. The rule is not
  // valid until its set token, so lookups in between see no difference.
  function automatic void insert_rule(int r, int s, bit wide);
    int base = wide ? 2 * (r / 2) : r;
    for (int half = 0; half < (wide ? 2 : 1); half++) random_rule(base + half, s);
    push_columns(base, s, wide);
    push_tok(tok_valid(1, base, s, wide, 0, 0, 0, 0));
  endfunction

  function automatic int find_slot(int r, bit want_valid);
    int start = $urandom_range(SLOTS - 1);
    for (int n = 0; n < SLOTS; n++) begin
      int s = (start + n) % SLOTS;
      if (rule_valid[r][s] == want_valid && rule_written[r][s]) return s;
    end
    return -1;
  endfunction

  // Tokens must be queued against the state they will meet, so the engine
  // waits for its queue before choosing the next change
  task automatic engine_ops(int count);
    for (int n = 0; n < count; n++) begin
      int r = $urandom_range(ROWS - 1);
      int op = $urandom_range(9);
      while (tok_queue.size() > 0) slot_step();
      if (op < 6) begin
        bit wide = (r / 2) % 2 == 1 && ROWS > 2 || (ROWS == 2 && $urandom_range(1) == 1);
        int base = wide ? 2 * (r / 2) : r;
        int s = find_slot(base, 0);
        if (s >= 0 && (!wide || !rule_valid[base+1][s])) insert_rule(base, s, wide);
      end else if (op < 8) begin
        int s = find_slot(r, 1);
        if (s >= 0) push_tok(tok_valid(0, 0, 0, 0, 1, r, s, 0));
      end else begin
        // move: copy into a vacancy, then swap the valid bits in one token
        int from = find_slot(r, 1);
        int to = find_slot(r, 0);
        if (from >= 0 && to >= 0) begin
          rule_value[r][to] = rule_value[r][from];
          rule_mask[r][to]  = rule_mask[r][from];
          push_columns(r, to, 0);
          push_tok(tok_valid(1, r, to, 0, 1, r, from, 0));
        end
      end
      run_slots($urandom_range(3));
    end
  endtask

  // ==========================================================================
  // Slot order: writes to a valid rule's words beside lookups that read them
  // ==========================================================================

  // A column write of one changed stride into a valid slot, so the rule no
  // longer describes it. The bit-level model still gives the exact answer
  // of every slot.
  task automatic slot_order_cases(int count);
    for (int n = 0; n < count; n++) begin
      int r = $urandom_range(ROWS - 1);
      int s = find_slot(r, 1);
      int j = $urandom_range(STAGES - 1);
      int pair = r / 2;
      logic [1:0] rowen = (r % 2 != 0) ? 2'b10 : 2'b01;
      int w;
      key_t value[2];
      key_t mask[2];
      logic [ROWS*KEY_BITS-1:0] keys;
      if (s < 0) continue;
      while (tok_queue.size() > 0) slot_step();
      for (int row = 0; row < ROWS; row++) keys[row*KEY_BITS+:KEY_BITS] = row_key(row);
      keys[r*KEY_BITS+:KEY_BITS] = (keys[r*KEY_BITS+:KEY_BITS] & ~rule_mask[r][s]) |
          (rule_value[r][s] & rule_mask[r][s]);
      w = int'(keys[r*KEY_BITS+j*STRIDE+:STRIDE]);

      // stage j of the slot then matches exactly one nibble, next to or at w
      value[r%2] = record_value[r][s];
      mask[r%2] = record_mask[r][s];
      value[r%2][j*STRIDE+:STRIDE] = STRIDE'(shadow_bits[r][j][w][s] ? (w ^ 1) : w);
      mask[r%2][j*STRIDE+:STRIDE] = '1;
      rule_written[r][s] = 0;
      order_cases++;

      // lookup before, beside and after the write, then a clear and a set
      // of the same slot between lookups
      forced_keys   = keys;
      forced_lookup = 1;
      slot_step();
      push_column(pair, rowen, s, value, mask);
      forced_keys   = keys;
      forced_lookup = 1;
      slot_step();
      forced_keys   = keys;
      forced_lookup = 1;
      slot_step();
      push_tok(tok_valid(0, 0, 0, 0, 1, r, s, 0));
      forced_keys   = keys;
      forced_lookup = 1;
      slot_step();
      forced_keys   = keys;
      forced_lookup = 1;
      slot_step();
      push_tok(tok_valid(1, r, s, 0, 0, 0, 0, 0));
      forced_keys   = keys;
      forced_lookup = 1;
      slot_step();
      forced_keys   = keys;
      forced_lookup = 1;
      slot_step();

      // restore the rule
      push_columns(r, s, 0);
      forced_keys   = keys;
      forced_lookup = 1;
      slot_step();
      forced_keys   = keys;
      forced_lookup = 1;
      slot_step();
      rule_written[r][s] = 1;
    end
  endtask

  // ==========================================================================
  // Errors
  // ==========================================================================

  task automatic array_error_case(bit two);
    int r = $urandom_range(ROWS - 1);
    int j = $urandom_range(STAGES - 1);
    int w = $urandom_range(WORDS - 1);
    int bit0 = $urandom_range(ARR_CW_W - 1);
    int bit1 = (bit0 + 1 + $urandom_range(ARR_CW_W - 2)) % ARR_CW_W;
    logic [ROWS*KEY_BITS-1:0] keys;
    while (tok_queue.size() > 0) slot_step();
    push_tok(tok_inj(ET_ARRAY, r, j, w, bit0, bit1, two), 1, 1);
    for (int row = 0; row < ROWS; row++) keys[row*KEY_BITS+:KEY_BITS] = row_key(row);
    keys[r*KEY_BITS+j*STRIDE+:STRIDE] = STRIDE'(w);
    while (tok_queue.size() > 0 || quiet_next) slot_step();
    repeat (4) begin
      forced_keys   = keys;
      forced_lookup = 1;
      slot_step();
    end
    run_slots(8);
    if ($urandom_range(1) != 0) push_tok(tok_scrub(w), 1);

    // put the word right: a write-back for one error, a repair for two
    begin
      decode_t d = arr_read(r, j, w);
      if (d.sec) push_tok(tok_secwb(ET_ARRAY, r, j, w, d.error_bit, d.value));
      else push_repair(r, j, w, shadow_bits[r][j][w]);
    end
    run_slots(4);
  endtask

  task automatic valid_error_case(bit two);
    int r = $urandom_range(ROWS - 1);
    int v = $urandom_range(VWORDS - 1);
    int bit0 = $urandom_range(VAL_DATA_W + VAL_CHK_W - 1);
    int bit1 = (bit0 + 1 + $urandom_range(VAL_DATA_W + VAL_CHK_W - 2)) % (VAL_DATA_W + VAL_CHK_W);
    while (tok_queue.size() > 0) slot_step();
    push_tok(tok_inj(ET_VALID, r, 0, v, bit0, bit1, two));
    run_slots(6);
    if ($urandom_range(1) != 0) push_tok(tok_scrub(v), 1);
    begin
      decode_t d = decode(val_data[r][v], val_check[r][v], VAL_DATA_W);
      if (d.sec && $urandom_range(1) != 0) begin
        push_tok(tok_secwb(ET_VALID, r, 0, v, d.error_bit, d.value));
      end else begin
        word_t data = '0;
        for (int b = 0; b < VAL_DATA_W; b++) data[b] = rule_valid[r][v*VAL_DATA_W+b];
        push_tok(tok_vrepair(r, v, data, encode(data, VAL_DATA_W)));
      end
    end
    run_slots(4);
  endtask

  // A column write of a rule into a vacant slot, then read-verified column
  // writes of another rule over it, with one word carrying a single error
  task automatic colrv_case();
    int r = $urandom_range(ROWS - 1);
    int j = $urandom_range(STAGES - 1);
    int w = $urandom_range(WORDS - 1);
    int s;
    while (tok_queue.size() > 0) slot_step();
    s = find_slot(r, 0);
    if (s < 0) return;
    random_rule(r, s);
    push_columns(r, s, 0);
    push_tok(tok_inj(
             ET_ARRAY, r, j, w, ($urandom_range(1) != 0) ? s : $urandom_range(ARR_CW_W - 1), 0, 0),
             1, 1);
    while (tok_queue.size() > 0 || quiet_next) slot_step();
    random_rule(r, s);
    for (int word = 0; word < WORDS; word++) begin
      logic [STAGES-1:0] new_bits[2];
      for (int half = 0; half < 2; half++) begin
        for (int i = 0; i < STAGES; i++) new_bits[half][i] = stride_match(r, s, i, word);
      end
      push_tok(tok_colrv(r / 2, (r % 2 != 0) ? 2'b10 : 2'b01, s, word, new_bits[0], new_bits[1]),
               1);
    end
    record_value[r][s] = rule_value[r][s];
    record_mask[r][s]  = rule_mask[r][s];
    record_live[r][s]  = 1;
    push_tok(tok_valid(1, r, s, 0, 0, 0, 0, 0));
    while (tok_queue.size() > 0) slot_step();
    run_slots(8);
    begin
      decode_t d = arr_read(r, j, w);
      if (d.sec) push_tok(tok_secwb(ET_ARRAY, r, j, w, d.error_bit, d.value));
    end
  endtask

  // A rebuild that clears a vacant slot's lost record writes its bits as
  // zero. The insert that follows sends old-live low.
  task automatic cleared_slot_case();
    int r = $urandom_range(ROWS - 1);
    int s;
    while (tok_queue.size() > 0) slot_step();
    s = find_slot(r, 0);
    if (s < 0 || !record_live[r][s]) return;
    for (int j = 0; j < STAGES; j++) begin
      for (int w = 0; w < WORDS; w++) begin
        if (shadow_bits[r][j][w][s]) begin
          shadow_bits[r][j][w][s] = 1'b0;
          push_repair(r, j, w, shadow_bits[r][j][w]);
        end
      end
    end
    record_live[r][s] = 0;
    while (tok_queue.size() > 0) slot_step();
    drain();
    check_clean();
    if ((r / 2) % 2 == 0 || ROWS == 2) insert_rule(r, s, 0);
    while (tok_queue.size() > 0) slot_step();
    drain();
    check_clean();
    cleared_cases++;
  endtask

  // Injection with no quiet slot after it: the next slot carries the column
  // write of an insert into the same row. Lookups beside the write and after
  // it read the damaged word. Sometimes the insert writes one of the flipped
  // bits, which then takes the written value.
  int inj_write_cases = 0;

  task automatic inj_write_case(bit hit_flipped);
    int r = $urandom_range(ROWS - 1);
    int j = $urandom_range(STAGES - 1);
    int w = $urandom_range(WORDS - 1);
    int s;
    int bit0;
    int bit1;
    logic [ROWS*KEY_BITS-1:0] keys;
    while (tok_queue.size() > 0 || quiet_next) slot_step();
    s = find_slot(r, 0);
    if (s < 0) return;
    bit0 = hit_flipped ? s : $urandom_range(SLOTS - 1);
    bit1 = (bit0 + 1 + $urandom_range(SLOTS - 2)) % SLOTS;
    push_tok(tok_inj(ET_ARRAY, r, j, w, bit0, bit1, 1), 1, 0);
    insert_rule(r, s, 0);
    for (int row = 0; row < ROWS; row++) keys[row*KEY_BITS+:KEY_BITS] = row_key(row);
    keys[r*KEY_BITS+j*STRIDE+:STRIDE] = STRIDE'(w);
    while (tok_queue.size() > 0) begin
      forced_keys   = keys;
      forced_lookup = 1;
      slot_step();
    end
    repeat (4) begin
      forced_keys   = keys;
      forced_lookup = 1;
      slot_step();
    end
    inj_write_cases++;
    begin
      decode_t d = arr_read(r, j, w);
      if (d.sec) push_tok(tok_secwb(ET_ARRAY, r, j, w, d.error_bit, d.value));
      else if (d.ded) push_repair(r, j, w, shadow_bits[r][j][w]);
    end
    run_slots(4);
  endtask

  // Every word of every table matches the shadow, with no error left
  function automatic void check_clean();
    for (int r = 0; r < ROWS; r++) begin
      for (int j = 0; j < STAGES; j++) begin
        for (int w = 0; w < WORDS; w++) begin
          decode_t d = arr_read(r, j, w);
          if (d.sec || d.ded || arr_data[r][j][w] !== shadow_bits[r][j][w]) begin
            $display("ERROR model: word %0d %0d %0d left damaged", r, j, w);
            errors++;
          end
        end
      end
      for (int v = 0; v < VWORDS; v++) begin
        decode_t d = decode(val_data[r][v], val_check[r][v], VAL_DATA_W);
        for (int b = 0; b < VAL_DATA_W; b++) begin
          if (d.sec || d.ded || val_data[r][v][b] !== rule_valid[r][v*VAL_DATA_W+b]) begin
            $display("ERROR model: valid word %0d %0d left damaged", r, v);
            errors++;
            break;
          end
        end
      end
    end
  endfunction

  task automatic random_mix(int count);
    for (int n = 0; n < count; n++) begin
      int pick = $urandom_range(99);
      if (pick < 50) engine_ops(1);
      else if (pick < 60) slot_order_cases(1);
      else if (pick < 70) array_error_case($urandom_range(1) != 0);
      else if (pick < 80) valid_error_case($urandom_range(1) != 0);
      else if (pick < 83) colrv_case();
      else if (pick < 85) inj_write_case($urandom_range(1) != 0);
      else if (pick < 90) push_tok(tok_scrub($urandom_range(WORDS - 1)), 1);
      else run_slots(16);
    end
  endtask

  // ==========================================================================
  // Reset and initialization
  // ==========================================================================

  int init_cycles = 0;

  task automatic reset_and_init();
    driving = 0;
    @(negedge clk);
    rst_n = 1'b0;
    ss_slot_tok = '0;
    ss_slot_side = '0;
    results.delete();
    events.delete();
    tok_queue.delete();
    quiet_next = 0;
    rep_hold   = 0;
    row_after  = -1;
    foreach (rank_after[r]) rank_after[r] = -1;
    model_clear();
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    init_cycles = 0;
    while (!bv_init_done) begin
      @(negedge clk);
      init_cycles++;
      if (bv_out_side[SD_LK] || bv_err_valid) begin
        $display("ERROR output during initialization");
        errors++;
      end
      if (init_cycles > INIT_CYCLES_MAX) begin
        $display("ERROR initialization longer than %0d cycles", INIT_CYCLES_MAX);
        errors++;
        break;
      end
    end
    slot_cycle = 0;
    driving = 1;
  endtask

  // ==========================================================================
  // Sequence
  // ==========================================================================

  initial begin
    void'($urandom(SEED));
    for (int s = 0; s < SLOTS; s++) arr_column[s] = column(s, SLOTS);
    ss_slot_row_key = '0;
    ss_slot_tok = '0;
    ss_slot_side = '0;
    sr_rep_data = '0;
    repeat (2) @(negedge clk);
    reset_and_init();
    $display("initialization took %0d cycles", init_cycles);

    // first slot after initialization carries a lookup
    forced_keys   = '0;
    forced_lookup = 1;
    slot_step();

    engine_ops(4 * SLOTS);
    drain();
    check_clean();
    for (int n = 0; n < 3; n++) cleared_slot_case();
    slot_order_cases(40);
    drain();
    for (int n = 0; n < 12; n++) begin
      array_error_case(n % 2 != 0);
      valid_error_case(n % 2 != 0);
      colrv_case();
      inj_write_case(n % 3 == 0);
    end
    drain();
    check_clean();
    random_mix(RANDOM_SLOTS / 16);
    drain();

    // reset in mid-traffic, then start again from an empty table
    lookup_percent = 90;
    engine_ops(20);
    run_slots(5);
    reset_and_init();
    forced_keys   = '0;
    forced_lookup = 1;
    slot_step();
    lookup_percent = 70;
    engine_ops(SLOTS);
    random_mix(64);
    drain();
    check_clean();

    driving = 0;
    $display(
        "lookups %0d with hits %0d, ternary checks %0d, order cases %0d, injections beside writes %0d",
        lookups_checked, hits_checked, ternary_checks, order_cases, inj_write_cases);
    $display("events %0d: array sec %0d ded %0d, valid sec %0d ded %0d, flagged lookups %0d",
             events_checked, sec_seen, ded_seen, valid_sec_seen, valid_ded_seen, ded_lookups);
    $display("column writes into empty slots %0d, writes after a clearing rebuild %0d",
             fresh_columns, cleared_cases);
    if (errors == 0 && lookups_checked > 1000 && hits_checked > 100 && sec_seen > 10 &&
        ded_seen > 5 && valid_sec_seen > 5 && valid_ded_seen > 3 && ded_lookups > 5 &&
        order_cases > 20 && inj_write_cases > 8 && fresh_columns > 10 && cleared_cases > 0)
      $display("TEST PASSED");
    else begin
      $display("TEST FAILED (%0d errors)", errors);
      $fatal(1);
    end
    $finish;
  end

  initial begin
    repeat (WATCHDOG_CYCLES) @(posedge clk);
    $display("TEST FAILED (watchdog)");
    $fatal(1);
  end

endmodule
