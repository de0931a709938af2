fakeram7_256x256.sv
fakeram7_2048x39.sv
fakeregfile_128x64.sv
