fakeram7_128x64.sv
fakeram7_2048x39.sv
fakeram7_256x256.sv
fakeram7_256x32.sv
fakeram7_256x34.sv
fakeram7_64x21.sv
fakeram7_64x25.sv
fakeram7_64x256.sv
fakeram7_64x28.sv
fakeram_256x128.sv
fakeram_256x64.sv
fakeram_32x46.sv
fakeram_512x8.sv
fakeram_64x20.sv
fakeram_64x22.sv
fakeregfile_128x64.sv
fakeregfile_32x46.sv
fakeregfile_64x64.sv
