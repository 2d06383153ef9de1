dv/checkers/kb/dw_kb_pipe_chk.sv
dv/checkers/kb/dw_kb_bind.sv
