+incdir+rtl/include
+incdir+rtl/sr
-f rtl/common/common.f
-f rtl/sr/sr.f
-f dv/checkers/sr/checkers.f
dv/unit/sr/tb_sr.sv
