dv/checkers/re/dw_re_pipe_chk.sv
dv/checkers/re/dw_re_bind.sv
