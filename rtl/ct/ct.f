rtl/ct/dw_ct.v
