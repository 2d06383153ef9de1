// ============================================================================
// dw_sh_prio.v: priority index and per-row priority bounds
// ============================================================================

module dw_sh_prio (
    clk,
    rst_n,
    pi_wr_en,
    pi_wr_pos,
    pi_wr_prio,
    pi_ld_en,
    pi_ld_row,
    pi_row_prio,
    pi_row_sec,
    pi_row_ded,
    pb_wr_en,
    pb_wr_row,
    pb_wr_high,
    pb_wr_low,
    pb_high,
    pb_low,
    pb_sec,
    pb_ded
);

  `include "dw_acl_defs.vh"

  localparam integer PI_W = PRIO_W + PI_CHK_W;
  localparam integer PB_DATA_W = 2 * PRIO_W;
  localparam integer PB_CHK_W = dw_chk_w(PB_DATA_W);
  localparam integer PB_W = PB_DATA_W + PB_CHK_W;

  // ==========================================================================
  // Ports
  // ==========================================================================

  input wire clk;
  input wire rst_n;

  input wire pi_wr_en;
  input wire [POS_W-1:0] pi_wr_pos;
  input wire [PRIO_W-1:0] pi_wr_prio;

  input wire pi_ld_en;
  input wire [ROW_W-1:0] pi_ld_row;
  output wire [SLOTS*PRIO_W-1:0] pi_row_prio;
  output wire [SLOTS-1:0] pi_row_sec;
  output wire [SLOTS-1:0] pi_row_ded;

  input wire pb_wr_en;
  input wire [ROW_W-1:0] pb_wr_row;
  input wire [PRIO_W-1:0] pb_wr_high;
  input wire [PRIO_W-1:0] pb_wr_low;
  output wire [ROWS*PRIO_W-1:0] pb_high;
  output wire [ROWS*PRIO_W-1:0] pb_low;
  output wire [ROWS-1:0] pb_sec;
  output wire [ROWS-1:0] pb_ded;

  // ==========================================================================
  // Index entries
  // ==========================================================================

  // Registers at every size: one row is compared against a priority in
  // parallel, which a RAM port could not supply in one cycle.
  reg [POSITIONS*PI_W-1:0] pi_mem_q;
  wire [PI_CHK_W-1:0] pi_wr_chk;

  dw_secded_enc #(
      .DATA_W(PRIO_W)
  ) u_pi_enc (
      .data (pi_wr_prio),
      .check(pi_wr_chk)
  );

  genvar pos;
  generate
    for (pos = 0; pos < POSITIONS; pos = pos + 1) begin : g_entry
      localparam [POS_W-1:0] ENTRY_POS = pos;

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) pi_mem_q[pos*PI_W+:PI_W] <= {PI_W{1'b0}};
        else if (pi_wr_en && (pi_wr_pos == ENTRY_POS))
          pi_mem_q[pos*PI_W+:PI_W] <= {pi_wr_chk, pi_wr_prio};
      end
    end
  endgenerate

  // ==========================================================================
  // Row load and correction
  // ==========================================================================

  reg [SLOTS*PI_W-1:0] pi_row_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) pi_row_q <= {(SLOTS * PI_W) {1'b0}};
    else if (pi_ld_en) pi_row_q <= pi_mem_q[pi_ld_row*(SLOTS*PI_W)+:SLOTS*PI_W];
  end

  genvar slot;
  generate
    for (slot = 0; slot < SLOTS; slot = slot + 1) begin : g_row_dec
      // Only the error kind leaves this table, not the syndrome
      /* verilator lint_save */
      /* verilator lint_off UNUSEDSIGNAL */
      wire [PI_CHK_W-1:0] syndrome;
      /* verilator lint_restore */

      dw_secded_dec #(
          .DATA_W(PRIO_W)
      ) u_dec (
          .data_in     (pi_row_q[slot*PI_W+:PRIO_W]),
          .check_in    (pi_row_q[slot*PI_W+PRIO_W+:PI_CHK_W]),
          .data_out    (pi_row_prio[slot*PRIO_W+:PRIO_W]),
          .syndrome    (syndrome),
          .single_error(pi_row_sec[slot]),
          .double_error(pi_row_ded[slot])
      );
    end
  endgenerate

  // ==========================================================================
  // Row bounds
  // ==========================================================================

  reg  [ROWS*PB_W-1:0] pb_mem_q;
  wire [ PB_CHK_W-1:0] pb_wr_chk;

  dw_secded_enc #(
      .DATA_W(PB_DATA_W)
  ) u_pb_enc (
      .data ({pb_wr_low, pb_wr_high}),
      .check(pb_wr_chk)
  );

  genvar row;
  generate
    for (row = 0; row < ROWS; row = row + 1) begin : g_bound
      localparam [ROW_W-1:0] BOUND_ROW = row;
      // Only the error kind leaves this table, not the syndrome
      /* verilator lint_save */
      /* verilator lint_off UNUSEDSIGNAL */
      wire [PB_CHK_W-1:0] syndrome;
      /* verilator lint_restore */

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) pb_mem_q[row*PB_W+:PB_W] <= {PB_W{1'b0}};
        else if (pb_wr_en && (pb_wr_row == BOUND_ROW))
          pb_mem_q[row*PB_W+:PB_W] <= {pb_wr_chk, pb_wr_low, pb_wr_high};
      end

      dw_secded_dec #(
          .DATA_W(PB_DATA_W)
      ) u_dec (
          .data_in     (pb_mem_q[row*PB_W+:PB_DATA_W]),
          .check_in    (pb_mem_q[row*PB_W+PB_DATA_W+:PB_CHK_W]),
          .data_out    ({pb_low[row*PRIO_W+:PRIO_W], pb_high[row*PRIO_W+:PRIO_W]}),
          .syndrome    (syndrome),
          .single_error(pb_sec[row]),
          .double_error(pb_ded[row])
      );
    end
  endgenerate

endmodule
