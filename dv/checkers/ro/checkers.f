dv/checkers/ro/dw_ro_chk.sv
dv/checkers/ro/dw_ro_bind.sv
