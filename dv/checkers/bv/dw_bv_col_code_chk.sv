// ============================================================================
// dw_bv_col_code_chk.sv: column writes keep every word's syndrome
// ============================================================================

// Bound into dw_bv_stage. Reads the stored words through hierarchical names
// and encodes them with the reference code, apart from the RTL coder. A
// column write changes the syndrome of word w only by the slot's code
// column, and only where the stored bit differs from the token's old bit.
// An error already in the word therefore survives the write unchanged,
// unless it sat on the written bit, which the write then removes.
module dw_bv_col_code_chk (
    clk,
    rst_n,
    bv_col_op_s0,
    bv_bit0_s0,
    bv_flag_s0,
    bv_stride_s0,
    bv_check_base
);

  `include "dw_acl_defs.vh"
  `include "dw_fault_code.svh"

  input logic clk;
  input logic rst_n;
  input logic bv_col_op_s0;
  input logic [WB_BIT_W-1:0] bv_bit0_s0;
  input logic bv_flag_s0;
  input logic [TC_STR_W-1:0] bv_stride_s0;
  input logic [WORDS*ARR_CHK_W-1:0] bv_check_base;

  // ==========================================================================
  // Syndromes before and after a column write
  // ==========================================================================

  logic [WORDS*ARR_CHK_W-1:0] expected;
  logic [WORDS*ARR_CHK_W-1:0] expected_q;
  logic [WORDS*ARR_CHK_W-1:0] syndrome;
  logic [WORDS-1:0] stored_bits;
  logic [WORDS-1:0] old_bits;
  logic [ARR_CHK_W-1:0] slot_column;
  logic col_q;

  // Encode only around column writes, to keep the simulation fast
  always_comb begin
    logic [FC_CHECK_MAX-1:0] code;
    syndrome = '0;
    if (bv_col_op_s0 || col_q) begin
      for (int word = 0; word < WORDS; word++) begin
        code =
            fc_encode({{(FC_DATA_MAX - SLOTS) {1'b0}}, u_ram.ram_bits[word*SLOTS+:SLOTS]}, SLOTS);
        syndrome[word*ARR_CHK_W+:ARR_CHK_W] =
            bv_check_base[word*ARR_CHK_W+:ARR_CHK_W] ^ code[ARR_CHK_W-1:0];
      end
    end
  end

  always_comb begin
    logic [FC_CHECK_MAX-1:0] code;
    logic [ FC_DATA_MAX-1:0] one_hot;
    expected = syndrome;
    stored_bits = '0;
    old_bits = '0;
    slot_column = '0;
    if (bv_col_op_s0) begin
      one_hot = '0;
      one_hot[bv_bit0_s0[SLOT_W-1:0]] = 1'b1;
      code = fc_encode(one_hot, SLOTS);
      slot_column = code[ARR_CHK_W-1:0];
      for (int word = 0; word < WORDS; word++) begin
        stored_bits[word] = u_ram.ram_bits[word*SLOTS+bv_bit0_s0[SLOT_W-1:0]];
        old_bits[word] = bv_flag_s0 &&
            (((STRIDE'(word) ^ bv_stride_s0[TC_STR_OV+:STRIDE]) &
              bv_stride_s0[TC_STR_OM+:STRIDE]) == '0);
        if (stored_bits[word] != old_bits[word])
          expected[word*ARR_CHK_W+:ARR_CHK_W] = syndrome[word*ARR_CHK_W+:ARR_CHK_W] ^ slot_column;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) col_q <= 1'b0;
    else col_q <= bv_col_op_s0;
  end

  always_ff @(posedge clk) begin
    if (bv_col_op_s0) expected_q <= expected;
  end

  // ==========================================================================
  // Properties
  // ==========================================================================

  a_col_keeps_syndrome :
  assert property (@(posedge clk) disable iff (!rst_n) col_q |-> syndrome == expected_q)
  else $error("column write of slot %0d changed a word syndrome", $past(bv_bit0_s0));

  // An error sits in a word that a column write changes
  c_col_over_error :
  cover property (@(posedge clk) disable iff (!rst_n)
      bv_col_op_s0 && (syndrome != '0) && (stored_bits == old_bits));

  // A column write lands on a bit that differs from the token's old bit
  c_col_over_flipped_bit :
  cover property (@(posedge clk) disable iff (!rst_n) bv_col_op_s0 && (stored_bits != old_bits));

endmodule
