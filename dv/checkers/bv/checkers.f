dv/checkers/bv/dw_bv_chk.sv
dv/checkers/bv/dw_bv_bind.sv
dv/checkers/bv/dw_bv_stage_chk.sv
dv/checkers/bv/dw_bv_stage_bind.sv
