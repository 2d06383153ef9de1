rtl/at/dw_at.v
