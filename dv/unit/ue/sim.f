-f rtl/common/common.f
-f rtl/sh/sh.f
-f rtl/ue/ue.f
-f dv/checkers/common/checkers.f
-f dv/checkers/sh/checkers.f
-f dv/checkers/ue/checkers.f
dv/unit/ue/tb_ue.sv
