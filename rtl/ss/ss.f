rtl/ss/dw_ss.v
