dv/checkers/ct/dw_ct_chk.sv
dv/checkers/ct/dw_ct_bind.sv
dv/checkers/ct/dw_ct_pipe_chk.sv
dv/checkers/ct/dw_ct_pipe_bind.sv
