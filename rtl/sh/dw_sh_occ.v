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
    occ_ded,
    occ_fx_en,
    occ_fx_word,
    occ_fx_data,
    occ_inj_en,
    occ_inj_word,
    occ_inj_flip,
    occ_wb,
    occ_wb_take,
    occ_syndrome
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

  input wire occ_fx_en;
  input wire [OCC_WORD_W-1:0] occ_fx_word;
  input wire [VAL_DATA_W-1:0] occ_fx_data;
  input wire occ_inj_en;
  input wire [OCC_WORD_W-1:0] occ_inj_word;
  input wire [OCC_W-1:0] occ_inj_flip;
  output wire [OCC_WORDS-1:0] occ_wb;
  input wire [OCC_WORDS-1:0] occ_wb_take;
  output wire [OCC_WORDS*VAL_CHK_W-1:0] occ_syndrome;

  // ==========================================================================
  // Bit update on the corrected word
  // ==========================================================================

  reg [OCC_WORDS*OCC_W-1:0] occ_mem_q;
  wire [OCC_WORD_W-1:0] occ_wr_word;
  wire [OCC_BIT_W-1:0] occ_wr_bit;
  reg [VAL_DATA_W-1:0] occ_wr_data;
  wire [VAL_CHK_W-1:0] occ_wr_chk;
  wire [VAL_CHK_W-1:0] occ_fx_chk;

  dw_secded_enc #(
      .DATA_W(VAL_DATA_W)
  ) u_fx_enc (
      .data (occ_fx_data),
      .check(occ_fx_chk)
  );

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

  // A single-bit error is written back in the cycle after its report is
  // taken, unless the word is written then. A word with a double-bit error
  // stays marked on occ_ded, through engine writes that re-encode its wrong
  // bits, until a rebuild of the whole word from the shadow records is
  // written.
  localparam integer OCC_HAMMING_W = VAL_CHK_W - 1;

  reg  [OCC_WORDS-1:0] occ_lost_q;
  wire [OCC_WORDS-1:0] occ_double;

  genvar word;
  genvar check_index;
  generate
    for (word = 0; word < OCC_WORDS; word = word + 1) begin : g_word
      localparam [OCC_WORD_W-1:0] WORD_INDEX = word;
      wire [VAL_CHK_W-1:0] syndrome;
      wire [VAL_CHK_W-1:0] check_fix;
      wire [OCC_W-1:0] flip;
      wire eng_wr;
      wire fx_wr;

      assign eng_wr = occ_wr_en && (occ_wr_word == WORD_INDEX);
      assign fx_wr = occ_fx_en && (occ_fx_word == WORD_INDEX);
      assign flip = (occ_inj_en && (occ_inj_word == WORD_INDEX)) ? occ_inj_flip : {OCC_W{1'b0}};
      assign occ_wb[word] = occ_sec[word] & ~eng_wr & ~fx_wr;
      assign occ_syndrome[word*VAL_CHK_W+:VAL_CHK_W] = syndrome;

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          occ_mem_q[word*OCC_W+:OCC_W] <= {OCC_W{1'b0}};
        end else if (eng_wr) begin
          occ_mem_q[word*OCC_W+:OCC_W] <= {occ_wr_chk, occ_wr_data} ^ flip;
        end else if (fx_wr) begin
          occ_mem_q[word*OCC_W+:OCC_W] <= {occ_fx_chk, occ_fx_data} ^ flip;
        end else if (occ_wb[word] && occ_wb_take[word]) begin
          occ_mem_q[word*OCC_W+:OCC_W] <= {
            occ_mem_q[word*OCC_W+VAL_DATA_W+:VAL_CHK_W] ^ check_fix,
            occ_bits[word*VAL_DATA_W+:VAL_DATA_W]
          } ^ flip;
        end else begin
          occ_mem_q[word*OCC_W+:OCC_W] <= occ_mem_q[word*OCC_W+:OCC_W] ^ flip;
        end
      end

      dw_secded_dec #(
          .DATA_W(VAL_DATA_W)
      ) u_dec (
          .data_in     (occ_mem_q[word*OCC_W+:VAL_DATA_W]),
          .check_in    (occ_mem_q[word*OCC_W+VAL_DATA_W+:VAL_CHK_W]),
          .data_out    (occ_bits[word*VAL_DATA_W+:VAL_DATA_W]),
          .syndrome    (syndrome),
          .single_error(occ_sec[word]),
          .double_error(occ_double[word])
      );

      // Hamming bit k sits at code position 2^k, and an error in the overall
      // parity bit gives a zero Hamming syndrome.
      for (
          check_index = 0; check_index < OCC_HAMMING_W; check_index = check_index + 1
      ) begin : g_fix
        localparam [OCC_HAMMING_W-1:0] CHECK_POSITION = 1 << check_index;
        assign check_fix[check_index] = syndrome[OCC_HAMMING_W] &
            (syndrome[OCC_HAMMING_W-1:0] == CHECK_POSITION);
      end
      assign check_fix[OCC_HAMMING_W] = syndrome[OCC_HAMMING_W] &
          (syndrome[OCC_HAMMING_W-1:0] == {OCC_HAMMING_W{1'b0}});
    end
  endgenerate

  integer w;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (w = 0; w < OCC_WORDS; w = w + 1) occ_lost_q[w] <= 1'b0;
    end else begin
      for (w = 0; w < OCC_WORDS; w = w + 1) begin
        if (occ_fx_en && (occ_fx_word == w[OCC_WORD_W-1:0]) &&
            !(occ_wr_en && (occ_wr_word == w[OCC_WORD_W-1:0])))
          occ_lost_q[w] <= 1'b0;
        else if (occ_double[w]) occ_lost_q[w] <= 1'b1;
      end
    end
  end

  assign occ_ded = occ_double | occ_lost_q;

endmodule
