// ============================================================================
// dw_sr_rbd_row.v: waiting and lost-record reasons of each row
// ============================================================================

module dw_sr_rbd_row (
    clk,
    rst_n,
    wait_seen,
    wait_row,
    wait_take,
    wait_job,
    job_set,
    lost_raise,
    lost_clear,
    fixed_valid,
    fixed_row,
    check_take,
    check_any,
    check_row,
    lost_on,
    row_pend,
    rs_tok_any,
    rs_tok_row,
    rs_tok_lost,
    rs_tok_set,
    rs_tok_sent,
    rs_busy
);

  `include "dw_acl_defs.vh"

  localparam integer JOBS = 4;
  localparam integer JOB_W = 2;

  // ==========================================================================
  // Ports
  // ==========================================================================

  input wire clk;
  input wire rst_n;

  input wire wait_seen;
  input wire [ROW_W-1:0] wait_row;
  input wire wait_take;
  input wire [JOB_W-1:0] wait_job;
  input wire [JOBS-1:0] job_set;

  input wire [ROWS-1:0] lost_raise;
  input wire [ROWS-1:0] lost_clear;
  input wire fixed_valid;
  input wire [ROW_W-1:0] fixed_row;

  input wire check_take;
  output reg check_any;
  output reg [ROW_W-1:0] check_row;
  output wire [ROWS-1:0] lost_on;
  output wire [ROWS-1:0] row_pend;

  output reg rs_tok_any;
  output reg [ROW_W-1:0] rs_tok_row;
  output reg rs_tok_lost;
  output reg rs_tok_set;
  input wire rs_tok_sent;
  output wire rs_busy;

  // ==========================================================================
  // Wanted and sent reasons
  // ==========================================================================

  reg [ROWS-1:0] wait_want_q;
  reg [ROWS-1:0] wait_sent_q;
  reg [ROWS-1:0] wait_taken_q;
  reg [JOB_W-1:0] wait_job_q[0:ROWS-1];
  reg [ROWS-1:0] lost_want_q;
  reg [ROWS-1:0] lost_sent_q;
  reg [ROWS-1:0] check_q;
  reg [ROWS-1:0] wait_covered;
  integer row;

  assign lost_on  = lost_sent_q;
  assign row_pend = (wait_want_q ^ wait_sent_q) | (lost_want_q ^ lost_sent_q);
  assign rs_busy  = |((wait_want_q ^ wait_sent_q) | (lost_want_q ^ lost_sent_q) | check_q);

  // The waiting reason of a row ends once the job that took its error has
  // its own reason set
  always @(*) begin
    for (row = 0; row < ROWS; row = row + 1) begin
      wait_covered[row] = wait_taken_q[row] & job_set[wait_job_q[row]];
    end
  end

  // One token per cycle, waiting reasons first, the lowest row first
  always @(*) begin
    rs_tok_any  = 1'b0;
    rs_tok_row  = {ROW_W{1'b0}};
    rs_tok_lost = 1'b0;
    rs_tok_set  = 1'b0;
    for (row = ROWS - 1; row >= 0; row = row - 1) begin
      if (lost_want_q[row] != lost_sent_q[row]) begin
        rs_tok_any  = 1'b1;
        rs_tok_row  = row[ROW_W-1:0];
        rs_tok_lost = 1'b1;
        rs_tok_set  = lost_want_q[row];
      end
    end
    for (row = ROWS - 1; row >= 0; row = row - 1) begin
      if (wait_want_q[row] != wait_sent_q[row]) begin
        rs_tok_any  = 1'b1;
        rs_tok_row  = row[ROW_W-1:0];
        rs_tok_lost = 1'b0;
        rs_tok_set  = wait_want_q[row];
      end
    end

    check_any = 1'b0;
    check_row = {ROW_W{1'b0}};
    for (row = ROWS - 1; row >= 0; row = row - 1) begin
      if (check_q[row]) begin
        check_any = 1'b1;
        check_row = row[ROW_W-1:0];
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wait_want_q  <= {ROWS{1'b0}};
      wait_sent_q  <= {ROWS{1'b0}};
      wait_taken_q <= {ROWS{1'b0}};
      lost_want_q  <= {ROWS{1'b0}};
      lost_sent_q  <= {ROWS{1'b0}};
      check_q      <= {ROWS{1'b0}};
      for (row = 0; row < ROWS; row = row + 1) wait_job_q[row] <= {JOB_W{1'b0}};
    end else begin
      for (row = 0; row < ROWS; row = row + 1) begin
        if (wait_covered[row]) begin
          wait_want_q[row]  <= 1'b0;
          wait_taken_q[row] <= 1'b0;
        end
      end

      if (wait_seen) wait_want_q[wait_row] <= 1'b1;
      if (wait_take && wait_want_q[wait_row]) begin
        wait_taken_q[wait_row] <= 1'b1;
        wait_job_q[wait_row]   <= wait_job;
      end

      lost_want_q <= (lost_want_q & ~lost_clear) | lost_raise;

      if (check_take) check_q[check_row] <= 1'b0;
      if (fixed_valid && lost_want_q[fixed_row]) check_q[fixed_row] <= 1'b1;

      if (rs_tok_sent) begin
        if (rs_tok_lost) lost_sent_q[rs_tok_row] <= rs_tok_set;
        else wait_sent_q[rs_tok_row] <= rs_tok_set;
      end
    end
  end

endmodule
