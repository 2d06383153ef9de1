// Reset check from X in Icarus, with the platform's flop models. The
// netlist file is added by the caller. Nested lists are found from this
// folder, files from the repository root.
-f cells.f
${FLOW_HOME}/platforms/asap7/verilog/stdcell/asap7sc7p5t_SEQ_RVT_TT_220101.v
-f ../../rtl/common/asap7/models/models.f
dv/netlist/tb_netlist_x.sv
