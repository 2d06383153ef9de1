-f rtl/common/common.f
dv/unit/ecc/ecc_width.sv
dv/unit/ecc/tb_ecc.sv
