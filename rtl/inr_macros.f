macros/fakeregfile_128x64.sv
macros/fakeregfile_64x64.sv
macros/fakeregfile_32x46.sv
