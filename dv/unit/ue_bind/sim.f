+incdir+rtl/include
-f rtl/common/common.f
rtl/ue/dw_ue_bind.v
dv/unit/ue_bind/tb_ue_bind.sv
