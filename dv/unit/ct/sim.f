+incdir+rtl/include
-f rtl/common/common.f
-f rtl/ct/ct.f
-f dv/checkers/common/checkers.f
-f dv/checkers/ct/checkers.f
dv/unit/ct/tb_ct.sv
