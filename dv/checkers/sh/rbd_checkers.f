dv/checkers/sh/dw_sr_rbd_chk.sv
dv/checkers/sh/dw_sr_rbd_bind.sv
