syn/ram_models/fakeregfile_64x64.sv
syn/ram_models/fakeram7_256x32.sv
syn/ram_models/fakeram7_2048x39.sv
