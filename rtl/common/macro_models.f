rtl/common/macro_models/fakeram7_256x256.sv
rtl/common/macro_models/fakeram7_64x256.sv
rtl/common/macro_models/fakeram_256x128.sv
rtl/common/macro_models/fakeram_256x64.sv
rtl/common/macro_models/fakeram7_128x64.sv
rtl/common/macro_models/fakeregfile_64x64.sv
rtl/common/macro_models/fakeregfile_32x46.sv
