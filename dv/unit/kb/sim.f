+incdir+rtl/include
-f rtl/kb/kb.f
-f rtl/re/re.f
-f dv/checkers/kb/checkers.f
-f dv/checkers/re/checkers.f
dv/unit/kb/front_model_pkg.sv
dv/unit/kb/tb_kb.sv
