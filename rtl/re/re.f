rtl/re/dw_re.v
