syn/macros/fakeram7_2048x39.sv
syn/macros/fakeram_256x128.sv
syn/macros/fakeram_256x64.sv
syn/macros/fakeregfile_128x64.sv
syn/macros/fakeregfile_32x46.sv
syn/macros/fakeregfile_64x64.sv
