// ============================================================================
// dw_fault_dec_pair.sv: decoder lemma for a fault-free and faulty read
// ============================================================================

// The fault-free decoder reads a valid code word and the faulty one reads
// the same word with up to two bits flipped. One flip must leave the data
// unchanged and raise no uncorrectable error, and two flips must raise one.
// The code proofs assert this for every data width the block decodes, and
// the miters assume it of every decoder pair, so the solver never has to
// prove a parity identity across the whole pipeline.
module dw_fault_dec_pair #(
    parameter integer DATA_W = 8,
    parameter integer DOUBLE = 0,
    parameter integer PROVE  = 0
) (
    enable,
    gold_data_in,
    gold_check_in,
    gold_data_out,
    gold_single,
    gold_double,
    fault_data_in,
    fault_check_in,
    fault_data_out,
    fault_double
);

  `include "dw_acl_defs.vh"

  localparam integer CHECK_W = dw_chk_w(DATA_W);
  localparam integer CODE_W = DATA_W + CHECK_W;

  input wire enable;
  input wire [DATA_W-1:0] gold_data_in;
  input wire [CHECK_W-1:0] gold_check_in;
  input wire [DATA_W-1:0] gold_data_out;
  input wire gold_single;
  input wire gold_double;
  input wire [DATA_W-1:0] fault_data_in;
  input wire [CHECK_W-1:0] fault_check_in;
  input wire [DATA_W-1:0] fault_data_out;
  input wire fault_double;

  wire [CODE_W-1:0] flips;
  wire [1:0] flip_count;
  wire gold_clean;
  wire one_flip;
  wire two_flips;

  assign flips = {gold_check_in, gold_data_in} ^ {fault_check_in, fault_data_in};

  dw_fault_count #(
      .WIDTH(CODE_W)
  ) u_count (
      .bits (flips),
      .count(flip_count)
  );

  assign gold_clean = !gold_single && !gold_double;
  assign one_flip   = (flip_count <= 2'd1);
  assign two_flips  = (flip_count == 2'd2);

  always @(*) begin
    if (enable && gold_clean && one_flip) begin
      if (PROVE != 0) begin
        assert (fault_data_out == gold_data_out);
        assert (!fault_double);
      end else begin
        assume (fault_data_out == gold_data_out);
        assume (!fault_double);
      end
    end
    if (enable && gold_clean && two_flips && (DOUBLE != 0)) begin
      if (PROVE != 0)
        assert (fault_double);
        else assume (fault_double);
    end
  end

endmodule
