+incdir+rtl/common/asap7
rtl/common/asap7/dw_asap7_regfile_tile.v
rtl/common/asap7/dw_asap7_sram_tile.v
rtl/common/asap7/dw_ram_1r1w_asap7.v
rtl/common/asap7/dw_ram_1p_asap7.v
