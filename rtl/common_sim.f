rtl/common/fakeram/fakeram7_128x64.sv
rtl/common/fakeram/fakeram7_2048x39.sv
rtl/common/fakeram/fakeram7_256x256.sv
rtl/common/fakeram/fakeram7_256x32.sv
rtl/common/fakeram/fakeram7_64x256.sv
rtl/common/fakeram/fakeregfile_128x64.sv
rtl/common/fakeram/fakeregfile_32x46.sv
rtl/common/fakeram/fakeregfile_64x64.sv
