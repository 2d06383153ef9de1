// ============================================================================
// dw_fault_array_miter.sv: array and resolver, fault-free and faulty
// ============================================================================

// Copy 0 is fault-free, copy 1 takes the fault. DOUBLE selects a fault of up
// to two bits in one word instead of one bit. COLUMN sends free column
// writes into both copies and faults the stored data and check bits at any
// clock edge instead of through injection tokens.
module dw_fault_array_miter #(
    parameter integer DOUBLE = 0,
    parameter integer COLUMN = 0
) (
    clk,
    gold_hit,
    gold_pos,
    gold_ded,
    gold_side,
    fault_hit,
    fault_pos,
    fault_ded,
    fault_side
);

  `include "dw_acl_defs.vh"
  `include "dw_bv_ops.vh"

  localparam integer COPIES = 2;
  localparam integer GOLD = 0;
  localparam integer FAULTY = 1;

  localparam integer BV_INIT_LAST = WORDS + BV_LATENCY;
  localparam integer ARR_RAM_BITS = WORDS * SLOTS;
  localparam integer FLIP_BITS = ROWS * STAGES * ARR_RAM_BITS;
  localparam integer FLIP_WORDS = ROWS * STAGES * WORDS;

  input wire clk;
  output wire gold_hit;
  output wire [POS_W-1:0] gold_pos;
  output wire gold_ded;
  output wire [SIDE_W-1:0] gold_side;
  output wire fault_hit;
  output wire [POS_W-1:0] fault_pos;
  output wire fault_ded;
  output wire [SIDE_W-1:0] fault_side;

  // ==========================================================================
  // Free inputs
  // ==========================================================================

  // slot stream, shared by both copies
  (* anyseq *) wire [ROWS*KEY_BITS-1:0] in_row_key;
  (* anyseq *) wire in_lk;
  (* anyseq *) wire [PROF_W-1:0] in_prof;
  (* anyseq *) wire [LEN_W-1:0] in_len;
  (* anyseq *) wire [PAIRS-1:0] in_pair_hit;
  (* anyseq *) wire [PAIRS-1:0] in_wide;

  // injection token into the faulty copy's array or valid matrix
  (* anyseq *) wire in_tok_inj;
  (* anyseq *) wire in_tok_valid_table;
  (* anyseq *) wire [ROW_W-1:0] in_tok_row;
  (* anyseq *) wire [STAGE_W-1:0] in_tok_stage;
  (* anyseq *) wire [WORD_W-1:0] in_tok_word;
  (* anyseq *) wire [WB_BIT_W-1:0] in_tok_bit0;
  (* anyseq *) wire [WB_BIT_W-1:0] in_tok_bit1;
  (* anyseq *) wire in_tok_two;

  // column write into both copies
  (* anyseq *) wire in_col;
  (* anyseq *) wire [PAIR_W-1:0] in_col_pair;
  (* anyseq *) wire [1:0] in_col_rowen;
  (* anyseq *) wire [SLOT_W-1:0] in_col_slot;
  (* anyseq *) wire [1:0] in_col_olive;
  (* anyseq *) wire [2*STAGES*TC_STR_W-1:0] in_col_strides;

  // ==========================================================================
  // Slot stream
  // ==========================================================================

  reg first = 1'b1;

  always @(posedge clk) first <= 1'b0;

  wire [  ROWS-1:0] slot_rowmask;
  wire [SIDE_W-1:0] slot_side;
  wire [ TOK_W-1:0] inj_tok;

  genvar pair;
  generate
    for (pair = 0; pair < PAIRS; pair = pair + 1) begin : g_mask
      assign slot_rowmask[2*pair]   = in_lk & in_pair_hit[pair];
      assign slot_rowmask[2*pair+1] = in_lk & in_pair_hit[pair];
    end
  endgenerate

  // Same sideband as the scheduler builds it, with no late token
  assign slot_side = {
    {LTOK_W{1'b0}},
    in_wide,
    slot_rowmask,
    in_lk ? in_len : {LEN_W{1'b0}},
    in_lk ? in_prof : {PROF_W{1'b0}},
    in_lk
  };

  reg [TOK_W-1:0] inj_fields;

  always @(*) begin
    inj_fields = {TOK_W{1'b0}};
    inj_fields[TOK_KIND_W-1:0] = TK_INJ;
    inj_fields[TI_TABLE+:ERR_TABLE_W] = in_tok_valid_table ? ET_VALID : ET_ARRAY;
    inj_fields[TI_ROW+:ROW_W] = in_tok_row;
    inj_fields[TI_STAGE+:STAGE_W] = in_tok_stage;
    inj_fields[TI_WORD+:WORD_W] = in_tok_word;
    inj_fields[TI_BIT0+:WB_BIT_W] = in_tok_bit0;
    inj_fields[TI_BIT1+:WB_BIT_W] = in_tok_bit1;
    inj_fields[TI_TWO] = in_tok_two;
  end

  assign inj_tok = in_tok_inj ? inj_fields : {TOK_W{1'b0}};

  reg  [TOK_W-1:0] col_fields;
  wire             col_on;
  wire [TOK_W-1:0] gold_tok;
  wire [TOK_W-1:0] fault_tok;

  always @(*) begin
    col_fields = {TOK_W{1'b0}};
    col_fields[TOK_KIND_W-1:0] = TK_COL;
    col_fields[TC_PAIR+:PAIR_W] = in_col_pair;
    col_fields[TC_ROWEN+:2] = in_col_rowen;
    col_fields[TC_SLOT+:SLOT_W] = in_col_slot;
    col_fields[TC_OLIVE+:2] = in_col_olive;
    col_fields[TC_STR+:2*STAGES*TC_STR_W] = in_col_strides;
  end

  assign col_on    = (COLUMN != 0) && in_col;
  assign gold_tok  = col_on ? col_fields : {TOK_W{1'b0}};
  assign fault_tok = col_on ? col_fields : inj_tok;

  // ==========================================================================
  // Copies
  // ==========================================================================

  genvar copy;
  generate
    for (copy = 0; copy < COPIES; copy = copy + 1) begin : g_copy
      wire [ROWS*SLOTS-1:0] bv_out_vec;
      wire [ROWS-1:0] bv_out_ded;
      wire [SIDE_W-1:0] bv_out_side;
      wire pr_out_hit;
      wire [POS_W-1:0] pr_out_pos;
      wire pr_out_ded;
      wire [SIDE_W-1:0] pr_out_side;

      dw_bv u_bv (
          .clk            (clk),
          .rst_n          (1'b1),
          .ss_slot_row_key(in_row_key),
          .ss_slot_tok    ((copy == FAULTY) ? fault_tok : gold_tok),
          .ss_slot_side   (slot_side),
          .sr_rep_data    ({ARR_CW_W{1'b0}}),
          .bv_init_done   (),
          .bv_out_vec     (bv_out_vec),
          .bv_out_ded     (bv_out_ded),
          .bv_out_side    (bv_out_side),
          .bv_err_valid   (),
          .bv_err_ded     (),
          .bv_err_table   (),
          .bv_err_row     (),
          .bv_err_stage   (),
          .bv_err_word    (),
          .bv_err_bit     (),
          .bv_err_value   (),
          .bv_err_syndrome()
      );

      dw_pr u_pr (
          .clk        (clk),
          .rst_n      (~first),
          .bv_out_vec (bv_out_vec),
          .bv_out_ded (bv_out_ded),
          .bv_out_side(bv_out_side),
          .pr_out_hit (pr_out_hit),
          .pr_out_pos (pr_out_pos),
          .pr_out_ded (pr_out_ded),
          .pr_out_side(pr_out_side)
      );
    end
  endgenerate

  assign gold_hit   = g_copy[GOLD].pr_out_hit;
  assign gold_pos   = g_copy[GOLD].pr_out_pos;
  assign gold_ded   = g_copy[GOLD].pr_out_ded;
  assign gold_side  = g_copy[GOLD].pr_out_side;
  assign fault_hit  = g_copy[FAULTY].pr_out_hit;
  assign fault_pos  = g_copy[FAULTY].pr_out_pos;
  assign fault_ded  = g_copy[FAULTY].pr_out_ded;
  assign fault_side = g_copy[FAULTY].pr_out_side;

  // ==========================================================================
  // Start after initialization, with a free table of valid code words
  // ==========================================================================

  // Both copies start with the array and valid matrix equal and no slot in
  // flight, and the fault-free copy's decoders find no error in any word
  // they read. Its table never changes, so this is the same as a table of
  // valid words whose unread words are left out. Checking the words with a
  // separate encoder instead makes the solver prove two XOR trees equal
  // across the read multiplexer, which it cannot do in time. Data registers of
  // empty slots are left free.
  genvar row;
  genvar stage;
  genvar word;
  genvar delay;
  generate
    for (copy = 0; copy < COPIES; copy = copy + 1) begin : g_start
      always @(*) begin
        if (first) begin
          assume (g_copy[copy].u_bv.bv_init_count_q == BV_INIT_LAST);
          assume (g_copy[copy].u_bv.bv_init_done);
        end
      end

      for (delay = 0; delay < BV_LATENCY; delay = delay + 1) begin : g_side
        always @(*) if (first) assume (g_copy[copy].u_bv.bv_side_q[delay] == 0);
      end

      for (row = 0; row < ROWS; row = row + 1) begin : g_row
        always @(*) begin
          if (first) begin
            assume (!g_copy[copy].u_bv.g_row[row].bv_lk_q);
            assume (g_copy[copy].u_bv.g_row[row].bv_op_q == BV_OP_NONE);
            assume (g_copy[copy].u_bv.g_row[row].bv_vop_q == BV_VOP_NONE);
            assume (!g_copy[copy].u_bv.g_row[row].bv_vset_en_q);
            assume (!g_copy[copy].u_bv.g_row[row].bv_vclr_en_q);
            assume (!g_copy[copy].u_bv.g_row[row].u_row.u_valid.bv_ded_s1);
          end
        end

        for (stage = 0; stage < STAGES; stage = stage + 1) begin : g_stage
          always @(*) begin
            if (first) begin
              assume (!g_copy[copy].u_bv.g_row[row].u_row.g_stage[stage].u_stage.bv_lk_s1);
              assume (g_copy[copy].u_bv.g_row[row].u_row.g_stage[stage].u_stage.bv_op_s1 ==
                      BV_OP_NONE);
              assume (!g_copy[copy].u_bv.g_row[row].u_row.g_stage[stage].u_stage.bv_ded_s2);
            end
          end
        end
      end
    end

    // Array words
    for (row = 0; row < ROWS; row = row + 1) begin : g_arr_row
      for (stage = 0; stage < STAGES; stage = stage + 1) begin : g_arr_stage
        always @(*) begin
          if (first) begin
            assume (g_copy[FAULTY].u_bv.g_row[row].u_row.g_stage[stage].u_stage.u_ram.ram_bits_q ==
                    g_copy[GOLD].u_bv.g_row[row].u_row.g_stage[stage].u_stage.u_ram.ram_bits_q);
          end
          if (g_copy[GOLD].u_bv.g_row[row].u_row.g_stage[stage].u_stage.bv_lk_s1) begin
            assume (!g_copy[GOLD].u_bv.g_row[row].u_row.g_stage[stage].u_stage.bv_sec_s1);
            assume (!g_copy[GOLD].u_bv.g_row[row].u_row.g_stage[stage].u_stage.bv_ded_err_s1);
          end
        end

        for (word = 0; word < WORDS; word = word + 1) begin : g_word
          always @(*) begin
            if (first) begin
              assume (g_copy[FAULTY].u_bv.g_row[row].u_row.g_stage[stage].u_stage.g_check[word].bv_check_q
                      == g_copy[GOLD].u_bv.g_row[row].u_row.g_stage[stage].u_stage.g_check[word].bv_check_q);
            end
          end
        end
      end

      // Valid words
      for (word = 0; word < VWORDS; word = word + 1) begin : g_valid
        always @(*) begin
          if (first) begin
            assume (g_copy[FAULTY].u_bv.g_row[row].u_row.u_valid.g_word[word].bv_vdata_q ==
                    g_copy[GOLD].u_bv.g_row[row].u_row.u_valid.g_word[word].bv_vdata_q);
            assume (g_copy[FAULTY].u_bv.g_row[row].u_row.u_valid.g_word[word].bv_vcheck_q ==
                    g_copy[GOLD].u_bv.g_row[row].u_row.u_valid.g_word[word].bv_vcheck_q);
          end
          assume (!g_copy[GOLD].u_bv.g_row[row].u_row.u_valid.g_word[word].bv_sec);
          assume (!g_copy[GOLD].u_bv.g_row[row].u_row.u_valid.g_word[word].bv_ded);
        end
      end
    end
  endgenerate

  // ==========================================================================
  // Column writes describe the stored bits
  // ==========================================================================

  // The old stride of a column write must describe the slot's bits as the
  // fault-free copy holds them, as the update engine sends it from the
  // shadow record. The old bits are expanded here from the stage's own
  // token fields.
  generate
    if (COLUMN != 0) begin : g_col_old
      for (row = 0; row < ROWS; row = row + 1) begin : g_row
        for (stage = 0; stage < STAGES; stage = stage + 1) begin : g_stage
          wire col_op;
          wire [SLOT_W-1:0] col_slot;
          wire [TC_STR_W-1:0] col_stride;
          wire col_live;

          assign col_op = g_copy[GOLD].u_bv.g_row[row].u_row.g_stage[stage].u_stage.bv_col_op_s0;
          assign col_slot =
              g_copy[GOLD].u_bv.g_row[row].u_row.g_stage[stage].u_stage.bv_bit0_s0[SLOT_W-1:0];
          assign col_stride =
              g_copy[GOLD].u_bv.g_row[row].u_row.g_stage[stage].u_stage.bv_stride_s0;
          assign col_live = g_copy[GOLD].u_bv.g_row[row].u_row.g_stage[stage].u_stage.bv_flag_s0;

          for (word = 0; word < WORDS; word = word + 1) begin : g_word
            localparam [STRIDE-1:0] NIBBLE = word;
            wire old_bit;
            wire stored_bit;

            assign old_bit = col_live &&
                ((NIBBLE ^ col_stride[TC_STR_OV+:STRIDE]) & col_stride[TC_STR_OM+:STRIDE]) == 0;
            assign stored_bit =
                g_copy[GOLD].u_bv.g_row[row].u_row.g_stage[stage].u_stage.u_ram.ram_bits_q[word*SLOTS+col_slot];

            always @(*) if (col_op) assume (stored_bit == old_bit);
          end
        end
      end
    end
  endgenerate

  // ==========================================================================
  // Decoder lemma, proven on its own by the code proof
  // ==========================================================================

  generate
    for (row = 0; row < ROWS; row = row + 1) begin : g_lemma_row
      for (stage = 0; stage < STAGES; stage = stage + 1) begin : g_stage
        dw_fault_dec_pair #(
            .DATA_W(SLOTS),
            .DOUBLE(DOUBLE)
        ) u_pair (
            .enable(1'b1),
            .gold_data_in(g_copy[GOLD].u_bv.g_row[row].u_row.g_stage[stage].u_stage.bv_read_s1),
            .gold_check_in (g_copy[GOLD].u_bv.g_row[row].u_row.g_stage[stage].u_stage.bv_check_rd_s1),
            .gold_data_out(g_copy[GOLD].u_bv.g_row[row].u_row.g_stage[stage].u_stage.bv_fixed_s1),
            .gold_single(g_copy[GOLD].u_bv.g_row[row].u_row.g_stage[stage].u_stage.bv_sec_s1),
            .gold_double(g_copy[GOLD].u_bv.g_row[row].u_row.g_stage[stage].u_stage.bv_ded_err_s1),
            .fault_data_in(g_copy[FAULTY].u_bv.g_row[row].u_row.g_stage[stage].u_stage.bv_read_s1),
            .fault_check_in(g_copy[FAULTY].u_bv.g_row[row].u_row.g_stage[stage].u_stage.bv_check_rd_s1),
            .fault_data_out(g_copy[FAULTY].u_bv.g_row[row].u_row.g_stage[stage].u_stage.bv_fixed_s1),
            .fault_double(g_copy[FAULTY].u_bv.g_row[row].u_row.g_stage[stage].u_stage.bv_ded_err_s1)
        );
      end

      for (word = 0; word < VWORDS; word = word + 1) begin : g_valid
        dw_fault_dec_pair #(
            .DATA_W(VAL_DATA_W),
            .DOUBLE(DOUBLE)
        ) u_pair (
            .enable(1'b1),
            .gold_data_in(g_copy[GOLD].u_bv.g_row[row].u_row.u_valid.g_word[word].bv_vdata_q),
            .gold_check_in(g_copy[GOLD].u_bv.g_row[row].u_row.u_valid.g_word[word].bv_vcheck_q),
            .gold_data_out(g_copy[GOLD].u_bv.g_row[row].u_row.u_valid.g_word[word].bv_word_fixed),
            .gold_single(g_copy[GOLD].u_bv.g_row[row].u_row.u_valid.g_word[word].bv_sec),
            .gold_double(g_copy[GOLD].u_bv.g_row[row].u_row.u_valid.g_word[word].bv_ded),
            .fault_data_in(g_copy[FAULTY].u_bv.g_row[row].u_row.u_valid.g_word[word].bv_vdata_q),
            .fault_check_in(g_copy[FAULTY].u_bv.g_row[row].u_row.u_valid.g_word[word].bv_vcheck_q),
            .fault_data_out(g_copy[FAULTY].u_bv.g_row[row].u_row.u_valid.g_word[word].bv_word_fixed),
            .fault_double(g_copy[FAULTY].u_bv.g_row[row].u_row.u_valid.g_word[word].bv_ded)
        );
      end
    end
  endgenerate

  // ==========================================================================
  // Fault
  // ==========================================================================

  // Every bit flip of the faulty copy, data and check bits of each code
  // word together, and the code word each bit is in
  localparam integer CODE_BITS = SLOTS + ARR_CHK_W;
  localparam integer CODE_FLIP_BITS = FLIP_WORDS * CODE_BITS;

  wire [     FLIP_BITS-1:0] flips;
  wire [CODE_FLIP_BITS-1:0] code_flips;
  wire [    FLIP_WORDS-1:0] flip_words;

  generate
    for (row = 0; row < ROWS; row = row + 1) begin : g_flip_row
      for (stage = 0; stage < STAGES; stage = stage + 1) begin : g_flip_stage
        localparam integer BASE = (row * STAGES + stage) * ARR_RAM_BITS;
        assign flips[BASE+:ARR_RAM_BITS] =
            g_copy[FAULTY].u_bv.g_row[row].u_row.g_stage[stage].u_stage.u_ram.ram_flip;

        always @(*) begin
          assume (g_copy[GOLD].u_bv.g_row[row].u_row.g_stage[stage].u_stage.u_ram.ram_flip == 0);
        end

        for (word = 0; word < WORDS; word = word + 1) begin : g_word
          localparam integer INDEX = (row * STAGES + stage) * WORDS + word;
          wire [ARR_CHK_W-1:0] check_flip;

          if (COLUMN != 0) begin : g_check_fault
            // The script cuts the faulty copy's check registers free. This
            // register puts them back, with the flip applied after the
            // write of the same edge.
            (* anyseq *)wire [ARR_CHK_W-1:0] check_flip_in;
            reg  [ARR_CHK_W-1:0] check_model_q;

            always @(posedge clk) begin
              check_model_q <=
                  g_copy[FAULTY].u_bv.g_row[row].u_row.g_stage[stage].u_stage.g_check[word].bv_check_next
                  ^ check_flip_in;
            end

            always @(*) begin
              if (!first) begin
                assume (g_copy[FAULTY].u_bv.g_row[row].u_row.g_stage[stage].u_stage.g_check[word].bv_check_q
                        == check_model_q);
              end
            end

            assign check_flip = check_flip_in;
          end else begin : g_no_check_fault
            assign check_flip = {ARR_CHK_W{1'b0}};
          end

          assign code_flips[INDEX*CODE_BITS+:CODE_BITS] = {
            check_flip, flips[BASE+word*SLOTS+:SLOTS]
          };
          assign flip_words[INDEX] = |code_flips[INDEX*CODE_BITS+:CODE_BITS];
        end
      end
    end
  endgenerate

  // One fault event in the whole run
  wire event_ram;
  wire event_tok;
  wire [1:0] flip_count;
  wire [1:0] word_count;

  assign event_ram = |code_flips;
  assign event_tok = in_tok_inj;

  dw_fault_count #(
      .WIDTH(CODE_FLIP_BITS)
  ) u_flip_count (
      .bits (code_flips),
      .count(flip_count)
  );

  dw_fault_count #(
      .WIDTH(FLIP_WORDS)
  ) u_word_count (
      .bits (flip_words),
      .count(word_count)
  );

  reg fault_seen;
  reg arr_inj_q;

  always @(posedge clk) fault_seen <= fault_seen | event_ram | event_tok;

  // The event may come in the first cycle, since it only changes the tables
  // at the following clock edge
  always @(*) begin
    if (first) begin
      assume (!fault_seen);
      assume (!arr_inj_q);
    end
    if (fault_seen) begin
      assume (!event_ram);
      assume (!event_tok);
    end
    assume (!(event_ram & event_tok));

    if (DOUBLE != 0) begin
      assume (flip_count <= 2'd2);
      assume (word_count <= 2'd1);
    end else begin
      assume (flip_count <= 2'd1);
      assume (!in_tok_two);
    end
  end

  // An injection token rides a slot with no lookup. An array injection also
  // needs the next slot free of lookups and tokens.

  always @(posedge clk) arr_inj_q <= event_tok & ~in_tok_valid_table;

  always @(*) begin
    if (event_tok) assume (!in_lk);
    if (arr_inj_q) assume (!in_lk);
    if (COLUMN != 0) assume (!in_tok_inj);
  end

  // ==========================================================================
  // Fault meeting a column write
  // ==========================================================================

  // A stage of the faulty copy takes a column write that changes check bits
  // at the same edge as the fault lands in that stage. The second flag also
  // needs both flips of a double fault at that edge.
  wire [ROWS*STAGES-1:0] col_met;
  reg col_met_seen;
  reg col_met_all_seen;

  generate
    for (row = 0; row < ROWS; row = row + 1) begin : g_met_row
      for (stage = 0; stage < STAGES; stage = stage + 1) begin : g_met_stage
        localparam integer FIRST = (row * STAGES + stage) * WORDS * CODE_BITS;
        assign col_met[row*STAGES+stage] =
            g_copy[FAULTY].u_bv.g_row[row].u_row.g_stage[stage].u_stage.bv_col_op_s0 &&
            (|g_copy[FAULTY].u_bv.g_row[row].u_row.g_stage[stage].u_stage.bv_col_flip_s0) &&
            (|code_flips[FIRST+:WORDS*CODE_BITS]);
      end
    end
  endgenerate

  always @(posedge clk) begin
    col_met_seen <= col_met_seen | (|col_met);
    col_met_all_seen <= col_met_all_seen | ((|col_met) && (flip_count == ((DOUBLE != 0) ? 2'd2 : 2'd1)));
  end

  always @(*) begin
    if (first) begin
      assume (!col_met_seen);
      assume (!col_met_all_seen);
    end
  end

endmodule
