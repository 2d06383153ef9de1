// ============================================================================
// dw_sh_fix_chk.sv: map scan list checks
// ============================================================================

module dw_sh_fix_chk #(
    parameter int DEPTH = 4,
    parameter int RID_W = 12
) (
    input logic                   clk,
    input logic                   rst_n,
    input logic [      DEPTH-1:0] listed,
    input logic [      DEPTH-1:0] running,
    input logic [DEPTH*RID_W-1:0] rids,
    input logic                   report,
    input logic [      RID_W-1:0] report_rid,
    input logic                   push,
    input logic                   hold_want,
    input logic                   engine_write,
    input logic [      RID_W-1:0] engine_rid,
    input logic                   scan_write,
    input logic [      RID_W-1:0] scan_rid
);

  function automatic bit unique_rids(logic [DEPTH-1:0] v, logic [DEPTH*RID_W-1:0] r);
    for (int i = 0; i < DEPTH; i++)
    for (int j = i + 1; j < DEPTH; j++)
    if (v[i] && v[j] && r[i*RID_W+:RID_W] == r[j*RID_W+:RID_W]) return 1'b0;
    return 1'b1;
  endfunction

  function automatic bit is_listed(logic [DEPTH-1:0] v, logic [DEPTH*RID_W-1:0] r,
                                   logic [RID_W-1:0] rid);
    for (int i = 0; i < DEPTH; i++) if (v[i] && r[i*RID_W+:RID_W] == rid) return 1'b1;
    return 1'b0;
  endfunction

  // List
  a_unique :
  assert property (@(posedge clk) disable iff (!rst_n) unique_rids(listed, rids))
  else $error("map scan list holds one rule ID twice");

  a_running_listed :
  assert property (@(posedge clk) disable iff (!rst_n) (running & ~listed) == '0)
  else $error("map scan runs an entry that is not listed");

  a_engine_write_unlists :
  assert property (@(posedge clk) disable iff (!rst_n) engine_write |=> !is_listed(
      listed, rids, $past(engine_rid)
  ))
  else $error("map entry written by the engine still listed for a scan");

  // Scan writes
  a_scan_write_running :
  assert property (@(posedge clk) disable iff (!rst_n) scan_write |-> is_listed(
      running, rids, scan_rid
  ) && !(engine_write && engine_rid == scan_rid))
  else $error("map scan writes an entry that it does not run");

  // A report of a damaged entry that finds a free place and no entry of its
  // rule ID is listed, unless an engine write overtook its read
  a_report_listed :
  assert property (@(posedge clk) disable iff (!rst_n) report && !(&listed) && !is_listed(
      listed, rids, report_rid
  ) && !(engine_write && engine_rid == report_rid) && !($past(
      engine_write
  ) && $past(
      engine_rid
  ) == report_rid) |-> push)
  else $error("report of a damaged map entry with a free place not listed");

  c_list_full :
  cover property (@(posedge clk) disable iff (!rst_n) &listed);
  c_report_refused :
  cover property (@(posedge clk) disable iff (!rst_n) report && (&listed) && !is_listed(
      listed, rids, report_rid
  ));
  c_hold_listed :
  cover property (@(posedge clk) disable iff (!rst_n) hold_want && push);
  c_running_dropped :
  cover property (@(posedge clk) disable iff (!rst_n) engine_write && is_listed(
      running, rids, engine_rid
  ));
  c_merged_scan :
  cover property (@(posedge clk) disable iff (!rst_n) $countones(running) > 1);

endmodule
