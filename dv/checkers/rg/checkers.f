dv/checkers/rg/dw_axil_slave_chk.sv
dv/checkers/rg/dw_rg_chk.sv
dv/checkers/rg/dw_rg_cfg_chk.sv
dv/checkers/rg/dw_rg_err_chk.sv
dv/checkers/rg/dw_rg_hold_chk.sv
dv/checkers/rg/dw_rg_bind.sv
