dv/checkers/at/dw_at_chk.sv
dv/checkers/at/dw_at_bind.sv
