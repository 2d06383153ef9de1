+incdir+rtl/include
+incdir+dv/top
+incdir+dv/checkers/top
-f rtl/dw_acl.f
dv/top/acl_tb_pkg.sv
dv/top/acl_model.sv
dv/top/acl_if.sv
dv/top/acl_env_pkg.sv
dv/checkers/top/acl_chk_pkg.sv
dv/checkers/top/dw_acl_top_axis_chk.sv
dv/checkers/top/dw_acl_top_axil_chk.sv
dv/checkers/top/dw_acl_top_reset_chk.sv
dv/checkers/top/dw_acl_top_update_chk.sv
dv/checkers/top/dw_acl_top_port_bind.sv
dv/checkers/top/dw_acl_top_bind.sv
dv/checkers/top/dw_acl_top_fault_chk.sv
dv/checkers/top/dw_acl_top_fault_bind.sv
dv/checkers/top/dw_acl_top_cover.sv
dv/checkers/rg/dw_rg_cover.sv
dv/checkers/rg/dw_rg_err_cover.sv
dv/checkers/top/dw_acl_top_cover_bind.sv
-f dv/checkers/common/checkers.f
-f dv/checkers/kb/checkers.f
-f dv/checkers/re/checkers.f
-f dv/checkers/bv/checkers.f
-f dv/checkers/pr/checkers.f
-f dv/checkers/at/checkers.f
-f dv/checkers/ro/checkers.f
-f dv/checkers/rg/checkers.f
-f dv/checkers/sh/checkers.f
-f dv/checkers/ue/checkers.f
-f dv/checkers/sr/checkers.f
-f dv/checkers/ss/checkers.f
dv/checkers/ss/dw_ss_top_bind.sv
-f dv/checkers/sh/rbd_checkers.f
-f dv/checkers/ct/checkers.f
dv/checkers/sh/dw_sr_lock_chk.sv
dv/checkers/sh/dw_sr_lock_bind.sv
dv/top/tb_acl_top.sv
