-f rtl/common/common.f
-f dv/checkers/common/checkers.f
dv/unit/ram/ram_env_1r1w.sv
dv/unit/ram/ram_env_1p.sv
dv/unit/ram/ram_env_col.sv
dv/unit/ram/tb_ram.sv
