+incdir+rtl/include
-f rtl/common/common.f
-f rtl/sh/sh.f
-f dv/checkers/sh/checkers.f
dv/unit/sh_port/tb_sh_port.sv
