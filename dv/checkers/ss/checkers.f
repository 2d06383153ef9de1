dv/checkers/ss/dw_ss_sched_chk.sv
dv/checkers/ss/dw_ss_entry_chk.sv
dv/checkers/ss/dw_ss_pair_chk.sv
dv/checkers/ss/dw_ss_bind.sv
