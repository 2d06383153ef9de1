rtl/top/dw_acl_top.v
