dv/models/mth_macro_ram.sv
dv/models/mth_macro_regfile.sv
dv/models/fakeram7_2048x39.sv
dv/models/fakeram7_256x256.sv
dv/models/fakeram7_256x32.sv
dv/models/fakeram7_128x64.sv
dv/models/fakeram7_64x256.sv
dv/models/fakeram_256x128.sv
dv/models/fakeram_256x64.sv
dv/models/fakeregfile_64x64.sv
dv/models/fakeregfile_128x64.sv
dv/models/fakeregfile_32x46.sv
