// ============================================================================
// dw_sh_occ.v: per-row occupancy bitmaps with SECDED
// ============================================================================

module dw_sh_occ (
    clk,
    rst_n,
    occ_wr_en,
    occ_wr_pos,
    occ_wr_value,
    occ_bits,
    occ_sec,
    occ_ded
);

  `include "dw_acl_defs.vh"

  // One bit per position, set while the position holds a valid rule. The free
  // bitmap is its complement, stored this way so that reset gives all-zero
  // words with all-zero check bits.
  localparam integer OCC_WORDS = POSITIONS / VAL_DATA_W;
  localparam integer OCC_WORD_W = (OCC_WORDS > 1) ? $clog2(OCC_WORDS) : 1;
  localparam integer OCC_BIT_W = $clog2(VAL_DATA_W);
  localparam integer OCC_W = VAL_DATA_W + VAL_CHK_W;

  // ==========================================================================
  // Ports
  // ==========================================================================

  input wire clk;
  input wire rst_n;

  input wire occ_wr_en;
  input wire [POS_W-1:0] occ_wr_pos;
  input wire occ_wr_value;

  output wire [POSITIONS-1:0] occ_bits;
  output wire [OCC_WORDS-1:0] occ_sec;
  output wire [OCC_WORDS-1:0] occ_ded;

  // ==========================================================================
  // Bit update on the corrected word
  // ==========================================================================

  reg [OCC_WORDS*OCC_W-1:0] occ_mem_q;
  wire [OCC_WORD_W-1:0] occ_wr_word;
  wire [OCC_BIT_W-1:0] occ_wr_bit;
  reg [VAL_DATA_W-1:0] occ_wr_data;
  wire [VAL_CHK_W-1:0] occ_wr_chk;

  generate
    if (OCC_WORDS > 1) begin : g_word_index
      assign occ_wr_word = occ_wr_pos[POS_W-1:OCC_BIT_W];
    end else begin : g_one_word
      assign occ_wr_word = 1'b0;
    end
  endgenerate

  assign occ_wr_bit = occ_wr_pos[OCC_BIT_W-1:0];

  always @(*) begin
    occ_wr_data = occ_bits[occ_wr_word*VAL_DATA_W+:VAL_DATA_W];
    occ_wr_data[occ_wr_bit] = occ_wr_value;
  end

  dw_secded_enc #(
      .DATA_W(VAL_DATA_W)
  ) u_enc (
      .data (occ_wr_data),
      .check(occ_wr_chk)
  );

  // ==========================================================================
  // Words
  // ==========================================================================

  genvar word;
  generate
    for (word = 0; word < OCC_WORDS; word = word + 1) begin : g_word
      localparam [OCC_WORD_W-1:0] WORD_INDEX = word;
      // Only the error kind leaves this table, not the syndrome
      /* verilator lint_save */
      /* verilator lint_off UNUSEDSIGNAL */
      wire [VAL_CHK_W-1:0] syndrome;
      /* verilator lint_restore */

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) occ_mem_q[word*OCC_W+:OCC_W] <= {OCC_W{1'b0}};
        else if (occ_wr_en && (occ_wr_word == WORD_INDEX))
          occ_mem_q[word*OCC_W+:OCC_W] <= {occ_wr_chk, occ_wr_data};
      end

      dw_secded_dec #(
          .DATA_W(VAL_DATA_W)
      ) u_dec (
          .data_in     (occ_mem_q[word*OCC_W+:VAL_DATA_W]),
          .check_in    (occ_mem_q[word*OCC_W+VAL_DATA_W+:VAL_CHK_W]),
          .data_out    (occ_bits[word*VAL_DATA_W+:VAL_DATA_W]),
          .syndrome    (syndrome),
          .single_error(occ_sec[word]),
          .double_error(occ_ded[word])
      );
    end
  endgenerate

endmodule
