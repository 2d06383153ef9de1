dv/checkers/ue/dw_ue_stream_chk.sv
dv/checkers/ue/dw_ue_move_chk.sv
dv/checkers/ue/dw_ue_lock_chk.sv
dv/checkers/ue/dw_ue_chain_chk.sv
dv/checkers/ue/dw_ue_lost_chk.sv
dv/checkers/ue/dw_ue_late_chk.sv
dv/checkers/ue/dw_ue_quiet_chk.sv
dv/checkers/ue/dw_ue_bound_chk.sv
dv/checkers/ue/dw_ue_pair_chk.sv
dv/checkers/ue/dw_ue_place_chk.sv
dv/checkers/ue/dw_ue_hold_chk.sv
dv/checkers/ue/dw_ue_bind.sv
