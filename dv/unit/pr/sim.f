+incdir+rtl/include
-f rtl/pr/pr.f
-f dv/checkers/pr/checkers.f
dv/unit/pr/tb_pr.sv
