+incdir+rtl/bv
rtl/bv/dw_bv_stage.v
rtl/bv/dw_bv_valid.v
rtl/bv/dw_bv_row.v
rtl/bv/dw_bv.v
