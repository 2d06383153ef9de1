// ============================================================================
// dw_asap7_seq_cells.v: two-state models of the netlist's ASAP7 flops
// ============================================================================

// Written from the ff groups of the platform liberty, for the Verilator
// build only. With the platform's UDP flop models the Verilator run on the
// proof netlist grew past 7 GB and was stopped by the out-of-memory killer.
// The reset check from X keeps the platform models.

`timescale 1ns / 10ps

// IQ = D on the rising clock edge, Q = IQ
module DFFHQx4_ASAP7_75t_R (
    Q,
    D,
    CLK
);

  output reg Q;
  input wire D;
  input wire CLK;

  always @(posedge CLK) Q <= D;

endmodule

// IQN = !D on the rising clock edge, cleared by !SETN and preset by !RESETN,
// low when both act, QN = IQN
module DFFASRHQNx1_ASAP7_75t_R (
    QN,
    D,
    RESETN,
    SETN,
    CLK
);

  output reg QN;
  input wire D;
  input wire RESETN;
  input wire SETN;
  input wire CLK;

  always @(posedge CLK or negedge RESETN or negedge SETN) begin
    if (!SETN) QN <= 1'b0;
    else if (!RESETN) QN <= 1'b1;
    else QN <= ~D;
  end

endmodule
