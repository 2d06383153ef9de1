// ============================================================================
// dw_sh_evt_chk.sv: shadow-side reports wait for the queue and are not lost
// ============================================================================

module dw_sh_evt_chk #(
    parameter int SOURCES  = 6,
    parameter int FIELDS_W = 40
) (
    input logic                       clk,
    input logic                       rst_n,
    input logic [        SOURCES-1:0] taken,
    input logic [        SOURCES-1:0] holding,
    input logic [$clog2(SOURCES)-1:0] out_src,
    input logic                       out_valid,
    input logic                       out_ready,
    input logic [       FIELDS_W-1:0] out_fields
);

  // A report is held, unchanged, until the queue takes it
  a_report_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      out_valid && !out_ready |=> out_valid && $stable(
      out_fields
  ))
  else $error("shadow report withdrawn or changed before the queue took it");

  // The source of a report that waits for the queue passes on no other
  a_source_waits :
  assert property (@(posedge clk) disable iff (!rst_n) out_valid && !out_ready |-> !taken[out_src])
  else $error("source %0d passed on a report while its last one waits", out_src);

  // Reports taken from the sources equal the reports the queue took plus
  // those still held, so none is lost after its source passed it on
  int taken_count;
  int queued_count;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      taken_count  <= 0;
      queued_count <= 0;
    end else begin
      taken_count  <= taken_count + $countones(taken);
      queued_count <= queued_count + int'(out_valid && out_ready);
    end
  end

  a_none_lost :
  assert property (@(posedge clk) disable iff (!rst_n) taken_count == queued_count + $countones(
      holding
  ) + int'(out_valid))
  else
    $error(
        "shadow reports taken %0d, queued %0d, held %0d",
        taken_count,
        queued_count,
        $countones(
            holding
        ) + int'(out_valid)
    );

endmodule
