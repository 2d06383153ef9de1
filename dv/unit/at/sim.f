+incdir+rtl/include
-f rtl/common/common.f
-f rtl/at/at.f
-f dv/checkers/common/checkers.f
-f dv/checkers/at/checkers.f
dv/unit/at/tb_at.sv
