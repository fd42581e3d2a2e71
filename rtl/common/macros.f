common/macros/fakeram7_256x256.sv
common/macros/fakeram7_64x256.sv
common/macros/fakeram7_128x64.sv
common/macros/fakeram7_2048x39.sv
common/macros/fakeram_256x128.sv
common/macros/fakeram_256x64.sv
common/macros/fakeregfile_128x64.sv
common/macros/fakeregfile_64x64.sv
common/macros/fakeregfile_32x46.sv
