rtl/ro/dw_ro.v
