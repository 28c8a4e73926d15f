dv/models/macros/fakeregfile_128x64.sv
dv/models/macros/fakeram7_256x256.sv
dv/models/macros/fakeram7_64x256.sv
