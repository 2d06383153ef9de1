+incdir+rtl/include
-f rtl/common/common.f
-f rtl/bv/bv.f
dv/unit/bv/bv_tb_pkg.sv
dv/unit/bv_stage/tb_bv_stage.sv
