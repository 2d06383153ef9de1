+incdir+rtl/include
rtl/pr/dw_pr_tree.v
rtl/pr/dw_pr.v
dv/checkers/pr/dw_pr_chk.sv
dv/checkers/pr/dw_pr_bind.sv
dv/unit/pr/tb_pr.sv
