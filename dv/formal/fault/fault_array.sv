// ============================================================================
// fault_array.sv: array fault is harmless or flagged at the resolver
// ============================================================================

module fault_array #(
    parameter integer DOUBLE = 0,
    parameter integer COLUMN = 0
) (
    clk
);

  `include "dw_acl_defs.vh"

  input wire clk;

  wire gold_hit;
  wire [POS_W-1:0] gold_pos;
  wire gold_ded;
  wire [SIDE_W-1:0] gold_side;
  wire fault_hit;
  wire [POS_W-1:0] fault_pos;
  wire fault_ded;
  wire [SIDE_W-1:0] fault_side;

  dw_fault_array_miter #(
      .DOUBLE(DOUBLE),
      .COLUMN(COLUMN)
  ) u_miter (
      .clk       (clk),
      .gold_hit  (gold_hit),
      .gold_pos  (gold_pos),
      .gold_ded  (gold_ded),
      .gold_side (gold_side),
      .fault_hit (fault_hit),
      .fault_pos (fault_pos),
      .fault_ded (fault_ded),
      .fault_side(fault_side)
  );

  generate
    if (DOUBLE == 0) begin : g_single
      // Every lookup leaves the resolver with the fault-free hit, position
      // and flag, and the fault-free copy never flags
      always @(*) begin
        assert (fault_side == gold_side);
        if (gold_side[SD_LK]) begin
          assert (fault_hit == gold_hit);
          assert (!gold_hit || (fault_pos == gold_pos));
          assert (fault_ded == gold_ded);
          assert (!gold_ded);
        end
      end

      // Reach: lookups read a changed data bit and a changed check bit
      wire [ROWS*STAGES-1:0] data_changed;
      wire [ROWS*STAGES-1:0] check_changed;

      genvar row;
      genvar stage;
      for (row = 0; row < ROWS; row = row + 1) begin : g_row
        for (stage = 0; stage < STAGES; stage = stage + 1) begin : g_stage
          assign data_changed[row*STAGES+stage] =
              u_miter.g_copy[0].u_bv.g_row[row].u_row.g_stage[stage].u_stage.bv_lk_s1 &&
              (u_miter.g_copy[0].u_bv.g_row[row].u_row.g_stage[stage].u_stage.bv_read_s1 !=
               u_miter.g_copy[1].u_bv.g_row[row].u_row.g_stage[stage].u_stage.bv_read_s1);
          assign check_changed[row*STAGES+stage] =
              u_miter.g_copy[0].u_bv.g_row[row].u_row.g_stage[stage].u_stage.bv_lk_s1 &&
              (u_miter.g_copy[0].u_bv.g_row[row].u_row.g_stage[stage].u_stage.bv_check_rd_s1 !=
               u_miter.g_copy[1].u_bv.g_row[row].u_row.g_stage[stage].u_stage.bv_check_rd_s1);
        end
      end

      // With column writes, the reads come after a fault that met a column
      // write, and a lookup result leaves after such a read
      reg changed_read_seen;

      always @(posedge clk) begin
        changed_read_seen <= changed_read_seen ||
            (u_miter.col_met_seen && ((|data_changed) || (|check_changed)));
      end

      always @(*) begin
        if (u_miter.first) assume (!changed_read_seen);
        if (COLUMN == 0) begin
          cover (|data_changed);
          cover (|check_changed);
        end else begin
          cover (u_miter.col_met_seen && (|data_changed));
          cover (u_miter.col_met_seen && (|check_changed));
          cover (changed_read_seen && gold_side[SD_LK]);
        end
      end
    end else begin : g_double
      // Every lookup leaves the resolver either flagged or with the
      // fault-free hit and position
      always @(*) begin
        assert (fault_side == gold_side);
        if (gold_side[SD_LK]) begin
          assert (!gold_ded);
          assert (fault_ded || (fault_hit == gold_hit));
          assert (fault_ded || !gold_hit || (fault_pos == gold_pos));
        end
      end

      // Reach: a lookup is flagged by a double fault, with column writes one
      // whose two flips both met a column write of their word
      always @(*) begin
        if (COLUMN == 0) cover (gold_side[SD_LK] && fault_ded);
        else cover (u_miter.col_met_all_seen && gold_side[SD_LK] && fault_ded);
      end
    end
  endgenerate

endmodule
