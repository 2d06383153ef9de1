+incdir+rtl/include
+incdir+rtl/ue
rtl/ue/dw_ue_penc.v
rtl/ue/dw_ue_cmd.v
rtl/ue/dw_ue_bind.v
rtl/ue/dw_ue_dec.v
rtl/ue/dw_ue_place.v
rtl/ue/dw_ue_pred.v
rtl/ue/dw_ue_move.v
rtl/ue/dw_ue_chain.v
rtl/ue/dw_ue_rst.v
rtl/ue/dw_ue_tok.v
rtl/ue/dw_ue_cpl.v
rtl/ue/dw_ue_shio.v
rtl/ue/dw_ue_rewrite.v
rtl/ue/dw_ue_issue.v
rtl/ue/dw_ue_seq.v
rtl/ue/dw_ue_exec.v
rtl/ue/dw_ue.v
