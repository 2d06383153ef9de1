// ============================================================================
// dw_fault_action_miter.sv: action table, fault-free and faulty
// ============================================================================

// Copy 0 is fault-free, copy 1 takes the fault. Both copies see the same
// resolver output and configuration. The tables start equal, and the
// fault-free copy's decoder finds no error in any word it reads. Checking
// the words with a separate encoder instead makes the solver prove two XOR
// trees equal across the read multiplexer, which it cannot do in time. DOUBLE selects a fault of up to two
// bits in one word instead of one bit.
module dw_fault_action_miter #(
    parameter integer DOUBLE = 0
) (
    clk,
    gold_valid,
    gold_data,
    fault_valid,
    fault_data,
    fail_act,
    must_flag
);

  `include "dw_acl_defs.vh"

  localparam integer COPIES = 2;
  localparam integer GOLD = 0;
  localparam integer FAULTY = 1;
  localparam integer FLIP_BITS = POSITIONS * AT_CW_W;

  input wire clk;
  output wire gold_valid;
  output wire [RS_DATA_W-1:0] gold_data;
  output wire fault_valid;
  output wire [RS_DATA_W-1:0] fault_data;
  output reg [ACT_W-1:0] fail_act;
  output reg must_flag;

  // ==========================================================================
  // Free inputs, shared by both copies
  // ==========================================================================

  (* anyseq *) wire in_lk;
  (* anyseq *) wire in_hit;
  (* anyseq *) wire [POS_W-1:0] in_pos;
  (* anyseq *) wire in_ded;
  (* anyseq *) wire [PROF_W-1:0] in_prof;
  (* anyseq *) wire [LEN_W-1:0] in_len;
  (* anyseq *) wire [ROWS-1:0] in_rowmask;
  (* anyseq *) wire [PAIRS-1:0] in_wide;
  (* anyseq *) wire [PROFILES*ACT_W-1:0] in_prof_miss;
  (* anyseq *) wire [PROFILES*ACT_W-1:0] in_prof_fail;
  (* anyseq *) wire [PROFILES-1:0] in_cfg_bad;

  reg first = 1'b1;

  always @(posedge clk) first <= 1'b0;

  wire [SIDE_W-1:0] pr_side;

  assign pr_side = {
    {LTOK_W{1'b0}},
    in_wide,
    in_lk ? in_rowmask : {ROWS{1'b0}},
    in_lk ? in_len : {LEN_W{1'b0}},
    in_lk ? in_prof : {PROF_W{1'b0}},
    in_lk
  };

  // ==========================================================================
  // Copies
  // ==========================================================================

  wire [COPIES-1:0] res_valid;
  wire [COPIES*RS_DATA_W-1:0] res_data;

  genvar copy;
  generate
    for (copy = 0; copy < COPIES; copy = copy + 1) begin : g_copy
      dw_at u_at (
          .clk             (clk),
          .rst_n           (1'b1),
          .rg_prof_miss    (in_prof_miss),
          .rg_prof_fail    (in_prof_fail),
          .rg_cfg_bad      (in_cfg_bad),
          .pr_out_hit      (in_lk & in_hit),
          .pr_out_pos      (in_pos),
          .pr_out_ded      (in_lk & in_ded),
          .pr_out_side     (pr_side),
          .at_init_done    (),
          .at_res_valid    (res_valid[copy]),
          .at_res_data     (res_data[copy*RS_DATA_W+:RS_DATA_W]),
          .at_err_valid    (),
          .at_err_ded      (),
          .at_err_pos      (),
          .at_err_syndrome (),
          .at_err_bit      (),
          .at_err_value    (),
          .at_ctr_clr_valid(),
          .at_ctr_clr_rid  ()
      );
    end
  endgenerate

  assign gold_valid  = res_valid[GOLD];
  assign gold_data   = res_data[GOLD*RS_DATA_W+:RS_DATA_W];
  assign fault_valid = res_valid[FAULTY];
  assign fault_data  = res_data[FAULTY*RS_DATA_W+:RS_DATA_W];

  // ==========================================================================
  // Expected flag, from the result selection rules
  // ==========================================================================

  // A lookup must fail when the resolver flagged it, or when its profile is
  // marked damaged in the cycle the profile actions are read. The table
  // takes the actions one cycle after the resolver output.
  reg flag_s1;
  reg flag_s2;
  reg [PROF_W-1:0] prof_s1;
  reg [ACT_W-1:0] fail_act_s2;

  always @(posedge clk) begin
    flag_s1     <= in_lk & in_ded;
    prof_s1     <= in_prof;
    flag_s2     <= flag_s1 | in_cfg_bad[prof_s1];
    fail_act_s2 <= in_prof_fail[prof_s1*ACT_W+:ACT_W];
    must_flag   <= flag_s2;
    fail_act    <= fail_act_s2;
  end

  // ==========================================================================
  // Start after initialization, with a free table of valid code words
  // ==========================================================================

  genvar word;
  generate
    for (copy = 0; copy < COPIES; copy = copy + 1) begin : g_start
      always @(*) begin
        if (first) begin
          assume (!g_copy[copy].u_at.at_init_busy_q);
          assume (!g_copy[copy].u_at.at_fwd_en_q);
          assume (g_copy[copy].u_at.at_flag_q == 0);
          assume (!g_copy[copy].u_at.at_lk_s1);
          assume (!g_copy[copy].u_at.at_lk_s2);
          assume (!g_copy[copy].u_at.at_act_s1);
          assume (!g_copy[copy].u_at.at_secwb_s1);
          assume (!g_copy[copy].u_at.at_inj_s1);
          assume (!g_copy[copy].u_at.at_res_valid);
        end
      end
    end

    for (word = 0; word < POSITIONS; word = word + 1) begin : g_word
      always @(*) begin
        if (first) begin
          assume (g_copy[FAULTY].u_at.u_ram.ram_bits_q[word*AT_CW_W+:AT_CW_W] ==
                  g_copy[GOLD].u_at.u_ram.ram_bits_q[word*AT_CW_W+:AT_CW_W]);
        end
      end
    end
  endgenerate

  // Every word the fault-free copy reads is a valid code word. Its table
  // never changes, so this is the same as a table of valid words whose
  // unread words are left out.
  always @(*) begin
    if (g_copy[GOLD].u_at.at_lk_s2 & g_copy[GOLD].u_at.at_hit_s2) begin
      assume (!g_copy[GOLD].u_at.at_dec_sec);
      assume (!g_copy[GOLD].u_at.at_dec_ded);
    end
  end

  // Expected-flag registers start empty, as the copies do
  always @(*) begin
    if (first) begin
      assume (!flag_s1);
      assume (!flag_s2);
      assume (!must_flag);
    end
  end

  // ==========================================================================
  // Decoder lemma, proven on its own by the code proof
  // ==========================================================================

  dw_fault_dec_pair #(
      .DATA_W(AT_DATA_W),
      .DOUBLE(DOUBLE)
  ) u_pair (
      .enable        (1'b1),
      .gold_data_in  (g_copy[GOLD].u_at.at_word_s2[AT_DATA_W-1:0]),
      .gold_check_in (g_copy[GOLD].u_at.at_word_s2[AT_CW_W-1:AT_DATA_W]),
      .gold_data_out (g_copy[GOLD].u_at.at_dec_data),
      .gold_single   (g_copy[GOLD].u_at.at_dec_sec),
      .gold_double   (g_copy[GOLD].u_at.at_dec_ded),
      .fault_data_in (g_copy[FAULTY].u_at.at_word_s2[AT_DATA_W-1:0]),
      .fault_check_in(g_copy[FAULTY].u_at.at_word_s2[AT_CW_W-1:AT_DATA_W]),
      .fault_data_out(g_copy[FAULTY].u_at.at_dec_data),
      .fault_double  (g_copy[FAULTY].u_at.at_dec_ded)
  );

  // ==========================================================================
  // Fault
  // ==========================================================================

  wire [FLIP_BITS-1:0] flips;
  wire [POSITIONS-1:0] flip_words;
  wire [1:0] flip_count;
  wire [1:0] word_count;
  reg fault_seen;

  assign flips = g_copy[FAULTY].u_at.u_ram.ram_flip;

  dw_fault_count #(
      .WIDTH(FLIP_BITS)
  ) u_flip_count (
      .bits (flips),
      .count(flip_count)
  );

  dw_fault_count #(
      .WIDTH(POSITIONS)
  ) u_word_count (
      .bits (flip_words),
      .count(word_count)
  );

  generate
    for (word = 0; word < POSITIONS; word = word + 1) begin : g_flip_word
      assign flip_words[word] = |flips[word*AT_CW_W+:AT_CW_W];
    end
  endgenerate

  always @(posedge clk) begin
    if (first) fault_seen <= 1'b0;
    else if (|flips) fault_seen <= 1'b1;
  end

  // One event in the whole run
  always @(*) begin
    assume (g_copy[GOLD].u_at.u_ram.ram_flip == 0);
    if (first | fault_seen) assume (flips == 0);
    if (DOUBLE != 0) begin
      assume (flip_count <= 2'd2);
      assume (word_count <= 2'd1);
    end else begin
      assume (flip_count <= 2'd1);
    end
  end

endmodule
