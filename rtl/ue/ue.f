+incdir+rtl/include
+incdir+rtl/ue
rtl/ue/dw_ue_penc.v
rtl/ue/dw_ue_cmd.v
rtl/ue/dw_ue_place.v
rtl/ue/dw_ue_tok.v
rtl/ue/dw_ue_cpl.v
rtl/ue/dw_ue_exec.v
rtl/ue/dw_ue.v
