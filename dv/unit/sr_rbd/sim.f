+incdir+rtl/include
rtl/common/dw_secded_enc.v
rtl/sr/dw_sr_rbd_rd.v
rtl/sr/dw_sr_rbd_snd.v
rtl/sr/dw_sr_rbd_pd.v
rtl/sr/dw_sr_rbd_bind.v
rtl/sr/dw_sr_rbd_row.v
rtl/sr/dw_sr_rbd.v
-f dv/checkers/sh/rbd_checkers.f
dv/unit/sr_rbd/tb_sr_rbd.sv
