+incdir+rtl/include
+incdir+dv/checkers/top
-f rtl/common/common.f
-f rtl/bv/bv.f
-f dv/checkers/common/checkers.f
dv/checkers/bv/dw_bv_stage_chk.sv
dv/checkers/bv/dw_bv_stage_bind.sv
dv/checkers/bv/dw_bv_col_code_chk.sv
dv/checkers/bv/dw_bv_col_code_bind.sv
dv/unit/bv/bv_tb_pkg.sv
dv/unit/bv_stage/tb_bv_stage.sv
