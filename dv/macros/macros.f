fakeram7_64x256.sv
fakeram_256x64.sv
