dv/checkers/sh/dw_sr_rbd_chk.sv
dv/checkers/sh/dw_sr_rbd_bind.sv
dv/checkers/sh/dw_sr_rbd_rd_chk.sv
dv/checkers/sh/dw_sr_rbd_rd_bind.sv
