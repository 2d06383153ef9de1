+incdir+rtl/ct
rtl/ct/dw_ct_pipe.v
rtl/ct/dw_ct.v
