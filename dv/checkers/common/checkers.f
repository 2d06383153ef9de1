dv/checkers/common/dw_common_fifo_chk.sv
dv/checkers/common/dw_common_ram_chk.sv
dv/checkers/common/dw_common_ram_col_chk.sv
dv/checkers/common/dw_common_bind.sv
