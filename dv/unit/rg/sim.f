+incdir+rtl/include
+incdir+rtl/common
-f rtl/common/common.f
-f rtl/rg/rg.f
-f dv/checkers/common/checkers.f
-f dv/checkers/rg/checkers.f
dv/top/acl_tb_pkg.sv
dv/unit/rg/rg_regs_dpi.c
dv/unit/rg/rg_hdr_check.sv
dv/unit/rg/tb_rg.sv
