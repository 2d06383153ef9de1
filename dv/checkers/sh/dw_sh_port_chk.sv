// ============================================================================
// dw_sh_port_chk.sv: shadow record port sharing checks
// ============================================================================

module dw_sh_port_chk #(
    parameter int BANKS = 2
) (
    input logic             clk,
    input logic             rst_n,
    input logic             init_en,
    input logic [BANKS-1:0] write_back,
    input logic [BANKS-1:0] engine_gnt,
    input logic [BANKS-1:0] repair_req,
    input logic [BANKS-1:0] repair_gnt,
    input logic [BANKS-1:0] scan_gnt,
    input logic [BANKS-1:0] maint_gnt,
    input logic             queue_push,
    input logic             queue_full,
    input logic             engine_wait,
    input logic [      1:0] yield_count
);

  for (genvar bank = 0; bank < BANKS; bank++) begin : g_bank
    a_one_grant :
    assert property (@(posedge clk) disable iff (!rst_n) $onehot0(
        {write_back[bank], engine_gnt[bank], repair_gnt[bank], scan_gnt[bank], maint_gnt[bank]}
    ))
    else $error("two requesters granted one shadow bank");

    a_scan_behind_repair :
    assert property (@(posedge clk) disable iff (!rst_n) scan_gnt[bank] |-> !repair_req[bank])
    else $error("map scan read granted while a rebuild asks for the bank");

    a_repair_asked :
    assert property (@(posedge clk) disable iff (!rst_n) repair_gnt[bank] |-> repair_req[bank])
    else $error("repair granted without a request");
  end

  a_init_alone :
  assert property (@(posedge clk) disable iff (!rst_n)
      init_en |-> (engine_gnt | repair_gnt | scan_gnt | maint_gnt) == '0)
  else $error("shadow access during init");

  a_queue_room :
  assert property (@(posedge clk) disable iff (!rst_n) queue_push |-> !queue_full)
  else $error("engine shadow request lost to a full queue");

  // Repair yields the port one cycle in four, so a waiting engine request
  // is served in that cycle unless a write-back or an unknown mark takes it
  a_engine_served :
  assert property (@(posedge clk) disable iff (!rst_n)
      !init_en && yield_count == 2'd3 && write_back == '0 |-> !engine_wait)
  else $error("engine shadow request not served in its yield cycle");

endmodule
