+incdir+rtl/include
-f rtl/common/common.f
-f rtl/ro/ro.f
-f dv/checkers/common/checkers.f
-f dv/checkers/ro/checkers.f
dv/unit/ro/tb_ro.sv
