dv/checkers/pr/dw_pr_chk.sv
dv/checkers/pr/dw_pr_bind.sv
