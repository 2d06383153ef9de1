rtl/common/dw_reset_sync.v
rtl/common/dw_secded_enc.v
rtl/common/dw_secded_dec.v
rtl/common/dw_secded_col.v
rtl/common/dw_ram_1p.v
rtl/common/dw_req_copy.v
rtl/common/dw_ram_1p_split.v
rtl/common/dw_ram_1r1w.v
rtl/common/dw_ram_col.v
rtl/common/dw_fifo_sync.v
rtl/common/dw_secded_pick.v
