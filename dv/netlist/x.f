// Reset check from X in Icarus. The netlist file is added by the caller.
// Nested lists are found from this folder, files from the repository root.
-f cells.f
-f ../../rtl/common/asap7/models/models.f
dv/netlist/tb_netlist_x.sv
