-f rtl/common/common.f
-f dv/checkers/common/checkers.f
dv/unit/fifo/fifo_env.sv
dv/unit/fifo/tb_fifo.sv
