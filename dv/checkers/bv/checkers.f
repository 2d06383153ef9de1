dv/checkers/bv/dw_bv_chk.sv
dv/checkers/bv/dw_bv_bind.sv
