fakeram7_64x256.sv
fakeram_256x64.sv
fakeregfile_32x46.sv
fakeregfile_64x64.sv
fakeregfile_128x64.sv
