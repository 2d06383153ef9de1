// ============================================================================
// dw_fault_count.sv: set bits of a vector, saturating at three
// ============================================================================

// A ripple of two-bit counts keeps the solver away from the carry chains
// that x & (x - 1) builds on wide vectors.
module dw_fault_count #(
    parameter integer WIDTH = 8
) (
    bits,
    count
);

  input wire [WIDTH-1:0] bits;
  output wire [1:0] count;

  wire [2*(WIDTH+1)-1:0] chain;

  assign chain[1:0] = 2'd0;

  genvar index;
  generate
    for (index = 0; index < WIDTH; index = index + 1) begin : g_bit
      assign chain[2*(index+1)+:2] = (chain[2*index+:2] == 2'd3) ? 2'd3 :
          (chain[2*index+:2] + {1'b0, bits[index]});
    end
  endgenerate

  assign count = chain[2*WIDTH+:2];

endmodule
