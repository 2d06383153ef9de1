// ============================================================================
// dw_rg_cfg_word.v: one SECDED-protected configuration register
// ============================================================================

module dw_rg_cfg_word (
    clk,
    rst_n,
    word_wr_en,
    word_wr_data,
    word_wr_whole,
    word_inj_en,
    word_inj_flip,
    word_wb_en,
    word_report_set,
    word_value,
    word_single,
    word_syndrome,
    word_bad,
    word_report_due
);

  parameter DATA_W = 32;
  parameter [DATA_W-1:0] RESET_VALUE = {DATA_W{1'b0}};

  // Each module uses a part of the shared definitions
  /* verilator lint_off UNUSEDPARAM */
  `include "dw_acl_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer CHECK_W = dw_chk_w(DATA_W);
  localparam integer HAMMING_W = CHECK_W - 1;
  localparam integer CODE_W = DATA_W + CHECK_W;

  input wire clk;
  input wire rst_n;
  input wire word_wr_en;
  input wire [DATA_W-1:0] word_wr_data;
  input wire word_wr_whole;
  input wire word_inj_en;
  input wire [CODE_W-1:0] word_inj_flip;
  input wire word_wb_en;
  input wire word_report_set;
  output wire [DATA_W-1:0] word_value;
  output wire word_single;
  output wire [CHECK_W-1:0] word_syndrome;
  output wire word_bad;
  output wire word_report_due;

  reg [DATA_W-1:0] word_data_q;
  reg [CHECK_W-1:0] word_check_q;
  reg [DATA_W-1:0] word_value_q;
  reg word_bad_q;
  reg word_reported_q;

  wire [DATA_W-1:0] word_wr_stored;
  wire [CHECK_W-1:0] word_wr_check;
  wire [DATA_W-1:0] word_corrected;
  wire word_double;
  wire [HAMMING_W-1:0] word_syn_hamming;
  wire word_syn_parity;
  wire [CHECK_W-1:0] word_check_fix;

  // ==========================================================================
  // Encode and decode
  // ==========================================================================

  // The word is stored XORed with its reset value, so reset clears data and
  // check bits alike. The code is linear, so syndromes and bit positions are
  // those of the plain value.
  assign word_wr_stored = word_wr_data ^ RESET_VALUE;

  dw_secded_enc #(
      .DATA_W(DATA_W)
  ) u_enc (
      .data (word_wr_stored),
      .check(word_wr_check)
  );

  dw_secded_dec #(
      .DATA_W(DATA_W)
  ) u_dec (
      .data_in     (word_data_q),
      .check_in    (word_check_q),
      .data_out    (word_corrected),
      .syndrome    (word_syndrome),
      .single_error(word_single),
      .double_error(word_double)
  );

  // Hamming bit k sits at code position 2^k, and an error in the overall
  // parity bit gives a zero Hamming syndrome.
  assign word_syn_hamming = word_syndrome[HAMMING_W-1:0];
  assign word_syn_parity  = word_syndrome[CHECK_W-1];

  genvar check_index;
  generate
    for (check_index = 0; check_index < HAMMING_W; check_index = check_index + 1) begin : g_fix
      localparam [HAMMING_W-1:0] CHECK_POSITION = 1 << check_index;
      assign word_check_fix[check_index] = word_syn_parity & (word_syn_hamming == CHECK_POSITION);
    end
  endgenerate

  assign word_check_fix[HAMMING_W] = word_syn_parity & (word_syn_hamming == {HAMMING_W{1'b0}});

  // ==========================================================================
  // Storage
  // ==========================================================================

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      word_data_q <= {DATA_W{1'b0}};
      word_check_q <= {CHECK_W{1'b0}};
      word_value_q <= RESET_VALUE;
      word_bad_q <= 1'b0;
      word_reported_q <= 1'b0;
    end else begin
      if (word_wr_en) begin
        word_data_q  <= word_wr_stored;
        word_check_q <= word_wr_check;
      end else if (word_inj_en) begin
        {word_check_q, word_data_q} <= {word_check_q, word_data_q} ^ word_inj_flip;
      end else if (word_wb_en) begin
        word_data_q  <= word_corrected;
        word_check_q <= word_check_q ^ word_check_fix;
      end

      word_value_q <= word_wr_en ? word_wr_data : (word_corrected ^ RESET_VALUE);

      // A write with a byte strobe low keeps damaged bytes, so only a whole
      // write clears the mark.
      if (word_wr_en && word_wr_whole) word_bad_q <= 1'b0;
      else if (word_double) word_bad_q <= 1'b1;

      if (word_wr_en && word_wr_whole) word_reported_q <= 1'b0;
      else if (word_report_set) word_reported_q <= 1'b1;
    end
  end

  assign word_value = word_value_q;
  assign word_bad = word_bad_q;
  assign word_report_due = word_bad_q & ~word_reported_q;

endmodule
