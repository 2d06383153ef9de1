dv/checkers/sh/dw_sh_port_chk.sv
dv/checkers/sh/dw_sh_map_chk.sv
dv/checkers/sh/dw_sh_evt_chk.sv
dv/checkers/sh/dw_sh_hold_chk.sv
dv/checkers/sh/dw_sh_view_chk.sv
dv/checkers/sh/dw_sh_fix_chk.sv
dv/checkers/sh/dw_sh_inj_chk.sv
dv/checkers/sh/dw_sh_bound_chk.sv
dv/checkers/sh/dw_sh_lost_chk.sv
dv/checkers/sh/dw_sh_bind.sv
