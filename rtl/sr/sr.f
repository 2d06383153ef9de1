+incdir+rtl/include
+incdir+rtl/sr
rtl/sr/dw_sr_pend.v
rtl/sr/dw_sr_scrub.v
rtl/sr/dw_sr_inj.v
rtl/sr/dw_sr_mux.v
rtl/sr/dw_sr_core.v
rtl/sr/dw_sr_rbd_rd.v
rtl/sr/dw_sr_rbd_snd.v
rtl/sr/dw_sr_rbd_pd.v
rtl/sr/dw_sr_rbd_bind.v
rtl/sr/dw_sr_rbd_row.v
rtl/sr/dw_sr_rbd.v
rtl/sr/dw_sr.v
