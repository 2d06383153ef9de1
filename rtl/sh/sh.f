+incdir+rtl/include
rtl/sh/dw_sh_rec.v
rtl/sh/dw_sh_port.v
rtl/sh/dw_sh_view.v
rtl/sh/dw_sh_map.v
rtl/sh/dw_sh_prio_next.v
rtl/sh/dw_sh_prio_pick.v
rtl/sh/dw_sh_prio.v
rtl/sh/dw_sh_occ.v
rtl/sh/dw_sh_fix.v
rtl/sh/dw_sh_inj.v
rtl/sh/dw_sh_first.v
rtl/sh/dw_sh_mnt.v
rtl/sh/dw_sh_evt.v
rtl/sh/dw_sh_hold.v
rtl/sh/dw_sh.v
