+incdir+rtl/bv
rtl/bv/dw_bv_stage.v
