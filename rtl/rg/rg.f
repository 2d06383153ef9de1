+incdir+rtl/rg
rtl/rg/dw_rg_first.v
rtl/rg/dw_rg_cfg_word.v
rtl/rg/dw_rg_cfg.v
rtl/rg/dw_rg_hold.v
rtl/rg/dw_rg_err.v
rtl/rg/dw_rg_stat.v
rtl/rg/dw_rg_snap.v
rtl/rg/dw_rg_axil.v
rtl/rg/dw_rg.v
