// Top-level testbench on the synthesized netlist, without the checkers
// that look inside the RTL hierarchy. The netlist file is added by the caller.
+incdir+rtl/include
+incdir+dv/top
+incdir+dv/checkers/top
-f dv/netlist/cells.f
dv/netlist/dw_asap7_seq_cells.v
-f rtl/common/asap7/models/models.f
dv/top/acl_tb_pkg.sv
dv/top/acl_model.sv
dv/top/acl_if.sv
dv/top/acl_env_pkg.sv
dv/checkers/top/acl_chk_pkg.sv
dv/checkers/top/dw_acl_top_axis_chk.sv
dv/checkers/top/dw_acl_top_axil_chk.sv
dv/checkers/top/dw_acl_top_reset_chk.sv
dv/checkers/top/dw_acl_top_port_bind.sv
dv/top/tb_acl_top.sv
