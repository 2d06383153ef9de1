+incdir+rtl/include
-f rtl/common/common.f
rtl/sh/dw_sh_occ.v
dv/unit/sh_occ/tb_sh_occ.sv
