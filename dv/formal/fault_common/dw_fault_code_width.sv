// ============================================================================
// dw_fault_code_width.sv: decoder lemma at one data width
// ============================================================================

module dw_fault_code_width #(
    parameter integer DATA_W = 8,
    parameter integer DOUBLE = 0
);

  `include "dw_acl_defs.vh"

  localparam integer CHECK_W = dw_chk_w(DATA_W);
  localparam integer CODE_W = DATA_W + CHECK_W;

  (* anyseq *) wire [CODE_W-1:0] gold_word;
  (* anyseq *) wire [CODE_W-1:0] flips;

  wire [CODE_W-1:0] fault_word;
  wire [DATA_W-1:0] gold_data_out;
  wire [DATA_W-1:0] fault_data_out;
  wire gold_single;
  wire gold_double;
  wire fault_double;

  assign fault_word = gold_word ^ flips;

  dw_secded_dec #(
      .DATA_W(DATA_W)
  ) u_gold (
      .data_in     (gold_word[DATA_W-1:0]),
      .check_in    (gold_word[CODE_W-1:DATA_W]),
      .data_out    (gold_data_out),
      .syndrome    (),
      .single_error(gold_single),
      .double_error(gold_double)
  );

  dw_secded_dec #(
      .DATA_W(DATA_W)
  ) u_fault (
      .data_in     (fault_word[DATA_W-1:0]),
      .check_in    (fault_word[CODE_W-1:DATA_W]),
      .data_out    (fault_data_out),
      .syndrome    (),
      .single_error(),
      .double_error(fault_double)
  );

  dw_fault_dec_pair #(
      .DATA_W(DATA_W),
      .DOUBLE(DOUBLE),
      .PROVE (1)
  ) u_pair (
      .enable        (1'b1),
      .gold_data_in  (gold_word[DATA_W-1:0]),
      .gold_check_in (gold_word[CODE_W-1:DATA_W]),
      .gold_data_out (gold_data_out),
      .gold_single   (gold_single),
      .gold_double   (gold_double),
      .fault_data_in (fault_word[DATA_W-1:0]),
      .fault_check_in(fault_word[CODE_W-1:DATA_W]),
      .fault_data_out(fault_data_out),
      .fault_double  (fault_double)
  );

  // A valid word also decodes to itself
  always @(*) begin
    if (!gold_single && !gold_double) assert (gold_data_out == gold_word[DATA_W-1:0]);
  end

endmodule
