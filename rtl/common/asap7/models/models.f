rtl/common/asap7/models/dw_asap7_regfile_model.v
rtl/common/asap7/models/dw_asap7_sram_model.v
rtl/common/asap7/models/fakeram7_128x64.v
rtl/common/asap7/models/fakeram7_2048x39.v
rtl/common/asap7/models/fakeram7_256x256.v
rtl/common/asap7/models/fakeram7_256x32.v
rtl/common/asap7/models/fakeram7_256x34.v
rtl/common/asap7/models/fakeram7_64x21.v
rtl/common/asap7/models/fakeram7_64x25.v
rtl/common/asap7/models/fakeram7_64x256.v
rtl/common/asap7/models/fakeram7_64x28.v
rtl/common/asap7/models/fakeregfile_128x64.v
rtl/common/asap7/models/fakeregfile_32x46.v
rtl/common/asap7/models/fakeregfile_64x64.v
