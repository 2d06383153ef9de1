dv/checkers/sr/dw_sr_chk.sv
dv/checkers/sr/dw_sr_pend_chk.sv
dv/checkers/sr/dw_sr_bind.sv
