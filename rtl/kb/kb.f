rtl/kb/dw_kb.v
