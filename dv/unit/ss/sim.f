+incdir+rtl/include
-f rtl/common/common.f
-f rtl/kb/kb.f
-f rtl/re/re.f
-f rtl/ss/ss.f
-f dv/checkers/kb/checkers.f
-f dv/checkers/re/checkers.f
-f dv/checkers/ss/checkers.f
dv/unit/kb/front_model_pkg.sv
dv/unit/ss/tb_ss.sv
