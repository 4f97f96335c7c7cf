lib/macros/fakeram7_256x256.sv
lib/macros/fakeram7_64x256.sv
lib/macros/fakeregfile_128x64.sv
lib/macros/fakeregfile_64x64.sv
