+incdir+rtl/include
-f rtl/common/common.f
-f rtl/bv/bv.f
-f dv/checkers/bv/checkers.f
dv/unit/bv/bv_tb_pkg.sv
dv/unit/bv/bv_array_env.sv
dv/unit/bv_row/tb_bv_row.sv
